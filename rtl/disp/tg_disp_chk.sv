// ============================================================================
// tg_disp_chk.sv : Dispatcher handshake, split and live-count checks
// ============================================================================

module tg_disp_chk
  import tg_pkg::*;
#(
    parameter int LIVE_W = CTX_TOTAL_W + 2,
    parameter int IDLE_W = CTX_CNT_W,
    parameter int ID_W   = $clog2(CTX_TOTAL)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic        [  LANES-1:0]                   item_valid,
    input logic        [  LANES-1:0]                   item_ready,
    input work_t       [  LANES-1:0]                   item,
    input logic        [QUERIES-1:0]                   stop,
    input logic        [QUERIES-1:0]                   active,
    input logic        [QUERIES-1:0]                   start,
    input logic        [QUERIES-1:0][     EPOCH_W-1:0] epoch,
    input logic        [QUERIES-1:0]                   stalled_r,
    input logic        [QUERIES-1:0]                   handout,
    input logic        [QUERIES-1:0]                   split_handout,
    input logic        [QUERIES-1:0][      LIVE_W-1:0] live,
    input logic        [QUERIES-1:0][      LANE_W+1:0] release_r,
    input logic                                        finish_valid_r,
    input logic        [  QID_W-1:0]                   finish_query_r,
    input logic        [  LANES-1:0]                   req_valid,
    input logic        [  LANES-1:0]                   req_ready,
    input split_req_t  [  LANES-1:0]                   req,
    input logic        [  LANES-1:0]                   rep_valid,
    input split_rep_t  [  LANES-1:0]                   rep,
    input logic        [  LANES-1:0]                   donor_valid,
    input logic        [  LANES-1:0]                   donor_ready,
    input split_beat_t [  LANES-1:0]                   donor_beat,
    input logic        [  LANES-1:0]                   beat_valid,
    input logic        [  LANES-1:0]                   beat_ready,
    input logic        [  LANES-1:0]                   beat_last,
    input logic        [  LANES-1:0][SPLIT_BEAT_W-1:0] beat_data,
    input logic        [  LANES-1:0][      IDLE_W-1:0] resv,
    input logic        [  LANES-1:0][        IDLE_W:0] avail,
    input logic        [QUERIES-1:0]                   grouped,
    input logic        [QUERIES-1:0]                   group_any,
    input logic        [QUERIES-1:0][ GROUP_SLOTS-1:0] group_used,
    input logic                                        group_free_valid_r,
    input group_free_t                                 group_free_r,
    input logic        [QUERIES-1:0]                   drained,
    input logic        [QUERIES-1:0]                   quiet,
    input logic                                        split_issue,
    input logic                                        issue_busy,
    input logic        [QUERIES-1:0][        ID_W-1:0] spare_id,
    input logic        [QUERIES-1:0]                   id_free,
    input logic        [   ID_W-1:0]                   free_id,
    input logic        [QUERIES-1:0]                   id_release,
    input logic        [   ID_W-1:0]                   release_id,

    // Ordered hand-out bound
    input logic [QUERIES-1:0]                              ordered,
    input logic [QUERIES-1:0]                              cur_run,
    input logic [QUERIES-1:0][CHUNK_W-1:0]                 cur_chunk,
    input logic [QUERIES-1:0]                              root_handout,
    input logic [QUERIES-1:0][CHUNK_W-1:0]                 root_base_r,
    input logic [  LANES-1:0][QUERIES-1:0]                 splittable_r,
    input logic [  LANES-1:0][QUERIES-1:0][           1:0] near_r,
    input logic [  LANES-1:0][QUERIES-1:0][WORK_LOG_W-1:0] work_rank,
    input logic [  LANES-1:0]                              rec_busy,
    input logic [QUERIES-1:0][        1:0]                 best_near,
    input logic [QUERIES-1:0]                              pass_block,

    // Split gate on waiting contexts
    input logic [  LANES-1:0][QUERIES-1:0]                 waiting_in,
    input logic [QUERIES-1:0]                              waiting_r,
    input logic [QUERIES-1:0]                              best_valid,

    // Root cursors
    input logic [QUERIES-1:0][BOUND_W-1:0]                 cur_step,
    input logic [QUERIES-1:0][BOUND_W-1:0]                 cur_mask,

    // Reserve rule
    input logic [  LANES-1:0][QUERIES-1:0]                 holding_in,
    input logic [QUERIES-1:0]                              reserve_want,
    input logic [ CTX_TOTAL_W+1:0]                         reserve_free,
    input logic [ CTX_TOTAL_W+1:0]                         free_sum,
    input logic [  LANES-1:0]                              drop,
    input logic [  LANES-1:0]                              discard,
    input logic [  LANES-1:0][  QID_W-1:0]                 handover_query,
    input logic [  LANES-1:0]                              rel_back,
    input logic [    QID_W-1:0]                            rel_query,
    input logic [  LANES-1:0]                              own_back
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
  // Work handshakes
  // ==========================================================================
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_item_held :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        item_valid[l] && !item_ready[l] && !stop[item[l].query] |=> item_valid[l])
    else $error("%m: lane %0d item withdrawn before ready", l);

    a_item_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        item_valid[l] && !item_ready[l] && !stop[item[l].query] |=> $stable(
        item[l]
    ))
    else $error("%m: lane %0d item changed while waiting", l);

    a_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {item_valid[l], req_valid[l], beat_valid[l], donor_ready[l]}
    ))
    else $error("%m: lane %0d valid or ready unknown", l);

    a_item_known :
    assert property (@(posedge clk) disable iff (!rst_n) item_valid[l] |-> !$isunknown(item[l]))
    else $error("%m: lane %0d item unknown", l);

    a_item_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        item_valid[l] && !item[l].split |-> (item[l].lo < item[l].hi))
    else $error("%m: lane %0d item has an empty range", l);

    a_item_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |->
        !item_valid[l] && !req_valid[l] && !beat_valid[l] && !donor_ready[l])
    else $error("%m: lane %0d item, request or beat active in reset", l);

    a_item_epoch :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid)) $rose(
        item_valid[l]
    ) |-> (item[l].epoch == epoch[item[l].query]))
    else $error("%m: lane %0d item carries an old epoch", l);
  end

  // ==========================================================================
  // Split requests and replies
  // ==========================================================================
  // The checker keeps its own copy of each lane's request from the
  // handshake to the reply.
  logic       [LANES-1:0] open_req;
  split_req_t [LANES-1:0] open_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_req <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (req_valid[l] && req_ready[l]) begin
          open_req[l]  <= 1'b1;
          open_copy[l] <= req[l];
        end else if (rep_valid[l]) begin
          open_req[l] <= 1'b0;
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_request
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        req_valid[l] && !req_ready[l] && !stop[req[l].query] |=> req_valid[l] && $stable(
        req[l]
    ))
    else $error("%m: lane %0d split request changed before ready", l);

    a_req_single :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[l] |-> !open_req[l])
    else $error("%m: lane %0d asked for a split while one is open", l);

    a_req_chunk :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[l] |-> req[l].chunk[CHUNK_W-1] && (req[l].epoch == epoch[req[l].query]))
    else
      $error(
          "%m: lane %0d split chunk %0h is a root identifier or carries an old epoch",
          l,
          req[l].chunk
      );

    a_rep_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        rep_valid[l] |-> open_req[l] && (rep[l].query == open_copy[l].query))
    else $error("%m: lane %0d split reply with no open request", l);

    a_rep_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        rep_valid[l] && rep[l].group_used |-> rep[l].accepted && open_copy[l].group_valid)
    else $error("%m: lane %0d split reply uses a group slot it was not given", l);

    a_donor_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        donor_valid[l] && donor_ready[l] |->
        open_req[l] && (donor_beat[l].target == open_copy[l].target))
    else
      $error(
          "%m: lane %0d hand-over beat for lane %0d, not the reserved lane", l, donor_beat[l].target
      );
  end

  // ==========================================================================
  // Hand-over into the target lanes
  // ==========================================================================
  // A target lane expects beats from the handshake of a split item until the
  // last beat, and no item of either kind in between.
  logic [LANES-1:0]            expecting;
  logic [LANES-1:0][QID_W-1:0] expect_query;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expecting <= '0;
    end else begin
      for (int t = 0; t < LANES; t++) begin
        if (item_valid[t] && item_ready[t] && item[t].split) begin
          expecting[t]    <= 1'b1;
          expect_query[t] <= item[t].query;
        end else if (beat_valid[t] && beat_ready[t] && beat_last[t]) begin
          expecting[t] <= 1'b0;
        end
      end
    end
  end

  for (genvar t = 0; t < LANES; t++) begin : g_target
    a_beat_expected :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[t] |-> expecting[t])
    else $error("%m: lane %0d beat with no split item taken", t);

    a_beat_held :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        beat_valid[t] && !beat_ready[t] |=> beat_valid[t] && $stable(
        {beat_last[t], beat_data[t]}
    ))
    else $error("%m: lane %0d beat changed before ready", t);

    a_no_item_between :
    assert property (@(posedge clk) disable iff (!rst_n) item_valid[t] |-> !expecting[t])
    else $error("%m: lane %0d item offered between a split item and its last beat", t);

    a_split_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        item_valid[t] && item[t].split |-> (resv[t] != '0))
    else $error("%m: lane %0d split item without a reserved context", t);

    a_resv_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        (resv[t] <= IDLE_W'(CTX_PER_LANE)) && !avail[t][IDLE_W])
    else $error("%m: lane %0d reserves %0d contexts, more than it has idle", t, resv[t]);
  end

  // ==========================================================================
  // Hand-out rules
  // ==========================================================================
  a_one_handout :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(handout))
  else $error("%m: more than one hand-out in a cycle");

  for (genvar q = 0; q < QUERIES; q++) begin : g_query
    logic pending;

    always_comb begin
      pending = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if ((open_req[l] && (open_copy[l].query == QID_W'(q))) ||
            (expecting[l] && (expect_query[l] == QID_W'(q)))) begin
          pending = 1'b1;
        end
      end
    end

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

    a_live_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[q] && !start[q] |->
        ({1'b0, live[q]} + (LIVE_W + 1)'(handout[q]) >= (LIVE_W + 1)'(release_r[q])))
    else $error("%m: query %0d releases more chunks than are live", q);

    a_live_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) handout[q] |-> (live[q] != '1))
    else $error("%m: query %0d live count wraps", q);

    a_split_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        split_handout[q] |-> (live[q] != '0) && (group_any[q] || !grouped[q]))
    else $error("%m: query %0d split with no live chunk or no group slot", q);

    a_group_free_used :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_free_valid_r && (group_free_r.query == QID_W'(q)) && active[q] |->
        group_used[q][group_free_r.group])
    else $error("%m: query %0d frees group slot %0d, which is not in use", q, group_free_r.group);

    a_drained_clean :
    assert property (@(posedge clk) disable iff (!rst_n) drained[q] |-> !pending)
    else $error("%m: query %0d drained with a split request or hand-over open", q);

    a_quiet_clean :
    assert property (@(posedge clk) disable iff (!rst_n) quiet[q] |-> !pending)
    else $error("%m: query %0d quiet with a split request or hand-over open", q);

    // A split identifier is out from its hand-out until its chunk finishes or
    // its request is released, and only one party holds it at a time.
    logic [(1<<ID_W)-1:0] owned;

    always_ff @(posedge clk) begin
      if (!rst_n || start[q]) begin
        owned <= '0;
      end else begin
        if (id_free[q]) begin
          owned[free_id] <= 1'b0;
        end
        if (id_release[q]) begin
          owned[release_id] <= 1'b0;
        end
        if (split_handout[q]) begin
          owned[spare_id[q]] <= 1'b1;
        end
      end
    end

    a_id_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n || start[q])
        split_handout[q] |-> !owned[spare_id[q]])
    else $error("%m: query %0d split identifier %0d handed out twice", q, spare_id[q]);

    a_id_freed_once :
    assert property (@(posedge clk) disable iff (!rst_n || start[q])
        id_free[q] && active[q] |-> owned[free_id])
    else $error("%m: query %0d frees split identifier %0d, which is not out", q, free_id);

    a_id_released_once :
    assert property (@(posedge clk) disable iff (!rst_n || start[q])
        id_release[q] |-> owned[release_id])
    else $error("%m: query %0d releases split identifier %0d, which is not out", q, release_id);
  end

  // A split request goes only to a lane whose request record is free
  a_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n) split_issue |-> !issue_busy)
  else $error("%m: split request issued to a lane with one open");

  // ==========================================================================
  // Ordered hand-out bound
  // ==========================================================================
  for (genvar q = 0; q < QUERIES; q++) begin : g_bound
    logic [CHUNK_W:0] limit;
    logic [      1:0] near_best;
    logic [      1:0] near_best_r;

    // The class of the cycle before is kept in a register here. The $past
    // form of this check failed in the coverage runs where the simulator
    // passed it.
    always_ff @(posedge clk) begin
      if (!rst_n) near_best_r <= '0;
      else near_best_r <= near_best;
    end

    always_comb begin
      limit = {1'b0, root_base_r[q]} + (CHUNK_W + 1)'(ROOT_AHEAD);
      near_best = '0;
      for (int l = 0; l < LANES; l++) begin
        if (splittable_r[l][q] && !rec_busy[l] && (work_rank[l][q] != '0) &&
            (near_r[l][q] > near_best)) begin
          near_best = near_r[l][q];
        end
      end
    end

    a_root_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        root_handout[q] && ordered[q] |-> ({1'b0, cur_chunk[q]} < limit))
    else
      $error(
          "%m: query %0d root chunk %0d handed out at or beyond the bound %0d",
          q,
          cur_chunk[q],
          limit
      );

    a_base_handed :
    assert property (@(posedge clk) disable iff (!rst_n)
        cur_run[q] && ordered[q] |-> (root_base_r[q] <= cur_chunk[q]))
    else
      $error(
          "%m: query %0d commits %0d root chunks of %0d handed out", q, root_base_r[q], cur_chunk[q]
      );

    a_base_rises :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        cur_run[q] && $past(
        cur_run[q]
    ) && !start[q] && !$past(
        start[q]
    ) |-> (root_base_r[q] >= $past(
        root_base_r[q]
    )))
    else $error("%m: query %0d committed root count fell", q);

    // The donor choice is registered, so it answers the candidates of the
    // cycle before.
    a_donor_near :
    assert property (@(posedge clk) disable iff (!rst_n)
        (near_best_r != '0) |-> (best_near[q] == near_best_r))
    else $error("%m: query %0d donor chosen further from the head than a lane with work", q);

    for (genvar l = 0; l < LANES; l++) begin : g_lane_near
      a_near_ordered :
      assert property (@(posedge clk) disable iff (!rst_n || start[q] || !active[q])
          !ordered[q] |-> (near_r[l][q] == '0))
      else $error("%m: query %0d is not ordered and lane %0d advertises a donor class", q, l);
    end

    a_pass_split :
    assert property (@(posedge clk) disable iff (!rst_n) split_handout[q] |-> !pass_block[q])
    else $error("%m: query %0d split while passed to another query", q);
  end

  // ==========================================================================
  // Split gate on waiting contexts
  // ==========================================================================
  // The history is kept in registers here, as for a_donor_near. The check at
  // the inputs also catches a lane left out of the OR or a missing entry
  // register, which the check of the donor register against the unit's own
  // flag cannot.
  logic [QUERIES-1:0] waiting_last;
  logic [QUERIES-1:0] waiting_seen_1;
  logic [QUERIES-1:0] waiting_seen_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_last   <= '0;
      waiting_seen_1 <= '0;
      waiting_seen_2 <= '0;
    end else begin
      waiting_last <= waiting_r;
      for (int q = 0; q < QUERIES; q++) begin
        logic waits;
        waits = 1'b0;
        for (int l = 0; l < LANES; l++) waits |= waiting_in[l][q];
        waiting_seen_1[q] <= waits;
      end
      waiting_seen_2 <= waiting_seen_1;
    end
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_waiting
    a_waiting_donor :
    assert property (@(posedge clk) disable iff (!rst_n) waiting_last[q] |-> !best_valid[q])
    else $error("%m: query %0d shows a donor while a context of it waits", q);

    a_waiting_split :
    assert property (@(posedge clk) disable iff (!rst_n) waiting_seen_2[q] |-> !split_handout[q])
    else $error("%m: query %0d split two cycles after a lane showed a waiting context", q);
  end

  // ==========================================================================
  // Root cursors
  // ==========================================================================
  // The chunk end flips the bits of the key from the step up to the first
  // zero above it, which adds the step only while the mask holds exactly the
  // bits below a one-hot step. The cursor writes both only in its log cycle,
  // so the values seen while it runs are those of every chunk end.
  for (genvar q = 0; q < QUERIES; q++) begin : g_cursor
    a_cursor_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
        cur_run[q] |-> $onehot(cur_step[q]) && (cur_mask[q] == cur_step[q] - BOUND_W'(1)))
    else $error("%m: query %0d cursor step %0h with mask %0h", q, cur_step[q], cur_mask[q]);
  end

  // ==========================================================================
  // Reserve rule
  // ==========================================================================
  // Bit n of settled is low in the first n + 1 cycles after reset. The free
  // count starts from zero and follows the lanes' idle counts two cycles
  // late, so the cover check waits for bit 2.
  logic [2:0] settled;

  always_ff @(posedge clk) begin
    settled <= rst_n ? {settled[1:0], 1'b1} : '0;
  end

  // Slots that held a context in the last cycle
  logic [QUERIES-1:0] held_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_last <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic holds;
        holds = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          holds |= holding_in[l][q] || (item_valid[l] && (item[l].query == QID_W'(q)));
        end
        held_last[q] <= holds;
      end
    end
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_reserve_exact
    a_reserve_exact :
    assert property (@(posedge clk) disable iff (!rst_n) reserve_want[q] == !held_last[q])
    else
      $error(
          "%m: query %0d counted in the reserve %0b, held a context %0b",
          q,
          $sampled(reserve_want[q]),
          $sampled(held_last[q])
      );
  end

  // Reserved split targets per query, counted as the lanes' reserved counts
  // are: a request adds one from the next cycle, and the split item's take,
  // drop or discard, a refusal's release and the own-lane return of the
  // cycle before each remove one.
  logic [      LANES-1:0]                  own_back_r;
  logic [      LANES-1:0][      QID_W-1:0] own_query_r;
  logic [    QUERIES-1:0][CTX_TOTAL_W+1:0] targets;
  logic [CTX_TOTAL_W+1:0]                  targets_all;
  logic [CTX_TOTAL_W+1:0]                  resv_all;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_back_r <= '0;
      targets    <= '0;
    end else begin
      own_back_r <= own_back;
      for (int l = 0; l < LANES; l++) own_query_r[l] <= req[l].query;
      for (int q = 0; q < QUERIES; q++) begin
        logic [CTX_TOTAL_W+1:0] used;
        used = '0;
        for (int l = 0; l < LANES; l++) begin
          used += (CTX_TOTAL_W + 2)'(item_valid[l] && (item_ready[l] || drop[l]) &&
                                     item[l].split && (item[l].query == QID_W'(q)));
          used += (CTX_TOTAL_W + 2)'(discard[l] && (handover_query[l] == QID_W'(q)));
          used += (CTX_TOTAL_W + 2)'(rel_back[l] && (rel_query == QID_W'(q)));
          used += (CTX_TOTAL_W + 2)'(own_back_r[l] && (own_query_r[l] == QID_W'(q)));
        end
        targets[q] <= targets[q] + (CTX_TOTAL_W + 2)'(split_handout[q]) - used;
      end
    end
  end

  always_comb begin
    targets_all = '0;
    resv_all    = '0;
    for (int q = 0; q < QUERIES; q++) targets_all += targets[q];
    for (int l = 0; l < LANES; l++) resv_all += (CTX_TOTAL_W + 2)'(resv[l]);
  end

  a_reserve_targets :
  assert property (@(posedge clk) disable iff (!rst_n) targets_all == resv_all)
  else
    $error(
        "%m: %0d split targets counted per query, %0d reserved in the lanes",
        $sampled(targets_all),
        $sampled(resv_all)
    );

  // The free contexts cover every slot that held no context in the last
  // cycle, except a slot whose root item was handed out in the last cycle or
  // whose split target is reserved, because a context is already set aside
  // for it.
  logic [    QUERIES-1:0] root_handout_r;
  logic [CTX_TOTAL_W+1:0] reserve_need;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_handout_r <= '0;
    end else begin
      root_handout_r <= root_handout;
    end
  end

  always_comb begin
    reserve_need = '0;
    for (int q = 0; q < QUERIES; q++) begin
      if (!held_last[q] && !root_handout_r[q] && (targets[q] == '0)) begin
        reserve_need += 1'b1;
      end
    end
  end

  a_reserve_covered :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(settled[2]))
      !free_sum[CTX_TOTAL_W+1] && (free_sum >= reserve_need))
  else
    $error(
        "%m: %0d free contexts for %0d slots in the reserve", $signed($sampled(free_sum)),
        $sampled(reserve_need)
    );

  // Hit when only the allowance for a reserved split target passes the check.
  // A split asked on a stale advertisement after the slot's last context
  // ended takes the context kept for that slot as its target, until the
  // refusal is released.
  logic [CTX_TOTAL_W+1:0] target_kept;

  always_comb begin
    target_kept = '0;
    for (int q = 0; q < QUERIES; q++) begin
      if (!held_last[q] && !root_handout_r[q] && (targets[q] != '0)) begin
        target_kept += 1'b1;
      end
    end
  end

  c_reserve_target :
  cover property (@(posedge clk) disable iff (!rst_n || !$sampled(settled[2]))
      !free_sum[CTX_TOTAL_W+1] && (free_sum >= reserve_need) &&
      (free_sum < reserve_need + target_kept));

  // Every hand-out leaves a free context for each other slot in the reserve
  for (genvar q = 0; q < QUERIES; q++) begin : g_reserve
    logic [CTX_TOTAL_W+1:0] others;

    always_comb begin
      others = '0;
      for (int b = 0; b < QUERIES; b++) begin
        if ((b != q) && reserve_want[b]) others = others + 1'b1;
      end
    end

    a_reserve_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        handout[q] |-> !reserve_free[CTX_TOTAL_W+1] && (reserve_free > others))
    else $error("%m: query %0d takes a context kept for another slot", q);
  end

endmodule
