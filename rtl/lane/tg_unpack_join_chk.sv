// ============================================================================
// tg_unpack_join_chk.sv : Join ring bound, bound to tg_unpack_join
// ============================================================================

module tg_unpack_join_chk
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  dec_valid,
    input logic                  bypass_valid,
    input logic                  out_valid,
    input logic                  out_decoded,
    input logic [JOIN_CNT_W-1:0] held
);

  // A decoded line passes in its own cycle
  a_unpack_join_pass :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> out_valid && out_decoded);

  // The ring never takes a response that it has no room for
  a_unpack_join :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    held <= JOIN_CNT_W'(UNPACK_STAGES) && !(bypass_valid && dec_valid && held == JOIN_CNT_W'(UNPACK_STAGES))
  );

  // A held response leaves before a newer bypassing one
  a_unpack_join_order :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    held != '0 && !dec_valid |-> out_valid && !out_decoded
  );

endmodule
