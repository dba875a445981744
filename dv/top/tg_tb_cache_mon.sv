// ============================================================================
// tg_tb_cache_mon.sv : Cache miss and retry rates over time
// ============================================================================

module tg_tb_cache_mon
  import tg_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic      [READ_PORTS-1:0] miss_valid,
    input logic      [READ_PORTS-1:0] miss_ready,
    input logic      [READ_PORTS-1:0] fill_valid,
    input logic      [READ_PORTS-1:0] fill_ready,
    input logic      [     LANES-1:0] out_valid,
    input line_rsp_t [     LANES-1:0] out_rsp
);

  localparam int WINDOW = 2500;

  bit     enabled;
  bit     started;
  longint cycles;
  longint outstanding;
  longint window_misses;
  longint window_retries;
  longint window_held;
  longint total_misses;
  longint total_held;

  initial begin
    enabled = $test$plusargs("CACHE_MONITOR");
    started = 1'b0;
    cycles = 0;
    outstanding = 0;
    window_misses = 0;
    window_retries = 0;
    window_held = 0;
    total_misses = 0;
    total_held = 0;
  end

  // Counted from the first miss, in windows of WINDOW cycles
  always @(posedge clk) begin
    if (enabled && rst_n) begin
      int misses;
      int fills;
      int retries;
      misses  = $countones(miss_valid & miss_ready);
      fills   = $countones(fill_valid & fill_ready);
      retries = 0;
      for (int l = 0; l < LANES; l++) begin
        retries += int'(out_valid[l] && out_rsp[l].status == RSP_RETRY);
      end
      if (misses > 0) started = 1'b1;
      if (started) begin
        outstanding += misses - fills;
        cycles++;
        window_misses += misses;
        window_retries += retries;
        window_held += outstanding;
        total_misses += misses;
        total_held += outstanding;
        if (cycles % WINDOW == 0) begin
          $display(
              "measure: cache cycles %0d to %0d: %.3f misses, %.3f retries per cycle, %.1f misses outstanding",
              cycles - WINDOW, cycles, real'(window_misses) / WINDOW,
              real'(window_retries) / WINDOW, real'(window_held) / WINDOW);
          window_misses  = 0;
          window_retries = 0;
          window_held    = 0;
        end
      end
    end
  end

  final begin
    if (enabled && cycles > 0) begin
      $display("measure: cache %0d misses in %0d cycles, %.1f outstanding on average",
               total_misses, cycles, real'(total_held) / cycles);
    end
  end

endmodule

bind tg_cache tg_tb_cache_mon u_cache_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .miss_valid(fill.miss_valid),
    .miss_ready(fill.miss_ready),
    .fill_valid(fill.fill_valid),
    .fill_ready(fill.fill_ready),
    .out_valid (out_valid),
    .out_rsp   (out_rsp)
);
