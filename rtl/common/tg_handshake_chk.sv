// ============================================================================
// tg_handshake_chk.sv : Valid and ready handshake rules
// ============================================================================

module tg_handshake_chk #(
    parameter int WIDTH           = 1,
    parameter bit VALID_RESET_LOW = 1'b1,
    parameter bit READY_RESET_LOW = 1'b1,
    parameter bit KNOWN_DATA      = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // ==========================================================================
  // Known controls
  // ==========================================================================
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%m: valid is unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
  else $error("%m: ready is unknown");

  if (KNOWN_DATA) begin : g_known_data
    a_data_known :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data))
    else $error("%m: data is unknown while valid");
  end

  // ==========================================================================
  // Transfer held until accepted
  // ==========================================================================
  // The reset terms are explicit because disable iff sees the new reset value
  // at the edge where a short reset ends, which would take a transfer cut by
  // reset for one that was dropped.
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && valid && !ready |=> !rst_n || valid)
  else $error("%m: valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && valid && !ready |=> !rst_n || $stable(data))
  else $error("%m: data changed while waiting for ready");

  // ==========================================================================
  // Quiet in reset
  // ==========================================================================
  // The first reset cycle is skipped, because flops take their reset value at
  // its end.
  if (VALID_RESET_LOW) begin : g_valid_reset
    a_valid_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !valid)
    else $error("%m: valid asserted in reset");
  end

  if (READY_RESET_LOW) begin : g_ready_reset
    a_ready_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !ready)
    else $error("%m: ready asserted in reset");
  end

endmodule
