// ============================================================================
// tg_lane_split.sv : Donor choice, split requests and hand-over beats
// ============================================================================

module tg_lane_split
  import tg_pkg::*;
  import tg_lane_pkg::*;
#(
    parameter int LANE_ID = 0
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input query_t          [QUERIES-1:0]              qry,
    // Only the atom counts and sources of the variable records are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input var_t            [QUERIES-1:0][ LEVELS-1:0] vars,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [QUERIES-1:0]              active,
    input logic            [QUERIES-1:0][EPOCH_W-1:0] epoch,
    input logic            [QUERIES-1:0]              kill,
          tg_split_if.lane                            split,
    input logic                                       reg_ack,

    // context summaries
    input logic [CTX_PER_LANE-1:0]              ctx_run,
    input logic [CTX_PER_LANE-1:0][  QID_W-1:0] ctx_query,
    input logic [CTX_PER_LANE-1:0][EPOCH_W-1:0] ctx_epoch,
    input logic [CTX_PER_LANE-1:0][LEVEL_W-1:0] ctx_depth,
    input logic [CTX_PER_LANE-1:0]              ctx_alloc,
    input logic [CTX_PER_LANE-1:0]              ctx_between,
    input logic [CTX_PER_LANE-1:0][        1:0] ctx_near,

    // frame writes
    input logic                 sum_valid,
    input logic   [  CTX_W-1:0] sum_ctx,
    input logic   [LEVEL_W-1:0] sum_depth,
    input logic                 sum_survivors,
    input logic                 sum_deeper,
    // Only the driver iterator, bounds, masks and done flag are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_t               sum_frame,
    input logic                 sum_packed,
    /* verilator lint_on UNUSEDSIGNAL */

    // operations into the local slot
    output logic                     inj_valid,
    output logic       [  CTX_W-1:0] inj_ctx,
    output op_e                      inj_op,
    output logic       [LEVEL_W-1:0] inj_depth,
    output logic       [ OPEN_W-1:0] inj_sub,
    output beat_kind_e               inj_beat,
    input  logic                     inj_go,
    output logic                     copy_take,

    // write-back
    input logic                     wb_valid,
    input logic                     wb_split_done,
    input logic                     wb_cut,
    input logic                     wb_beat_valid,
    input logic  [SPLIT_BEAT_W-1:0] wb_beat,
    input hand_t                    wb_hand,
    input logic                     split_push,
    input logic                     split_group_valid,
    input logic  [     GROUP_W-1:0] split_group,
    input logic                     split_group_used,

    output split_req_t                    req,
    output hand_t                         hand,
    output logic       [       POS_W-1:0] hand_prior,
    output logic                          hand_group_valid,
    output logic       [     GROUP_W-1:0] hand_group,
    output logic                          release_valid,
    output logic       [       CTX_W-1:0] donor,
    output logic       [     QUERIES-1:0] busy,
    output logic       [CTX_PER_LANE-1:0] hold
);

  localparam int BEAT_QUEUE = 4;
  localparam int ROOM_W = $clog2(BEAT_QUEUE + 1);
  localparam int SPAN_LOG_W = $clog2(POS_W + 1);
  localparam int SPAN_LO_W = POS_W / 2;

  typedef enum logic [2:0] {
    SP_IDLE,
    SP_PICK,
    SP_WAIT,
    SP_DECIDE,
    SP_REG,
    SP_SEND,
    SP_DRAIN,
    SP_REFUSE
  } sp_state_e;

  // ==========================================================================
  // Work per depth, from every frame write
  // ==========================================================================
  // The driver range is selected in one stage and subtracted in the next.
  logic               b_valid;
  logic [  CTX_W-1:0] b_ctx;
  logic [LEVEL_W-1:0] b_depth;
  logic               b_deeper;
  logic [  POS_W-1:0] b_pos;
  logic [  POS_W-1:0] b_stop;
  logic               b_done;
  logic               b_survivors;
  logic               b_block;
  logic               b_packed;
  logic               b_midline;

  logic               a_valid;
  logic [  CTX_W-1:0] a_ctx;
  logic [LEVEL_W-1:0] a_depth;
  logic               a_deeper;
  logic [    POS_W:0] a_span;
  logic [ SPAN_LO_W:0] a_span_lo;
  logic [POS_W-SPAN_LO_W:0] a_span_hi;
  logic [POS_W-SPAN_LO_W:0] a_span_hi1;
  logic               a_done;
  logic               a_survivors;
  logic               a_block;
  logic               a_packed;
  logic               a_midline;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      a_valid <= 1'b0;
    end else begin
      b_valid <= sum_valid;
      a_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [BLOCK_IDS-1:0] open;
    if (sum_depth == '0) begin
      b_pos  <= sum_frame.iter[0].pos;
      b_stop <= POS_W'(sum_frame.ub);
    end else begin
      b_pos  <= sum_frame.iter[sum_frame.driver].pos;
      b_stop <= sum_frame.iter[sum_frame.driver].end_pos;
    end
    // A packed driver inside a line keeps the rest of it, so its work
    // starts at the next line boundary.
    b_packed  <= sum_packed;
    b_midline <= sum_packed && (sum_frame.iter[sum_frame.driver].pos[5:0] != '0)
              && qry[ctx_query[sum_ctx]].ordered;
    if (sum_packed && (sum_frame.iter[sum_frame.driver].pos[5:0] != '0)) begin
      b_pos <= {sum_frame.iter[sum_frame.driver].pos[POS_W-1:6] + (POS_W - 6)'(1), 6'd0};
    end
    b_ctx    <= sum_ctx;
    b_depth  <= sum_depth;
    b_deeper <= sum_deeper;
    b_done   <= sum_frame.drv_done;
    // A block being resolved has work when two or more candidates are open,
    // because the key being sought stays with the donor.
    open = sum_frame.mask & (sum_frame.unres | sum_frame.lpend);
    b_survivors <= sum_survivors && (sum_frame.mask != '0)
                && ((sum_frame.unres | sum_frame.lpend) == '0);
    b_block <= ((open & (open - BLOCK_IDS'(1))) != '0);
  end

  always_ff @(posedge clk) begin
    a_ctx       <= b_ctx;
    a_depth     <= b_depth;
    a_deeper    <= b_deeper;
    a_span_lo   <= {1'b0, b_stop[SPAN_LO_W-1:0]} - {1'b0, b_pos[SPAN_LO_W-1:0]};
    a_span_hi   <= {1'b0, b_stop[POS_W-1:SPAN_LO_W]} - {1'b0, b_pos[POS_W-1:SPAN_LO_W]};
    a_span_hi1  <= {1'b0, b_stop[POS_W-1:SPAN_LO_W]} + {1'b1, ~b_pos[POS_W-1:SPAN_LO_W]};
    a_done      <= b_done;
    a_survivors <= b_survivors;
    a_block     <= b_block;
    a_packed    <= b_packed;
    a_midline   <= b_midline;
  end

  // The span is subtracted in halves, the upper one both with and without
  // the borrow of the lower.
  assign a_span = {a_span_lo[SPAN_LO_W] ? a_span_hi1 : a_span_hi, a_span_lo[SPAN_LO_W-1:0]};

  logic [CTX_PER_LANE-1:0][LEVELS-1:0]                 more;
  logic [CTX_PER_LANE-1:0][LEVELS-1:0]                 stuck;
  logic [CTX_PER_LANE-1:0][LEVELS-1:0][WORK_LOG_W-1:0] wlog;
  logic                                                decide_done;
  logic                                                decide_refused;

  // A refused SPLIT clears its donor's bits. A context that waits for a
  // window credit writes no frame, so a stale bit would otherwise draw every
  // request of the query to it. A frame write that meets the clear keeps the
  // bit of its own depth, because that hint is fresh.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      more  <= '0;
      stuck <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        logic refused;
        refused = decide_refused && (donor == CTX_W'(c));
        if (ctx_alloc[c]) begin
          more[c]  <= '0;
          stuck[c] <= '0;
        end else if (a_valid && (a_ctx == CTX_W'(c))) begin
          logic drive;
          drive = !a_done && !a_span[POS_W] && (a_span != '0);
          for (int d = 0; d < LEVELS; d++) begin
            if (LEVEL_W'(d) == a_depth) begin
              more[c][d]  <= drive || a_survivors || a_block;
              stuck[c][d] <= a_midline && !a_done && !drive;
            end else if (refused || ((LEVEL_W'(d) > a_depth) && !a_deeper)) begin
              more[c][d]  <= 1'b0;
              stuck[c][d] <= 1'b0;
            end
          end
        end else if (refused) begin
          more[c]  <= '0;
          stuck[c] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [SPAN_LOG_W-1:0] bits;
    bits = '0;
    // A packed span counts 16 positions to a line of 64
    for (int i = 0; i < POS_W; i++) begin
      if (a_packed ? ((i >= 2) && a_span[i]) : a_span[i]) bits = SPAN_LOG_W'(a_packed ? i - 1 : i + 1);
    end
    for (int c = 0; c < CTX_PER_LANE; c++) begin
      if (a_valid && (a_ctx == CTX_W'(c))) begin
        wlog[c][a_depth] <= (!a_done && !a_span[POS_W]) ? WORK_LOG_W'(bits) : WORK_LOG_W'(1);
      end
    end
  end

  // ==========================================================================
  // Splittable contexts, then the best donor of each query
  // ==========================================================================
  logic [CTX_PER_LANE-1:0]                 ctx_ok;
  logic [CTX_PER_LANE-1:0][WORK_LOG_W-1:0] ctx_log;
  logic [CTX_PER_LANE-1:0][           1:0] ctx_nr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_ok <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        logic [LEVELS-1:0] avail;
        logic              found;
        found = 1'b0;
        for (int d = 0; d < LEVELS; d++) begin
          avail[d] = (more[c][d] || stuck[c][d]) && (LEVEL_W'(d) <= ctx_depth[c]);
        end
        ctx_log[c] <= '0;
        ctx_nr[c]  <= ctx_near[c];
        // A context whose shallowest depth with work is stuck has none to give
        for (int d = LEVELS - 1; d >= 0; d--) begin
          if (avail[d]) begin
            ctx_log[c] <= wlog[c][d];
            found = !stuck[c][d];
          end
        end
        ctx_ok[c] <= found && ctx_run[c] && (ctx_epoch[c] == epoch[ctx_query[c]])
                  && !kill[ctx_query[c]];
      end
    end
  end

  logic [QUERIES-1:0]                 best_any;
  logic [QUERIES-1:0][WORK_LOG_W-1:0] best_log;
  logic [QUERIES-1:0][           1:0] best_near;

  // The picks are trees of pairwise compares, five levels for 32 contexts, and
  // the lower context wins a tie. In an ordered query the head's context ranks
  // first and a context of an admitted chunk next, so the class is the top of
  // the rank.
  localparam int PICK_N = 2 ** CTX_W;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_any  <= '0;
      best_near <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic [PICK_N-1:0]                 any;
        logic [PICK_N-1:0][WORK_LOG_W+1:0] top;
        for (int c = 0; c < PICK_N; c++) begin
          any[c] = (c < CTX_PER_LANE) && ctx_ok[c % CTX_PER_LANE]
                && (ctx_query[c % CTX_PER_LANE] == QID_W'(q));
          top[c] = {ctx_nr[c%CTX_PER_LANE], ctx_log[c%CTX_PER_LANE]};
        end
        for (int span = 1; span < PICK_N; span *= 2) begin
          for (int c = 0; c < PICK_N; c += 2 * span) begin
            if (any[c+span] && (!any[c] || (top[c+span] > top[c]))) top[c] = top[c+span];
            any[c] = any[c] || any[c+span];
          end
        end
        best_any[q]  <= any[0];
        best_near[q] <= any[0] ? top[0][WORK_LOG_W+1:WORK_LOG_W] : 2'd0;
        best_log[q]  <= top[0][WORK_LOG_W-1:0];
      end
    end
  end

  assign split.splittable = best_any;
  assign split.work_left  = best_log;
  assign split.donor_class       = best_near;

  // ==========================================================================
  // Donor among the contexts between operations
  // ==========================================================================
  // The pick is registered and tried in the next cycle. A context that a
  // picker took meanwhile is refused by the local slot, and the unit picks
  // again. Only contexts of the best class that the lane advertises for the
  // query are candidates, so a context further from the head that happens
  // to be between operations never takes the split from the head. While the unit waits, the splittable contexts of the query are
  // held out of the line pick, because an idle line picker would otherwise
  // take each of them in the first cycle that it is between operations.
  logic             pick_any;
  logic [CTX_W-1:0] pick_ctx;

  always_ff @(posedge clk) begin
    logic [PICK_N-1:0]                 any;
    logic [PICK_N-1:0][     CTX_W-1:0] pick;
    logic [PICK_N-1:0][WORK_LOG_W+1:0] top;
    for (int c = 0; c < PICK_N; c++) begin
      any[c]  = (c < CTX_PER_LANE) && ctx_ok[c % CTX_PER_LANE] && ctx_between[c % CTX_PER_LANE]
             && (ctx_query[c % CTX_PER_LANE] == req.query)
             && (ctx_nr[c % CTX_PER_LANE] >= best_near[req.query]);
      pick[c] = CTX_W'(c);
      top[c] = {ctx_nr[c%CTX_PER_LANE], ctx_log[c%CTX_PER_LANE]};
    end
    for (int span = 1; span < PICK_N; span *= 2) begin
      for (int c = 0; c < PICK_N; c += 2 * span) begin
        if (any[c+span] && (!any[c] || (top[c+span] > top[c]))) begin
          pick[c] = pick[c+span];
          top[c]  = top[c+span];
        end
        any[c] = any[c] || any[c+span];
      end
    end
    pick_any <= any[0];
    pick_ctx <= pick[0];
  end

  // ==========================================================================
  // Request sequence
  // ==========================================================================
  sp_state_e                             state;
  logic                                  used;
  logic       [              ROOM_W-1:0] inflight;
  logic       [$clog2(BEAT_QUEUE+1)-1:0] queued;
  logic                                  room;

  // sequencer position
  beat_kind_e                            seq_kind;
  logic       [             LEVEL_W-1:0] seq_depth;
  logic       [              ATOM_W-1:0] seq_atom;
  beat_kind_e                            seq_kind_next;
  logic       [             LEVEL_W-1:0] seq_depth_next;
  logic       [              ATOM_W-1:0] seq_atom_next;
  logic                                  seq_want;
  logic                                  seq_end;
  logic       [             LEVEL_W-1:0] nvars;
  // Only the atom count and sources of a variable are read.
  /* verilator lint_off UNUSEDSIGNAL */
  var_t                                  seq_var;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  pick_live;
  /* verilator lint_off UNUSEDSIGNAL */
  var_t       [              DEPTHS-1:0] query_vars;
  /* verilator lint_on UNUSEDSIGNAL */

  // copies within the lane
  typedef enum logic [1:0] {
    COPY_TAKE,
    COPY_DEPTHS,
    COPY_SPLIT,
    COPY_CUT
  } copy_step_e;

  logic                                  own;
  copy_step_e                            copy_step;
  logic       [             LEVEL_W-1:0] copy_depth;
  copy_step_e                            copy_step_next;
  logic       [             LEVEL_W-1:0] copy_depth_next;
  logic                                  copy_want;
  logic                                  drained;

  logic                                  req_take;
  logic                                  rep_fire;
  logic                                  beat_valid;
  logic                                  beat_ready;

  // The records are padded to every depth that the sequencer can name.
  for (genvar d = 0; d < DEPTHS; d++) begin : g_query_vars
    if (d < LEVELS) begin : g_used
      assign query_vars[d] = vars[req.query][d];
    end else begin : g_pad
      assign query_vars[d] = '0;
    end
  end

  // Splittable contexts of the query, held out of both pickers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= '0;
    end else begin
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        hold[c] <= ((state == SP_PICK) || (state == SP_WAIT)) && ctx_ok[c]
                && (ctx_query[c] == req.query) && (ctx_nr[c] >= best_near[req.query]);
      end
    end
  end

  assign decide_done = (state == SP_DECIDE) && wb_valid && wb_split_done;
  assign decide_refused = decide_done && !split_push;
  assign split.req_ready = (state == SP_IDLE);
  assign req_take = split.req_valid && (state == SP_IDLE);
  assign split.rep_valid = rep_fire;
  assign split.beat_valid = beat_valid;
  assign beat_ready = split.beat_ready;
  assign room = (ROOM_W'(queued) + inflight) < ROOM_W'(BEAT_QUEUE);
  assign nvars = qry[req.query].nvars;
  assign own = (req.target == LANE_W'(LANE_ID));
  assign copy_want = (copy_step != COPY_DEPTHS) || (copy_depth != hand.depth);
  assign drained = own ? (wb_valid && wb_cut) : ((inflight == '0) && (queued == '0));
  assign seq_var = query_vars[seq_depth];
  assign pick_live       = ctx_run[pick_ctx] && (ctx_query[pick_ctx] == req.query)
                        && (ctx_epoch[pick_ctx] == req.epoch) && !kill[req.query];

  always_comb begin
    seq_want = 1'b1;
    seq_end  = 1'b0;
    unique case (seq_kind)
      BEAT_KEY:  seq_end = (seq_depth + LEVEL_W'(1) >= hand.depth);
      BEAT_ITER: begin
        if (seq_depth == hand.depth) begin
          seq_want = (seq_depth == '0) ? (seq_atom == '0) : (3'(seq_atom) < seq_var.natoms);
        end else begin
          seq_want = (3'(seq_atom) < seq_var.natoms) && (seq_var.atoms[seq_atom].src < hand.depth);
        end
        seq_end = (seq_atom == '1) && (seq_depth + LEVEL_W'(1) >= nvars);
      end
      BEAT_CAND: seq_end = (int'(seq_atom) == CAND_BEATS - 1);
      default:   seq_end = 1'b1;
    endcase
  end

  always_comb begin
    inj_valid = 1'b0;
    inj_ctx   = (state == SP_WAIT) ? pick_ctx : donor;
    inj_op    = OP_SEND;
    inj_depth = seq_depth;
    inj_sub   = OPEN_W'(seq_atom);
    inj_beat  = seq_kind;
    if ((state == SP_WAIT) && pick_any && pick_live) begin
      inj_valid = 1'b1;
      inj_op    = OP_SPLIT;
    end else if ((state == SP_SEND) && own) begin
      inj_valid = (copy_step != COPY_TAKE) && copy_want;
      inj_op    = (copy_step == COPY_CUT) ? OP_CUT : OP_COPY;
      inj_depth = (copy_step == COPY_DEPTHS) ? copy_depth : hand.depth;
    end else if ((state == SP_SEND) && seq_want && room) begin
      inj_valid = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= SP_IDLE;
      inflight <= '0;
    end else begin
      inflight <= inflight + ROOM_W'(inj_go && (inj_op == OP_SEND))
                - ROOM_W'(wb_valid && wb_beat_valid);
      unique case (state)
        SP_IDLE: if (req_take) state <= SP_PICK;
        SP_PICK: begin
          if (best_any[req.query] && active[req.query] && !kill[req.query]
              && (epoch[req.query] == req.epoch)) begin
            state <= SP_WAIT;
          end else begin
            state <= SP_REFUSE;
          end
        end
        SP_WAIT: begin
          if (inj_go) state <= SP_DECIDE;
          else if (!best_any[req.query] || !active[req.query] || kill[req.query]
                   || (epoch[req.query] != req.epoch)) begin
            state <= SP_REFUSE;
          end
        end
        SP_DECIDE: begin
          if (decide_refused) state <= SP_REFUSE;
          else if (decide_done) state <= SP_REG;
        end
        SP_REG: begin
          if (reg_ack) begin
            state <= (kill[req.query] || (epoch[req.query] != req.epoch)) ? SP_REFUSE : SP_SEND;
          end
        end
        SP_SEND: begin
          if (own ? ((copy_step == COPY_CUT) && inj_go)
                  : (seq_end && (!seq_want || inj_go) && (seq_kind == BEAT_HEAD))) begin
            state <= SP_DRAIN;
          end
        end
        SP_DRAIN: if (drained) state <= SP_IDLE;
        default: state <= SP_IDLE;
      endcase
    end
  end

  // Copy steps: the take, every depth of the query but the split depth, the
  // split depth, then the cut. The take is a registered pulse, and the
  // recipient it names is known from the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_take <= 1'b0;
    end else begin
      copy_take <= (state == SP_REG) && reg_ack && own && !kill[req.query]
                && (epoch[req.query] == req.epoch);
    end
  end

  // The next step is formed apart from its register, because synthesis
  // leaves the hold of a register undefined under a case of exclusive states.
  always_comb begin
    copy_step_next  = copy_step;
    copy_depth_next = copy_depth;
    if (state == SP_REG) begin
      copy_step_next  = COPY_TAKE;
      copy_depth_next = '0;
    end else if (state == SP_SEND) begin
      unique case (copy_step)
        COPY_TAKE: copy_step_next = COPY_DEPTHS;
        COPY_DEPTHS: begin
          if (!copy_want || inj_go) begin
            if (copy_depth + LEVEL_W'(1) >= nvars) copy_step_next = COPY_SPLIT;
            else copy_depth_next = copy_depth + LEVEL_W'(1);
          end
        end
        COPY_SPLIT: if (inj_go) copy_step_next = COPY_CUT;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    copy_step  <= copy_step_next;
    copy_depth <= copy_depth_next;
  end

  // sequencer steps
  always_comb begin
    seq_kind_next  = seq_kind;
    seq_depth_next = seq_depth;
    seq_atom_next  = seq_atom;
    if (state == SP_REG) begin
      seq_kind_next  = (hand.depth == '0) ? BEAT_ITER : BEAT_KEY;
      seq_depth_next = '0;
      seq_atom_next  = '0;
    end else if ((state == SP_SEND) && (!seq_want || inj_go)) begin
      if (!seq_end) begin
        if (seq_kind == BEAT_ITER) begin
          seq_atom_next = seq_atom + ATOM_W'(1);
          if (seq_atom == '1) seq_depth_next = seq_depth + LEVEL_W'(1);
        end else if (seq_kind == BEAT_KEY) begin
          seq_depth_next = seq_depth + LEVEL_W'(1);
        end else begin
          seq_atom_next = seq_atom + ATOM_W'(1);
        end
      end else begin
        unique case (seq_kind)
          BEAT_KEY: begin
            seq_kind_next  = BEAT_ITER;
            seq_depth_next = hand.depth;
            seq_atom_next  = '0;
          end
          BEAT_ITER: begin
            seq_kind_next  = ((hand.form == HAND_SURV) || (hand.form == HAND_BLOCK)) ? BEAT_CAND
                                                                                     : BEAT_HEAD;
            seq_depth_next = hand.depth;
            seq_atom_next = '0;
          end
          default: begin
            seq_kind_next  = BEAT_HEAD;
            seq_depth_next = hand.depth;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    seq_kind  <= seq_kind_next;
    seq_depth <= seq_depth_next;
    seq_atom  <= seq_atom_next;
  end

  // request, decision and reply
  always_ff @(posedge clk) begin
    if (req_take) req <= split.req;
    if ((state == SP_WAIT) && inj_go) donor <= pick_ctx;
    if (decide_done) begin
      hand             <= wb_hand;
      hand_group_valid <= split_group_valid;
      hand_group       <= split_group;
      used             <= split_push && split_group_used;
    end
    if (state == SP_IDLE) used <= 1'b0;
    // The prior position of a packed list is the first of the line before.
    if (hand.is_packed) begin
      hand_prior <= {(((hand.form == HAND_BLOCK) ? hand.rpos[POS_W-1:6] : hand.start[POS_W-1:6])
                      - (POS_W - 6)'(1)), 6'd0};
    end else begin
      hand_prior <= ((hand.form == HAND_BLOCK) ? hand.rpos : hand.start) - POS_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rep_fire      <= 1'b0;
      release_valid <= 1'b0;
    end else begin
      rep_fire        <= (state == SP_REFUSE) || ((state == SP_DRAIN) && drained);
      release_valid   <= decide_refused
                      || ((state == SP_REG) && reg_ack
                          && (kill[req.query] || (epoch[req.query] != req.epoch)))
                      || ((state == SP_DRAIN) && drained);
    end
  end

  always_ff @(posedge clk) begin
    split.rep.query      <= req.query;
    split.rep.accepted   <= (state == SP_DRAIN);
    split.rep.group_used <= used && (state == SP_DRAIN);
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) busy[q] = (state != SP_IDLE) && (req.query == QID_W'(q));
  end

  // ==========================================================================
  // Beat queue
  // ==========================================================================
  // Every send operation in flight holds a queue entry, so a push is never refused.
  logic [SPLIT_BEAT_W:0] beat_out;
  logic                  beat_last;

  // The head beat is the last of a hand-over.
  assign beat_last = (beat_kind_e'(wb_beat[SPLIT_BEAT_W-1-:2]) == BEAT_HEAD);
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_fifo #(
      .WIDTH(SPLIT_BEAT_W + 1),
      .DEPTH(BEAT_QUEUE)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (wb_valid && wb_beat_valid),
      .in_ready (beat_in_ready),
      .in_data  ({beat_last, wb_beat}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat_out),
      .count    (queued)
  );

  assign split.beat.target = req.target;
  assign split.beat.last   = beat_out[SPLIT_BEAT_W];
  assign split.beat.data   = beat_out[SPLIT_BEAT_W-1:0];

endmodule
