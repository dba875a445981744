// ============================================================================
// tg_ctx_res.sv : Context counts, result credits and result queue
// ============================================================================

module tg_ctx_res
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input query_t           [QUERIES-1:0] qry,
    input logic             [QUERIES-1:0] active,
          tg_result_if.lane               result,

    // Context summaries
    input logic [CTX_PER_LANE-1:0]              ctx_idle,
    input logic [CTX_PER_LANE-1:0]              ctx_wait,
    input logic [CTX_PER_LANE-1:0]              killed,
    input op_e  [CTX_PER_LANE-1:0]              op,
    input logic [CTX_PER_LANE-1:0][  QID_W-1:0] query,
    input logic [CTX_PER_LANE-1:0][EPOCH_W-1:0] epoch,
    input logic [CTX_PER_LANE-1:0][CHUNK_W-1:0] chunk,

    // Picks and intake
    input logic                          loc_go,
    input logic       [       CTX_W-1:0] loc_ctx,
    input logic                          inj_go,
    input op_e                           inj_op,
    input logic       [CTX_PER_LANE-1:0] alloc_sel,
    input logic       [CTX_PER_LANE-1:0] copy_sel,
    input logic                          copy_group_valid,
    input logic       [     GROUP_W-1:0] copy_group,
    input logic                          beat_keep,
    input logic       [       CTX_W-1:0] fill_ctx,
    // Only the kind and the head body of a beat are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input hand_beat_t                    beat_in,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write-back record
    // Only the result, count and split fields of the record are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wb_t  wb_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic wb_kill,

    // Merge stream engine
    input  logic                merge_res_valid,
    input  result_t             merge_res,
    output logic                merge_res_take,
    input  logic                merge_cnt_valid,
    input  logic    [KEY_W-1:0] merge_cnt_inc,
    output logic                merge_cnt_take,
    input  logic    [CTX_W-1:0] merge_owner,
    input  logic    [QID_W-1:0] merge_query,

    // Split registration
    // Only the new chunk and the reserved group of a request are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  split_req_t               split_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     split_push,
    output logic                     split_group_valid,
    output logic       [GROUP_W-1:0] split_group,
    output logic                     split_group_used,

    // Result space
    output logic [CTX_PER_LANE-1:0]      credit_ready,
    output logic [CTX_PER_LANE-1:0]      window_short,
    output logic [CTX_PER_LANE-1:0]      window_refused,
    output logic [CTX_PER_LANE-1:0]      window_no_donor,
    output logic [CTX_PER_LANE-1:0][1:0] window_near,
    output logic                         res_space,
    output logic                         merge_claim,
    output logic [     QUERIES-1:0]      res_queued,
    output logic [     QUERIES-1:0]      window_busy
);

  localparam int CREDIT_W = $clog2(RESULT_CREDITS + 1);
  localparam int RESV_W = $clog2(RES_QUEUE + 1);

  logic       [CTX_PER_LANE-1:0][  KEY_W-1:0] count_lo;
  logic       [CTX_PER_LANE-1:0][  KEY_W-1:0] count_hi;
  logic       [CTX_PER_LANE-1:0]              grp_valid;
  logic       [CTX_PER_LANE-1:0]              grp_first;
  logic       [CTX_PER_LANE-1:0][GROUP_W-1:0] grp;
  // Only the group fields of a head beat are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  hand_head_t                                 beat_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_head = hand_head_t'(beat_in.body);

  // ==========================================================================
  // Head credit per query, window credit per context
  // ==========================================================================
  logic [     QUERIES-1:0][CREDIT_W-1:0] credit;
  logic [     QUERIES-1:0]               credit_ok;
  logic [      RESV_W-1:0]               reserved;
  logic                                  charge_pending;
  logic                                  split_pending;
  logic                                  pop_pending;
  logic [       QID_W-1:0]               pop_query;
  logic [       QID_W-1:0]               charge_query;
  logic [       CTX_W-1:0]               charge_ctx;
  logic                                  charge_window;
  logic [CTX_PER_LANE-1:0]               window_need;
  logic [CTX_PER_LANE-1:0]               window_taken;
  logic [CTX_PER_LANE-1:0]               granted;
  logic [CTX_PER_LANE-1:0]               requested;
  logic                                  merge_window;
  logic                                  merge_granted;
  logic                                  merge_requested;
  logic                                  merge_kind;
  logic                                  give_back;

  tg_ctx_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .qry            (qry),
      .active         (active),
      .result         (result),
      .ctx_idle       (ctx_idle),
      .ctx_wait       (ctx_wait),
      .killed         (killed),
      .query          (query),
      .chunk          (chunk),
      .alloc_sel      (alloc_sel),
      .copy_sel       (copy_sel),
      .charge_pending (charge_pending),
      .charge_window  (charge_window),
      .charge_ctx     (charge_ctx),
      .give_window    (give_back && window_taken[wb_r.ctx]),
      .give_ctx       (wb_r.ctx),
      .merge_res_valid(merge_res_valid),
      .merge_res_take (merge_res_take),
      .merge_owner    (merge_owner),
      .merge_query    (merge_query),
      .window_need    (window_need),
      .granted        (granted),
      .requested      (requested),
      .refused        (window_refused),
      .no_donor       (window_no_donor),
      .donor_class    (window_near),
      .merge_window   (merge_window),
      .merge_granted  (merge_granted),
      .merge_requested(merge_requested),
      .window_busy    (window_busy)
  );

  // A picked result or split is charged to the credit and queue counts a
  // cycle after its pick, to keep the pick out of the counters' input path.
  // The charges still pending are taken off here. A popped entry is freed a
  // cycle late, so the output unit's ready reaches only the queue.
  assign res_space = ((reserved + RESV_W'(charge_pending) + RESV_W'(split_pending))
                      < RESV_W'(RES_QUEUE));

  // A held window credit is spent first, also by a chunk that has become the
  // head. A context with a request out takes no head credit, so it never ends
  // its chunk while a grant may still arrive.
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      credit_ok[q] = credit[q] > CREDIT_W'(charge_pending && !charge_window
                                           && (charge_query == QID_W'(q)));
    end
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      credit_ready[c] = granted[c]
                      ? !(charge_pending && charge_window && (charge_ctx == CTX_W'(c)))
                      : (!window_need[c] && !requested[c] && credit_ok[query[c]]);
      window_short[c] = (window_need[c] || requested[c]) && !granted[c];
    end
  end

  // ==========================================================================
  // Counts, two registered 32-bit halves
  // ==========================================================================
  logic             c1_valid;
  logic [CTX_W-1:0] c1_ctx;
  logic [KEY_W-1:0] c1_inc;
  logic             c2_valid;
  logic [CTX_W-1:0] c2_ctx;
  logic [  KEY_W:0] c1_sum;

  assign c1_sum = {1'b0, count_lo[c1_ctx]} + {1'b0, c1_inc};
  assign merge_cnt_take = merge_cnt_valid && !(wb_r.valid && wb_r.count_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c1_valid <= (wb_r.valid && wb_r.count_valid && !wb_kill) || merge_cnt_take;
      c2_valid <= c1_valid && c1_sum[KEY_W];
    end
  end

  always_ff @(posedge clk) begin
    c1_ctx <= merge_cnt_take ? merge_owner : wb_r.ctx;
    c1_inc <= merge_cnt_take ? merge_cnt_inc : KEY_W'(wb_r.count_inc);
    c2_ctx <= c1_ctx;
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      if (alloc_sel[c] || copy_sel[c]) begin
        count_lo[c] <= '0;
        count_hi[c] <= '0;
      end else if (wb_r.valid && (wb_r.ctx == CTX_W'(c)) && wb_r.res_valid
                   && (wb_r.res.kind == RES_GROUP)) begin
        count_lo[c] <= '0;
        count_hi[c] <= '0;
      end else begin
        if (c1_valid && (c1_ctx == CTX_W'(c))) count_lo[c] <= c1_sum[KEY_W-1:0];
        if (c2_valid && (c2_ctx == CTX_W'(c))) count_hi[c] <= count_hi[c] + KEY_W'(1);
      end
    end
  end

  // ==========================================================================
  // Credits and result queue
  // ==========================================================================
  logic    res_push;
  logic    res_push_wb;
  result_t res_in;
  logic    res_pop;
  // Reservations bound the queue, so its ready and count are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    res_in_ready;
  logic [$clog2(RES_QUEUE+1)-1:0] res_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    res_drop;
  logic    credit_take;

  logic    split_share;
  logic    split_bad;
  logic    group_empty;
  logic    split_take;

  assign credit_take = loc_go && ((op[loc_ctx] == OP_EMIT)
                                 || (op[loc_ctx] == OP_FINISH)
                                 || (op[loc_ctx] == OP_GROUP));
  assign split_take = inj_go && (inj_op == OP_SPLIT);

  // A split below the root shares the donor's root key. Without a group slot
  // to put it in, the split is refused.
  assign split_share = (wb_r.res.kind == RES_SPLIT) && (wb_r.hand.depth != '0)
                    && (qry[query[wb_r.ctx]].form == FORM_GROUPED);
  assign split_bad = split_share && !grp_valid[wb_r.ctx] && !split_req.group_valid;
  assign group_empty = (wb_r.res.kind == RES_GROUP) && !grp_valid[wb_r.ctx]
                    && (count_lo[wb_r.ctx] == '0) && (count_hi[wb_r.ctx] == '0);
  assign res_push_wb = wb_r.valid && wb_r.res_valid && !wb_kill && !split_bad && !group_empty;

  // The engine's block takes its credit and queue entry as it is pushed. Local
  // EMIT, FINISH and GROUP picks and split picks wait while it holds a credit,
  // so no two of them take the last credit or queue entry in one cycle.
  // The owner's flags are registered copies, and the owner is fixed for a
  // whole merge.
  assign merge_kind = merge_granted || merge_window;
  assign merge_claim    = merge_res_valid
                       && (merge_granted
                           || (!merge_window && !merge_requested && credit_ok[merge_query]));
  assign merge_res_take = merge_claim && res_space && !res_push_wb;
  assign res_push = res_push_wb || merge_res_take;
  // A refused split gives back the queue entry that it held.
  assign res_drop = wb_r.valid && ((wb_r.res_valid && (wb_kill || split_bad || group_empty))
                                   || (wb_r.split_done && !wb_r.res_valid));
  assign res_pop = result.valid && result.ready;
  assign give_back = wb_r.valid && wb_r.res_valid && group_empty;

  assign split_push = res_push_wb && (wb_r.res.kind == RES_SPLIT);
  assign split_group_valid = split_share;
  assign split_group = grp_valid[wb_r.ctx] ? grp[wb_r.ctx] : split_req.group;
  assign split_group_used = split_share && !grp_valid[wb_r.ctx];

  always_comb begin
    res_in        = wb_r.res;
    res_in.query  = query[wb_r.ctx];
    res_in.epoch  = epoch[wb_r.ctx];
    res_in.chunk  = chunk[wb_r.ctx];
    res_in.window = window_taken[wb_r.ctx] && (wb_r.res.kind != RES_SPLIT);
    if ((wb_r.res.kind == RES_FINISH) && (qry[query[wb_r.ctx]].form == FORM_COUNT)) begin
      res_in.count = {count_hi[wb_r.ctx], count_lo[wb_r.ctx]};
    end
    if (wb_r.res.kind == RES_GROUP) begin
      res_in.count       = {count_hi[wb_r.ctx], count_lo[wb_r.ctx]};
      res_in.group_valid = grp_valid[wb_r.ctx];
      res_in.group_first = grp_first[wb_r.ctx];
      res_in.group       = grp[wb_r.ctx];
    end
    if (wb_r.res.kind == RES_SPLIT) begin
      res_in.new_chunk   = split_req.chunk;
      res_in.group_valid = split_group_valid;
      res_in.group       = split_group;
    end
    if (!res_push_wb) begin
      res_in        = merge_res;
      res_in.query  = query[merge_owner];
      res_in.epoch  = epoch[merge_owner];
      res_in.chunk  = chunk[merge_owner];
      res_in.window = merge_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_pending <= 1'b0;
      split_pending  <= 1'b0;
      pop_pending    <= 1'b0;
    end else begin
      charge_pending <= credit_take;
      split_pending  <= split_take;
      pop_pending    <= res_pop;
    end
  end

  always_ff @(posedge clk) begin
    pop_query <= result.result.query;
  end

  always_ff @(posedge clk) begin
    charge_query  <= query[loc_ctx];
    charge_window <= granted[loc_ctx];
    charge_ctx    <= loc_ctx;
    // Kept from the registered charge, because write-back reads it eight or
    // more cycles after the pick.
    if (charge_pending) window_taken[charge_ctx] <= charge_window;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      for (int q = 0; q < QUERIES; q++) credit[q] <= CREDIT_W'(RESULT_CREDITS);
    end else begin
      reserved <= reserved + RESV_W'(charge_pending) + RESV_W'(split_pending)
                + RESV_W'(merge_res_take) - RESV_W'(pop_pending) - RESV_W'(res_drop);
      for (int q = 0; q < QUERIES; q++) begin
        if (!active[q]) begin
          credit[q] <= CREDIT_W'(RESULT_CREDITS);
        end else begin
          credit[q] <= credit[q]
                     - CREDIT_W'(charge_pending && !charge_window && (charge_query == QID_W'(q)))
                     - CREDIT_W'(merge_res_take && !merge_kind && (merge_query == QID_W'(q)))
                     + CREDIT_W'(result.credit_valid && (result.credit_query == QID_W'(q)))
                     + CREDIT_W'(give_back && !window_taken[wb_r.ctx]
                                 && (query[wb_r.ctx] == QID_W'(q)));
        end
      end
    end
  end

  // Shared root key of each context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grp_valid <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        if (alloc_sel[c]) begin
          grp_valid[c] <= 1'b0;
        end else if (copy_sel[c]) begin
          grp_valid[c] <= copy_group_valid;
          grp_first[c] <= 1'b0;
          grp[c]       <= copy_group;
        end else if (beat_keep && (fill_ctx == CTX_W'(c)) && (beat_in.kind == BEAT_HEAD)) begin
          grp_valid[c] <= beat_head.group_valid;
          grp_first[c] <= 1'b0;
          grp[c]       <= beat_head.group;
        end else begin
          if (split_push && (wb_r.ctx == CTX_W'(c)) && split_group_used) begin
            grp_valid[c] <= 1'b1;
            grp_first[c] <= 1'b1;
            grp[c]       <= split_req.group;
          end
          if (res_push_wb && (wb_r.ctx == CTX_W'(c)) && (wb_r.res.kind == RES_GROUP)) begin
            grp_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  // The queue never refuses a push, because every message holds a
  // reservation from the moment its operation is picked.
  tg_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(RES_QUEUE)
  ) u_res_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (res_push),
      .in_ready (res_in_ready),
      .in_data  (res_in),
      .out_valid(result.valid),
      .out_ready(result.ready),
      .out_data (result.result),
      .count    (res_count)
  );

  // Queued messages per query, for quiet
  logic [QUERIES-1:0][RESV_W-1:0] queued;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) res_queued[q] = (queued[q] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        queued[q] <= queued[q] + RESV_W'(res_push && (res_in.query == QID_W'(q)))
                   - RESV_W'(pop_pending && (pop_query == QID_W'(q)));
      end
    end
  end

endmodule
