// ============================================================================
// tg_err_chk.sv : Query status and kill assertions
// ============================================================================

module tg_err_chk
  import tg_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic    [QUERIES-1:0]             active,
    input logic    [QUERIES-1:0]             kill,
    input status_e [QUERIES-1:0]             err_code,
    input logic    [QUERIES-1:0][ADDR_W-1:0] err_addr
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Low in the first cycle after reset. disable iff reads current values, so
  // the properties that look back take its sampled value.
  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_query
    a_kill_active :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        kill[q] |-> $past(active[q]))
    else $error("kill of slot %0d without an active query", q);

    a_kill_code :
    assert property (@(posedge clk) disable iff (!rst_n) kill[q] == (err_code[q] != ST_OK))
    else $error("kill and status of slot %0d disagree", q);

    a_kill_held :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        kill[q] && active[q] |=> kill[q])
    else $error("kill of slot %0d dropped while active", q);

    a_first_wins :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        kill[q] && active[q] |=> $stable(
        err_code[q]
    ) && $stable(
        err_addr[q]
    ))
    else $error("status of slot %0d changed after the first event", q);

    a_inactive_clear :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        !active[q] |=> !kill[q])
    else $error("kill of slot %0d held after the query ended", q);
  end

endmodule
