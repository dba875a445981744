// ============================================================================
// tg_disp.sv : Root chunks, range splits and work hand-out to the lanes
// ============================================================================

module tg_disp
  import tg_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           tg_plan_if.unit                 plan,
           tg_ctl_if.unit                  ctl,
           tg_work_if.disp                 work       [LANES],
           tg_split_if.disp                split      [LANES],
           tg_finish_if.disp               finish,
    input  logic             [QUERIES-1:0] out_stalled,
    input  logic [QUERIES-1:0][CHUNK_W-1:0] root_base,
    output logic             [QUERIES-1:0] drained,
    output logic             [QUERIES-1:0] quiet
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Chunks are sized to about four per context of the whole block.
  localparam int CHUNK_SHIFT = $clog2(4 * CTX_TOTAL);
  localparam int LEFT_W = CHUNK_SHIFT + 2;
  localparam int LIVE_W = CTX_TOTAL_W + 2;
  localparam int IDLE_W = CTX_CNT_W;
  localparam int FREE_W = CTX_TOTAL_W + 2;
  localparam int QSEL_W = (QUERIES > 1) ? $clog2(QUERIES) : 1;
  localparam int SPLIT_IDS = CTX_TOTAL;
  localparam int SPLIT_ID_W = $clog2(SPLIT_IDS);

  // ==========================================================================
  // Plan copy
  // ==========================================================================
  query_t [QUERIES-1:0]                qry;
  // verilator lint_off UNUSEDSIGNAL
  rel_t   [QUERIES-1:0][RELATIONS-1:0] rel_unused;
  var_t   [QUERIES-1:0][   LEVELS-1:0] vars_unused;
  // verilator lint_on UNUSEDSIGNAL

  tg_plan_table u_plan (
      .clk (clk),
      .plan(plan),
      .qry (qry),
      .rel (rel_unused),
      .vars(vars_unused)
  );

  // ==========================================================================
  // Lane ports
  // ==========================================================================
  // Every interface member is copied to a local signal, which the checker
  // binds to.
  logic        [LANES-1:0]                                   item_ready;
  logic        [LANES-1:0][      IDLE_W-1:0]                 idle_in;
  logic        [LANES-1:0]                                   item_valid;
  work_t       [LANES-1:0]                                   item;
  logic        [LANES-1:0]                                   beat_valid;
  logic        [LANES-1:0]                                   beat_ready;
  logic        [LANES-1:0]                                   beat_last;
  logic        [LANES-1:0][SPLIT_BEAT_W-1:0]                 beat_data;
  logic        [LANES-1:0]                                   req_valid;
  logic        [LANES-1:0]                                   req_ready;
  split_req_t  [LANES-1:0]                                   req;
  logic        [LANES-1:0]                                   rep_valid;
  split_rep_t  [LANES-1:0]                                   rep;
  logic        [LANES-1:0]                                   donor_valid;
  logic        [LANES-1:0]                                   donor_ready;
  split_beat_t [LANES-1:0]                                   donor_beat;
  logic        [LANES-1:0][     QUERIES-1:0]                 splittable_in;
  logic        [LANES-1:0][     QUERIES-1:0][WORK_LOG_W-1:0] work_left_in;
  logic        [LANES-1:0][     QUERIES-1:0][           1:0] near_in;
  logic        [LANES-1:0][     QUERIES-1:0]                 holding_in;
  logic        [LANES-1:0][     QUERIES-1:0]                 waiting_in;

  for (genvar l = 0; l < LANES; l++) begin : g_port
    assign item_ready[l]       = work[l].item_ready;
    assign idle_in[l]          = work[l].idle;
    assign holding_in[l]       = work[l].holding;
    assign beat_ready[l]       = work[l].beat_ready;
    assign work[l].item_valid  = item_valid[l];
    assign work[l].item        = item[l];
    assign work[l].beat_valid  = beat_valid[l];
    assign work[l].beat_last   = beat_last[l];
    assign work[l].beat_data   = beat_data[l];
    assign req_ready[l]        = split[l].req_ready;
    assign rep_valid[l]        = split[l].rep_valid;
    assign rep[l]              = split[l].rep;
    assign donor_valid[l]      = split[l].beat_valid;
    assign donor_beat[l]       = split[l].beat;
    assign splittable_in[l]    = split[l].splittable;
    assign work_left_in[l]     = split[l].work_left;
    assign near_in[l]          = split[l].donor_class;
    assign waiting_in[l]       = split[l].waiting;
    assign split[l].req_valid  = req_valid[l];
    assign split[l].req        = req[l];
    assign split[l].beat_ready = donor_ready[l];
  end

  // ==========================================================================
  // Input registers
  // ==========================================================================
  logic        [  LANES-1:0]                              taken_r;
  logic        [QUERIES-1:0]                              stalled_r;
  logic                                                   finish_valid_r;
  logic        [  QID_W-1:0]                              finish_query_r;
  logic        [CHUNK_W-1:0]                              finish_chunk_r;
  logic                                                   group_free_valid_r;
  group_free_t                                            group_free_r;
  logic        [  LANES-1:0]                              rep_valid_r;
  split_rep_t  [  LANES-1:0]                              rep_r;
  logic        [  LANES-1:0][QUERIES-1:0]                 splittable_r;
  logic        [  LANES-1:0][QUERIES-1:0][WORK_LOG_W-1:0] work_left_r;
  logic        [  LANES-1:0][QUERIES-1:0][           1:0] near_r;
  logic        [QUERIES-1:0][CHUNK_W-1:0]                 root_base_r;
  logic        [QUERIES-1:0]                              waiting_r;
  logic        [  LANES-1:0]                              taken;

  assign taken = item_valid & item_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_r            <= '0;
      stalled_r          <= '0;
      finish_valid_r     <= 1'b0;
      finish_query_r     <= '0;
      finish_chunk_r     <= '0;
      group_free_valid_r <= 1'b0;
      group_free_r       <= '0;
      rep_valid_r        <= '0;
      rep_r              <= '0;
      splittable_r       <= '0;
      work_left_r        <= '0;
      near_r             <= '0;
      root_base_r        <= '0;
      waiting_r          <= '0;
    end else begin
      taken_r            <= taken;
      stalled_r          <= out_stalled;
      finish_valid_r     <= finish.valid;
      finish_query_r     <= finish.finish.query;
      finish_chunk_r     <= finish.finish.chunk;
      group_free_valid_r <= finish.group_free_valid;
      group_free_r       <= finish.group_free;
      rep_valid_r        <= rep_valid;
      rep_r              <= rep;
      splittable_r       <= splittable_in;
      work_left_r        <= work_left_in;
      near_r             <= near_in;
      root_base_r        <= root_base;
      // Waiting contexts, OR over the lanes
      for (int q = 0; q < QUERIES; q++) begin
        logic waits;
        waits = 1'b0;
        for (int l = 0; l < LANES; l++) waits |= waiting_in[l][q];
        waiting_r[q] <= waits;
      end
    end
  end

  // ==========================================================================
  // Query slot events
  // ==========================================================================
  // Slot controls are registered on entry, so a start or a kill acts one
  // cycle after tg_cmd or tg_err raises it.
  logic [QUERIES-1:0]              active;
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch;
  logic [QUERIES-1:0]              start;
  logic [QUERIES-1:0]              killed;
  logic [QUERIES-1:0]              stop;
  logic [QUERIES-1:0]              grouped;
  logic [QUERIES-1:0]              ordered;

  // tg_cmd clears the ordered bit in count form, so this is the bit that
  // tg_out runs the query by.
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      stop[q]    = killed[q];
      grouped[q] = (qry[q].form == FORM_GROUPED);
      ordered[q] = qry[q].ordered;
    end
  end

  tg_slot_ctl u_slot_ctl (
      .clk   (clk),
      .rst_n (rst_n),
      .ctl   (ctl),
      .active(active),
      .epoch (epoch),
      .start (start),
      .killed(killed)
  );

  // ==========================================================================
  // Hand-out decisions
  // ==========================================================================
  logic                                        issue;
  logic                                        root_issue;
  logic                                        split_issue;
  logic                                        split_issue_r;
  logic          [QUERIES-1:0]                 handout;
  logic          [QUERIES-1:0]                 split_handout;
  logic          [ QSEL_W-1:0]                 query_pick;
  logic          [ LANE_W-1:0]                 lane_pick;
  logic          [ LANE_W-1:0]                 donor_pick;
  logic          [  LANES-1:0]                 drop;
  logic          [  LANES-1:0]                 discard;
  logic          [  LANES-1:0]                 lane_open;
  logic          [  LANES-1:0][     QID_W-1:0] handover_query;
  logic          [QUERIES-1:0][    LIVE_W-1:0] live;
  logic          [QUERIES-1:0]                 spare_valid;
  logic          [QUERIES-1:0][SPLIT_ID_W-1:0] spare_id;
  logic          [QUERIES-1:0]                 group_any;
  logic          [QUERIES-1:0][   GROUP_W-1:0] group_pick;

  // ==========================================================================
  // Root cursors
  // ==========================================================================
  // The cursor states are read by the testbench monitor only
  // verilator lint_off UNUSEDSIGNAL
  logic [QUERIES-1:0][        2:0] cur_state;
  // verilator lint_on UNUSEDSIGNAL
  logic [QUERIES-1:0]              cur_run;
  logic [QUERIES-1:0][BOUND_W-1:0] cur_lo;
  logic [QUERIES-1:0][BOUND_W-1:0] cur_next;
  logic [QUERIES-1:0][ LEFT_W-1:0] cur_left;
  logic [QUERIES-1:0][CHUNK_W-1:0] cur_chunk;
  logic [QUERIES-1:0]              cur_last;
  logic [QUERIES-1:0]              root_handout;

  for (genvar q = 0; q < QUERIES; q++) begin : g_cursor
    tg_disp_cursor #(
        .CHUNK_SHIFT(CHUNK_SHIFT),
        .LEFT_W     (LEFT_W)
    ) u_cursor (
        .clk    (clk),
        .rst_n  (rst_n),
        .start  (start[q]),
        .active (active[q]),
        .stop   (stop[q]),
        .root_lo(qry[q].root_lo),
        .root_hi(qry[q].root_hi),
        .handout(root_handout[q]),
        .state  (cur_state[q]),
        .run    (cur_run[q]),
        .lo     (cur_lo[q]),
        .next   (cur_next[q]),
        .left   (cur_left[q]),
        .chunk  (cur_chunk[q]),
        .last   (cur_last[q])
    );
  end

  // ==========================================================================
  // Ordered hand-out bound
  // ==========================================================================
  // The limit and both room flags are registers, so the decision reads one
  // select. In the cycle after a root hand-out of the query the cursor has
  // moved on and the flag for two more chunks applies. Before the cursor
  // runs, the limit ignores root_base, which may still be the previous
  // query's.
  logic [QUERIES-1:0][CHUNK_W-1:0] root_limit;
  logic [QUERIES-1:0]              room_one;
  logic [QUERIES-1:0]              room_two;
  logic [QUERIES-1:0]              root_handout_r;
  logic [QUERIES-1:0]              bound_ok;
  logic [QUERIES-1:0]              split_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_limit     <= '0;
      room_one       <= '0;
      room_two       <= '0;
      root_handout_r <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic [CHUNK_W:0] gap;
        gap = {1'b0, root_limit[q]} - {1'b0, cur_chunk[q]};
        root_limit[q] <= (cur_run[q] ? root_base_r[q] : '0) + CHUNK_W'(ROOT_AHEAD);
        room_one[q]   <= !gap[CHUNK_W] && (gap != '0);
        room_two[q]   <= !gap[CHUNK_W] && (gap > (CHUNK_W + 1)'(1));
      end
      root_handout_r <= root_handout;
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      bound_ok[q]   = !ordered[q] || (root_handout_r[q] ? room_two[q] : room_one[q]);
      split_mode[q] = (cur_left[q] == '0) || !bound_ok[q];
    end
  end

  // ==========================================================================
  // Split requests
  // ==========================================================================
  split_req_t                              next_req;
  logic                                    own_target;
  logic       [LANES-1:0][QUERIES-1:0][WORK_LOG_W-1:0] work_rank;
  logic       [     LANES-1:0]             rec_busy;
  logic       [     LANES-1:0]             rec_wait;
  logic       [   QUERIES-1:0]             donor_ok;
  logic       [   QUERIES-1:0][LANE_W-1:0] best_donor;
  // The class of the chosen donor is read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic       [   QUERIES-1:0][     1:0] best_near;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    rel_valid;
  logic                                    rel_all;
  logic       [     QID_W-1:0]             rel_query;
  logic       [   QUERIES-1:0]             rel_current;
  logic       [SPLIT_ID_W-1:0]             rel_chunk;
  logic                                    rel_group_valid;
  logic       [   GROUP_W-1:0]             rel_group;
  logic       [    LANE_W-1:0]             rel_target;

  always_comb begin
    next_req.query       = QID_W'(query_pick);
    next_req.epoch       = epoch[query_pick];
    next_req.chunk       = '0;
    next_req.group_valid = grouped[query_pick];
    next_req.group       = '0;
    next_req.target      = own_target ? donor_pick : lane_pick;
    for (int q = 0; q < QUERIES; q++) begin
      if (query_pick == QSEL_W'(q)) begin
        next_req.chunk = {1'b1, (CHUNK_W - 1)'(spare_id[q])};
        next_req.group = group_pick[q];
      end
    end
  end

  // A donor is asked only while its best context advertises at least two
  // positions, so a split never hands over a lone key.
  tg_disp_split #(
      .ID_W   (SPLIT_ID_W),
      .MIN_LOG(1)
  ) u_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active),
      .start          (start),
      .stop           (stop),
      .epoch          (epoch),
      .splittable     (splittable_r),
      .work_left      (work_rank),
      .donor_class    (near_r),
      .waiting        (waiting_r),
      .donor_ok       (donor_ok),
      .best_donor     (best_donor),
      .best_near      (best_near),
      .issue          (split_issue),
      .donor_pick     (donor_pick),
      .next_req       (next_req),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .rep_valid      (rep_valid_r),
      .rep            (rep_r),
      .rec_busy       (rec_busy),
      .rec_wait       (rec_wait),
      .rel_valid      (rel_valid),
      .rel_all        (rel_all),
      .rel_query      (rel_query),
      .rel_current    (rel_current),
      .rel_chunk      (rel_chunk),
      .rel_group_valid(rel_group_valid),
      .rel_group      (rel_group),
      .rel_target     (rel_target)
  );

  // ==========================================================================
  // Chunk identifiers and group slots
  // ==========================================================================
  // Split chunks take identifiers with the top bit set, from a pool of
  // CTX_TOTAL per query, so they never meet a root chunk's identifier.

  // The slots in use are read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [QUERIES-1:0][GROUP_SLOTS-1:0] group_used;
  // verilator lint_on UNUSEDSIGNAL
  logic [QUERIES-1:0]                  id_free;
  logic [QUERIES-1:0]                  id_release;
  logic [QUERIES-1:0]                  group_release;
  logic [QUERIES-1:0]                  group_free;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      id_free[q] = finish_valid_r && (finish_query_r == QID_W'(q)) && finish_chunk_r[CHUNK_W-1];
      id_release[q] = rel_current[q] && rel_all;
      group_release[q] = rel_current[q] && rel_group_valid;
      group_free[q] = group_free_valid_r && (group_free_r.query == QID_W'(q));
    end
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_pool
    tg_disp_pool #(
        .IDS(SPLIT_IDS)
    ) u_pool (
        .clk                (clk),
        .rst_n              (rst_n),
        .clear              (start[q]),
        .take               (split_handout[q]),
        .take_group         (split_handout[q] && grouped[q]),
        .free_valid         (id_free[q]),
        .free_id            (SPLIT_ID_W'(finish_chunk_r)),
        .release_valid      (id_release[q]),
        .release_id         (rel_chunk),
        .group_release_valid(group_release[q]),
        .group_release      (rel_group),
        .group_free_valid   (group_free[q]),
        .group_free         (group_free_r.group),
        .spare_valid        (spare_valid[q]),
        .spare_id           (spare_id[q]),
        .group_any          (group_any[q]),
        .group_pick         (group_pick[q]),
        .group_used         (group_used[q])
    );
  end

  // ==========================================================================
  // Live chunks
  // ==========================================================================
  logic [QUERIES-1:0][ LANE_W:0] dropped;
  logic [QUERIES-1:0][LANES-1:0] drop_of;

  // Drops are counted a cycle later, which is harmless because a killed
  // query gets no more work. A split item discarded before it is placed
  // counts as a drop, and it never meets a drop of the item register.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      drop[l] = item_valid[l] && !item_ready[l] && stop[item[l].query];
      for (int q = 0; q < QUERIES; q++) begin
        drop_of[q][l] = (drop[l] && (item[l].query == QID_W'(q))) ||
            (discard[l] && (handover_query[l] == QID_W'(q)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        dropped[q] <= (LANE_W + 1)'($countones(drop_of[q]));
      end
    end
  end

  // The registered part of the change is summed first, so the count sees one
  // add after the hand-out decision. A finish with no live chunk is a fault
  // that the checker flags. A refused split leaves the count through the
  // release stage.
  logic [QUERIES-1:0][LANE_W+1:0] release_r;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      release_r[q] = (LANE_W + 2)'(dropped[q]) +
          (LANE_W + 2)'(finish_valid_r && (finish_query_r == QID_W'(q))) +
          (LANE_W + 2)'(rel_current[q] && rel_all);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          live[q] <= '0;
        end else if (handout[q]) begin
          live[q] <= live[q] + LIVE_W'(1) - LIVE_W'(release_r[q]);
        end else begin
          live[q] <= live[q] - LIVE_W'(release_r[q]);
        end
      end
    end
  end

  // ==========================================================================
  // Reserved and free contexts
  // ==========================================================================
  // The reserved and free counts are read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [  LANES-1:0][IDLE_W-1:0] resv;
  logic [  LANES-1:0][  IDLE_W:0] avail;
  // verilator lint_on UNUSEDSIGNAL
  logic [  LANES-1:0]             item_split;
  logic [  LANES-1:0]             item_root;
  logic [  LANES-1:0]             rel_back;
  logic [  LANES-1:0]             own_back;
  logic [QUERIES-1:0]             reserve_ok;
  logic                           lane_found;
  logic [  LANES-1:0]             lane_hot;
  logic [  LANES-1:0]             target_hot;
  logic [QUERIES-1:0][LANES-1:0]  donor_hot;
  logic [QUERIES-1:0]             own_query;
  logic [QUERIES-1:0]             holding_r;

  // Slots holding a context, in a lane or an item register. The OR is
  // registered once and the free count twice, so a slot whose last context
  // turns idle enters the reserve a cycle before that context counts as free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding_r <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic holds;
        holds = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          holds |= holding_in[l][q] || (item_valid[l] && (item[l].query == QID_W'(q)));
        end
        holding_r[q] <= holds;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      item_split[l] = item[l].split;
      item_root[l]  = item_valid[l] && !item[l].split;
      rel_back[l]   = rel_valid && rel_all && (rel_target == LANE_W'(l));
      own_back[l]   = rep_valid_r[l] && rep_r[l].accepted && (req[l].target == LANE_W'(l));
    end
  end

  tg_disp_free #(
      .IDLE_W(IDLE_W),
      .FREE_W(FREE_W),
      .QSEL_W(QSEL_W)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .idle_in    (idle_in),
      .issue      (issue),
      .split_issue(split_issue),
      .target_hot (target_hot),
      .taken      (taken),
      .taken_r    (taken_r),
      .drop       (drop),
      .discard    (discard),
      .item_split (item_split),
      .item_root  (item_root),
      .rel_back   (rel_back),
      .own_back   (own_back),
      .holding    (holding_r),
      .resv       (resv),
      .avail      (avail),
      .reserve_ok (reserve_ok),
      .item_valid (item_valid),
      .lane_open  (lane_open),
      .work_left_r(work_left_r),
      .best_donor (best_donor),
      .lane_found (lane_found),
      .lane_pick  (lane_pick),
      .lane_hot   (lane_hot),
      .own_query  (own_query),
      .work_rank  (work_rank)
  );

  // ==========================================================================
  // Query choice
  // ==========================================================================
  // A query hands out root chunks until its cursor is used up, and then asks
  // for splits while it has live chunks and a donor. In the cycle after a
  // split request no split is sent, so root hand-out of the other queries
  // keeps at least every second cycle.
  logic [QUERIES-1:0] root_ok;
  logic [QUERIES-1:0] split_ok;
  logic [QUERIES-1:0] split_free;
  logic [QUERIES-1:0] eligible;
  logic               query_found;
  logic [QUERIES-1:0] pass;
  logic [QUERIES-1:0] pass_block;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      root_ok[q] = active[q] && cur_run[q] && !stop[q] &&
          (cur_left[q] != '0) && bound_ok[q] && !stalled_r[q] && reserve_ok[q];
      split_free[q] = active[q] && cur_run[q] && !stop[q] &&
          split_mode[q] && (live[q] != '0) && !stalled_r[q] && reserve_ok[q] &&
          donor_ok[q] && spare_valid[q] && (group_any[q] || !grouped[q]) && !split_issue_r;
      split_ok[q] = split_free[q] && !pass_block[q];
      eligible[q] = root_ok[q] || split_ok[q];
    end
  end

  // A refused split of an ordered query passes its turn to the other
  // queries. The block is set with the flag, from the other queries'
  // eligibility of the same cycle, so the choice gains one term only.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass       <= '0;
      pass_block <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic others;
        logic pass_next;
        others = 1'b0;
        for (int b = 0; b < QUERIES; b++) begin
          if ((b != q) && !pass[b] && (root_ok[b] || split_free[b])) others = 1'b1;
        end
        pass_next = pass[q];
        if (start[q]) begin
          pass_next = 1'b0;
        end else if (rel_current[q] && rel_all && ordered[q]) begin
          pass_next = 1'b1;
        end else if (issue && (query_pick != QSEL_W'(q))) begin
          pass_next = 1'b0;
        end
        pass[q]       <= pass_next;
        pass_block[q] <= pass_next && others;
      end
    end
  end

  // Fewest live chunks wins, and the lower slot wins a tie. The pairwise
  // order is registered, so it is one cycle old.
  logic [QUERIES-1:0][QUERIES-1:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead <= '0;
    end else begin
      for (int a = 0; a < QUERIES; a++) begin
        for (int b = 0; b < QUERIES; b++) begin
          ahead[a][b] <= (a < b) ? (live[a] <= live[b]) : (live[a] < live[b]);
        end
      end
    end
  end

  always_comb begin
    query_found = |eligible;
    query_pick  = '0;
    for (int q = QUERIES - 1; q >= 0; q--) begin
      logic best;
      best = eligible[q];
      for (int b = 0; b < QUERIES; b++) begin
        if (b != q && eligible[b] && !ahead[q][b]) begin
          best = 1'b0;
        end
      end
      if (best) begin
        query_pick = QSEL_W'(q);
      end
    end
  end

  // ==========================================================================
  // Hand-out
  // ==========================================================================
  work_t next_item;
  logic  split_pick;

  assign split_pick  = split_mode[query_pick];
  assign own_target  = split_pick && own_query[query_pick];
  assign issue       = query_found && (lane_found || own_target);
  assign root_issue  = issue && !split_pick;
  assign split_issue = issue && split_pick;
  assign donor_pick  = best_donor[query_pick];

  // Target lane one-hot for the reservation, decoded from registers
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      for (int l = 0; l < LANES; l++) donor_hot[q][l] = (best_donor[q] == LANE_W'(l));
    end
    target_hot = own_target ? donor_hot[query_pick] : lane_hot;
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      handout[q]       = issue && (query_pick == QSEL_W'(q));
      root_handout[q]  = root_issue && (query_pick == QSEL_W'(q));
      split_handout[q] = split_issue && (query_pick == QSEL_W'(q));
    end
    next_item.query       = QID_W'(query_pick);
    next_item.epoch       = epoch[query_pick];
    next_item.chunk       = cur_chunk[query_pick];
    next_item.split       = 1'b0;
    next_item.group_valid = 1'b0;
    next_item.group       = '0;
    next_item.lo          = cur_lo[query_pick];
    next_item.hi          = cur_last[query_pick] ? qry[query_pick].root_hi : cur_next[query_pick];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_issue_r <= 1'b0;
    end else begin
      split_issue_r <= split_issue;
    end
  end

  // Root chunks are announced to the output unit as they enter an item
  // register, in root-key order per query.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish.append_valid <= 1'b0;
      finish.append       <= '0;
    end else begin
      finish.append_valid <= root_issue;
      finish.append.query <= QID_W'(query_pick);
      finish.append.chunk <= cur_chunk[query_pick];
    end
  end

  // ==========================================================================
  // Hand-over
  // ==========================================================================
  // Beats name their target lane. Each target takes one hand-over at a time:
  // its split item first, then the beats, and no root item in between.
  logic  [LANES-1:0][LANES-1:0] want;
  logic  [LANES-1:0][LANES-1:0] pull;
  work_t [LANES-1:0]            donor_item;
  logic  [LANES-1:0]            place;
  work_t [LANES-1:0]            place_item;

  always_comb begin
    for (int d = 0; d < LANES; d++) begin
      donor_item[d].query       = req[d].query;
      donor_item[d].epoch       = req[d].epoch;
      donor_item[d].chunk       = req[d].chunk;
      donor_item[d].split       = 1'b1;
      donor_item[d].group_valid = req[d].group_valid;
      donor_item[d].group       = req[d].group;
      donor_item[d].lo          = '0;
      donor_item[d].hi          = '0;
    end
    for (int t = 0; t < LANES; t++) begin
      for (int d = 0; d < LANES; d++) begin
        want[t][d] = donor_valid[d] && rec_wait[d] && (donor_beat[d].target == LANE_W'(t));
      end
    end
    for (int d = 0; d < LANES; d++) begin
      donor_ready[d] = 1'b0;
      for (int t = 0; t < LANES; t++) begin
        donor_ready[d] |= pull[t][d];
      end
    end
  end

  for (genvar t = 0; t < LANES; t++) begin : g_handover
    tg_disp_handover u_handover (
        .clk         (clk),
        .rst_n       (rst_n),
        .want        (want[t]),
        .donor_valid (donor_valid),
        .donor_beat  (donor_beat),
        .donor_item  (donor_item),
        .stop        (stop),
        .item_busy   (item_valid[t]),
        .item_taken  (taken[t]),
        .item_dropped(drop[t]),
        .place       (place[t]),
        .discard     (discard[t]),
        .place_item  (place_item[t]),
        .pull        (pull[t]),
        .open        (lane_open[t]),
        .busy_query  (handover_query[t]),
        .beat_valid  (beat_valid[t]),
        .beat_ready  (beat_ready[t]),
        .beat_last   (beat_last[t]),
        .beat_data   (beat_data[t])
    );
  end

  // ==========================================================================
  // Item registers
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if ((root_issue && (lane_pick == LANE_W'(l))) || place[l]) begin
          item_valid[l] <= 1'b1;
        end else if (taken[l] || drop[l]) begin
          item_valid[l] <= 1'b0;
        end
      end
    end
  end

  // An empty register takes the root item of every cycle, and only its
  // valid bit waits for the lane choice, which keeps the choice off the
  // enables of the item bits.
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (place[l]) begin
        item[l] <= place_item[l];
      end else if (!item_valid[l]) begin
        item[l] <= next_item;
      end
    end
  end

  // ==========================================================================
  // Drain and quiet
  // ==========================================================================
  // A request record, a release or a hand-over of a query keeps it from
  // draining and from going quiet.
  logic [QUERIES-1:0] splitting;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      splitting[q] = rel_valid && (rel_query == QID_W'(q));
      for (int l = 0; l < LANES; l++) begin
        if ((rec_busy[l] && (req[l].query == QID_W'(q))) ||
            (!lane_open[l] && (handover_query[l] == QID_W'(q)))) begin
          splitting[q] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained <= '0;
      quiet   <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        drained[q] <= ctl.active[q] && active[q] && !start[q] && cur_run[q] &&
            (cur_left[q] == '0) && (live[q] == '0) && !splitting[q];
        quiet[q] <= !splitting[q];
        for (int l = 0; l < LANES; l++) begin
          if (item_valid[l] && (item[l].query == QID_W'(q))) begin
            quiet[q] <= 1'b0;
          end
        end
        if (handout[q]) begin
          quiet[q] <= 1'b0;
        end
      end
    end
  end

endmodule
