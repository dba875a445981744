// ============================================================================
// tb_disp.sv : Dispatcher unit testbench
// ============================================================================

module tb_disp;
  import tg_pkg::*;

  localparam int CHUNK_SHIFT = $clog2(4 * CTX_TOTAL);
  localparam int WATCHDOG = 2000000;
  localparam int BEATS_MAX = 4;
  localparam int HASH_W = SPLIT_BEAT_W - 80;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tg_plan_if plan ();
  tg_ctl_if ctl ();
  tg_work_if work[LANES] ();
  tg_split_if split[LANES] ();
  tg_finish_if finish ();

  logic [QUERIES-1:0]              out_stalled;
  logic [QUERIES-1:0][CHUNK_W-1:0] root_base;
  logic [QUERIES-1:0]              drained;
  logic [QUERIES-1:0]              quiet;

  tg_disp u_disp (
      .clk        (clk),
      .rst_n      (rst_n),
      .plan       (plan.unit),
      .ctl        (ctl.unit),
      .work       (work),
      .split      (split),
      .finish     (finish.disp),
      .out_stalled(out_stalled),
      .root_base  (root_base),
      .drained    (drained),
      .quiet      (quiet)
  );

  // ==========================================================================
  // Lane model state
  // ==========================================================================
  // A context runs one unit of work a cycle, unless its query is held, and
  // sends its finish when the work is done. A donor context gives half of
  // what it has left to a split. A lane counts a context busy from the cycle
  // after the handshake, and holding shows the context's query from the same
  // cycle until the context is idle again. A split within the donor's lane
  // takes an idle context at once and sends no beats, and the lane counts
  // that context as idle until the second cycle after its reply, as tg_lane
  // does, while holding shows it from the start.
  typedef enum int {
    CTX_IDLE,
    CTX_RUN,
    CTX_BEATS,
    CTX_COPY
  } ctx_state_e;

  typedef enum int {
    DON_IDLE,
    DON_WAIT,
    DON_BEATS,
    DON_REPLY
  } donor_state_e;

  typedef struct {
    int          due;
    group_free_t slot;
  } group_note_t;

  int ready_pct;
  int min_run;
  int max_run;
  int advertise_pct;
  int refuse_pct;
  int refuse_query_pct[QUERIES];
  int near_pct;
  int advertise_lag;
  int wait_pct;
  bit wait_force[QUERIES];
  bit ordered_q[QUERIES];
  int late_pct;
  int req_ready_pct;
  int beat_ready_pct;
  bit hold[QUERIES];
  bit finish_hold[QUERIES];
  ctx_state_e ctx_state[LANES][CTX_PER_LANE];
  int ctx_left[LANES][CTX_PER_LANE];
  work_t ctx_item[LANES][CTX_PER_LANE];
  int idle_count[LANES];
  logic [LANES-1:0][QUERIES-1:0] holding;
  donor_state_e don_state[LANES];
  split_req_t don_req[LANES];
  int don_timer[LANES];
  int don_give[LANES];
  int don_beats[LANES];
  int don_sent[LANES];
  int don_ctx[LANES];
  int copy_idle[LANES];
  int tgt_ctx[LANES];
  int tgt_next[LANES];
  finish_t finish_queue[$];
  group_note_t group_queue[$];

  logic [LANES-1:0] lane_ready;
  logic [LANES-1:0] lane_valid;
  work_t [LANES-1:0] lane_item;
  logic [LANES-1:0] lane_beat_valid;
  logic [LANES-1:0] lane_beat_ready;
  logic [LANES-1:0] lane_beat_last;
  logic [LANES-1:0][SPLIT_BEAT_W-1:0] lane_beat_data;
  logic [LANES-1:0] req_valid;
  logic [LANES-1:0] req_ready;
  split_req_t [LANES-1:0] req;
  logic [LANES-1:0] rep_valid;
  split_rep_t [LANES-1:0] rep;
  logic [LANES-1:0] donor_valid;
  logic [LANES-1:0] donor_ready;
  split_beat_t [LANES-1:0] donor_beat;
  logic [LANES-1:0][QUERIES-1:0] splittable;
  logic [LANES-1:0][QUERIES-1:0][WORK_LOG_W-1:0] work_left;
  logic [LANES-1:0][QUERIES-1:0][1:0] donor_class;
  logic [LANES-1:0][QUERIES-1:0] waiting;

  // The advertisement of each of the last LAG_MAX cycles, newest first. A
  // lane sends the one of advertise_lag cycles before, as the two summary
  // stages of tg_lane can leave it stale after a query's last context ends.
  localparam int LAG_MAX = 3;
  logic [LAG_MAX:0][LANES-1:0][QUERIES-1:0]                 split_hist;
  logic [LAG_MAX:0][LANES-1:0][QUERIES-1:0][WORK_LOG_W-1:0] work_hist;
  logic [LAG_MAX:0][LANES-1:0][QUERIES-1:0][           1:0] class_hist;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign work[l].item_ready   = lane_ready[l];
    assign work[l].idle         = CTX_CNT_W'(idle_count[l]);
    assign work[l].busy         = (idle_count[l] != CTX_PER_LANE);
    assign work[l].holding      = holding[l];
    assign work[l].beat_ready   = lane_beat_ready[l];
    assign lane_valid[l]        = work[l].item_valid;
    assign lane_item[l]         = work[l].item;
    assign lane_beat_valid[l]   = work[l].beat_valid;
    assign lane_beat_last[l]    = work[l].beat_last;
    assign lane_beat_data[l]    = work[l].beat_data;
    assign req_valid[l]         = split[l].req_valid;
    assign req[l]               = split[l].req;
    assign donor_ready[l]       = split[l].beat_ready;
    assign split[l].req_ready   = req_ready[l];
    assign split[l].rep_valid   = rep_valid[l];
    assign split[l].rep         = rep[l];
    assign split[l].beat_valid  = donor_valid[l];
    assign split[l].beat        = donor_beat[l];
    assign split[l].splittable  = splittable[l];
    assign split[l].work_left   = work_left[l];
    assign split[l].donor_class = donor_class[l];
    assign split[l].waiting     = waiting[l];
  end

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  logic   [    BOUND_W-1:0] expect_lo    [QUERIES];
  logic   [    BOUND_W-1:0] root_lo      [QUERIES];
  logic   [    BOUND_W-1:0] root_hi      [QUERIES];
  logic   [    BOUND_W-1:0] chunk_size   [QUERIES];
  int                       next_chunk   [QUERIES];
  int                       held         [QUERIES];
  int                       live_tb      [QUERIES];
  longint                   work_given   [QUERIES];
  longint                   work_done    [QUERIES];
  int                       splits_asked [QUERIES];
  int                       splits_taken [QUERIES];
  int                       root_items   [QUERIES];
  int                       held_peak    [QUERIES];
  bit                       split_live   [QUERIES] [int];
  bit     [GROUP_SLOTS-1:0] group_busy   [QUERIES];
  int                       lane_items   [  LANES];
  int                       errors;
  int                       cycle;
  bit                       check_fair;
  bit                       check_lanes;
  logic   [    QUERIES-1:0] stalled_d1;
  logic   [    QUERIES-1:0] stalled_d2;
  logic   [    QUERIES-1:0] kill_seen;
  logic   [    QUERIES-1:0] killed_model;
  logic   [      LANES-1:0] valid_h1;
  logic   [      LANES-1:0] req_h1;
  logic   [      LANES-1:0] taken_h1;
  logic   [      LANES-1:0] taken_h2;
  int                       idle_h1      [  LANES];
  int                       idle_h2      [  LANES];
  logic                     rst_h1;
  logic                     rst_h2;
  logic                     rst_h3;

  // Ordered queries: the committed root count as the testbench's output
  // model gives it (a root chunk commits once it and every lower root chunk
  // have finished), its recent values, and what the bound let through
  bit                       root_done    [QUERIES] [int];
  int                       base_model   [QUERIES];
  int                       base_hist    [QUERIES] [8];
  int                       held_splits  [QUERIES];
  int                       most_ahead   [QUERIES];
  int                       refusals     [QUERIES];
  int                       asked_empty  [QUERIES];
  logic   [    QUERIES-1:0] drained_h1;

  // Any lane's waiting bit per query at the unit's inputs, newest first, and
  // the splits that left in the two cycles before the gate closes
  logic   [            3:0][QUERIES-1:0] wait_hist;
  int                       gap_splits   [QUERIES];

  function automatic logic [BOUND_W-1:0] expected_chunk(logic [BOUND_W-1:0] size);
    int msb;
    msb = 0;
    for (int b = 0; b < BOUND_W; b++) begin
      if (size[b]) msb = b;
    end
    return (msb > CHUNK_SHIFT) ? (BOUND_W'(1) << (msb - CHUNK_SHIFT)) : BOUND_W'(1);
  endfunction

  function automatic logic [HASH_W-1:0] beat_hash(logic [CHUNK_W-1:0] chunk, int index);
    logic [HASH_W-1:0] value;
    for (int w = 0; w < HASH_W / 16; w++) begin
      value[w*16+:16] = chunk ^ 16'(index * 16'h3b1d) ^ 16'(w * 16'h0a55);
    end
    return value;
  endfunction

  function automatic logic [SPLIT_BEAT_W-1:0] beat_word(split_req_t r, int give, int index,
                                                        int beats);
    return {
      beat_hash(r.chunk, index), 8'(r.target), 8'(index), 8'(beats), 8'(r.query), r.chunk, 32'(give)
    };
  endfunction

  function automatic logic [QUERIES-1:0] split_waiting_any();
    logic [QUERIES-1:0] any;
    any = '0;
    for (int l = 0; l < LANES; l++) any |= waiting[l];
    return any;
  endfunction

  function automatic int floor_log2(int value);
    int result;
    result = 0;
    while ((value >> (result + 1)) != 0) result++;
    return result;
  endfunction

  // ==========================================================================
  // Lane model
  // ==========================================================================
  function automatic void take_item(int l, work_t it);
    int q;
    int c;
    q = int'(it.query);
    c = -1;
    for (int k = CTX_PER_LANE - 1; k >= 0; k--) begin
      if (ctx_state[l][k] == CTX_IDLE) c = k;
    end
    if (c < 0) begin
      $error("lane %0d took an item with no idle context", l);
      errors++;
      return;
    end
    lane_items[l]++;
    held[q]++;
    if (held[q] > held_peak[q]) held_peak[q] = held[q];
    ctx_item[l][c] = it;
    if (kill_seen[q]) begin
      $error("query %0d item taken after kill", q);
      errors++;
    end
    if (it.split) begin
      if (tgt_ctx[l] >= 0) begin
        $error("lane %0d took a split item while another waits for beats", l);
        errors++;
      end
      ctx_state[l][c] = CTX_BEATS;
      tgt_ctx[l]      = c;
      tgt_next[l]     = 0;
    end else begin
      ctx_state[l][c] = CTX_RUN;
      ctx_left[l][c]  = $urandom_range(max_run, min_run);
      work_given[q] += ctx_left[l][c];
    end
  endfunction

  function automatic void take_beat(int l, logic last, logic [SPLIT_BEAT_W-1:0] data);
    int    c;
    work_t it;
    int    give;
    int    index;
    int    beats;
    c = tgt_ctx[l];
    if (c < 0) begin
      $error("lane %0d got a hand-over beat with no split item", l);
      errors++;
      return;
    end
    it    = ctx_item[l][c];
    give  = int'(data[31:0]);
    beats = int'(data[63:56]);
    index = int'(data[71:64]);
    if (data[47:32] != it.chunk || data[55:48] != 8'(it.query) || data[79:72] != 8'(l) ||
        index != tgt_next[l] || data[SPLIT_BEAT_W-1:80] != beat_hash(
            it.chunk, index
        ) || last != (index == beats - 1)) begin
      $error("lane %0d beat %0d of chunk %0h is wrong: %0h", l, tgt_next[l], it.chunk, data[79:0]);
      errors++;
    end
    tgt_next[l]++;
    if (last) begin
      ctx_state[l][c] = CTX_RUN;
      ctx_left[l][c]  = give;
      tgt_ctx[l]      = -1;
    end
  endfunction

  // A killed query's contexts stop at once, and the output unit would drop
  // their finish entries, so none is sent.
  function automatic void drop_context(int l, int c);
    ctx_state[l][c] = CTX_IDLE;
    held[int'(ctx_item[l][c].query)]--;
  endfunction

  function automatic void end_context(int l, int c);
    int q;
    q = int'(ctx_item[l][c].query);
    ctx_state[l][c] = CTX_IDLE;
    held[q]--;
    finish_queue.push_back('{query: QID_W'(q), chunk: ctx_item[l][c].chunk});
  endfunction

  function automatic void refuse(int l);
    int q;
    q = int'(don_req[l].query);
    rep_valid[l] <= 1'b1;
    rep[l]       <= '{query: don_req[l].query, accepted: 1'b0, group_used: 1'b0};
    live_tb[q]--;
    split_live[q].delete(int'(don_req[l].chunk));
    if (don_req[l].group_valid) begin
      group_busy[q][don_req[l].group] = 1'b0;
    end
    don_state[l] = DON_IDLE;
  endfunction

  // The recipient of a split within the donor's lane
  function automatic void take_copy(int l);
    int c;
    c = -1;
    for (int k = CTX_PER_LANE - 1; k >= 0; k--) begin
      if (ctx_state[l][k] == CTX_IDLE) c = k;
    end
    if (c < 0) begin
      $error("lane %0d has no idle context for a split within the lane", l);
      errors++;
      return;
    end
    held[int'(don_req[l].query)]++;
    ctx_item[l][c]       = '0;
    ctx_item[l][c].query = don_req[l].query;
    ctx_item[l][c].epoch = don_req[l].epoch;
    ctx_item[l][c].chunk = don_req[l].chunk;
    ctx_item[l][c].split = 1'b1;
    ctx_state[l][c]      = CTX_COPY;
    don_ctx[l]           = c;
  endfunction

  function automatic void decide(int l);
    int q;
    int best;
    int best_left;
    q         = int'(don_req[l].query);
    best      = -1;
    best_left = 1;
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      if (ctx_state[l][c] == CTX_RUN && int'(ctx_item[l][c].query) == q && !hold[q] &&
          ctx_left[l][c] > best_left) begin
        best      = c;
        best_left = ctx_left[l][c];
      end
    end
    if (best < 0 || killed_model[q] || don_req[l].epoch != ctl.epoch[q] || $urandom_range(
            99
        ) < ((refuse_query_pct[q] >= 0) ? refuse_query_pct[q] : refuse_pct)) begin
      refusals[q]++;
      refuse(l);
    end else begin
      don_give[l] = best_left / 2;
      ctx_left[l][best] -= don_give[l];
      don_beats[l] = $urandom_range(BEATS_MAX, 1);
      don_sent[l]  = 0;
      don_timer[l] = $urandom_range(6, 0);
      don_state[l] = DON_BEATS;
      splits_taken[q]++;
      if (int'(don_req[l].target) == l) begin
        take_copy(l);
        don_timer[l] = $urandom_range(20, 4);
        don_state[l] = DON_REPLY;
      end
    end
  endfunction

  function automatic void reply_accept(int l);
    int q;
    bit used;
    q = int'(don_req[l].query);
    if (don_ctx[l] >= 0) begin
      ctx_state[l][don_ctx[l]] = CTX_RUN;
      ctx_left[l][don_ctx[l]]  = don_give[l];
      don_ctx[l]               = -1;
      copy_idle[l]             = 2;
    end
    used = don_req[l].group_valid && ($urandom_range(1) == 1);
    rep_valid[l] <= 1'b1;
    rep[l]       <= '{query: don_req[l].query, accepted: 1'b1, group_used: used};
    if (don_req[l].group_valid) begin
      if (used) begin
        group_queue.push_back('{due: cycle + $urandom_range(200, 10),
                              slot: '{query: don_req[l].query, group: don_req[l].group}});
      end else begin
        group_busy[q][don_req[l].group] = 1'b0;
      end
    end
    don_state[l] = DON_IDLE;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        idle_count[l] <= CTX_PER_LANE;
        don_state[l] = DON_IDLE;
        tgt_ctx[l]   = -1;
        don_ctx[l]   = -1;
        copy_idle[l] = 0;
        for (int c = 0; c < CTX_PER_LANE; c++) begin
          ctx_state[l][c] = CTX_IDLE;
        end
      end
      finish_queue.delete();
      group_queue.delete();
      split_hist = '0;
      work_hist  = '0;
      class_hist = '0;
      holding         <= '0;
      lane_ready      <= '0;
      lane_beat_ready <= '0;
      req_ready       <= '0;
      rep_valid       <= '0;
      rep             <= '0;
      donor_valid     <= '0;
      donor_beat      <= '0;
      splittable      <= '0;
      work_left       <= '0;
      donor_class     <= '0;
      waiting         <= '0;
    end else begin
      rep_valid <= '0;

      // New requests are scored before the lane may answer them
      for (int l = 0; l < LANES; l++) begin
        if (rst_h3 && req_valid[l] && !req_h1[l]) begin
          issue_request(l, req[l]);
        end
      end

      // Handshakes of the cycle that ends here
      for (int l = 0; l < LANES; l++) begin
        if (lane_valid[l] && lane_ready[l]) begin
          take_item(l, lane_item[l]);
        end
        if (lane_beat_valid[l] && lane_beat_ready[l]) begin
          take_beat(l, lane_beat_last[l], lane_beat_data[l]);
        end
        if (req_valid[l] && req_ready[l]) begin
          if (don_state[l] != DON_IDLE) begin
            $error("lane %0d given a split request while it holds one", l);
            errors++;
          end
          don_req[l] = req[l];
          don_state[l] = DON_WAIT;
          don_timer[l] = ($urandom_range(99) < late_pct) ? $urandom_range(300, 40) :
              $urandom_range(8, 0);
        end
        if (donor_valid[l] && donor_ready[l]) begin
          don_sent[l]++;
          if (don_sent[l] == don_beats[l]) begin
            don_state[l] = DON_REPLY;
            don_timer[l] = $urandom_range(3, 0);
          end
        end
      end

      // Contexts
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < CTX_PER_LANE; c++) begin
          if (ctx_state[l][c] == CTX_RUN && killed_model[ctx_item[l][c].query]) begin
            drop_context(l, c);
          end else if (ctx_state[l][c] == CTX_RUN && !hold[ctx_item[l][c].query]) begin
            work_done[ctx_item[l][c].query]++;
            ctx_left[l][c]--;
            if (ctx_left[l][c] <= 0) begin
              end_context(l, c);
            end
          end
        end
      end

      // Donors
      for (int l = 0; l < LANES; l++) begin
        case (don_state[l])
          DON_WAIT: begin
            if (don_timer[l] > 0) begin
              don_timer[l]--;
            end else begin
              decide(l);
            end
          end
          DON_BEATS: begin
            if (don_timer[l] > 0) begin
              don_timer[l]--;
            end
          end
          DON_REPLY: begin
            if (don_timer[l] > 0) begin
              don_timer[l]--;
            end else begin
              reply_accept(l);
            end
          end
          default: ;
        endcase
        if (don_state[l] == DON_BEATS && don_timer[l] == 0) begin
          donor_valid[l] <= 1'b1;
          donor_beat[l] <= '{
              target: don_req[l].target,
              last: (don_sent[l] == don_beats[l] - 1),
              data: beat_word(don_req[l], don_give[l], don_sent[l], don_beats[l])
          };
        end else begin
          donor_valid[l] <= 1'b0;
        end
      end

      // Lane outputs for the next cycle
      for (int k = LAG_MAX; k > 0; k--) begin
        split_hist[k] = split_hist[k-1];
        work_hist[k]  = work_hist[k-1];
        class_hist[k] = class_hist[k-1];
      end
      for (int l = 0; l < LANES; l++) begin
        int idle_now;
        int free_now;
        idle_now = 0;
        free_now = 0;
        for (int c = 0; c < CTX_PER_LANE; c++) begin
          if (ctx_state[l][c] == CTX_IDLE) free_now++;
          if (ctx_state[l][c] == CTX_IDLE || ctx_state[l][c] == CTX_COPY) idle_now++;
        end
        if (copy_idle[l] > 0) begin
          idle_now++;
          copy_idle[l]--;
        end
        idle_count[l]      <= idle_now;
        lane_ready[l]      <= (free_now > 0) && ($urandom_range(99) < ready_pct);
        lane_beat_ready[l] <= ($urandom_range(99) < beat_ready_pct);
        req_ready[l]       <= (don_state[l] == DON_IDLE) && ($urandom_range(99) < req_ready_pct);
        for (int q = 0; q < QUERIES; q++) begin
          int most;
          bit holds;
          bit runs;
          most  = 0;
          holds = 1'b0;
          runs  = 1'b0;
          for (int c = 0; c < CTX_PER_LANE; c++) begin
            if (ctx_state[l][c] == CTX_RUN && int'(ctx_item[l][c].query) == q &&
                ctx_left[l][c] > most) begin
              most = ctx_left[l][c];
            end
            if (ctx_state[l][c] != CTX_IDLE && int'(ctx_item[l][c].query) == q) holds = 1'b1;
            if (ctx_state[l][c] == CTX_RUN && int'(ctx_item[l][c].query) == q) runs = 1'b1;
          end
          holding[l][q] <= holds;
          // Only a running context of an ordered query can wait for a window
          // credit
          waiting[l][q] <= ordered_q[q] && runs &&
              (wait_force[q] || ($urandom_range(99) < wait_pct));
          split_hist[0][l][q] = !hold[q] && (most >= 2) && ($urandom_range(99) < advertise_pct);
          work_hist[0][l][q] = WORK_LOG_W'(floor_log2((most > 0) ? most : 1));
          class_hist[0][l][q] = (ordered_q[q] && ($urandom_range(99) < near_pct)) ?
              2'($urandom_range(2, 1)) : 2'd0;
          splittable[l][q]  <= split_hist[advertise_lag][l][q];
          work_left[l][q]   <= work_hist[advertise_lag][l][q];
          donor_class[l][q] <= class_hist[advertise_lag][l][q];
        end
      end
    end
  end

  // One finish notice and one group slot return per cycle. The notices of a
  // query in finish_hold wait, as tg_out holds back a finish entry behind
  // lines that wait for ring space.
  always @(posedge clk) begin
    int pick;
    finish.valid            <= 1'b0;
    finish.group_free_valid <= 1'b0;
    pick = -1;
    foreach (finish_queue[i]) begin
      if (pick < 0 && !finish_hold[finish_queue[i].query]) pick = i;
    end
    if (rst_n && pick >= 0 && $urandom_range(3) != 0) begin
      finish_t notice;
      notice = finish_queue[pick];
      finish_queue.delete(pick);
      if (!killed_model[notice.query]) begin
        int q;
        q = int'(notice.query);
        finish.valid  <= 1'b1;
        finish.finish <= notice;
        live_tb[q]--;
        if (notice.chunk[CHUNK_W-1]) begin
          split_live[q].delete(int'(notice.chunk));
        end else if (ordered_q[q]) begin
          root_done[q][int'(notice.chunk)] = 1'b1;
          while (root_done[q].exists(base_model[q])) base_model[q]++;
        end
      end
    end
    for (int q = 0; q < QUERIES; q++) begin
      root_base[q] <= CHUNK_W'(base_model[q]);
      for (int k = 7; k > 0; k--) base_hist[q][k] = base_hist[q][k-1];
      base_hist[q][0] = base_model[q];
    end
    if (rst_n && group_queue.size() != 0 && group_queue[0].due <= cycle) begin
      group_note_t note;
      note = group_queue.pop_front();
      if (!killed_model[note.slot.query]) begin
        finish.group_free_valid <= 1'b1;
        finish.group_free       <= note.slot;
        group_busy[note.slot.query][note.slot.group] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  function automatic void check_share(int q, string what);
    if (!check_fair) return;
    for (int other = 0; other < QUERIES; other++) begin
      if (other != q && ctl.active[other] && expect_lo[other] < root_hi[other] &&
          !stalled_d2[other] && live_tb[q] > live_tb[other] + 6) begin
        $error("query %0d given a %s with %0d live chunks, query %0d has %0d", q, what, live_tb[q],
               other, live_tb[other]);
        errors++;
      end
    end
  endfunction

  // Root items are checked in hand-out order, when they first appear
  function automatic void issue_item(work_t it);
    int q;
    q = int'(it.query);
    if (it.split) begin
      if (!split_live[q].exists(int'(it.chunk))) begin
        $error("query %0d split item for chunk %0h, which was never asked for", q, it.chunk);
        errors++;
      end
      return;
    end
    check_share(q, "root chunk");
    live_tb[q]++;
    root_items[q]++;
    if (it.epoch != ctl.epoch[q]) begin
      $error("query %0d item epoch %0d, slot epoch %0d", q, it.epoch, ctl.epoch[q]);
      errors++;
    end
    if (it.chunk != CHUNK_W'(next_chunk[q])) begin
      $error("query %0d chunk id %0d, expected %0d", q, it.chunk, next_chunk[q]);
      errors++;
    end
    if (it.lo != expect_lo[q]) begin
      $error("query %0d chunk %0d starts at %0h, expected %0h", q, it.chunk, it.lo, expect_lo[q]);
      errors++;
    end
    if (!((it.hi - it.lo == chunk_size[q]) ||
          (it.hi == root_hi[q] && it.hi - it.lo <= chunk_size[q]))) begin
      $error("query %0d chunk %0d is [%0h, %0h), chunk size %0h", q, it.chunk, it.lo, it.hi,
             chunk_size[q]);
      errors++;
    end
    if (ordered_q[q]) begin
      if (next_chunk[q] >= base_model[q] + ROOT_AHEAD) begin
        $error("query %0d root chunk %0d handed out with %0d committed, bound %0d", q,
               next_chunk[q], base_model[q], ROOT_AHEAD);
        errors++;
      end
      if (next_chunk[q] - base_model[q] + 1 > most_ahead[q]) begin
        most_ahead[q] = next_chunk[q] - base_model[q] + 1;
      end
    end
    next_chunk[q]++;
    expect_lo[q] = it.hi;
  endfunction

  // A split request is checked when it first appears
  function automatic void issue_request(int l, split_req_t r);
    int q;
    q = int'(r.query);
    check_share(q, "split");
    live_tb[q]++;
    splits_asked[q]++;
    if (held[q] == 0) asked_empty[q]++;
    if (stalled_d2[q]) begin
      $error("lane %0d asked to split query %0d while its output was stalled", l, q);
      errors++;
    end
    // The request was handed out in the cycle before it appears here, and
    // the gate is closed two cycles after a waiting bit.
    if (wait_hist[2][q]) begin
      $error("lane %0d asked to split query %0d two cycles after a context of it waited", l, q);
      errors++;
    end else if (wait_hist[1][q] || wait_hist[0][q]) begin
      gap_splits[q]++;
    end
    if (!ctl.active[q] || kill_seen[q] || r.epoch != ctl.epoch[q]) begin
      $error("lane %0d asked to split query %0d, which is killed, free or of an old epoch", l, q);
      errors++;
    end
    // An ordered query held back by the bound splits too. The bound the unit
    // used is a few cycles old, so the oldest value kept is the lenient one.
    if (expect_lo[q] < root_hi[q]) begin
      if (!ordered_q[q] || next_chunk[q] < base_hist[q][7] + ROOT_AHEAD) begin
        $error("query %0d split before its root range is used up, chunk %0d, %0d committed", q,
               next_chunk[q], base_hist[q][7]);
        errors++;
      end
      held_splits[q]++;
    end
    if (!r.chunk[CHUNK_W-1] || split_live[q].exists(int'(r.chunk))) begin
      $error("query %0d split chunk %0h is a root identifier or already live", q, r.chunk);
      errors++;
    end
    split_live[q][int'(r.chunk)] = 1'b1;
    if (r.group_valid != (q == 2)) begin
      $error("query %0d split group_valid %0b", q, r.group_valid);
      errors++;
    end
    if (r.group_valid) begin
      if (group_busy[q][r.group]) begin
        $error("query %0d group slot %0d reserved twice", q, r.group);
        errors++;
      end
      group_busy[q][r.group] = 1'b1;
    end
  endfunction

  // Back-pressure rule: a new item never follows a stalled bit seen two
  // cycles before. Lane rule: the chosen lane had the most idle contexts
  // among lanes with a free item register that took no item in the cycle
  // before the choice. It is checked only while no lane advertises work,
  // because reserved contexts change the choice.

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired");
      $finish;
    end
    if (rst_n && rst_h1 && rst_h2 && rst_h3) begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_valid[l] && !valid_h1[l]) begin
          issue_item(lane_item[l]);
          if (!lane_item[l].split && stalled_d2[lane_item[l].query]) begin
            $error("lane %0d got query %0d work while its output was stalled", l,
                   lane_item[l].query);
            errors++;
          end
          for (int m = 0; m < LANES; m++) begin
            if (check_lanes && !lane_item[l].split && m != l && !valid_h1[m] && !taken_h2[m] &&
                idle_h2[m] - int'(taken_h2[m]) > idle_h2[l] - int'(taken_h2[l])) begin
              $error("lane %0d chosen with %0d idle, lane %0d had %0d", l, idle_h2[l], m,
                     idle_h2[m]);
              errors++;
            end
          end
        end
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (drained[q] && !drained_h1[q]) begin
          check_drained(q);
        end
      end
    end
    stalled_d1 <= out_stalled;
    stalled_d2 <= stalled_d1;
    wait_hist  <= {wait_hist[2:0], split_waiting_any()};
    valid_h1   <= lane_valid;
    req_h1     <= req_valid;
    taken_h1   <= lane_valid & lane_ready;
    taken_h2   <= taken_h1;
    rst_h1     <= rst_n;
    rst_h2     <= rst_h1;
    rst_h3     <= rst_h2;
    drained_h1 <= drained;
    for (int l = 0; l < LANES; l++) begin
      idle_h1[l] <= idle_count[l];
      idle_h2[l] <= idle_h1[l];
    end
  end

  // A split handed out after a waiting bit rose, in the two cycles before
  // the gate closes
  logic [LANES-1:0] gap_request;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      gap_request[l] = req_valid[l] && !req_h1[l] && !wait_hist[2][req[l].query] &&
          (wait_hist[1][req[l].query] || wait_hist[0][req[l].query]);
    end
  end

  c_split_before_gate :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_h3) gap_request != '0);

  // A drained query has nothing left anywhere: no request, no hand-over, no
  // live chunk, and every unit of work it was given has run. A killed query
  // also reads drained once its withdrawn items are counted, and is left out.
  function automatic void check_drained(int q);
    if (killed_model[q]) return;
    for (int l = 0; l < LANES; l++) begin
      if (don_state[l] != DON_IDLE && int'(don_req[l].query) == q) begin
        $error("query %0d drained while lane %0d holds its split request", q, l);
        errors++;
      end
      if (tgt_ctx[l] >= 0 && int'(ctx_item[l][tgt_ctx[l]].query) == q) begin
        $error("query %0d drained while lane %0d waits for its hand-over", q, l);
        errors++;
      end
    end
    if (live_tb[q] != 0 || split_live[q].size() != 0) begin
      $error("query %0d drained with %0d live chunks, %0d of them split", q, live_tb[q],
             split_live[q].size());
      errors++;
    end
    if (work_done[q] != work_given[q]) begin
      $error("query %0d drained after %0d of %0d units of work", q, work_done[q], work_given[q]);
      errors++;
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic load_query(int q, logic [BOUND_W-1:0] lo, logic [BOUND_W-1:0] hi);
    plan_wr_t wr;
    wr              = '0;
    wr.kind         = PLAN_QUERY;
    wr.query        = QID_W'(q);
    wr.qrec.form    = (q == 2) ? FORM_GROUPED : ordered_q[q] ? FORM_TUPLES : FORM_COUNT;
    wr.qrec.ordered = ordered_q[q];
    wr.qrec.nvars   = 3'd2;
    wr.qrec.root_lo = lo;
    wr.qrec.root_hi = hi;
    @(posedge clk);
    plan.valid <= 1'b1;
    plan.wr    <= wr;
    @(posedge clk);
    plan.valid <= 1'b0;
    root_lo[q]      = lo;
    root_hi[q]      = hi;
    expect_lo[q]    = lo;
    next_chunk[q]   = 0;
    held[q]         = 0;
    live_tb[q]      = 0;
    work_given[q]   = 0;
    work_done[q]    = 0;
    splits_asked[q] = 0;
    splits_taken[q] = 0;
    root_items[q]   = 0;
    kill_seen[q]    = 1'b0;
    killed_model[q] = 1'b0;
    group_busy[q]   = '0;
    split_live[q].delete();
    root_done[q].delete();
    base_model[q]  = 0;
    held_splits[q] = 0;
    most_ahead[q]  = 0;
    refusals[q]    = 0;
    asked_empty[q] = 0;
    gap_splits[q]  = 0;
    for (int k = 0; k < 8; k++) base_hist[q][k] = 0;
    group_queue   = group_queue.find(note) with (int'(note.slot.query) != q);
    chunk_size[q] = expected_chunk((hi > lo) ? hi - lo : '0);
  endtask

  task automatic start_query(int q, logic [BOUND_W-1:0] lo, logic [BOUND_W-1:0] hi);
    load_query(q, lo, hi);
    @(posedge clk);
    ctl.epoch[q]  <= ctl.epoch[q] + 1'b1;
    ctl.active[q] <= 1'b1;
    @(posedge clk);
  endtask

  task automatic end_query(int q);
    @(posedge clk);
    ctl.active[q] <= 1'b0;
    @(posedge clk);
  endtask

  task automatic kill_query(int q);
    ctl.kill[q] <= 1'b1;
    killed_model[q] = 1'b1;
    @(posedge clk);
    ctl.kill[q] <= 1'b0;
    repeat (2) @(posedge clk);
    kill_seen[q] = 1'b1;
  endtask

  task automatic wait_drained(int q, int limit);
    int waited;
    waited = 0;
    while (!drained[q] && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!drained[q]) begin
      $error("query %0d not drained after %0d cycles", q, limit);
      errors++;
    end
  endtask

  // The lanes and the output unit hold nothing more of the query, as the
  // command unit's wait for quiet would ensure before reusing the slot
  task automatic wait_lanes_quiet(int q, int limit);
    int waited;
    bit busy;
    waited = 0;
    do begin
      busy = !quiet[q];
      for (int l = 0; l < LANES; l++) begin
        if (don_state[l] != DON_IDLE && int'(don_req[l].query) == q) busy = 1'b1;
        for (int c = 0; c < CTX_PER_LANE; c++) begin
          if (ctx_state[l][c] != CTX_IDLE && int'(ctx_item[l][c].query) == q) busy = 1'b1;
        end
      end
      foreach (finish_queue[i]) begin
        if (int'(finish_queue[i].query) == q) busy = 1'b1;
      end
      if (busy) begin
        @(posedge clk);
        waited++;
      end
    end while (busy && waited < limit);
    if (busy) begin
      $error("query %0d still busy in the lanes %0d cycles after its kill", q, limit);
      errors++;
    end
  endtask

  task automatic wait_held(int q, int contexts, int limit);
    int waited;
    waited = 0;
    while (held[q] != contexts && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (held[q] != contexts) begin
      $error("query %0d holds %0d contexts after %0d cycles, expected %0d", q, held[q], limit,
             contexts);
      errors++;
    end
  endtask

  // The query reached exactly the given number of contexts and never more
  task automatic check_peak(int q, int contexts, string what);
    if (held_peak[q] != contexts || held[q] != contexts) begin
      $error("query %0d holds %0d contexts, at most %0d, %s, expected %0d", q, held[q],
             held_peak[q], what, contexts);
      errors++;
    end
  endtask

  task automatic check_covered(int q);
    if (expect_lo[q] != ((root_hi[q] > root_lo[q]) ? root_hi[q] : root_lo[q])) begin
      $error("query %0d range covered to %0h, expected %0h", q, expect_lo[q], root_hi[q]);
      errors++;
    end
    if (held[q] != 0) begin
      $error("query %0d still holds %0d chunks", q, held[q]);
      errors++;
    end
  endtask

  // Every reservation and request of the unit has been given back
  task automatic check_released();
    for (int l = 0; l < LANES; l++) begin
      if (u_disp.resv[l] != '0 || u_disp.rec_busy[l]) begin
        $error("lane %0d keeps %0d reserved contexts or a request record", l, u_disp.resv[l]);
        errors++;
      end
    end
  endtask

  task automatic report_splits(int q);
    $display("query %0d: %0d root items, %0d splits asked, %0d taken", q, root_items[q],
             splits_asked[q], splits_taken[q]);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    ctl.active <= '0;
    ctl.kill <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Random stall toggling on the queries named in the mask
  bit [QUERIES-1:0] stall_random;
  bit [QUERIES-1:0] stall_force;
  always @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      if (stall_random[q]) begin
        if ($urandom_range(15) == 0) begin
          out_stalled[q] <= !out_stalled[q];
        end
      end else begin
        out_stalled[q] <= stall_force[q];
      end
    end
  end

  task automatic end_test();
    if (errors == 0) begin
      $display("cycles: %0d", cycle);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  endtask

  // Query 0 holds every context it may, and each round query 1 runs one
  // chunk in one context with its finish notice held back. Its lane's
  // advertisement falls one or two cycles after its holding flag, so a split
  // is asked while slot 1 holds no context, takes the free context kept for
  // slot 1 itself as its target, and is refused by the donor.
  task automatic stale_split(int rounds);
    int asked;
    int refused;

    $display("phase: stale split");
    check_lanes   = 1'b0;
    ready_pct     = 100;
    req_ready_pct = 100;
    advertise_pct = 100;
    refuse_pct    = 0;
    late_pct      = 0;
    hold[0]       = 1'b1;
    held_peak[0]  = 0;
    start_query(0, 33'd0, 33'(4 * CTX_TOTAL * 4));
    repeat (CTX_TOTAL * 4 + 100) @(posedge clk);
    check_peak(0, CTX_TOTAL - (QUERIES - 1), "alone");

    for (int r = 0; r < rounds; r++) begin
      advertise_lag  = 2 + (r % 2);
      min_run        = 20;
      max_run        = 60;
      finish_hold[1] = 1'b1;
      start_query(1, 33'(r), 33'(r + 1));
      wait_held(1, 1, 2000);
      wait_held(1, 0, 2000);
      repeat (60) @(posedge clk);
      asked   = asked_empty[1];
      refused = refusals[1];
      $display("round %0d, lag %0d: %0d splits asked with no context, %0d refused", r,
               advertise_lag, asked, refused);
      if (asked == 0 || refused != splits_asked[1]) begin
        $error("query 1 split %0d times with no context and %0d of %0d refused", asked, refused,
               splits_asked[1]);
        errors++;
      end
      finish_hold[1] = 1'b0;
      wait_drained(1, 2000);
      check_covered(1);
      end_query(1);
      repeat (20) @(posedge clk);
      check_peak(0, CTX_TOTAL - (QUERIES - 1), "beside a stale split");
    end

    advertise_lag = 0;
    kill_query(0);
    wait_lanes_quiet(0, 20000);
    end_query(0);
    hold[0] = 1'b0;
    repeat (20) @(posedge clk);
    check_released();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  int total_before;
  int split_floor;
  int asked_before;
  int items_before;

  initial begin
    errors         = 0;
    cycle          = 0;
    rst_n          = 1'b0;
    plan.valid     = 1'b0;
    plan.wr        = '0;
    ctl.active     = '0;
    ctl.epoch      = '0;
    ctl.kill       = '0;
    ctl.err_code   = '{default: ST_OK};
    ctl.err_addr   = '0;
    stall_force    = '0;
    stall_random   = '0;
    ready_pct      = 70;
    check_lanes    = 1'b1;
    check_fair     = 1'b0;
    min_run        = 1;
    max_run        = 40;
    advertise_pct  = 0;
    refuse_pct     = 0;
    late_pct       = 0;
    req_ready_pct  = 70;
    beat_ready_pct = 70;
    // Splits need a context beyond the reserve of the three other slots
    split_floor    = (CTX_TOTAL > 8) ? 1 : 0;
    near_pct       = 0;
    advertise_lag  = 0;
    wait_pct       = 0;
    wait_hist      = '0;
    for (int q = 0; q < QUERIES; q++) begin
      wait_force[q]       = 1'b0;
      gap_splits[q]       = 0;
      hold[q]             = 1'b0;
      finish_hold[q]      = 1'b0;
      held_peak[q]        = 0;
      ordered_q[q]        = 1'b0;
      refuse_query_pct[q] = -1;
      base_model[q]       = 0;
      kill_seen[q]        = 1'b0;
      killed_model[q]     = 1'b0;
      live_tb[q]          = 0;
      work_given[q]       = 0;
      work_done[q]        = 0;
      group_busy[q]       = '0;
    end
    for (int l = 0; l < LANES; l++) begin
      lane_items[l] = 0;
    end
    do_reset();

    if ($test$plusargs("STALE_SPLIT")) begin
      stale_split(8);
      end_test();
    end

    // ------------------------------------------------------------------------
    // Chunking, order, empty range and the top of the key space
    // ------------------------------------------------------------------------
    $display("phase: chunking");
    stall_random = 4'b0011;
    start_query(0, 33'd5, 33'd5 + 33'd100000);
    start_query(1, 33'h1_0000_0000 - 33'd3000, 33'h1_0000_0000);
    start_query(2, 33'd7, 33'd7);
    start_query(3, 33'd10, 33'd13);
    wait_drained(2, 50);
    wait_drained(3, 2000);
    stall_random = '0;
    stall_force  = '0;
    wait_drained(0, 100000);
    wait_drained(1, 100000);
    for (int q = 0; q < QUERIES; q++) begin
      check_covered(q);
    end
    for (int l = 0; l < LANES; l++) begin
      $display("lane %0d took %0d items", l, lane_items[l]);
    end
    for (int q = 0; q < QUERIES; q++) begin
      end_query(q);
    end

    // ------------------------------------------------------------------------
    // Full root range and one-key chunks
    // ------------------------------------------------------------------------
    $display("phase: full range");
    min_run = 1;
    max_run = 4;
    start_query(0, 33'd0, 33'h1_0000_0000);
    start_query(1, 33'd100, 33'd100 + 33'(CTX_TOTAL));
    wait_drained(0, 200000);
    wait_drained(1, 200000);
    check_covered(0);
    check_covered(1);
    end_query(0);
    end_query(1);

    // ------------------------------------------------------------------------
    // Fairness between two long queries
    // ------------------------------------------------------------------------
    $display("phase: fairness");
    min_run   = 20;
    max_run   = 60;
    ready_pct = 100;
    start_query(0, 33'd0, 33'd1000000);
    start_query(1, 33'd0, 33'd1000000);
    check_fair = 1'b1;
    repeat (1000) @(posedge clk);
    check_fair = 1'b0;
    ctl.kill[0] <= 1'b1;
    ctl.kill[1] <= 1'b1;
    killed_model[0] = 1'b1;
    killed_model[1] = 1'b1;
    @(posedge clk);
    ctl.kill <= '0;
    repeat (2) @(posedge clk);
    kill_seen[0] = 1'b1;
    kill_seen[1] = 1'b1;
    repeat (200) @(posedge clk);
    end_query(0);
    end_query(1);

    // ------------------------------------------------------------------------
    // Reserve rule with a query whose ring stays full
    // ------------------------------------------------------------------------
    $display("phase: reserve");
    do_reset();
    hold[0]   = 1'b1;
    ready_pct = 80;
    min_run   = 2;
    max_run   = 10;
    start_query(0, 33'd0, 33'(4 * CTX_TOTAL * 4));
    repeat (CTX_TOTAL * 4 + 100) @(posedge clk);
    if (held[0] != CTX_TOTAL - (QUERIES - 1)) begin
      $error("query 0 holds %0d contexts, expected %0d", held[0], CTX_TOTAL - (QUERIES - 1));
      errors++;
    end
    stall_force[0] = 1'b1;
    repeat (2) @(posedge clk);
    total_before = held[0];
    start_query(1, 33'd50, 33'd90);
    wait_drained(1, 20000);
    check_covered(1);
    if (held[0] != total_before) begin
      $error("query 0 grew from %0d to %0d while stalled", total_before, held[0]);
      errors++;
    end
    end_query(1);
    start_query(2, 33'd0, 33'd20);
    start_query(3, 33'd0, 33'd20);
    wait_drained(2, 20000);
    wait_drained(3, 20000);
    check_covered(2);
    check_covered(3);
    end_query(2);
    end_query(3);
    stall_force[0] = 1'b0;
    hold[0] = 1'b0;
    wait_drained(0, 100000);
    check_covered(0);
    end_query(0);

    // ------------------------------------------------------------------------
    // Reserve of a slot that holds no context, whatever its state
    // ------------------------------------------------------------------------
    // Query 1 loses its last context while its output is stalled and its
    // chunks are live. Query 0 then takes every context but the three kept
    // for slots 1 to 3, and never one more while query 2 runs and drains,
    // slot 2 turns free, query 1 resumes, and a new query 1 is killed.
    $display("phase: stalled reserve");
    do_reset();
    ready_pct = 100;
    min_run   = 2;
    max_run   = 10;
    // Its finish notices are held from the start, so that its chunks are
    // still live however soon its first ones end.
    finish_hold[1] = 1'b1;
    start_query(1, 33'd0, 33'(4 * CTX_TOTAL));
    repeat (20) @(posedge clk);
    stall_force[1] = 1'b1;
    wait_held(1, 0, 2000);
    if (live_tb[1] == 0 || expect_lo[1] >= root_hi[1]) begin
      $error("query 1 has %0d live chunks and root keys from %0h to %0h", live_tb[1], expect_lo[1],
             root_hi[1]);
      errors++;
    end
    hold[0]      = 1'b1;
    held_peak[0] = 0;
    start_query(0, 33'd0, 33'(4 * CTX_TOTAL * 4));
    repeat (CTX_TOTAL * 4 + 100) @(posedge clk);
    check_peak(0, CTX_TOTAL - (QUERIES - 1), "beside a stalled query without a context");

    start_query(2, 33'd0, 33'd6);
    wait_drained(2, 20000);
    check_covered(2);
    repeat (200) @(posedge clk);
    check_peak(0, CTX_TOTAL - (QUERIES - 1), "beside a drained slot");
    end_query(2);
    repeat (200) @(posedge clk);
    check_peak(0, CTX_TOTAL - (QUERIES - 1), "beside a slot that turned free");

    stall_force[1] = 1'b0;
    finish_hold[1] = 1'b0;
    wait_drained(1, 100000);
    check_covered(1);
    end_query(1);
    repeat (200) @(posedge clk);
    check_peak(0, CTX_TOTAL - (QUERIES - 1), "beside a query that resumed");

    hold[1] = 1'b1;
    start_query(1, 33'd0, 33'(4 * CTX_TOTAL));
    wait_held(1, 1, 2000);
    kill_query(1);
    wait_lanes_quiet(1, 20000);
    end_query(1);
    repeat (200) @(posedge clk);
    check_peak(0, CTX_TOTAL - (QUERIES - 1), "beside a killed slot");
    hold[1] = 1'b0;
    kill_query(0);
    wait_lanes_quiet(0, 20000);
    end_query(0);
    hold[0] = 1'b0;

    // ------------------------------------------------------------------------
    // Kill in mid-run, slot reuse, and reset under traffic
    // ------------------------------------------------------------------------
    $display("phase: kill");
    min_run   = 5;
    max_run   = 30;
    ready_pct = 30;
    start_query(0, 33'd0, 33'd200000);
    start_query(1, 33'd1000, 33'd30000);
    repeat (300) @(posedge clk);
    kill_query(0);
    repeat (3) @(posedge clk);
    if (!quiet[0]) begin
      $error("query 0 not quiet after kill");
      errors++;
    end
    for (int l = 0; l < LANES; l++) begin
      if (lane_valid[l] && lane_item[l].query == 0) begin
        $error("lane %0d still offered killed query work", l);
        errors++;
      end
    end
    wait_drained(1, 100000);
    check_covered(1);
    end_query(0);
    end_query(1);
    repeat (100) @(posedge clk);
    start_query(0, 33'd3, 33'd5003);
    wait_drained(0, 100000);
    check_covered(0);
    end_query(0);

    start_query(0, 33'd0, 33'd100000);
    repeat (150) @(posedge clk);
    do_reset();
    for (int q = 0; q < QUERIES; q++) begin
      held[q] = 0;
    end
    start_query(0, 33'd0, 33'd5000);
    wait_drained(0, 100000);
    check_covered(0);
    end_query(0);

    // ------------------------------------------------------------------------
    // Splits: a short root range of long chunks in every form
    // ------------------------------------------------------------------------
    // Lanes advertise from here on, so the lane choice rule is not checked.
    $display("phase: splits");
    do_reset();
    check_lanes   = 1'b0;
    advertise_pct = 90;
    ready_pct     = 70;
    min_run       = 200;
    max_run       = 3000;
    start_query(0, 33'd0, 33'd8);
    start_query(1, 33'd100, 33'd104);
    start_query(2, 33'd7, 33'd13);
    wait_drained(0, 400000);
    wait_drained(1, 400000);
    wait_drained(2, 400000);
    for (int q = 0; q < 3; q++) begin
      check_covered(q);
      report_splits(q);
      if (splits_taken[q] < split_floor) begin
        $error("query %0d was never split", q);
        errors++;
      end
      end_query(q);
    end
    check_released();

    // ------------------------------------------------------------------------
    // Refusals, late answers and back-pressure on the beats
    // ------------------------------------------------------------------------
    $display("phase: refusals");
    refuse_pct     = 40;
    late_pct       = 25;
    req_ready_pct  = 30;
    beat_ready_pct = 40;
    stall_random   = 4'b0100;
    min_run        = 100;
    max_run        = 2000;
    start_query(0, 33'd0, 33'd4);
    start_query(2, 33'd50, 33'd60);
    start_query(3, 33'd0, 33'd3);
    wait_drained(0, 400000);
    wait_drained(3, 400000);
    stall_random = '0;
    wait_drained(2, 400000);
    for (int q = 0; q < QUERIES; q++) begin
      if (q != 1) begin
        check_covered(q);
        report_splits(q);
        end_query(q);
      end
    end
    check_released();

    // ------------------------------------------------------------------------
    // Fair share while one query splits and another hands out root chunks
    // ------------------------------------------------------------------------
    $display("phase: split fairness");
    refuse_pct     = 10;
    late_pct       = 0;
    req_ready_pct  = 80;
    beat_ready_pct = 80;
    ready_pct      = 100;
    min_run        = 500;
    max_run        = 4000;
    start_query(0, 33'd0, 33'd2);
    repeat (200) @(posedge clk);
    min_run = 20;
    max_run = 80;
    start_query(1, 33'd0, 33'd400000);
    repeat (20) @(posedge clk);
    check_fair   = 1'b1;
    total_before = root_items[1];
    repeat (3000) @(posedge clk);
    check_fair = 1'b0;
    $display("query 1 took %0d root items beside %0d splits of query 0",
             root_items[1] - total_before, splits_asked[0]);
    // Query 0 holds nearly every context when query 1 starts, so query 1
    // grows only as those contexts end
    if (root_items[1] - total_before < CTX_TOTAL / 2) begin
      $error("query 1 got only %0d root items while query 0 split", root_items[1] - total_before);
      errors++;
    end
    kill_query(1);
    wait_lanes_quiet(1, 20000);
    wait_drained(0, 400000);
    check_covered(0);
    report_splits(0);
    end_query(0);
    end_query(1);

    // ------------------------------------------------------------------------
    // Kill in a split storm, then a new query in the same slot
    // ------------------------------------------------------------------------
    $display("phase: kill in a split storm");
    refuse_pct     = 30;
    late_pct       = 15;
    req_ready_pct  = 50;
    beat_ready_pct = 50;
    ready_pct      = 60;
    min_run        = 1000;
    max_run        = 5000;
    start_query(2, 33'd0, 33'd6);
    start_query(0, 33'd0, 33'd3);
    repeat (1500) @(posedge clk);
    report_splits(2);
    kill_query(2);
    wait_lanes_quiet(2, 20000);
    end_query(2);
    min_run = 10;
    max_run = 400;
    start_query(2, 33'd40, 33'd90);
    wait_drained(2, 400000);
    check_covered(2);
    report_splits(2);
    end_query(2);
    wait_drained(0, 400000);
    check_covered(0);
    end_query(0);
    repeat (20) @(posedge clk);
    check_released();

    // ------------------------------------------------------------------------
    // Reset in a split storm
    // ------------------------------------------------------------------------
    $display("phase: reset in a split storm");
    min_run = 1000;
    max_run = 5000;
    start_query(1, 33'd0, 33'd5);
    repeat (1200) @(posedge clk);
    do_reset();
    for (int q = 0; q < QUERIES; q++) begin
      held[q] = 0;
    end
    min_run = 50;
    max_run = 600;
    start_query(1, 33'd0, 33'd6);
    wait_drained(1, 400000);
    check_covered(1);
    report_splits(1);
    end_query(1);
    repeat (20) @(posedge clk);
    check_released();

    // ------------------------------------------------------------------------
    // Ordered hand-out bound, with splits while held back
    // ------------------------------------------------------------------------
    $display("phase: ordered bound");
    do_reset();
    refuse_pct     = 10;
    late_pct       = 5;
    req_ready_pct  = 70;
    beat_ready_pct = 70;
    ready_pct      = 70;
    advertise_pct  = 90;
    near_pct       = 50;
    min_run        = 50;
    max_run        = 600;
    wait_pct       = 20;
    ordered_q[0]   = 1'b1;
    start_query(0, 33'd0, 33'(2 * CTX_TOTAL));
    start_query(1, 33'd0, 33'd3000);
    wait_drained(0, 1000000);
    wait_drained(1, 1000000);
    check_covered(0);
    check_covered(1);
    report_splits(0);
    $display("query 0: bound %0d, at most %0d root chunks ahead, %0d splits while held back",
             ROOT_AHEAD, most_ahead[0], held_splits[0]);
    $display("query 0: %0d splits in the two cycles before the gate closed", gap_splits[0]);
    if (held_splits[0] < split_floor) begin
      $error("ordered query 0 never split while held back");
      errors++;
    end
    end_query(0);
    end_query(1);
    check_released();

    // ------------------------------------------------------------------------
    // Split gate: a held-back query with a waiting context
    // ------------------------------------------------------------------------
    // Every lane that runs a context of query 0 shows it waiting for a while.
    // The query then takes no split request and still takes the root chunks
    // that its commits admit, and it splits again once nothing waits.
    $display("phase: ordered gate");
    refuse_pct    = 0;
    late_pct      = 0;
    advertise_pct = 90;
    near_pct      = 50;
    wait_pct      = 0;
    ready_pct     = 100;
    min_run       = 100;
    max_run       = 400;
    start_query(0, 33'd0, 33'd256);
    repeat (1000) @(posedge clk);
    if (held_splits[0] < split_floor) begin
      $error("ordered query 0 never split before its contexts waited");
      errors++;
    end
    wait_force[0] = 1'b1;
    repeat (4) @(posedge clk);
    asked_before = splits_asked[0];
    items_before = root_items[0];
    repeat (3000) @(posedge clk);
    $display("query 0 waiting: %0d root items, %0d splits in 3000 cycles",
             root_items[0] - items_before, splits_asked[0] - asked_before);
    if (splits_asked[0] != asked_before) begin
      $error("query 0 split %0d times while its contexts waited", splits_asked[0] - asked_before);
      errors++;
    end
    if (root_items[0] == items_before) begin
      $error("query 0 got no root chunk while its contexts waited");
      errors++;
    end
    wait_force[0] = 1'b0;
    asked_before  = splits_asked[0];
    wait_drained(0, 1000000);
    check_covered(0);
    report_splits(0);
    if (splits_asked[0] - asked_before < split_floor) begin
      $error("query 0 never split again once its contexts stopped waiting");
      errors++;
    end
    end_query(0);
    check_released();

    // ------------------------------------------------------------------------
    // Ordered query with no donor: the bound follows the commits alone
    // ------------------------------------------------------------------------
    $display("phase: ordered without donors");
    advertise_pct = 0;
    min_run       = 1;
    max_run       = 6;
    start_query(0, 33'd0, 33'(CTX_TOTAL + 37));
    wait_drained(0, 200000);
    check_covered(0);
    $display("query 0: at most %0d root chunks ahead", most_ahead[0]);
    end_query(0);

    // ------------------------------------------------------------------------
    // Pass rule: every split of the held-back query is refused
    // ------------------------------------------------------------------------
    $display("phase: ordered pass");
    wait_pct            = 20;
    advertise_pct       = 90;
    near_pct            = 50;
    refuse_pct          = 0;
    refuse_query_pct[0] = 100;
    ready_pct           = 100;
    min_run             = 2000;
    max_run             = 4000;
    start_query(0, 33'd0, 33'(4 * CTX_TOTAL));
    repeat (100) @(posedge clk);
    min_run = 20;
    max_run = 80;
    start_query(1, 33'd0, 33'd400000);
    repeat (20) @(posedge clk);
    total_before = root_items[1];
    repeat (3000) @(posedge clk);
    $display("query 1 took %0d root items beside %0d refused splits of held-back query 0",
             root_items[1] - total_before, refusals[0]);
    if (root_items[1] - total_before < CTX_TOTAL / 2) begin
      $error("query 1 got only %0d root items beside the held-back query",
             root_items[1] - total_before);
      errors++;
    end
    kill_query(1);
    wait_lanes_quiet(1, 20000);
    refuse_query_pct[0] = -1;
    min_run = 20;
    max_run = 200;
    wait_drained(0, 1000000);
    check_covered(0);
    end_query(0);
    end_query(1);
    ordered_q[0] = 1'b0;
    wait_pct     = 0;
    repeat (20) @(posedge clk);
    check_released();
    end_test();
  end

endmodule
