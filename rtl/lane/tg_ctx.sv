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
    output logic                           step_valid,
    output step_t                          step,
    input  wb_t                            wb,

    // Merge stream engine
    input  logic                           merge_res_valid,
    input  result_t                        merge_res,
    output logic                           merge_res_take,
    input  logic                           merge_cnt_valid,
    input  logic             [  KEY_W-1:0] merge_cnt_inc,
    output logic                           merge_cnt_take,
    input  logic             [  CTX_W-1:0] merge_owner,
    input  logic             [  QID_W-1:0] merge_query,
    input  logic                           merge_ret_valid,
    input  merge_ret_t                     merge_ret,
    output logic                           merge_ret_take,
    output logic                           merge_go_valid,
    output logic                           merge_go,
    output logic                           merge_owner_idle,

    // split unit
    output logic       [CTX_PER_LANE-1:0]              ctx_run,
    output logic       [CTX_PER_LANE-1:0][  QID_W-1:0] ctx_query,
    output logic       [CTX_PER_LANE-1:0][EPOCH_W-1:0] ctx_epoch,
    output logic       [CTX_PER_LANE-1:0][LEVEL_W-1:0] ctx_depth,
    output logic       [CTX_PER_LANE-1:0]              ctx_alloc,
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
    // Only the new chunk and the reserved group of a request are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  split_req_t                                 split_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       release_valid,
    input  logic       [       CTX_W-1:0]              donor,
    input  logic       [     QUERIES-1:0]              split_busy
);

  localparam int CREDIT_W = $clog2(RESULT_CREDITS + 1);
  localparam int RESV_W = $clog2(RES_QUEUE + 1);

  typedef enum logic {
    CTX_IDLE = 1'b0,
    CTX_RUN  = 1'b1
  } ctx_state_e;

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
  logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] base;
  logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] off_a;
  logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] off_b;
  logic       [CTX_PER_LANE-1:0][      KEY_W-1:0] count_lo;
  logic       [CTX_PER_LANE-1:0][      KEY_W-1:0] count_hi;
  logic       [CTX_PER_LANE-1:0]                  held;
  logic       [CTX_PER_LANE-1:0]                  filling;
  logic       [CTX_PER_LANE-1:0]                  grp_valid;
  logic       [CTX_PER_LANE-1:0]                  grp_first;
  logic       [CTX_PER_LANE-1:0][    GROUP_W-1:0] grp;

  // ==========================================================================
  // Round-robin pickers
  // ==========================================================================
  function automatic logic [CTX_W:0] pick(input logic [CTX_PER_LANE-1:0] ready,
                                          input logic [CTX_W-1:0] after);
    logic [CTX_W:0] found;
    found = '0;
    for (int k = CTX_PER_LANE - 1; k >= 0; k--) begin
      logic [CTX_W-1:0] index;
      index = after + CTX_W'(1) + CTX_W'(k);
      if (ready[index]) found = {1'b1, index};
    end
    return found;
  endfunction

  logic [     QUERIES-1:0][CREDIT_W-1:0] credit;
  logic [      RESV_W-1:0]               reserved;
  logic                                  res_space;
  logic [     QUERIES-1:0]               credit_ok;
  logic                                  charge_pending;
  logic [       QID_W-1:0]               charge_query;

  logic                                  merge_claim;
  logic [CTX_PER_LANE-1:0]               mem_ready;
  logic [CTX_PER_LANE-1:0]               loc_ready;
  logic [CTX_PER_LANE-1:0]               quiescent;
  logic [CTX_PER_LANE-1:0]               fresh;

  // A picked result is charged to the credit and queue counts a cycle after
  // its pick, to keep the pick out of the counters' input path. The charge
  // still pending is taken off here.
  assign res_space = ((reserved + RESV_W'(charge_pending)) < RESV_W'(RES_QUEUE));

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      credit_ok[q] = credit[q] > CREDIT_W'(charge_pending && (charge_query == QID_W'(q)));
    end
  end

  // Kill per context
  // The kill is registered per context so that it reaches the pickers from a
  // flop. Every reaction to it comes one cycle late, as if it rose a cycle later.
  logic [CTX_PER_LANE-1:0] killed;

  // A picked half is cleared from need one cycle after the pick, so the
  // context is held out of the memory pick and counts as busy until then.
  logic             i1_take;
  logic [CTX_W-1:0] i1_ctx;
  logic             i1_half;

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      logic credit_op;
      logic picked;
      credit_op = (op[c] == OP_EMIT) || (op[c] == OP_FINISH) || (op[c] == OP_GROUP);
      picked = i1_take && (i1_ctx == CTX_W'(c));
      // A donor waiting for its split operation issues no line, or the
      // split would rarely find it between operations.
      fresh[c] = (issued[c] == 2'b00) && (got[c] == 2'b00)
              && (local_rdy[c] || (need[c] == (pair[c] ? 2'b11 : 2'b01)));
      mem_ready[c] = (state[c] == CTX_RUN) && (need[c] != 2'b00) && !killed[c] && !picked
                  && !(inj_valid && (inj_op == OP_SPLIT) && (inj_ctx == CTX_W'(c)) && fresh[c]);
      loc_ready[c] = (state[c] == CTX_RUN) && local_rdy[c] && !in_pipe[c] && !killed[c]
                  && (!credit_op || (credit_ok[query[c]] && res_space && !merge_claim));
      quiescent[c] = !in_pipe[c] && (issued[c] == 2'b00) && !picked && !merging[c];
    end
  end

  logic [CTX_W-1:0] mem_last;
  logic [CTX_W-1:0] loc_last;
  logic [  CTX_W:0] mem_pick;
  logic [  CTX_W:0] loc_pick;
  logic             mem_go;

  assign mem_pick = pick(mem_ready, mem_last);
  assign loc_pick = pick(loc_ready, loc_last);

  // ==========================================================================
  // Work intake and local slot
  // ==========================================================================
  logic                          slot_valid;
  logic       [       CTX_W-1:0] slot_ctx;
  logic                          slot_start;
  logic                          slot_force;
  op_e                           slot_op;
  logic       [     LEVEL_W-1:0] slot_depth;
  logic       [      OPEN_W-1:0] slot_sub;
  beat_kind_e                    slot_beat;
  logic       [SPLIT_BEAT_W-1:0] slot_data;
  work_t                         slot_work;
  logic       [         CTX_W:0] idle_pick;
  logic                          item_take;
  logic                          item_keep;
  logic                          loc_go;
  logic                          slot_drain;
  logic       [CTX_PER_LANE-1:0] idle_vec;

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) idle_vec[c] = (state[c] == CTX_IDLE);
  end

  // Work is refused while reset is asserted.
  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // A split item takes a context without the slot, and its beats follow
  // through the slot as fill operations, one in flight.
  logic                   start_keep;
  logic                   fill_busy;
  logic                   fill_drop;
  logic       [CTX_W-1:0] fill_ctx;
  logic       [QID_W-1:0] fill_query;
  logic                   fill_dead;
  logic                   beat_slot;
  logic                   beat_take;
  logic                   beat_keep;
  logic                   slot_free;
  logic                   donor_ready;
  // Only the kind, the depth and the group of a beat are used at intake.
  /* verilator lint_off UNUSEDSIGNAL */
  hand_beat_t             beat_in;
  hand_head_t             beat_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle_pick = pick(idle_vec, '1);
  assign work.item_ready = running && idle_pick[CTX_W] && !slot_valid && !fill_busy;
  assign item_take = work.item_valid && work.item_ready;
  assign item_keep       = item_take && ctl.active[work.item.query] && !ctl.kill[work.item.query]
                        && (ctl.epoch[work.item.query] == work.item.epoch);
  assign start_keep = item_keep && !work.item.split;
  assign slot_drain = slot_valid && !line.rsp_valid;
  assign slot_free = !slot_valid || slot_drain;

  assign fill_dead = (state[fill_ctx] != CTX_RUN) || killed[fill_ctx];
  assign beat_slot = !fill_drop && !fill_dead && !in_pipe[fill_ctx] && slot_free;
  assign work.beat_ready = running && fill_busy && (fill_drop || fill_dead || beat_slot);
  assign beat_take = work.beat_valid && work.beat_ready;
  assign beat_keep = beat_take && beat_slot;
  assign beat_in = hand_beat_t'(work.beat_data);
  assign beat_head = hand_head_t'(beat_in.body);

  assign donor_ready = (state[inj_ctx] == CTX_RUN) && !in_pipe[inj_ctx] && !killed[inj_ctx]
                    && fresh[inj_ctx]
                    && !(i1_take && (i1_ctx == inj_ctx))
                    && !(mem_go && (mem_pick[CTX_W-1:0] == inj_ctx)) && res_space;
  assign inj_go = inj_valid && slot_free && !start_keep && !beat_keep
               && ((inj_op != OP_SPLIT) || donor_ready);
  assign loc_go = loc_pick[CTX_W] && slot_free && !start_keep && !beat_keep && !inj_go;

  // A context taking an item starts unkilled, because query still names the
  // previous owner in that cycle and a kill of that query would stop the new
  // work (a split recipient is quiescent from its first cycle).
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      killed <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        killed[c] <= ctl.kill[query[c]] && !(item_keep && (idle_pick[CTX_W-1:0] == CTX_W'(c)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      loc_last   <= '0;
      fill_busy  <= 1'b0;
      fill_drop  <= 1'b0;
    end else begin
      if (start_keep || beat_keep || inj_go) begin
        slot_valid <= 1'b1;
      end else if (loc_go) begin
        slot_valid <= 1'b1;
        loc_last   <= loc_pick[CTX_W-1:0];
      end else if (slot_drain) begin
        slot_valid <= 1'b0;
      end
      if (item_take && work.item.split) begin
        fill_busy <= 1'b1;
        fill_drop <= !item_keep;
      end else if (beat_take && work.beat_last) begin
        fill_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (item_take) begin
      fill_ctx   <= idle_pick[CTX_W-1:0];
      fill_query <= work.item.query;
    end
    if (start_keep) begin
      slot_ctx   <= idle_pick[CTX_W-1:0];
      slot_start <= 1'b1;
      slot_force <= 1'b1;
      slot_op    <= OP_START;
      slot_work  <= work.item;
    end else if (beat_keep) begin
      slot_ctx   <= fill_ctx;
      slot_start <= 1'b0;
      slot_force <= 1'b1;
      slot_op    <= OP_FILL;
      slot_depth <= beat_in.depth;
      slot_data  <= work.beat_data;
    end else if (inj_go) begin
      slot_ctx   <= inj_ctx;
      slot_start <= 1'b0;
      slot_force <= 1'b1;
      slot_op    <= inj_op;
      slot_depth <= inj_depth;
      slot_sub   <= inj_sub;
      slot_beat  <= inj_beat;
    end else if (loc_go) begin
      slot_ctx   <= loc_pick[CTX_W-1:0];
      slot_start <= 1'b0;
      slot_force <= 1'b0;
    end
  end

  // ==========================================================================
  // Line issue
  // ==========================================================================
  logic issue_adv;
  logic i1_valid;
  logic mem_half;

  assign issue_adv = !line.req_valid || line.req_ready;
  assign mem_go    = mem_pick[CTX_W] && issue_adv;
  assign mem_half  = !need[mem_pick[CTX_W-1:0]][0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i1_valid       <= 1'b0;
      i1_take        <= 1'b0;
      line.req_valid <= 1'b0;
      mem_last       <= '0;
    end else begin
      i1_take <= mem_go;
      if (issue_adv) begin
        i1_valid       <= mem_pick[CTX_W];
        line.req_valid <= i1_valid;
        if (mem_pick[CTX_W]) mem_last <= mem_pick[CTX_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_adv) begin
      i1_ctx         <= mem_pick[CTX_W-1:0];
      i1_half        <= mem_half;
      line.req.line  <= base[i1_ctx] + (i1_half ? off_b[i1_ctx] : off_a[i1_ctx]);
      line.req.query <= query[i1_ctx];
      line.req.tag   <= {i1_ctx, i1_half};
    end
  end

  // ==========================================================================
  // Response intake
  // ==========================================================================
  logic                     p0_valid;
  logic                     p0_local;
  logic       [  CTX_W-1:0] p0_ctx;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
    end else begin
      p0_valid <= line.rsp_valid || slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    p0_local  <= !line.rsp_valid;
    p0_ctx    <= line.rsp_valid ? line.rsp.tag[LANE_TAG_W-1:1] : slot_ctx;
    p0_half   <= line.rsp_valid && line.rsp.tag[0];
    p0_status <= line.rsp_valid ? line.rsp.status : RSP_OK;
    p0_start  <= !line.rsp_valid && slot_start;
    p0_force  <= !line.rsp_valid && slot_force;
    p0_op     <= slot_op;
    p0_depth  <= slot_depth;
    p0_sub    <= slot_sub;
    p0_beat   <= slot_beat;
    p0_work   <= slot_work;
    p0_data   <= line.rsp_valid ? line.rsp.data : LINE_W'(slot_data);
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
    step.half = p0_half;
    step.partial = !p0_complete;
    step.op = p0_force ? p0_op : op[p0_ctx];
    step.depth       = (p0_force && ((p0_op == OP_FILL) || (p0_op == OP_SEND))) ? p0_depth
                                                                        : depth[p0_ctx];
    step.sub         = p0_force ? p0_sub : sub[p0_ctx];
    step.pend        = op[p0_ctx];
    step.beat        = p0_beat;
    step.query       = p0_start ? p0_work.query : query[p0_ctx];
    step.pair        = pair[p0_ctx] && !p0_local;
    step.word        = word[p0_ctx];
    step.stored      = stored[p0_ctx] && p0_local && !p0_start;
    step.memerr      = memerr[p0_ctx] || p0_err;
    step.memerr_half = p0_err ? p0_half : memerr_half[p0_ctx];
    step.lo = p0_work.lo;
    step.hi = p0_work.hi;
    step.data = p0_data;
  end

  // ==========================================================================
  // Write-back apply
  // ==========================================================================
  // The write-back record is registered here, so the next-operation logic of
  // the step datapath ends at a flop inside its own unit.
  wb_t  wb_r;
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

  assign wb_kill = wb_r.valid && killed[wb_r.ctx];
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
  assign merge_ret_take   = merge_ret_valid && !(wb_r.valid && wb_r.err_valid);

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
      end
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        // issue, one cycle after the pick
        if (i1_take && (i1_ctx == CTX_W'(c))) begin
          need[c][i1_half]   <= 1'b0;
          issued[c][i1_half] <= 1'b1;
        end
        if (loc_go && (loc_pick[CTX_W-1:0] == CTX_W'(c))) begin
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
          base[c]    <= wb_r.base;
          off_a[c]   <= wb_r.off_a;
          off_b[c]   <= wb_r.off_b;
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
        if ((state[c] == CTX_RUN) && killed[c] && quiescent[c] && !held[c]
            && !(loc_go && (loc_pick[CTX_W-1:0] == CTX_W'(c)))
            && !(beat_keep && (fill_ctx == CTX_W'(c)))
            && !(inj_go && (inj_ctx == CTX_W'(c)))) begin
          state[c]     <= CTX_IDLE;
          local_rdy[c] <= 1'b0;
          need[c]      <= 2'b00;
          got[c]       <= 2'b00;
          memerr[c]    <= 1'b0;
          filling[c]   <= 1'b0;
        end

        // allocate
        if (item_keep && (idle_pick[CTX_W-1:0] == CTX_W'(c))) begin
          stored[c]    <= 1'b0;
          merging[c]   <= 1'b0;
          op[c]        <= work.item.split ? OP_FILL : OP_START;
          depth[c]     <= '0;
          state[c]     <= CTX_RUN;
          in_pipe[c]   <= !work.item.split;
          local_rdy[c] <= 1'b0;
          need[c]      <= 2'b00;
          got[c]       <= 2'b00;
          memerr[c]    <= 1'b0;
          held[c]      <= 1'b0;
          filling[c]   <= work.item.split;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      if (item_keep && (idle_pick[CTX_W-1:0] == CTX_W'(c))) begin
        query[c] <= work.item.query;
        epoch[c] <= work.item.epoch;
        chunk[c] <= work.item.chunk;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      // A context in a merge, or with its return pending, is never a donor,
      // because its leaf frame lags the engine's positions.
      ctx_run[c]   = (state[c] == CTX_RUN) && !held[c] && !filling[c] && !merging[c]
                  && (op[c] != OP_MRET);
      ctx_alloc[c] = item_keep && (idle_pick[CTX_W-1:0] == CTX_W'(c));
    end
    ctx_query = query;
    ctx_epoch = epoch;
    ctx_depth = depth;
  end

  // ==========================================================================
  // Counts, two registered 32-bit halves
  // ==========================================================================
  logic                 c1_valid;
  logic [    CTX_W-1:0] c1_ctx;
  logic [    KEY_W-1:0] c1_inc;
  logic                 c2_valid;
  logic [    CTX_W-1:0] c2_ctx;
  logic [      KEY_W:0] c1_sum;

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
      if (item_keep && (idle_pick[CTX_W-1:0] == CTX_W'(c))) begin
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

  assign credit_take = loc_go && ((op[loc_pick[CTX_W-1:0]] == OP_EMIT)
                                 || (op[loc_pick[CTX_W-1:0]] == OP_FINISH)
                                 || (op[loc_pick[CTX_W-1:0]] == OP_GROUP));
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
  // EMIT, FINISH and GROUP picks wait while it holds a credit, so the two never
  // take the last credit of a query in one cycle.
  assign merge_claim    = merge_res_valid && credit_ok[merge_query];
  assign merge_res_take = merge_claim && res_space && !res_push_wb && !split_take;
  assign res_push       = res_push_wb || merge_res_take;
  // A refused split gives back the queue entry that it held.
  assign res_drop = wb_r.valid && ((wb_r.res_valid && (wb_kill || split_bad || group_empty))
                                   || (wb_r.split_done && !wb_r.res_valid));
  assign res_pop = result.valid && result.ready;

  assign split_push        = res_push_wb && (wb_r.res.kind == RES_SPLIT);
  assign split_group_valid = split_share;
  assign split_group = grp_valid[wb_r.ctx] ? grp[wb_r.ctx] : split_req.group;
  assign split_group_used = split_share && !grp_valid[wb_r.ctx];

  always_comb begin
    res_in       = wb_r.res;
    res_in.query = query[wb_r.ctx];
    res_in.epoch = epoch[wb_r.ctx];
    res_in.chunk = chunk[wb_r.ctx];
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
      res_in       = merge_res;
      res_in.query = query[merge_owner];
      res_in.epoch = epoch[merge_owner];
      res_in.chunk = chunk[merge_owner];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_pending <= 1'b0;
    end else begin
      charge_pending <= credit_take;
    end
  end

  always_ff @(posedge clk) begin
    charge_query <= query[loc_pick[CTX_W-1:0]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      for (int q = 0; q < QUERIES; q++) credit[q] <= CREDIT_W'(RESULT_CREDITS);
    end else begin
      reserved <= reserved + RESV_W'(charge_pending) + RESV_W'(split_take)
                + RESV_W'(merge_res_take) - RESV_W'(res_pop) - RESV_W'(res_drop);
      for (int q = 0; q < QUERIES; q++) begin
        if (!ctl.active[q]) begin
          credit[q] <= CREDIT_W'(RESULT_CREDITS);
        end else begin
          credit[q] <= credit[q]
                     - CREDIT_W'(charge_pending && (charge_query == QID_W'(q)))
                     - CREDIT_W'(merge_res_take && (merge_query == QID_W'(q)))
                     + CREDIT_W'(result.credit_valid && (result.credit_query == QID_W'(q)))
                     + CREDIT_W'(wb_r.valid && wb_r.res_valid && group_empty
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
        if (item_keep && (idle_pick[CTX_W-1:0] == CTX_W'(c))) begin
          grp_valid[c] <= 1'b0;
        end else if (beat_keep && (fill_ctx == CTX_W'(c)) && (beat_in.kind == BEAT_HEAD)) begin
          grp_valid[c] <= beat_head.group_valid;
          grp_first[c] <= 1'b0;
          grp[c]       <= beat_head.group;
        end else if (split_push && (wb_r.ctx == CTX_W'(c)) && split_group_used) begin
          grp_valid[c] <= 1'b1;
          grp_first[c] <= 1'b1;
          grp[c]       <= split_req.group;
        end else if (res_push_wb && (wb_r.ctx == CTX_W'(c)) && (wb_r.res.kind == RES_GROUP)) begin
          grp_valid[c] <= 1'b0;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        queued[q] <= queued[q] + RESV_W'(res_push && (res_in.query == QID_W'(q)))
                   - RESV_W'(res_pop && (result.result.query == QID_W'(q)));
      end
    end
  end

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
      err.ev.addr  <= {base[wb_r.ctx] + (wb_r.err_half ? off_b[wb_r.ctx] : off_a[wb_r.ctx]), 6'b0};
    end else begin
      err.ev.query <= query[merge_ret.ctx];
      err.ev.code  <= merge_ret.code;
      err.ev.addr  <= merge_ret.addr;
    end
  end

  logic [CTX_CNT_W-1:0] idle_count;

  always_comb begin
    idle_count = '0;
    for (int c = 0; c < CTX_PER_LANE; c++) idle_count += CTX_CNT_W'(state[c] == CTX_IDLE);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work.idle <= '0;
      work.busy <= 1'b0;
      quiet     <= '1;
    end else begin
      // The context that takes an item counts as busy from the next cycle,
      // as the dispatcher's reserve accounting expects.
      work.idle <= idle_count - CTX_CNT_W'(item_keep);
      work.busy <= (idle_count != CTX_CNT_W'(CTX_PER_LANE));
      for (int q = 0; q < QUERIES; q++) begin
        logic holds;
        holds = 1'b0;
        for (int c = 0; c < CTX_PER_LANE; c++) begin
          holds |= (state[c] == CTX_RUN) && (query[c] == QID_W'(q));
        end
        quiet[q] <= !holds && (queued[q] == '0) && !(item_keep && (work.item.query == QID_W'(q)))
                 && !split_busy[q] && !(fill_busy && (fill_query == QID_W'(q)));
      end
    end
  end

endmodule
