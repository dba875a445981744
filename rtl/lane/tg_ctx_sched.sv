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
    input logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] base,
    input logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] off_a,
    input logic       [CTX_PER_LANE-1:0][LINE_ADDR_W-1:0] off_b,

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
    output logic                    i1_take,
    output logic [       CTX_W-1:0] i1_ctx,
    output logic                    i1_half,

    // Work intake
    output logic                          take_keep,
    output logic                          intake_valid,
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

  logic                    mem_go;
  logic [         CTX_W:0] mem_pick;
  logic [         CTX_W:0] loc_pick;
  logic [         CTX_W:0] idle_pick;
  logic [       CTX_W-1:0] intake_ctx;
  logic                    intake_keep;
  logic                    start_wait;
  logic                    item_take;
  logic                    beat_take;
  logic [CTX_PER_LANE-1:0] mem_ready;
  logic [CTX_PER_LANE-1:0] loc_ready;
  logic [CTX_PER_LANE-1:0] fresh;
  logic                    copy_any;
  logic [       CTX_W-1:0] copy_ctx;

  // A picked half is cleared from need one cycle after the pick, so the
  // context is held out of the memory pick and counts as busy until then.
  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      logic credit_op;
      logic picked;
      credit_op = (op[c] == OP_EMIT) || (op[c] == OP_FINISH) || (op[c] == OP_GROUP);
      picked = i1_take && (i1_ctx == CTX_W'(c));
      // A donor waiting for its split operation issues no line and takes no
      // local operation, or the split would rarely find it between operations.
      fresh[c] = (issued[c] == 2'b00) && (got[c] == 2'b00)
              && (local_rdy[c] || (need[c] == (pair[c] ? 2'b11 : 2'b01)));
      mem_ready[c] = (state[c] == CTX_RUN) && (need[c] != 2'b00) && !killed[c] && !picked
                  && !(split_hold[c] && fresh[c])
                  && !(inj_valid && (inj_op == OP_SPLIT) && (inj_ctx == CTX_W'(c)) && fresh[c]);
      loc_ready[c] = (state[c] == CTX_RUN) && local_rdy[c] && !in_pipe[c] && !killed[c]
                  && !split_hold[c] && (!credit_op || (credit_ready[c] && res_space && !merge_claim));
      quiescent[c] = !in_pipe[c] && (issued[c] == 2'b00) && !picked && !merging[c];
    end
  end

  logic [CTX_W-1:0] mem_last;
  logic [CTX_W-1:0] loc_last;

  assign mem_pick = pick(mem_ready, mem_last);
  assign loc_pick = pick(loc_ready, loc_last);
  assign loc_ctx  = loc_pick[CTX_W-1:0];

  // ==========================================================================
  // Work intake and local slot
  // ==========================================================================
  logic                    slot_drain;
  logic [CTX_PER_LANE-1:0] idle_vec;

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
  logic start_go;
  logic fill_drop;
  logic fill_dead;
  logic beat_slot;
  logic slot_free;
  logic donor_ready;

  // An item is registered at the port and takes its context in the next
  // cycle, so that the port drives no context state. Its START waits there
  // for the local slot, and no further item is taken meanwhile.
  assign idle_pick = pick(idle_vec, '1);
  assign work.item_ready = running && idle_pick[CTX_W] && !intake_valid && !start_wait
                        && !fill_busy && !copy_take && !copy_any;
  assign item_take = work.item_valid && work.item_ready;
  assign take_keep       = item_take && ctl.active[work.item.query] && !ctl.kill[work.item.query]
                        && (ctl.epoch[work.item.query] == work.item.epoch);
  assign start_go = start_wait && slot_free;
  assign slot_drain = slot_valid && !line.rsp_valid;
  assign slot_free = !slot_valid || slot_drain;

  assign fill_dead = (state[fill_ctx] == CTX_IDLE) || killed[fill_ctx];
  // A beat waits for an empty slot rather than one that drains in this
  // cycle, so beat_ready does not depend on the line response port.
  assign beat_slot = !fill_drop && !fill_dead && !in_pipe[fill_ctx] && !slot_valid;
  assign work.beat_ready = running && fill_busy && (fill_drop || fill_dead || beat_slot);
  assign beat_take = work.beat_valid && work.beat_ready;
  assign beat_keep = beat_take && beat_slot;
  assign beat_in = hand_beat_t'(work.beat_data);

  assign donor_ready = (state[inj_ctx] != CTX_IDLE) && !in_pipe[inj_ctx] && !killed[inj_ctx]
                    && fresh[inj_ctx]
                    && !(i1_take && (i1_ctx == inj_ctx))
                    && !(mem_go && (mem_pick[CTX_W-1:0] == inj_ctx)) && res_space
                    && !merge_claim;
  assign inj_go = inj_valid && slot_free && !start_go && !beat_keep
               && ((inj_op != OP_SPLIT) || donor_ready);
  assign loc_go = loc_pick[CTX_W] && slot_free && !start_go && !beat_keep && !inj_go;

  // Intake register
  // The allocation select is kept one-hot per context, so the context that
  // takes the item decodes nothing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
      intake_keep  <= 1'b0;
      start_wait   <= 1'b0;
      alloc_sel    <= '0;
    end else begin
      intake_valid <= item_take;
      intake_keep  <= take_keep;
      if (item_take) begin
        start_wait <= take_keep && !work.item.split;
      end else if (start_go) begin
        start_wait <= 1'b0;
      end
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        alloc_sel[c] <= take_keep && (idle_pick[CTX_W-1:0] == CTX_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (item_take) begin
      intake_ctx  <= idle_pick[CTX_W-1:0];
      intake_item <= work.item;
    end
  end

  // Recipient take
  // The take is registered like an item's, and no item is taken in its two
  // cycles. The context that an item takes in the same cycle is passed over.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_sel <= '0;
      copy_any <= 1'b0;
    end else begin
      logic [CTX_PER_LANE-1:0] free;
      logic [CTX_PER_LANE-1:0] lower;
      free  = idle_vec & ~alloc_sel;
      lower = '0;
      for (int c = 1; c < CTX_PER_LANE; c++) lower[c] = lower[c-1] || free[c-1];
      copy_sel <= copy_take ? (free & ~lower) : '0;
      copy_any <= copy_take;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_take) begin
      copy_ctx <= '0;
      for (int c = CTX_PER_LANE - 1; c >= 0; c--) begin
        if (idle_vec[c] && !alloc_sel[c]) copy_ctx <= CTX_W'(c);
      end
    end
  end

  // Kill per context
  // The kill is registered per context so that it reaches the pickers from a
  // flop. Every reaction to it comes one cycle late, as if it rose a cycle later.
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
      loc_last   <= '0;
      fill_busy  <= 1'b0;
      fill_drop  <= 1'b0;
    end else begin
      if (start_go || beat_keep || inj_go) begin
        slot_valid <= 1'b1;
      end else if (loc_go) begin
        slot_valid <= 1'b1;
        loc_last   <= loc_pick[CTX_W-1:0];
      end else if (slot_drain) begin
        slot_valid <= 1'b0;
      end
      if (intake_valid && intake_item.split) begin
        fill_busy <= 1'b1;
        fill_drop <= !intake_keep;
      end else if (beat_take && work.beat_last) begin
        fill_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_valid) begin
      fill_ctx   <= intake_ctx;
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

endmodule
