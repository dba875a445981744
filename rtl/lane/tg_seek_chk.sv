// ============================================================================
// tg_seek_chk.sv : Seek step assertions, bound to tg_seek
// ============================================================================

module tg_seek_chk
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  out_valid,
    // Only the result, position and next state are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input seek_out_t             out,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [POS_W-1:0] out_from_pos
);

  // Iterator direction
  a_never_backward :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid && (out.result == SEEK_FOUND) |-> (out.pos >= out_from_pos)
  );

  // Next step shape
  a_next_pair :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid && (out.result == SEEK_NEXT) && out.next.pair |-> (out.next.probe_b > out.next.probe_a)
  );

  a_binary_span :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid && (out.result == SEEK_NEXT) && (out.next.phase == SEEK_BINARY)
      |-> (out.next.span >= BLK_W'(2)) && !out.next.pair
  );

endmodule
