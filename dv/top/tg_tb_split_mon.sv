// ============================================================================
// tg_tb_split_mon.sv : Split path and read rate over time
// ============================================================================

module tg_tb_split_mon
  import tg_pkg::*;
  import tg_tb_split_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [READ_PORTS-1:0] arvalid,
    input logic [READ_PORTS-1:0] arready,
    input logic [READ_PORTS-1:0] rvalid,
    input logic [READ_PORTS-1:0] rready
);

  localparam int WINDOW = 2500;
  localparam int CONTEXTS = LANES * CTX_PER_LANE;

  longint cycles = 0;
  longint reads = 0;
  longint total_reads = 0;
  longint last_read = 0;

  initial enabled = $test$plusargs("SPLIT_MONITOR");

  function automatic real per(longint count, longint span);
    return (span > 0) ? real'(count) / real'(span) : 0.0;
  endfunction

  function automatic void report(longint span);
    longint refusals;
    refusals = 0;
    foreach (refused[i]) refusals += refused[i];
    $display("measure: split cycles %0d to %0d: %.3f reads per cycle, %.1f of %0d contexts idle, %.1f seeking, %.1f held, %.1f filling",
             cycles - span, cycles, per(reads, span), per(idle_sum, span), CONTEXTS,
             per(seek_sum, span), per(held_sum, span), per(filling_sum, span));
    $display("measure: split cycles %0d to %0d: split phase %0d, no donor %0d, no target %0d, after a request %0d; requests %0d sent, %0d taken, %0d accepted",
             cycles - span, cycles, split_phase, no_donor, no_target, back_to_back, issued,
             taken, accepted);
    $display("measure: split cycles %0d to %0d: refused %0d (hint %0d, donor gone %0d, no work %0d of which %0d resolving a block, gallop %0d, merge %0d, kill %0d); %0d hand-overs of %.0f cycles (hold %.0f, register %.0f, send %.0f, fill %.0f, first read %.0f)",
             cycles - span, cycles, refusals, refused[REFUSE_HINT], refused[REFUSE_GONE],
             refused[REFUSE_NO_WORK], open_refused, refused[REFUSE_GALLOP],
             refused[REFUSE_MERGE], refused[REFUSE_KILL], handovers,
             per(handover_cycles, handovers), per(phase_cycles[PHASE_HOLD], handovers),
             per(phase_cycles[PHASE_REGISTER], handovers), per(phase_cycles[PHASE_SEND], handovers),
             per(phase_cycles[PHASE_FILL], handovers), per(phase_cycles[PHASE_FIRST_READ], handovers));
    reads = 0;
    clear_window();
  endfunction

  // Windows from the first read request of the run
  always @(posedge clk) begin
    if (enabled && rst_n) begin
      if (!started && ((arvalid & arready) != '0)) begin
        started = 1'b1;
        clear_window();
      end
      if (started) begin
        cycles++;
        reads += $countones(rvalid & rready);
        total_reads += $countones(rvalid & rready);
        if ((rvalid & rready) != '0) last_read = cycles;
        if (cycles % WINDOW == 0) report(WINDOW);
      end
    end
  end

  final begin
    if (enabled && started) begin
      longint refusals;
      refusals = 0;
      foreach (total_refused[i]) refusals += total_refused[i];
      report(cycles % WINDOW);
      $display("measure: split run %0d reads in %0d cycles to the last read, %.3f per cycle",
               total_reads, last_read, per(total_reads, last_read));
      $display("measure: split run %0d requests taken, %0d accepted, %0d of them within the donor's lane",
               total_taken, total_accepted, total_within);
      $display("measure: split run %0d requests taken, %0d accepted, %0d refused (hint %0d, donor gone %0d, no work %0d of which %0d resolving a block, gallop %0d, merge %0d, kill %0d)",
               total_taken, total_accepted, refusals, total_refused[REFUSE_HINT],
               total_refused[REFUSE_GONE], total_refused[REFUSE_NO_WORK], total_open,
               total_refused[REFUSE_GALLOP], total_refused[REFUSE_MERGE],
               total_refused[REFUSE_KILL]);
      $display("measure: split run %0d hand-overs of %.0f cycles on average, %0d at most (hold %.0f, register %.0f, send %.0f, fill %.0f, first read %.0f)",
               total_handovers, per(total_cycles, total_handovers), longest,
               per(total_phase[PHASE_HOLD], total_handovers),
               per(total_phase[PHASE_REGISTER], total_handovers),
               per(total_phase[PHASE_SEND], total_handovers),
               per(total_phase[PHASE_FILL], total_handovers),
               per(total_phase[PHASE_FIRST_READ], total_handovers));
    end
  end

endmodule

bind tg_top tg_tb_split_mon u_split_mon (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);
