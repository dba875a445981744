// ============================================================================
// tg_split_cut_chk.sv : Range cuts of a donor, bound to tg_lane
// ============================================================================

module tg_split_cut_chk
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     p5_valid,
    input op_e                      p5_op,
    input logic       [  CTX_W-1:0] p5_ctx,
    input logic       [  CTX_W-1:0] p5_dest,
    input logic       [LEVEL_W-1:0] p5_depth,
    input beat_kind_e               p5_beat,
    input hand_form_e               hand_form,
    input logic       [LEVEL_W-1:0] hand_depth,
    input logic                     wr_frame,
    input logic                     wb_valid,
    input logic                     wb_free,
    input logic       [  CTX_W-1:0] wb_ctx
);


  // ==========================================================================
  // Depths whose driver end a HALF or REST cut
  // ==========================================================================
  // An entry keeps the end of every list opened further up, so the cut stays
  // in the frame until the context starts afresh.
  logic                                range_cut;
  logic                                restart;
  logic [       CTX_W-1:0]             restart_ctx;
  logic [CTX_PER_LANE-1:0][DEPTHS-1:0] cut;

  assign range_cut = p5_valid && wr_frame && (hand_depth != '0)
                  && ((hand_form == HAND_HALF) || (hand_form == HAND_REST))
                  && ((p5_op == OP_CUT) || ((p5_op == OP_SEND) && (p5_beat == BEAT_HEAD)));
  assign restart = p5_valid && ((p5_op == OP_START) || (p5_op == OP_COPY) || (p5_op == OP_FILL));
  assign restart_ctx = (p5_op == OP_COPY) ? p5_dest : p5_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut <= '0;
    end else begin
      if (wb_valid && wb_free) cut[wb_ctx] <= '0;
      if (restart) cut[restart_ctx] <= '0;
      if (range_cut) cut[p5_ctx][hand_depth] <= 1'b1;
    end
  end

  // ==========================================================================
  // No new entry to a cut depth
  // ==========================================================================
  // A split goes no deeper than a depth whose bindings are not all made, so
  // a donor never enters a depth again once its range there was cut.
  a_split_cut_entry :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (p5_valid && (p5_op == OP_ENTER)) |-> !cut[p5_ctx][p5_depth]
  )
  else
    $error(
        "context %0d enters depth %0d again after its range there was cut",
        $sampled(
            p5_ctx
        ),
        $sampled(
            p5_depth
        )
    );

endmodule
