// ============================================================================
// tg_regs_chk.sv : Register slave handshake and pulse assertions
// ============================================================================

module tg_regs_chk
  import tg_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  awvalid,
    input logic                  awready,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bready,
    input logic    [        1:0] bresp,
    input logic                  arvalid,
    input logic                  arready,
    input logic                  rvalid,
    input logic                  rready,
    input logic    [       31:0] rdata,
    input logic    [        1:0] rresp,
    input logic    [QUERIES-1:0] abort_pulse,
    input logic                  invalidate,
    input qstate_e [QUERIES-1:0] q_state
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Bit n is low in the first n + 1 cycles after reset. disable iff reads
  // current values, so the properties that look back take its sampled value.
  logic [1:0] past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n ? {past_valid[0], 1'b1} : '0;
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!awready && !wready && !bvalid && !arready && !rvalid)
      else $error("register slave handshake active in reset");
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("B response dropped or changed before ready");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("R response dropped or changed before ready");

  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == 2'b00 || bresp == 2'b10)
  else $error("B response neither OKAY nor SLVERR");

  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == 2'b00 || rresp == 2'b10)
  else $error("R response neither OKAY nor SLVERR");

  // ==========================================================================
  // Pulses
  // ==========================================================================
  for (genvar q = 0; q < QUERIES; q++) begin : g_slot
    a_abort_pulse :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
        abort_pulse[q] |=> !abort_pulse[q])
    else $error("abort of slot %0d longer than one cycle", q);

    a_abort_running :
    // The register unit takes the slot state through an entry register
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[1]))
        abort_pulse[q] |-> $past(
        q_state[q] == QS_RUN || q_state[q] == QS_DRAIN, 2
    ))
    else $error("abort of slot %0d outside a running query", q);
  end

  a_invalidate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      invalidate |=> !invalidate)
  else $error("invalidate longer than one cycle");

  a_invalidate_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[1]))
      invalidate |-> $past(q_state == '0, 2))
  else $error("invalidate while a slot is busy");

  // The request valids are part of the port list for waveform probing only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_inputs = ^{awvalid, wvalid, arvalid};

endmodule
