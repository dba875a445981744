// ============================================================================
// tg_ctx_sched.sv : Context pickers, work intake and line issue
// ============================================================================

module tg_ctx_sched
  import tg_pkg::*;
  import tg_lane_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          tg_ctl_if.unit  ctl,
          tg_work_if.lane work,
          tg_line_if.lane line,
    input logic           rsp_busy,

    // Context summaries
    input ctx_state_e [CTX_PER_LANE-1:0]                  state,
    input op_e        [CTX_PER_LANE-1:0]                  op,
    input logic       [CTX_PER_LANE-1:0][      QID_W-1:0] query,
    input logic       [CTX_PER_LANE-1:0]                  local_rdy,
    input logic       [CTX_PER_LANE-1:0]                  in_pipe,
    input logic       [CTX_PER_LANE-1:0]                  split_hold,
    input logic       [CTX_PER_LANE-1:0][            1:0] need,
    input logic       [CTX_PER_LANE-1:0][            1:0] issued,
    input logic       [CTX_PER_LANE-1:0][            1:0] got,
    input logic       [CTX_PER_LANE-1:0]                  pair,
    input logic       [CTX_PER_LANE-1:0]                  merging,
    input logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] line_a,
    input logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] line_b,

    // Result space
    input logic [CTX_PER_LANE-1:0] credit_ready,
    input logic                    res_space,
    input logic                    merge_claim,

    // Split unit operations
    input  logic                     inj_valid,
    input  logic       [  CTX_W-1:0] inj_ctx,
    input  op_e                      inj_op,
    input  logic       [LEVEL_W-1:0] inj_depth,
    input  logic       [ OPEN_W-1:0] inj_sub,
    input  beat_kind_e               inj_beat,
    output logic                     inj_go,

    // Picks
    output logic [CTX_PER_LANE-1:0] killed,
    output logic [CTX_PER_LANE-1:0] quiescent,
    output logic                    loc_go,
    output logic [       CTX_W-1:0] loc_ctx,
    output logic [CTX_PER_LANE-1:0] loc_hot,
    output logic                    i1_take,
    output logic [       CTX_W-1:0] i1_ctx,
    output logic [CTX_PER_LANE-1:0] i1_hot,
    output logic                    i1_half,

    // Work intake
    output logic                          intake_valid,
    output logic                          intake_wait,
    output work_t                         intake_item,
    output logic       [CTX_PER_LANE-1:0] alloc_sel,
    output logic                          beat_keep,
    output hand_beat_t                    beat_in,
    output logic                          fill_busy,
    output logic       [       CTX_W-1:0] fill_ctx,
    output logic       [       QID_W-1:0] fill_query,

    // Recipient of a split within the lane
    input  logic                          copy_take,
    output logic       [CTX_PER_LANE-1:0] copy_sel,

    // Local slot
    output logic                          slot_valid,
    output logic       [       CTX_W-1:0] slot_ctx,
    output logic       [       CTX_W-1:0] slot_dest,
    output logic                          slot_start,
    output logic                          slot_force,
    output op_e                           slot_op,
    output logic       [     LEVEL_W-1:0] slot_depth,
    output logic       [      OPEN_W-1:0] slot_sub,
    output beat_kind_e                    slot_beat,
    output logic       [SPLIT_BEAT_W-1:0] slot_data,
    output work_t                         slot_work
);

  // ==========================================================================
  // Readiness per context
  // ==========================================================================
  logic                    mem_go;
  // Read by the checker binding only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         CTX_W:0] mem_pick;
  logic [         CTX_W:0] loc_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CTX_PER_LANE-1:0] mem_ready;
  logic [CTX_PER_LANE-1:0] loc_ready;
  logic [CTX_PER_LANE-1:0] loc_ok;
  logic [CTX_PER_LANE-1:0] fresh;
  logic [CTX_PER_LANE-1:0] credit_flag;
  logic                    loc_valid;
  logic                    copy_any;
  logic [       CTX_W-1:0] copy_ctx;

  // A picked half is cleared from need one cycle after the pick, so the
  // context is held out of the memory pick and counts as busy until then.
  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      logic credit_op;
      logic picked;
      credit_op = (op[c] == OP_EMIT) || (op[c] == OP_FINISH) || (op[c] == OP_GROUP);
      picked = i1_take && i1_hot[c];
      // A donor waiting for its split operation issues no line and takes no
      // local operation, or the split would rarely find it between operations.
      fresh[c] = (issued[c] == 2'b00) && (got[c] == 2'b00)
              && (local_rdy[c] || (need[c] == (pair[c] ? 2'b11 : 2'b01)));
      // The split unit's donor candidate is always among the held contexts,
      // so holding those that are fresh keeps it out of the line pick.
      mem_ready[c] = (state[c] == CTX_RUN) && (need[c] != 2'b00) && !killed[c] && !picked
                  && !(split_hold[c] && fresh[c]);
      loc_ok[c] = (state[c] == CTX_RUN) && local_rdy[c] && !in_pipe[c] && !killed[c]
               && !split_hold[c];
      loc_ready[c] = loc_ok[c] && (!credit_op || credit_flag[c]) && !(loc_valid && loc_hot[c]);
      quiescent[c] = !in_pipe[c] && (issued[c] == 2'b00) && !picked && !merging[c];
    end
  end

  // The credit flags of L0 are registered and may be a cycle stale. L1
  // checks the candidate against the counts of its own cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_flag <= '0;
    end else begin
      credit_flag <= credit_ready;
    end
  end

  // ==========================================================================
  // Local pick, L0 into the candidate register and L1 into the slot
  // ==========================================================================
  logic [CTX_PER_LANE-1:0] loc_after;
  logic [CTX_PER_LANE-1:0] loc_onehot;
  logic [       CTX_W-1:0] loc_index;
  logic                    loc_any;
  logic                    loc_check;
  logic                    loc_credit;

  tg_lane_pick #(
      .N(CTX_PER_LANE),
      .W(CTX_W)
  ) u_loc_pick (
      .ready (loc_ready),
      .after (loc_after),
      .any   (loc_any),
      .onehot(loc_onehot),
      .index (loc_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loc_valid <= 1'b0;
      loc_hot   <= '0;
    end else begin
      loc_valid <= loc_any;
      loc_hot   <= loc_onehot;
    end
  end

  always_ff @(posedge clk) begin
    loc_ctx <= loc_index;
  end

  // The candidate is checked again: nothing of it may have changed in the
  // cycle since its pick, and a result needs its credit and a queue entry.
  always_comb begin
    logic [CTX_PER_LANE-1:0] result_op;
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      result_op[c] = (op[c] == OP_EMIT) || (op[c] == OP_FINISH) || (op[c] == OP_GROUP);
    end
    loc_credit = !(|(result_op & loc_hot))
              || (|(credit_ready & loc_hot) && res_space && !merge_claim);
    loc_check  = loc_valid && |(loc_ok & loc_hot) && loc_credit;
  end

  assign loc_pick = {loc_valid, loc_ctx};

  // ==========================================================================
  // Work intake and local slot
  // ==========================================================================
  logic                    slot_drain;
  logic [CTX_PER_LANE-1:0] idle_vec;
  logic                    idle_any;
  logic [CTX_PER_LANE-1:0] idle_onehot;
  logic [       CTX_W-1:0] idle_index;

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      idle_vec[c] = (state[c] == CTX_IDLE) && !alloc_sel[c] && !copy_sel[c];
    end
  end

  tg_lane_pick #(
      .N(CTX_PER_LANE),
      .W(CTX_W)
  ) u_idle_pick (
      .ready (idle_vec),
      .after ('0),
      .any   (idle_any),
      .onehot(idle_onehot),
      .index (idle_index)
  );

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
  logic       [       CTX_W-1:0] intake_ctx;
  logic                          intake_done;
  logic                          intake_check;
  logic                          check_keep;
  logic                          intake_free;
  logic                          start_wait;
  logic                          start_go;
  logic                          item_take;
  logic                          beat_take;
  logic                          fill_drop;
  logic                          fill_dead;
  logic                          beat_slot;
  logic                          slot_free;
  logic                          donor_ready;
  logic                          fill_start;
  logic                          fill_keep;
  logic       [CTX_PER_LANE-1:0] fill_hot;

  // W0 takes the item into the intake register. W1 checks it against the
  // registered controls and picks its context into alloc_sel, and the
  // context takes it in W2. The port feeds nothing but the intake register.
  assign item_take    = work.item_valid && work.item_ready;
  // A recipient take at reg_ack goes ahead of the W1 pick, and neither pick
  // takes a context that the other holds pending.
  assign intake_check = intake_valid && !intake_done && idle_any && !copy_take;
  assign check_keep   = ctl.active[intake_item.query] && !ctl.kill[intake_item.query]
                     && (ctl.epoch[intake_item.query] == intake_item.epoch);
  assign intake_wait  = intake_valid && !intake_done;
  assign start_go     = start_wait && slot_free;
  assign slot_drain   = slot_valid && !rsp_busy;
  assign slot_free    = !slot_valid || slot_drain;
  // The intake register is free after a dropped or split item's check, or
  // once a root item's START has entered the slot.
  assign intake_free  = !intake_valid || start_go || (intake_done && !start_wait);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_valid    <= 1'b0;
      intake_done     <= 1'b0;
      start_wait      <= 1'b0;
      alloc_sel       <= '0;
      work.item_ready <= 1'b0;
    end else begin
      if (item_take) begin
        intake_valid <= 1'b1;
        intake_done  <= 1'b0;
      end else if (intake_free) begin
        intake_valid <= 1'b0;
      end else if (intake_check) begin
        intake_done <= 1'b1;
      end
      if (intake_check) begin
        start_wait  <= check_keep && !intake_item.split;
      end else if (start_go) begin
        start_wait <= 1'b0;
      end
      alloc_sel <= (intake_check && check_keep) ? idle_onehot : '0;
      // Ready for the next cycle: the intake register is free by then, and a
      // context is idle that no item holds.
      work.item_ready <= running && !item_take && intake_free && !fill_busy && !fill_start
                      && !copy_take && !copy_any
                      && |(idle_vec & ~((intake_check && check_keep) ? idle_onehot : '0));
    end
  end

  always_ff @(posedge clk) begin
    if (item_take) intake_item <= work.item;
    if (intake_check) intake_ctx <= idle_index;
  end

  // The recipient is tested through a one-hot copy of fill_ctx, which also
  // drives a decoder in every context and would load this path.
  always_comb begin
    logic [CTX_PER_LANE-1:0] dead;
    for (int c = 0; c < CTX_PER_LANE; c++) dead[c] = (state[c] == CTX_IDLE) || killed[c];
    fill_dead = |(fill_hot & dead);
  end

  // A beat waits for an empty slot rather than one that drains in this
  // cycle, so beat_ready does not depend on the line response.
  assign beat_slot = !fill_drop && !fill_dead && !(|(fill_hot & in_pipe)) && !slot_valid;
  assign work.beat_ready = running && fill_busy && (fill_drop || fill_dead || beat_slot);
  assign beat_take = work.beat_valid && work.beat_ready;
  assign beat_keep = beat_take && beat_slot;
  assign beat_in = hand_beat_t'(work.beat_data);

  // The split unit's candidate is held out of the line pick while it is
  // fresh, so no line pick of this cycle can take it.
  assign donor_ready = (state[inj_ctx] != CTX_IDLE) && !in_pipe[inj_ctx] && !killed[inj_ctx]
                    && fresh[inj_ctx]
                    && !(i1_take && (i1_ctx == inj_ctx)) && res_space
                    && !merge_claim;
  assign inj_go = inj_valid && slot_free && !start_go && !beat_keep
               && ((inj_op != OP_SPLIT) || donor_ready);
  assign loc_go = loc_check && slot_free && !start_go && !beat_keep && !inj_go;

  // Recipient take
  // The recipient takes the allocator's pick at reg_ack, ahead of the W1 pick,
  // which waits in that cycle. Both picks pass over a context that the other
  // holds until its take, and no item is taken in the take's two cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_sel <= '0;
      copy_any <= 1'b0;
    end else begin
      copy_sel <= copy_take ? idle_onehot : '0;
      copy_any <= copy_take;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_take) copy_ctx <= idle_index;
  end

  // Kill per context
  // The kill is registered per context so that it reaches the pickers from a
  // flop. Every reaction to it comes one cycle after the lane's kill vector.
  // A context taking an item starts unkilled, because query still names the
  // previous owner in that cycle and a kill of that query would stop the new
  // work (a split recipient is quiescent from its first cycle).
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      killed <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        killed[c] <= ctl.kill[query[c]] && !alloc_sel[c] && !copy_sel[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      loc_after  <= '0;
      fill_start <= 1'b0;
      fill_keep  <= 1'b0;
      fill_busy  <= 1'b0;
      fill_drop  <= 1'b0;
    end else begin
      if (start_go || beat_keep || inj_go) begin
        slot_valid <= 1'b1;
      end else if (loc_go) begin
        slot_valid <= 1'b1;
      end else if (slot_drain) begin
        slot_valid <= 1'b0;
      end
      if (loc_go) begin
        for (int c = 0; c < CTX_PER_LANE; c++) loc_after[c] <= (CTX_W'(c) > loc_ctx);
      end
      // Beats are expected from the cycle in which the recipient has left
      // idle, so that none is taken as one for a dead recipient.
      fill_start <= intake_check && intake_item.split;
      fill_keep  <= check_keep;
      if (fill_start) begin
        fill_busy <= 1'b1;
        fill_drop <= !fill_keep;
      end else if (beat_take && work.beat_last) begin
        fill_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_check) begin
      fill_ctx   <= idle_index;
      fill_hot   <= idle_onehot;
      fill_query <= intake_item.query;
    end
    if (start_go) begin
      slot_ctx   <= intake_ctx;
      slot_start <= 1'b1;
      slot_force <= 1'b1;
      slot_op    <= OP_START;
      slot_work  <= intake_item;
    end else if (beat_keep) begin
      slot_ctx   <= fill_ctx;
      slot_start <= 1'b0;
      slot_force <= 1'b1;
      slot_op    <= OP_FILL;
      slot_depth <= beat_in.depth;
      slot_data  <= work.beat_data;
    end else if (inj_go) begin
      slot_ctx   <= inj_ctx;
      slot_dest  <= copy_ctx;
      slot_start <= 1'b0;
      slot_force <= 1'b1;
      slot_op    <= inj_op;
      slot_depth <= inj_depth;
      slot_sub   <= inj_sub;
      slot_beat  <= inj_beat;
    end else if (loc_go) begin
      slot_ctx   <= loc_ctx;
      slot_start <= 1'b0;
      slot_force <= 1'b0;
    end
  end

  // ==========================================================================
  // Line issue
  // ==========================================================================
  // The pick at I0 loads only the I1 registers. I1 feeds the request buffer,
  // whose registered ready holds I1.
  logic                    issue_adv;
  logic                    i1_valid;
  logic [CTX_PER_LANE-1:0] mem_after;
  logic [CTX_PER_LANE-1:0] mem_onehot;
  logic [       CTX_W-1:0] mem_index;
  logic                    mem_any;
  logic                    mem_half;

  tg_lane_pick #(
      .N(CTX_PER_LANE),
      .W(CTX_W)
  ) u_mem_pick (
      .ready (mem_ready),
      .after (mem_after),
      .any   (mem_any),
      .onehot(mem_onehot),
      .index (mem_index)
  );

  always_comb begin
    logic [CTX_PER_LANE-1:0] need_low;
    for (int c = 0; c < CTX_PER_LANE; c++) need_low[c] = need[c][0];
    mem_half = !(|(need_low & mem_onehot));
  end

  assign mem_pick  = {mem_any, mem_index};
  assign issue_adv = !i1_valid || line.req_ready;
  assign mem_go    = mem_any && issue_adv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i1_valid  <= 1'b0;
      i1_take   <= 1'b0;
      i1_hot    <= '0;
      mem_after <= '0;
    end else begin
      i1_take <= mem_go;
      if (issue_adv) begin
        i1_valid <= mem_any;
        i1_hot   <= mem_onehot;
        if (mem_any) begin
          for (int c = 0; c < CTX_PER_LANE; c++) mem_after[c] <= (CTX_W'(c) > mem_index);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_adv) begin
      i1_ctx  <= mem_index;
      i1_half <= mem_half;
    end
  end

  always_comb begin
    line.req_valid = i1_valid;
    line.req.line  = '0;
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      if (i1_hot[c]) line.req.line |= i1_half ? line_b[c] : line_a[c];
    end
    line.req.query = query[i1_ctx];
    line.req.tag   = {i1_ctx, i1_half};
  end

endmodule
