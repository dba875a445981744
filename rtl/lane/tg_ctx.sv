// ============================================================================
// tg_ctx.sv : Context summaries, scheduler, line issue and results
// ============================================================================

module tg_ctx
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  query_t           [QUERIES-1:0] qry,
           tg_ctl_if.unit                  ctl,
           tg_work_if.lane                 work,
           tg_line_if.lane                 line,
           tg_result_if.lane               result,
           tg_err_if.src                   err,
    output logic             [QUERIES-1:0] quiet,
    output logic             [QUERIES-1:0] waiting,
    output logic                           step_valid,
    output step_t                          step,
    input  wb_t                            wb,

    // Merge stream engine
    input  logic                   merge_res_valid,
    input  result_t                merge_res,
    output logic                   merge_res_take,
    input  logic                   merge_cnt_valid,
    input  logic       [KEY_W-1:0] merge_cnt_inc,
    output logic                   merge_cnt_take,
    input  logic       [CTX_W-1:0] merge_owner,
    input  logic       [QID_W-1:0] merge_query,
    input  logic                   merge_ret_valid,
    input  merge_ret_t             merge_ret,
    output logic                   merge_ret_take,
    output logic                   merge_go_valid,
    output logic                   merge_go,
    output logic                   merge_owner_idle,

    // split unit
    output logic       [CTX_PER_LANE-1:0]              ctx_run,
    output logic       [CTX_PER_LANE-1:0][  QID_W-1:0] ctx_query,
    output logic       [CTX_PER_LANE-1:0][EPOCH_W-1:0] ctx_epoch,
    output logic       [CTX_PER_LANE-1:0][LEVEL_W-1:0] ctx_depth,
    output logic       [CTX_PER_LANE-1:0]              ctx_alloc,
    output logic       [CTX_PER_LANE-1:0]              ctx_between,
    output logic       [CTX_PER_LANE-1:0][        1:0] ctx_near,
    input  logic       [CTX_PER_LANE-1:0]              split_hold,
    input  logic                                       inj_valid,
    input  logic       [       CTX_W-1:0]              inj_ctx,
    input  op_e                                        inj_op,
    input  logic       [     LEVEL_W-1:0]              inj_depth,
    input  logic       [      OPEN_W-1:0]              inj_sub,
    input  beat_kind_e                                 inj_beat,
    output logic                                       inj_go,
    output wb_t                                        wb_out,
    output logic                                       split_push,
    output logic                                       split_group_valid,
    output logic       [     GROUP_W-1:0]              split_group,
    output logic                                       split_group_used,
    input  split_req_t                                 split_req,
    input  logic                                       release_valid,
    input  logic       [       CTX_W-1:0]              donor,
    input  logic       [     QUERIES-1:0]              split_busy,
    input  logic                                       copy_take,
    input  logic                                       copy_group_valid,
    input  logic       [     GROUP_W-1:0]              copy_group
);

  // ==========================================================================
  // Context summaries
  // ==========================================================================
  ctx_state_e [CTX_PER_LANE-1:0]                  state;
  op_e        [CTX_PER_LANE-1:0]                  op;
  logic       [CTX_PER_LANE-1:0][    LEVEL_W-1:0] depth;
  logic       [CTX_PER_LANE-1:0][     OPEN_W-1:0] sub;
  logic       [CTX_PER_LANE-1:0][      QID_W-1:0] query;
  logic       [CTX_PER_LANE-1:0][    EPOCH_W-1:0] epoch;
  logic       [CTX_PER_LANE-1:0][    CHUNK_W-1:0] chunk;
  logic       [CTX_PER_LANE-1:0]                  local_rdy;
  logic       [CTX_PER_LANE-1:0]                  in_pipe;
  logic       [CTX_PER_LANE-1:0][            1:0] need;
  logic       [CTX_PER_LANE-1:0][            1:0] issued;
  logic       [CTX_PER_LANE-1:0][            1:0] got;
  logic       [CTX_PER_LANE-1:0]                  memerr;
  logic       [CTX_PER_LANE-1:0]                  memerr_half;
  logic       [CTX_PER_LANE-1:0]                  pair;
  logic       [CTX_PER_LANE-1:0]                  word;
  logic       [CTX_PER_LANE-1:0]                  stored;
  logic       [CTX_PER_LANE-1:0]                  merging;
  logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] line_a;
  logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] line_b;
  logic       [CTX_PER_LANE-1:0]                  held;
  logic       [CTX_PER_LANE-1:0]                  filling;
  logic       [CTX_PER_LANE-1:0]                  copying;

  // ==========================================================================
  // Pickers, work intake and line issue
  // ==========================================================================
  logic       [CTX_PER_LANE-1:0]                  killed;
  logic       [CTX_PER_LANE-1:0]                  quiescent;
  logic                                           loc_go;
  logic       [       CTX_W-1:0]                  loc_ctx;
  logic       [CTX_PER_LANE-1:0]                  loc_hot;
  logic                                           i1_take;
  logic       [       CTX_W-1:0]                  i1_ctx;
  logic       [CTX_PER_LANE-1:0]                  i1_hot;
  logic                                           i1_half;
  logic                                           intake_valid;
  logic                                           intake_wait;
  // The owner fields and the split flag of the item are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  work_t                                          intake_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [CTX_PER_LANE-1:0]                  alloc_sel;
  logic       [CTX_PER_LANE-1:0]                  copy_sel;
  logic       [CTX_PER_LANE-1:0]                  hold_out;
  logic                                           beat_keep;
  hand_beat_t                                     beat_in;
  logic                                           fill_busy;
  logic       [       CTX_W-1:0]                  fill_ctx;
  logic       [       QID_W-1:0]                  fill_query;
  logic                                           slot_valid;
  logic       [       CTX_W-1:0]                  slot_ctx;
  logic       [       CTX_W-1:0]                  slot_dest;
  logic                                           slot_start;
  logic                                           slot_force;
  op_e                                            slot_op;
  logic       [     LEVEL_W-1:0]                  slot_depth;
  logic       [      OPEN_W-1:0]                  slot_sub;
  beat_kind_e                                     slot_beat;
  logic       [SPLIT_BEAT_W-1:0]                  slot_data;
  work_t                                          slot_work;
  logic       [CTX_PER_LANE-1:0]                  credit_ready;
  logic       [CTX_PER_LANE-1:0]                  window_short;
  logic       [CTX_PER_LANE-1:0]                  window_refused;
  logic       [CTX_PER_LANE-1:0]                  window_no_donor;
  logic       [CTX_PER_LANE-1:0]                  ctx_idle;
  logic       [CTX_PER_LANE-1:0]                  ctx_wait;
  logic                                           res_space;
  logic                                           merge_claim;
  logic                                           rsp_valid;
  line_rsp_t                                      rsp;
  unpack_t                                        rsp_dec;
  logic                                           rsp_busy;
  logic       [CTX_PER_LANE-1:0]                  packed_read;

  tg_ctx_sched u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl         (ctl),
      .work        (work),
      .line        (line),
      .rsp_busy    (rsp_busy),
      .state       (state),
      .op          (op),
      .query       (query),
      .local_rdy   (local_rdy),
      .in_pipe     (in_pipe),
      .split_hold  (hold_out),
      .need        (need),
      .issued      (issued),
      .got         (got),
      .pair        (pair),
      .merging     (merging),
      .line_a      (line_a),
      .line_b      (line_b),
      .credit_ready(credit_ready),
      .res_space   (res_space),
      .merge_claim (merge_claim),
      .inj_valid   (inj_valid),
      .inj_ctx     (inj_ctx),
      .inj_op      (inj_op),
      .inj_depth   (inj_depth),
      .inj_sub     (inj_sub),
      .inj_beat    (inj_beat),
      .inj_go      (inj_go),
      .killed      (killed),
      .quiescent   (quiescent),
      .loc_go      (loc_go),
      .loc_ctx     (loc_ctx),
      .loc_hot     (loc_hot),
      .i1_take     (i1_take),
      .i1_ctx      (i1_ctx),
      .i1_hot      (i1_hot),
      .i1_half     (i1_half),
      .intake_valid(intake_valid),
      .intake_wait (intake_wait),
      .intake_item (intake_item),
      .alloc_sel   (alloc_sel),
      .beat_keep   (beat_keep),
      .beat_in     (beat_in),
      .fill_busy   (fill_busy),
      .fill_ctx    (fill_ctx),
      .fill_query  (fill_query),
      .copy_take   (copy_take),
      .copy_sel    (copy_sel),
      .slot_valid  (slot_valid),
      .slot_ctx    (slot_ctx),
      .slot_dest   (slot_dest),
      .slot_start  (slot_start),
      .slot_force  (slot_force),
      .slot_op     (slot_op),
      .slot_depth  (slot_depth),
      .slot_sub    (slot_sub),
      .slot_beat   (slot_beat),
      .slot_data   (slot_data),
      .slot_work   (slot_work)
  );

  // ==========================================================================
  // Packed line decode
  // ==========================================================================
  // Each context's decode request is written with its next operation, from
  // the registered write-back below.
  wb_t  wb_r;

  tg_ctx_decode u_decode (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsp_valid  (line.rsp_valid),
      .rsp        (line.rsp),
      .req_write  (wb_r.valid && !wb_r.keep),
      .req_ctx    (wb_r.ctx),
      .req_data   (wb_r.unpack),
      .packed_read(packed_read),
      .out_valid  (rsp_valid),
      .out_rsp    (rsp),
      .out_dec    (rsp_dec),
      .busy       (rsp_busy)
  );

  // ==========================================================================
  // Response intake
  // ==========================================================================
  logic                     p0_valid;
  logic                     p0_local;
  logic       [  CTX_W-1:0] p0_ctx;
  logic       [  CTX_W-1:0] p0_dest;
  logic                     p0_half;
  rsp_e                     p0_status;
  logic                     p0_start;
  logic                     p0_force;
  op_e                      p0_op;
  logic       [LEVEL_W-1:0] p0_depth;
  logic       [ OPEN_W-1:0] p0_sub;
  beat_kind_e               p0_beat;
  // The chunk and epoch of a work item are kept in the summary at intake.
  /* verilator lint_off UNUSEDSIGNAL */
  work_t                    p0_work;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ LINE_W-1:0] p0_data;
  unpack_t                  p0_dec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
    end else begin
      p0_valid <= rsp_valid || (slot_valid && !rsp_busy);
    end
  end

  always_ff @(posedge clk) begin
    p0_local  <= !rsp_valid;
    p0_ctx    <= rsp_valid ? rsp.tag[LANE_TAG_W-1:1] : slot_ctx;
    p0_dest   <= slot_dest;
    p0_half   <= rsp_valid && rsp.tag[0];
    p0_status <= rsp_valid ? rsp.status : RSP_OK;
    p0_start  <= !rsp_valid && slot_start;
    p0_force  <= !rsp_valid && slot_force;
    p0_op     <= slot_op;
    p0_depth  <= slot_depth;
    p0_sub    <= slot_sub;
    p0_beat   <= slot_beat;
    p0_work   <= slot_work;
    p0_data   <= rsp_valid ? rsp.data : LINE_W'(slot_data);
    p0_dec    <= rsp_dec;
  end

  logic [1:0] p0_got;
  logic       p0_complete;
  logic       p0_retry;
  logic       p0_err;

  always_comb begin
    p0_retry = !p0_local && (p0_status == RSP_RETRY);
    p0_err = !p0_local && (p0_status == RSP_MEMERR);
    p0_got = got[p0_ctx] | (p0_half ? 2'b10 : 2'b01);
    p0_complete = p0_local || (pair[p0_ctx] ? (p0_got == 2'b11) : 1'b1);

    step_valid = p0_valid && !p0_retry;
    step = '0;
    step.ctx = p0_ctx;
    step.dest = p0_dest;
    step.half = p0_half;
    step.partial = !p0_complete;
    step.op = p0_force ? p0_op : op[p0_ctx];
    step.depth = (p0_force && ((p0_op == OP_FILL) || (p0_op == OP_SEND) || (p0_op == OP_COPY)
                               || (p0_op == OP_CUT))) ? p0_depth : depth[p0_ctx];
    step.sub = p0_force ? p0_sub : sub[p0_ctx];
    step.pend = op[p0_ctx];
    step.beat = p0_beat;
    step.query = p0_start ? p0_work.query : query[p0_ctx];
    step.pair = pair[p0_ctx] && !p0_local;
    step.word = word[p0_ctx];
    step.stored = stored[p0_ctx] && p0_local && !p0_start;
    step.memerr = memerr[p0_ctx] || p0_err;
    step.memerr_half = p0_err ? p0_half : memerr_half[p0_ctx];
    step.lo = p0_work.lo;
    step.hi = p0_work.hi;
    step.is_packed = packed_read[p0_ctx];
    step.dec = p0_dec;
    step.data = p0_data;
  end

  // ==========================================================================
  // Write-back apply
  // ==========================================================================
  // The write-back record is registered here, so the next-operation logic of
  // the step datapath ends at a flop inside its own unit.
  logic wb_kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_r.valid <= 1'b0;
    end else begin
      wb_r.valid <= wb.valid;
    end
  end

  always_ff @(posedge clk) begin
    wb_r[$bits(wb_t)-2:0] <= wb[$bits(wb_t)-2:0];
  end

  // A recipient filled within the lane outlives a kill until the donor is released.
  logic [CTX_PER_LANE-1:0] stoppable;

  assign stoppable = killed & ~copying;
  assign wb_kill   = wb_r.valid && stoppable[wb_r.ctx];
  assign hold_out  = split_hold | copying;

  // Line addresses of the next read, added once here so that the issue
  // stage only selects.
  logic [LINE_ADDR_W-1:0] line_next_a;
  logic [LINE_ADDR_W-1:0] line_next_b;

  assign line_next_a = wb_r.base + wb_r.off_a;
  assign line_next_b = wb_r.base + wb_r.off_b;
  assign wb_out  = wb_r;

  // A split holds its donor out of both pickers until the hand-over ends.
  logic       saved_local;
  logic [1:0] saved_need;

  always_ff @(posedge clk) begin
    if (inj_go && (inj_op == OP_SPLIT)) begin
      saved_local <= local_rdy[inj_ctx];
      saved_need  <= need[inj_ctx];
    end
  end

  // A context parked for the merge engine is confirmed, or not, at P6
  assign merge_go_valid   = wb_r.valid && (wb_r.op == OP_MERGE);
  assign merge_go         = !wb_kill && !wb_r.free;
  assign merge_owner_idle = (state[merge_owner] == CTX_IDLE);

  // Pending operations that send a result against a credit
  logic [CTX_PER_LANE-1:0] result_op;

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      result_op[c] = (op[c] == OP_EMIT) || (op[c] == OP_FINISH) || (op[c] == OP_GROUP);
      // A context taken for a split in the cycle that it starts to wait
      // spends one cycle in WAIT with its operation in flight, which is not
      // counted as waiting.
      ctx_wait[c]  = (state[c] == CTX_WAIT) && local_rdy[c];
      ctx_idle[c]  = (state[c] == CTX_IDLE);
    end
  end
  assign merge_ret_take = merge_ret_valid && !(wb_r.valid && wb_r.err_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        state[c]     <= CTX_IDLE;
        op[c]        <= OP_START;
        depth[c]     <= '0;
        local_rdy[c] <= 1'b0;
        in_pipe[c]   <= 1'b0;
        need[c]      <= 2'b00;
        issued[c]    <= 2'b00;
        got[c]       <= 2'b00;
        memerr[c]    <= 1'b0;
        word[c]      <= 1'b0;
        stored[c]    <= 1'b0;
        merging[c]   <= 1'b0;
        held[c]      <= 1'b0;
        filling[c]   <= 1'b0;
        copying[c]   <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        // window wait
        if ((state[c] == CTX_RUN) && result_op[c] && local_rdy[c] && !in_pipe[c]
            && window_short[c]) begin
          state[c] <= CTX_WAIT;
        end
        if ((state[c] == CTX_WAIT) && (!window_short[c] || !local_rdy[c])) begin
          state[c] <= CTX_RUN;
        end

        // issue, one cycle after the pick
        if (i1_take && (i1_ctx == CTX_W'(c))) begin
          need[c][i1_half]   <= 1'b0;
          issued[c][i1_half] <= 1'b1;
        end
        if (loc_go && loc_hot[c]) begin
          local_rdy[c] <= 1'b0;
          in_pipe[c]   <= 1'b1;
        end
        if (inj_go && (inj_op == OP_SPLIT) && (inj_ctx == CTX_W'(c))) begin
          local_rdy[c] <= 1'b0;
          need[c]      <= 2'b00;
          in_pipe[c]   <= 1'b1;
          held[c]      <= 1'b1;
        end
        if (beat_keep && (fill_ctx == CTX_W'(c))) in_pipe[c] <= 1'b1;
        if (release_valid && (donor == CTX_W'(c)) && held[c]) begin
          local_rdy[c] <= saved_local;
          need[c]      <= saved_need;
          held[c]      <= 1'b0;
        end

        // responses
        if (p0_valid && !p0_local && (p0_ctx == CTX_W'(c))) begin
          issued[c][p0_half] <= 1'b0;
          if (p0_retry) begin
            need[c][p0_half] <= 1'b1;
          end else if (p0_complete) begin
            got[c]     <= 2'b00;
            memerr[c]  <= 1'b0;
            in_pipe[c] <= 1'b1;
          end else begin
            got[c] <= p0_got;
            if (p0_err) begin
              memerr[c]      <= 1'b1;
              memerr_half[c] <= p0_half;
            end
          end
        end

        // write-back
        if (wb_r.valid && (wb_r.ctx == CTX_W'(c)) && wb_r.keep) begin
          in_pipe[c] <= 1'b0;
        end else if (wb_r.valid && (wb_r.ctx == CTX_W'(c))) begin
          in_pipe[c] <= 1'b0;
          filling[c] <= 1'b0;
          op[c]      <= wb_r.op;
          depth[c]   <= wb_r.depth;
          sub[c]     <= wb_r.sub;
          line_a[c]  <= line_next_a;
          line_b[c]  <= line_next_b;
          pair[c]    <= wb_r.pair && !wb_r.local_op;
          word[c]    <= wb_r.word;
          stored[c]  <= wb_r.stored && wb_r.local_op;
          if (wb_r.free || wb_kill) begin
            state[c] <= CTX_IDLE;
          end else if (wb_r.local_op) begin
            local_rdy[c] <= 1'b1;
          end else if (wb_r.op == OP_MERGE) begin
            merging[c] <= 1'b1;
          end else begin
            need[c] <= wb_r.pair ? 2'b11 : 2'b01;
          end
        end

        // return from the merge engine
        if (merge_ret_take && (merge_ret.ctx == CTX_W'(c))) begin
          merging[c] <= 1'b0;
          if (merge_ret.kind == MRET_RESUME) begin
            op[c]        <= OP_MRET;
            local_rdy[c] <= 1'b1;
          end else begin
            state[c] <= CTX_IDLE;
          end
        end

        // stop a killed context that has nothing in flight
        // No pick of this cycle can name it, because the local, fill and split
        // picks all pass over a killed context and a send names a held donor.
        // Leaving the picks out keeps the split unit's kill input off this path.
        if ((state[c] != CTX_IDLE) && stoppable[c] && quiescent[c] && !held[c]) begin
          state[c]     <= CTX_IDLE;
          local_rdy[c] <= 1'b0;
          need[c]      <= 2'b00;
          got[c]       <= 2'b00;
          memerr[c]    <= 1'b0;
          filling[c]   <= 1'b0;
        end

        // allocate
        if (alloc_sel[c]) begin
          stored[c]    <= 1'b0;
          merging[c]   <= 1'b0;
          op[c]        <= intake_item.split ? OP_FILL : OP_START;
          depth[c]     <= '0;
          state[c]     <= CTX_RUN;
          in_pipe[c]   <= !intake_item.split;
          local_rdy[c] <= 1'b0;
          need[c]      <= 2'b00;
          got[c]       <= 2'b00;
          memerr[c]    <= 1'b0;
          held[c]      <= 1'b0;
          filling[c]   <= intake_item.split;
        end

        // recipient within the lane, written by COPY
        if (release_valid) copying[c] <= 1'b0;
        if (copy_sel[c]) begin
          stored[c]    <= 1'b0;
          merging[c]   <= 1'b0;
          op[c]        <= OP_COPY;
          depth[c]     <= '0;
          state[c]     <= CTX_RUN;
          in_pipe[c]   <= 1'b0;
          local_rdy[c] <= 1'b0;
          need[c]      <= 2'b00;
          got[c]       <= 2'b00;
          memerr[c]    <= 1'b0;
          held[c]      <= 1'b0;
          filling[c]   <= 1'b0;
          copying[c]   <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      if (alloc_sel[c]) begin
        query[c] <= intake_item.query;
        epoch[c] <= intake_item.epoch;
        chunk[c] <= intake_item.chunk;
      end else if (copy_sel[c]) begin
        query[c] <= split_req.query;
        epoch[c] <= split_req.epoch;
        chunk[c] <= split_req.chunk;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      // A context in a merge, or with its return pending, is never a donor,
      // because its leaf frame lags the engine's positions. Neither is one
      // with a window request out, or one that waits after a refusal.
      ctx_run[c]   = (state[c] != CTX_IDLE) && !held[c] && !filling[c] && !copying[c] && !merging[c]
                  && (op[c] != OP_MRET) && (op[c] != OP_FINISH) && !window_no_donor[c]
                  && !((state[c] == CTX_WAIT) && window_refused[c]);
      ctx_alloc[c] = alloc_sel[c] || copy_sel[c];
      // Between operations: nothing issued, returned or in the pipeline. A half
      // picked at I0 still shows in need while it is in I1, so that is excluded.
      ctx_between[c] = ctx_run[c] && !killed[c] && !in_pipe[c] && (issued[c] == 2'b00)
                    && (got[c] == 2'b00) && !(i1_take && i1_hot[c])
                    && (local_rdy[c] || (need[c] == (pair[c] ? 2'b11 : 2'b01)));
    end
    ctx_query = query;
    ctx_epoch = epoch;
    ctx_depth = depth;
  end

  // ==========================================================================
  // Counts, credits and result queue
  // ==========================================================================
  logic [QUERIES-1:0] res_queued;
  logic [QUERIES-1:0] window_busy;

  tg_ctx_res u_res (
      .clk              (clk),
      .rst_n            (rst_n),
      .qry              (qry),
      .active           (ctl.active),
      .result           (result),
      .ctx_idle         (ctx_idle),
      .ctx_wait         (ctx_wait),
      .killed           (killed),
      .op               (op),
      .query            (query),
      .epoch            (epoch),
      .chunk            (chunk),
      .loc_go           (loc_go),
      .loc_ctx          (loc_ctx),
      .inj_go           (inj_go),
      .inj_op           (inj_op),
      .alloc_sel        (alloc_sel),
      .copy_sel         (copy_sel),
      .copy_group_valid (copy_group_valid),
      .copy_group       (copy_group),
      .beat_keep        (beat_keep),
      .fill_ctx         (fill_ctx),
      .beat_in          (beat_in),
      .wb_r             (wb_r),
      .wb_kill          (wb_kill),
      .merge_res_valid  (merge_res_valid),
      .merge_res        (merge_res),
      .merge_res_take   (merge_res_take),
      .merge_cnt_valid  (merge_cnt_valid),
      .merge_cnt_inc    (merge_cnt_inc),
      .merge_cnt_take   (merge_cnt_take),
      .merge_owner      (merge_owner),
      .merge_query      (merge_query),
      .split_req        (split_req),
      .split_push       (split_push),
      .split_group_valid(split_group_valid),
      .split_group      (split_group),
      .split_group_used (split_group_used),
      .credit_ready     (credit_ready),
      .window_short     (window_short),
      .window_refused   (window_refused),
      .window_no_donor  (window_no_donor),
      .window_near      (ctx_near),
      .res_space        (res_space),
      .merge_claim      (merge_claim),
      .res_queued       (res_queued),
      .window_busy      (window_busy)
  );

  // ==========================================================================
  // Errors, status outputs
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
    end else begin
      err.valid <= (wb_r.valid && wb_r.err_valid && !wb_kill)
                || (merge_ret_take && (merge_ret.kind == MRET_ERROR) && !killed[merge_ret.ctx]);
    end
  end

  always_ff @(posedge clk) begin
    if (wb_r.valid && wb_r.err_valid) begin
      err.ev.query <= query[wb_r.ctx];
      err.ev.code  <= wb_r.err_code;
      err.ev.addr  <= {wb_r.err_half ? line_b[wb_r.ctx] : line_a[wb_r.ctx], 6'b0};
    end else begin
      err.ev.query <= query[merge_ret.ctx];
      err.ev.code  <= merge_ret.code;
      err.ev.addr  <= merge_ret.addr;
    end
  end

  logic [CTX_CNT_W-1:0] idle_count;
  logic                 item_take;
  logic                 item_held;

  always_comb begin
    idle_count = '0;
    for (int c = 0; c < CTX_PER_LANE; c++) idle_count += CTX_CNT_W'(state[c] == CTX_IDLE);
  end

  // Items counted busy
  assign item_take = work.item_valid && work.item_ready;
  assign item_held = intake_wait || (|alloc_sel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work.idle    <= '0;
      work.busy    <= 1'b0;
      work.holding <= '0;
      waiting      <= '0;
      quiet        <= '1;
    end else begin
      // An item counts as a busy context from the cycle after it is taken,
      // while it waits in the intake register, as the dispatcher's reserve
      // accounting expects. A recipient filled within the lane counts as idle
      // until its donor is released, because the dispatcher holds it reserved
      // until the reply.
      work.idle <= idle_count - CTX_CNT_W'(item_take) - CTX_CNT_W'(intake_wait)
                 - CTX_CNT_W'(|alloc_sel) + CTX_CNT_W'(|copying);
      work.busy <= (idle_count != CTX_CNT_W'(CTX_PER_LANE));
      for (int q = 0; q < QUERIES; q++) begin
        logic holds;
        logic waits;
        holds = 1'b0;
        waits = 1'b0;
        // One query compare per context, shared by holding and waiting. A
        // context taken as a split donor as it enters WAIT counts as waiting.
        for (int c = 0; c < CTX_PER_LANE; c++) begin
          logic of_query;
          of_query = (query[c] == QID_W'(q));
          holds |= of_query && (state[c] != CTX_IDLE);
          waits |= of_query && (state[c] == CTX_WAIT);
        end
        // Holding reads the same contexts and items as idle, because the
        // dispatcher's reserve relies on both moving in the same cycle.
        work.holding[q] <= holds || (item_take && (work.item.query == QID_W'(q)))
                        || (item_held && (intake_item.query == QID_W'(q)));
        waiting[q] <= waits;
        quiet[q] <= !holds && !res_queued[q] && !window_busy[q]
                 && !(work.item_valid && work.item_ready && (work.item.query == QID_W'(q)))
                 && !(intake_valid && (intake_item.query == QID_W'(q)))
                 && !split_busy[q] && !(fill_busy && (fill_query == QID_W'(q)));
      end
    end
  end

endmodule
