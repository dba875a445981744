// ============================================================================
// tg_disp_chk.sv : Dispatcher handshake and live-count checks
// ============================================================================

module tg_disp_chk
  import tg_pkg::*;
#(
    parameter int LIVE_W = CTX_TOTAL_W + 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic  [  LANES-1:0]              item_valid,
    input logic  [  LANES-1:0]              item_ready,
    input work_t [  LANES-1:0]              item,
    input logic  [QUERIES-1:0]              stop,
    input logic  [QUERIES-1:0]              active,
    input logic  [QUERIES-1:0][EPOCH_W-1:0] epoch,
    input logic  [QUERIES-1:0]              stalled_r,
    input logic  [QUERIES-1:0]              handout,
    input logic  [QUERIES-1:0][ LIVE_W-1:0] live,
    input logic                             finish_valid_r,
    input logic  [  QID_W-1:0]              finish_query_r
);

  // ==========================================================================
  // Work handshakes
  // ==========================================================================
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_item_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        item_valid[l] && !item_ready[l] && !stop[item[l].query] |=> item_valid[l])
    else $error("%m: lane %0d item withdrawn before ready", l);

    a_item_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        item_valid[l] && !item_ready[l] && !stop[item[l].query] |=> $stable(
        item[l]
    ))
    else $error("%m: lane %0d item changed while waiting", l);

    a_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(item_valid[l]))
    else $error("%m: lane %0d item valid unknown", l);

    a_item_known :
    assert property (@(posedge clk) disable iff (!rst_n) item_valid[l] |-> !$isunknown(item[l]))
    else $error("%m: lane %0d item unknown", l);

    a_item_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        item_valid[l] |-> (item[l].lo < item[l].hi))
    else $error("%m: lane %0d item has an empty range", l);

    a_item_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !item_valid[l])
    else $error("%m: lane %0d item valid in reset", l);

    a_item_epoch :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        item_valid[l]
    ) |-> (item[l].epoch == epoch[item[l].query]))
    else $error("%m: lane %0d item carries an old epoch", l);
  end

  // ==========================================================================
  // Hand-out rules
  // ==========================================================================
  a_one_handout :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(handout))
  else $error("%m: more than one hand-out in a cycle");

  for (genvar q = 0; q < QUERIES; q++) begin : g_query
    a_no_stalled_handout :
    assert property (@(posedge clk) disable iff (!rst_n) handout[q] |-> !stalled_r[q])
    else $error("%m: query %0d given work while its output is stalled", q);

    a_no_stopped_handout :
    assert property (@(posedge clk) disable iff (!rst_n) handout[q] |-> active[q] && !stop[q])
    else $error("%m: query %0d given work while killed or free", q);

    a_live_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
        finish_valid_r && (finish_query_r == QID_W'(q)) && active[q] |-> (live[q] != '0))
    else $error("%m: query %0d finish with no live chunk", q);

    a_live_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) handout[q] |-> (live[q] != '1))
    else $error("%m: query %0d live count wraps", q);
  end

endmodule
