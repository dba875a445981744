// ============================================================================
// tg_merge_chk.sv : Merge stream engine invariants, bound to tg_lane
// ============================================================================

module tg_merge_chk
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // engine
    input logic                            idle,
    input logic                            staged,
    input logic                            offer_valid,
    input logic                            go_valid,
    input logic                            step,
    input logic [1:0]                      adv,
    input logic [CTX_W-1:0]                owner,
    input logic [1:0][POS_W-4-1:0]         popped,
    input logic [1:0][POS_W-4-1:0]         total,
    input logic [BOUND_W-1:0]              lb,
    input logic [BOUND_W-1:0]              ub,
    input logic                            res_valid,
    // Only the keys and mask of a result block are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t                         res,
    /* verilator lint_on UNUSEDSIGNAL */

    // stream port
    input logic                            open_valid,
    input logic                            open_ready,
    input stream_open_t                    open,
    input logic [STREAMS-1:0]              data_ready,
    input logic [STREAMS-1:0]              close,

    // contexts
    input logic [CTX_PER_LANE-1:0]         merging,
    input logic                            split_take,
    input logic [CTX_W-1:0]                split_donor,
    input logic                            donor_returning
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

  // ==========================================================================
  // Hand-off
  // ==========================================================================
  a_offer_idle :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid |-> idle)
  else $error("merge offered while the engine is busy");

  a_go_staged :
  assert property (@(posedge clk) disable iff (!rst_n) go_valid |-> staged)
  else $error("merge confirmed with no offer staged");

  a_no_split_donor :
  assert property (@(posedge clk) disable iff (!rst_n)
    split_take |-> !merging[split_donor] && !donor_returning)
  else $error("split taken from a context whose leaf is with the merge engine");

  a_owner_parked :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> merging[owner])
  else $error("merge step for a context that is not parked on the engine");

  // ==========================================================================
  // Stream rules
  // ==========================================================================
  a_open_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
    open_valid && !open_ready |=> open_valid && $stable(open))
  else $error("stream open changed before it was taken");

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    a_read_inside :
    assert property (@(posedge clk) disable iff (!rst_n) data_ready[s] |-> (popped[s] < total[s]))
    else $error("stream %0d read past the lines it opened", s);

    a_close_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) close[s] |-> !data_ready[s])
    else $error("stream %0d read in the cycle of its close", s);
  end

  // ==========================================================================
  // Merge order and results
  // ==========================================================================
  a_advance :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> (adv != 2'b00))
  else $error("merge step advanced neither list");

  for (genvar i = 0; i < BLOCK_IDS; i++) begin : g_key
    a_result_bounds :
    assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res.mask[i] |-> ({1'b0, res.keys[i]} >= lb) && ({1'b0, res.keys[i]} < ub))
    else $error("merge result key %0d outside the bounds of its depth", i);
  end

endmodule
