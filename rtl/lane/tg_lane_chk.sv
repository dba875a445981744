// ============================================================================
// tg_lane_chk.sv : Lane invariants, bound to tg_lane
// ============================================================================

module tg_lane_chk
  import tg_pkg::*;
  import tg_lane_pkg::*;
#(
    parameter int CREDIT_W = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input rel_t [QUERIES-1:0][RELATIONS-1:0] rel,
    input var_t [QUERIES-1:0][   LEVELS-1:0] vars,

    // scheduler and summaries
    input logic                                  mem_go,
    input logic [         CTX_W:0]               mem_pick,
    input logic                                  loc_go,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [         CTX_W:0]               loc_pick,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CTX_PER_LANE-1:0]               in_pipe,
    input logic [CTX_PER_LANE-1:0][         1:0] issued,
    input logic [CTX_PER_LANE-1:0][         1:0] need,
    input logic [     QUERIES-1:0][CREDIT_W-1:0] credit,
    input logic                                  credit_take,
    input logic                                  charge_pending,
    input logic [       QID_W-1:0]               charge_query,
    input logic                                  charge_window,
    input logic [       QID_W-1:0]               take_query,

    // ordered mode
    // Only the ordered flag and the variable count of a query record are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input query_t [     QUERIES-1:0]                qry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [     QUERIES-1:0]                  head_valid,
    input logic [     QUERIES-1:0][  CHUNK_W-1:0]   head_chunk,
    input logic                                     take_window,
    input logic [     CHUNK_W-1:0]                  take_chunk,
    input logic                                     merge_take,
    input logic                                     merge_window,
    input logic [       QID_W-1:0]                  merge_query,
    input logic [     CHUNK_W-1:0]                  merge_chunk,

    // kills
    input logic [     QUERIES-1:0]            kill,
    input logic [CTX_PER_LANE-1:0]            killed,
    input logic [CTX_PER_LANE-1:0][QID_W-1:0] ctx_query,

    // step datapath at P2
    input logic        p2_valid,
    input op_e         p2_op,
    input logic        p2_packed,
    // Only positions and probes of these records are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input iter_t       p2_it,
    input seek_state_t p2_seek,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the keys at the boundary of a pair's lines are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LINE_W-1:0] p2_line_a,
    input logic [LINE_W-1:0] p2_line_b,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ KEY_W-1:0] p2_last_a,
    input logic [ KEY_W-1:0] p2_first_b,

    // bound check of a binding at P3
    input logic                                                        p3_valid,
    input op_e                                                         p3_op,
    input logic   [    QID_W-1:0]                                      p3_query,
    input logic   [  LEVEL_W-1:0]                                      p3_depth,
    input logic   [MAX_OPENS-1:0]                                      p3_open_live,
    input logic   [MAX_OPENS-1:0][   BOUND_W-1:0]                      p3_open_n,
    input logic   [  LEVEL_W-1:0]                                      p3_target_depth,
    input logic   [   ATOM_W-1:0]                                      p3_target_atom,
    input logic   [    POS_W-1:0]                                      p3_target_e,
    // Only the relation fields of the variable records are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input var_t   [  QUERIES-1:0][    DEPTHS-1:0]                      plan_var,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [  QUERIES-1:0][    DEPTHS-1:0][OPEN_CNT_W-1:0]      open_n,
    input logic   [  QUERIES-1:0][    DEPTHS-1:0][ MAX_OPENS-1:0][LEVEL_W-1:0] open_depth,
    input logic   [  QUERIES-1:0][    DEPTHS-1:0][ MAX_OPENS-1:0][ ATOM_W-1:0] open_atom,

    // step datapath at write-back
    input logic                       p5_valid,
    input op_e                        p5_op,
    input logic         [  CTX_W-1:0] p5_ctx,
    input seek_state_t                p5_seek,
    input logic         [  POS_W-1:0] p5_pos,
    input logic                       p5_packed,
    input seek_result_e               seek_result,
    input logic         [  POS_W-1:0] seek_pos,
    input logic                       wb_valid,
    input op_e                        wb_op,
    input logic                       wb_keep,
    input logic                       wb_local,
    input logic                       wb_stored,
    input logic                       wb_free,
    input logic                       wb_err_valid,
    input status_e                    wb_err_code,
    input logic         [  QID_W-1:0] p5_query,
    input logic         [LEVEL_W-1:0] p5_depth,
    input op_e                        p5_pend,
    input logic         [  KEY_W-1:0] p5_key,
    input logic         [LEVEL_W-1:0] p5_target_depth,
    input logic         [ ATOM_W-1:0] p5_target_atom,
    input logic                       wr_frame,
    input logic         [  CTX_W-1:0] wr_ctx,
    input logic         [  KEY_W-1:0] wr_key,
    input logic         [LEVEL_W-1:0] wr_depth,
    // Only the positions of the written iterators are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input iter_t        [  ATOMS-1:0] wr_iter,
    /* verilator lint_on UNUSEDSIGNAL */

    // splits
    input logic       [CTX_PER_LANE-1:0]      held,
    input logic                               split_ok,
    input logic       [     LEVEL_W-1:0]      split_depth,
    input logic       [             2:0]      split_state,
    input logic                               split_req_take,
    input logic                               split_rep,
    input logic                               split_push,
    input logic                               split_beat_valid,
    input logic                               split_beat_ready,
    input logic                               send_go,
    input logic                               work_beat_take,
    input logic                               fill_busy,
    input logic       [       CTX_W-1:0]      fill_ctx,
    input logic       [CTX_PER_LANE-1:0]      fill_hot,
    input logic                               split_go,
    input logic                               split_want,
    input logic       [CTX_PER_LANE-1:0]      split_hold,
    input logic                               copy_go,
    input logic                               copy_take,
    input logic       [CTX_PER_LANE-1:0]      copy_sel,
    input logic       [CTX_PER_LANE-1:0]      copying,
    input logic       [CTX_PER_LANE-1:0]      alloc_sel,
    input ctx_state_e [CTX_PER_LANE-1:0]      ctx_state,
    input logic       [       CTX_W-1:0]      split_ctx,
    input logic       [CTX_PER_LANE-1:0][1:0] got,
    input logic                               i1_take,
    input logic       [       CTX_W-1:0]      i1_ctx,
    input hand_form_e                         split_form,
    input logic       [   BLOCK_IDS-1:0]      split_cut,
    input logic       [   BLOCK_IDS-1:0]      split_open,
    input logic                               hand_beat_valid,
    input hand_beat_t                         hand_beat,
    input logic       [     LEVEL_W-1:0]      hand_depth,
    input hand_form_e                         hand_form,
    input logic       [      ATOM_W-1:0]      p5_driver,
    input hand_beat_t                         send_beat,
    input logic                               start_valid,
    input hand_form_e                         start_form,
    input logic                               start_label,
    input op_e                                start_op,
    input logic       [      OPEN_W-1:0]      start_sub,
    // Only the driver, the resolving atom and the iterators are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_t                             start_frame,
    /* verilator lint_on UNUSEDSIGNAL */

    // boundary, intake and queue
    input logic [QUERIES-1:0]                   quiet,
    input logic                                 item_take,
    input logic [  QID_W-1:0]                   item_query,
    input logic                                 intake_valid,
    input logic [  QID_W-1:0]                   intake_query,
    input logic                                 plan_valid,
    input logic [  QID_W-1:0]                   plan_query,
    input logic [$clog2(RES_QUEUE+1)-1:0]       reserved,

    // ports
    input logic      req_valid,
    input logic      req_ready,
    input line_req_t req,
    input logic      res_valid,
    input logic      res_ready,
    input result_t   res,

    // holding and waiting flags
    input logic [QUERIES-1:0] holding,
    input logic               intake_wait,
    input logic [QUERIES-1:0] waiting
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Bit n is low in the first n + 1 cycles after reset. disable iff reads
  // current values, so the properties that look back take its sampled value.
  logic [1:0] past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n ? {past_valid[0], 1'b1} : '0;
  end

  // ==========================================================================
  // One operation in flight per context
  // ==========================================================================
  a_local_alone :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    loc_go |-> !in_pipe[loc_pick[CTX_W-1:0]] && (issued[loc_pick[CTX_W-1:0]] == 2'b00)
               && (need[loc_pick[CTX_W-1:0]] == 2'b00)
  )
  else $error("local operation picked for a context with an operation in flight");

  a_memory_alone :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    mem_go && mem_pick[CTX_W] |-> !in_pipe[mem_pick[CTX_W-1:0]]
  )
  else $error("line read issued for a context whose operation is in the pipeline");

  // ==========================================================================
  // Credits
  // ==========================================================================
  for (genvar q = 0; q < QUERIES; q++) begin : g_credit
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credit[q] <= CREDIT_W'(RESULT_CREDITS))
    else $error("query %0d holds more credits than it was given", q);
  end

  // A pick is charged a cycle later, so the credit left must cover it and
  // the charge still pending of the same kind.
  a_credit_positive :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take && !take_window |->
      (credit[take_query] > CREDIT_W'(charge_pending && !charge_window
                                      && (charge_query == take_query))))
  else $error("result message started without a credit");

  // ==========================================================================
  // Ordered mode
  // ==========================================================================
  // The lane decides from the head it saw a cycle before the pick.
  logic [QUERIES-1:0]              head_valid_d;
  logic [QUERIES-1:0][CHUNK_W-1:0] head_chunk_d;
  logic [QUERIES-1:0]              head_valid_dd;
  logic [QUERIES-1:0][CHUNK_W-1:0] head_chunk_dd;

  always_ff @(posedge clk) begin
    head_valid_d  <= head_valid;
    head_chunk_d  <= head_chunk;
    head_valid_dd <= head_valid_d;
    head_chunk_dd <= head_chunk_d;
  end

  // A window credit granted before a head change is still spent, so only the
  // head credit is tied to the head.
  a_window_nonhead :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take && take_window |->
      qry[take_query].ordered)
  else $error("window entry from an unordered query");

  a_head_credit_head :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      credit_take && !take_window && qry[take_query].ordered |->
      head_valid_d[take_query] && (head_chunk_d[take_query] == take_chunk))
  else $error("head credit taken by a chunk that is not the head");

  // The flag of a merge block lags the head by one more cycle.
  a_merge_window_nonhead :
  assert property (@(posedge clk) disable iff (!rst_n) merge_take && merge_window |->
      qry[merge_query].ordered)
  else $error("merge block sent as a window entry of an unordered query");

  a_merge_head_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[1]))
      merge_take && !merge_window && qry[merge_query].ordered |->
      head_valid_dd[merge_query] && (head_chunk_dd[merge_query] == merge_chunk))
  else $error("merge block took a head credit for a chunk that is not the head");

  // ==========================================================================
  // Result and line request handshakes
  // ==========================================================================
  a_result_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
    res_valid && !res_ready |=> res_valid && $stable(
      res
  ))
  else $error("result changed or dropped before it was taken");

  a_request_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ))
  else $error("line request changed or dropped before it was taken");

  // ==========================================================================
  // Known values from the frames
  // ==========================================================================
  // The frame and scratch RAMs hold no reset, so an address or a hand-over
  // beat built from a field that was never written shows here as unknown.
  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown(req))
  else $error("line request with an unknown line, query or tag: %h", $sampled(req));

  a_hand_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_beat_valid |-> !$isunknown(hand_beat))
  else $error("hand-over beat of kind %0d at depth %0d atom %0d holds unknown bits: %h",
              $sampled(hand_beat.kind), $sampled(hand_beat.depth), $sampled(hand_beat.atom),
              $sampled(hand_beat.body));

  // ==========================================================================
  // Bound checks of a binding and of an opened list
  // ==========================================================================
  // The sizes and ends of the relations that a binding opens are looked up at
  // P1 and compared at P3, so at P3 they must still be those of the plan.
  for (genvar i = 0; i < MAX_OPENS; i++) begin : g_open
    logic               live;
    logic [REL_W-1:0]   r;
    logic [BOUND_W-1:0] n;

    always_comb begin
      live = (OPEN_CNT_W'(i) < open_n[p3_query][p3_depth]);
      r    = plan_var[p3_query][open_depth[p3_query][p3_depth][i]]
                 .atoms[open_atom[p3_query][p3_depth][i]].rel;
      n    = rel[p3_query][r].n;
    end

    a_open_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        p3_valid && (p3_op == OP_BIND) |-> (p3_open_live[i] == live)
                                           && (!live || (p3_open_n[i] == n)))
    else $error("bound of open %0d at P3 is %0d against %0d of relation %0d", i,
                $sampled(p3_open_n[i]), $sampled(n), $sampled(r));
  end

  logic [REL_W-1:0] target_rel;

  assign target_rel = plan_var[p3_query][p3_target_depth].atoms[p3_target_atom].rel;

  a_open_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      p3_valid && (p3_op == OP_OPEN) |-> (p3_target_e == rel[p3_query][target_rel].e))
  else $error("end of the opened list at P3 is %0d against %0d of relation %0d",
              $sampled(p3_target_e), $sampled(rel[p3_query][target_rel].e), $sampled(target_rel));

  // ==========================================================================
  // Reads stay inside their list
  // ==========================================================================
  a_list_position :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    p2_valid && ((p2_op == OP_LOAD) || (p2_op == OP_ISECT))
      |-> (p2_it.pos >= p2_it.first_pos) && (p2_it.pos < p2_it.end_pos)
  )
  else $error("list block read outside its list");

  // A packed seek probes lines, and its check phase reads the line of the
  // position again.
  a_probe_inside_packed :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    p2_valid && (p2_op == OP_SEEK) && p2_packed
      |-> ({p2_seek.probe_a, 6'd0} < {{(BLK_W + 6 - POS_W) {1'b0}}, p2_it.end_pos})
          && (p2_seek.probe_a >= BLK_W'(p2_it.pos[POS_W-1:6]))
          && (!p2_seek.pair || (({p2_seek.probe_b, 6'd0} < {{(BLK_W + 6 - POS_W) {1'b0}}, p2_it.end_pos})
                                && (p2_seek.probe_b > p2_seek.probe_a)))
  )
  else $error("packed seek probe outside the list or behind the iterator's line");

  a_probe_inside :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    p2_valid && (p2_op == OP_SEEK) && !p2_packed
      |-> ({p2_seek.probe_a, SLOT_W'(0)} < p2_it.end_pos)
          && ({p2_seek.probe_a, SLOT_W'(0)} > p2_it.pos)
          && (!p2_seek.pair || (({p2_seek.probe_b, SLOT_W'(0)} < p2_it.end_pos)
                                && (p2_seek.probe_b > p2_seek.probe_a)))
  )
  else $error("seek probe outside the list or behind the iterator");

  a_offsets_inside :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    p5_valid && (p5_op == OP_OPEN)
      |-> ({1'b0, p5_key} < rel[p5_query][vars[p5_query][p5_target_depth].atoms[p5_target_atom].rel].n)
  )
  else $error("offset read for a key at or above the relation size");

  // ==========================================================================
  // Paired probe order
  // ==========================================================================
  // The keys compared are the last of line A and the first of line B, or,
  // with both probes in one plain line, the first of block probe_b and the
  // key before it. Packed lines give their decoded keys.
  function automatic logic [KEY_W-1:0] line_key(input logic [LINE_W-1:0] data, input int slot);
    return data[KEY_W*slot+:KEY_W];
  endfunction

  logic pair_disorder;

  always_comb begin
    int first_slot;
    first_slot = int'(p2_seek.probe_b & BLK_W'(BLOCKS_LINE - 1)) * BLOCK_IDS;
    if (p2_packed) begin
      pair_disorder = (p2_first_b <= p2_last_a);
    end else if ((p2_seek.probe_a >> $clog2(BLOCKS_LINE)) != (p2_seek.probe_b >> $clog2(BLOCKS_LINE))) begin
      pair_disorder = (line_key(p2_line_b, 0) <= line_key(p2_line_a, LINE_IDS - 1));
    end else begin
      pair_disorder = (first_slot != 0)
                   && (line_key(p2_line_b, first_slot) <= line_key(p2_line_b, first_slot - 1));
    end
  end

  a_pair_order :
  assert property (
    @(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
    p2_valid && (p2_op == OP_SEEK) && p2_seek.pair && pair_disorder
      |-> ##3 wb_valid && wb_free && wb_err_valid
              && ((wb_err_code == ST_LIST_ORDER) || (wb_err_code == ST_MEM_ERROR))
  )
  else $error("a paired probe out of order did not end its step with a list order error");

  // ==========================================================================
  // Seek cost
  // ==========================================================================
  // Every line that the seek steps read counts, a pair as two. The block found
  // must be used from the pair buffer with no further read.
  function automatic int seek_bound(input logic [POS_W-1:0] gap);
    int bits;
    bits = 0;
    while ((POS_W'(1) << bits) < gap) bits++;
    return (bits > SLOT_W) ? 2 * (bits - SLOT_W) + 2 : 2;
  endfunction

  logic [CTX_PER_LANE-1:0]            seeking;
  logic [CTX_PER_LANE-1:0][      7:0] seek_reads;
  logic [CTX_PER_LANE-1:0][POS_W-1:0] seek_from;
  logic [             7:0]            step_reads;
  logic [             7:0]            total_reads;
  logic [       POS_W-1:0]            start_pos;

  always_comb begin
    step_reads  = p5_seek.pair ? 8'd2 : 8'd1;
    total_reads = (seeking[p5_ctx] ? seek_reads[p5_ctx] : 8'd0) + step_reads;
    start_pos   = seeking[p5_ctx] ? seek_from[p5_ctx] : p5_pos;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seeking <= '0;
    end else if (p5_valid) begin
      if ((p5_op == OP_SEEK) && (seek_result == SEEK_NEXT) && !wb_free) begin
        seeking[p5_ctx]    <= 1'b1;
        seek_reads[p5_ctx] <= total_reads;
        seek_from[p5_ctx]  <= start_pos;
      end else begin
        seeking[p5_ctx] <= 1'b0;
      end
    end
  end

  if (BLOCK_IDS == 16) begin : g_seek_cost
    a_seek_cost :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      p5_valid && (p5_op == OP_SEEK) && (seek_result == SEEK_FOUND) && !p5_packed
        |-> (int'(total_reads) <= seek_bound(
        seek_pos - start_pos
    )))
    else
      $error(
          "seek across %0d IDs read %0d lines",
          $sampled(
              seek_pos - start_pos
          ),
          $sampled(
              total_reads
          )
      );
  end

  a_found_kept :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    p5_valid && (p5_op == OP_SEEK) && (seek_result == SEEK_FOUND) && !wb_free
      |-> wb_local && wb_stored
  )
  else $error("block found by a seek is read again");

  // Operations that read no line never go to the line pick
  a_zero_line_local :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    wb_valid && !wb_free && !wb_keep
        && ((wb_op == OP_ROOT) || (wb_op == OP_ENTER) || (wb_op == OP_BIND)
         || (wb_op == OP_EMIT) || (wb_op == OP_FINISH) || (wb_op == OP_GROUP))
      |-> wb_local
  )
  else $error("operation that reads no line is set up as a line read");

  // ==========================================================================
  // Bound keys rise within one entry of a depth
  // ==========================================================================
  logic [CTX_PER_LANE-1:0][LEVELS-1:0]            seen;
  logic [CTX_PER_LANE-1:0][LEVELS-1:0][KEY_W-1:0] prior;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (p5_valid && wr_frame) begin
      if ((p5_op == OP_ENTER) || (p5_op == OP_START) || (p5_op == OP_FILL)
          || (p5_op == OP_COPY)) begin
        seen[wr_ctx][p5_depth] <= 1'b0;
      end else if (p5_op == OP_BIND) begin
        seen[wr_ctx][p5_depth]  <= 1'b1;
        prior[wr_ctx][p5_depth] <= wr_key;
      end
    end
  end

  a_key_rises :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    p5_valid && wr_frame && (p5_op == OP_BIND) && seen[wr_ctx][p5_depth]
      |-> (wr_key > prior[wr_ctx][p5_depth])
  )
  else $error("bound key did not rise within one entry of a depth");

  // ==========================================================================
  // Boundary, intake and result queue
  // ==========================================================================
  // quiet is a register, so an item counts against it from the cycle after
  // its handshake until it leaves the intake register.
  for (genvar q = 0; q < QUERIES; q++) begin : g_quiet
    a_quiet_item :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
        item_take && (item_query == QID_W'(q)) |=> !quiet[q])
    else $error("query %0d quiet in the cycle after the lane took an item of it", q);

    a_quiet_intake :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
        intake_valid && (intake_query == QID_W'(q)) |=> !quiet[q])
    else $error("query %0d quiet while its item waits in the intake register", q);

    // The query copies lag the plan port by three cycles, which the first
    // context of the query reads no earlier than three cycles after its item.
    a_plan_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        plan_valid && (plan_query == QID_W'(q)) |-> quiet[q])
    else $error("plan record of query %0d arrived while the lane held work of it", q);
  end

  a_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reserved) <= RES_QUEUE)
  else $error("result queue reserved past its %0d entries", RES_QUEUE);

  // ==========================================================================
  // Kill per context
  // ==========================================================================
  logic [QUERIES-1:0] kill_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_d <= '0;
    end else begin
      kill_d <= kill;
    end
  end

  for (genvar c = 0; c < CTX_PER_LANE; c++) begin : g_killed
    a_killed_own_query :
    assert property (@(posedge clk) disable iff (!rst_n) killed[c] |-> kill_d[ctx_query[c]])
    else $error("context %0d killed by a kill of a query it does not hold", c);
  end

  // ==========================================================================
  // Splits
  // ==========================================================================
  // The split unit states are numbered as in tg_lane_split.
  localparam logic [2:0] SP_IDLE = 3'd0;
  localparam logic [2:0] SP_DECIDE = 3'd3;
  localparam logic [2:0] SP_SEND = 3'd5;
  localparam logic [2:0] SP_DRAIN = 3'd6;

  logic asked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked <= 1'b0;
    end else if (split_req_take) begin
      asked <= 1'b1;
    end else if (split_rep) begin
      asked <= 1'b0;
    end
  end

  a_split_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(held))
  else $error("more than one donor context held for a split");

  a_split_answer :
  assert property (@(posedge clk) disable iff (!rst_n) split_rep |-> asked && !split_req_take)
  else $error("split reply without a request");

  a_split_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) split_req_take |-> !asked)
  else $error("split request taken before the last one was answered");

  a_split_register :
  assert property (@(posedge clk) disable iff (!rst_n) split_push |-> (split_state == SP_DECIDE))
  else $error("split registration outside the split decision");

  a_split_send_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) send_go |-> (split_state == SP_SEND))
  else $error("hand-over beat built before the registration was acknowledged");

  a_split_beat_after_ack :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    split_beat_valid |-> (split_state == SP_SEND) || (split_state == SP_DRAIN)
  )
  else $error("hand-over beat offered outside the hand-over");

  a_split_beat_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
    split_beat_valid && !split_beat_ready |=> split_beat_valid
  )
  else $error("hand-over beat withdrawn before it was taken");

  a_split_idle_answered :
  assert property (@(posedge clk) disable iff (!rst_n) (split_state == SP_IDLE) |-> !asked || split_rep)
  else $error("split request dropped without a reply");

  // The merge engine may have passed the cut, which the frame does not show
  // before MRET writes the returned positions.
  a_split_merge_returned :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    p5_valid && (p5_op == OP_SPLIT) && split_ok && (p5_pend == OP_MRET) |-> (split_depth != p5_depth)
  )
  else $error("split accepted at a depth whose merge positions are not written back");

  a_fill_beats :
  assert property (@(posedge clk) disable iff (!rst_n) work_beat_take |-> fill_busy)
  else $error("hand-over beat taken with no split item");

  a_fill_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_busy |-> (fill_hot == (CTX_PER_LANE'(1) << fill_ctx)))
  else $error("one-hot recipient %h does not match recipient %0d", $sampled(fill_hot),
              $sampled(fill_ctx));

  a_split_donor_between :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    split_go |-> !in_pipe[split_ctx] && (issued[split_ctx] == 2'b00)
                 && (got[split_ctx] == 2'b00) && !(i1_take && (i1_ctx == split_ctx))
  )
  else $error("split operation picked for context %0d with an operation in flight", split_ctx);

  // The line pick leaves out a donor candidate only through split_hold.
  a_split_donor_held :
  assert property (@(posedge clk) disable iff (!rst_n) split_want |-> split_hold[split_ctx])
  else $error("split candidate %0d is not held out of the line pick", split_ctx);

  // The key being sought is the lowest open candidate, and it stays with the donor.
  logic split_block;

  assign split_block = p5_valid && (p5_op == OP_SPLIT) && split_ok && (split_form == HAND_BLOCK);

  a_split_block_keeps :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    split_block |-> ((split_cut & split_open & (~split_open + BLOCK_IDS'(1))) == '0)
  )
  else $error("block cut hands over the key being sought");

  a_split_block_disjoint :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    split_block |-> (split_cut != '0) && ((split_cut & ~split_open) == '0)
  )
  else $error("block cut hands over no open candidate, or one that is not open");

  // ==========================================================================
  // Splits within the lane
  // ==========================================================================
  logic [CTX_PER_LANE-1:0] ctx_idle;

  always_comb begin
    for (int c = 0; c < CTX_PER_LANE; c++) ctx_idle[c] = (ctx_state[c] == CTX_IDLE);
  end

  a_split_copy_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) copy_go |-> (split_state == SP_SEND))
  else $error("COPY or CUT picked before the registration was acknowledged");

  // Two assertions, each with reset in its antecedent: Verilator fired the
  // joined form in reset from a random start state.
  a_split_copy_idle :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && copy_take |-> ((ctx_idle & ~alloc_sel) != '0)
  )
  else $error("split within the lane found no idle context at its take");

  a_split_copy_next :
  assert property (
    @(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
    rst_n && (copy_sel != '0) |-> $past(copy_take) && ((copy_sel & ~ctx_idle) == '0)
  )
  else $error("split within the lane took a context outside the cycle after its take");

  a_ctx_take_once :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    $onehot0(alloc_sel | copy_sel) && ((alloc_sel & copy_sel) == '0)
    && (((alloc_sel | copy_sel) & ~ctx_idle) == '0)
  )
  else $error("two contexts taken in one cycle, or a context taken that is not idle");

  a_split_fill_kill :
  assert property (@(posedge clk) disable iff (!rst_n) (copying & ctx_idle) == '0)
  else $error("recipient filled within the lane stopped before its donor was released");

  // ==========================================================================
  // Handed positions and their last keys
  // ==========================================================================
  // A merge return leaves both leaf positions without their last keys. Each
  // context keeps the positions of its last return, and a recipient of HALF
  // or REST takes the handed ones, because it may pass them on again before
  // it compares them.
  logic [CTX_PER_LANE-1:0]                        returned;
  logic [CTX_PER_LANE-1:0][LEVEL_W-1:0]           returned_depth;
  logic [CTX_PER_LANE-1:0][  ATOMS-1:0][POS_W-1:0] returned_pos;

  logic start_range;

  assign start_range = (start_form == HAND_HALF) || (start_form == HAND_REST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned <= '0;
    end else if (p5_valid && wr_frame && (p5_op == OP_MRET)) begin
      returned[wr_ctx]       <= 1'b1;
      returned_depth[wr_ctx] <= wr_depth;
      for (int a = 0; a < ATOMS; a++) returned_pos[wr_ctx][a] <= wr_iter[a].pos;
    end else if (start_valid) begin
      returned[wr_ctx]       <= start_range;
      returned_depth[wr_ctx] <= p5_depth;
      for (int a = 0; a < ATOMS; a++) returned_pos[wr_ctx][a] <= start_frame.iter[a].pos;
    end else if (p5_valid && wr_frame && (p5_op == OP_START)) begin
      returned[wr_ctx] <= 1'b0;
    end
  end

  function automatic logic unkeyed(input iter_t it);
    return !it.last_valid && (it.pos != it.first_pos);
  endfunction

  function automatic logic returned_at(input logic [CTX_W-1:0] ctx, input logic [ATOM_W-1:0] atom,
                                       input logic [POS_W-1:0] pos);
    return returned[ctx] && (returned_depth[ctx] == p5_depth) && (returned_pos[ctx][atom] == pos);
  endfunction

  // A recipient compares again the driver of a handed range below the root,
  // and with BLOCK the resolving atom and the later atoms other than the
  // driver. Each such position lies at its list's begin, carries its last key,
  // or is the one that the recipient's PRIOR reads first. HALF and REST pass
  // the other atoms on as they are, so one of them that lacks its key lies at
  // the leaf of a two-atom variable, the only kind that is merged.
  logic [ATOMS-1:0] start_needs;
  logic [ATOMS-1:0] start_passed;
  logic             start_leaf;

  assign start_leaf = (p5_depth == LEVEL_W'(qry[p5_query].nvars - 1'b1))
                   && (vars[p5_query][p5_depth].natoms == 3'd2);

  always_comb begin
    for (int a = 0; a < ATOMS; a++) begin
      logic compared;
      logic other;
      other    = (3'(a) < vars[p5_query][p5_depth].natoms) && (ATOM_W'(a) != start_frame.driver);
      compared = (3'(a) < vars[p5_query][p5_depth].natoms)
              && ((start_range && (p5_depth != '0) && (ATOM_W'(a) == start_frame.driver))
                  || ((start_form == HAND_BLOCK) && !start_label && other
                      && (ATOM_W'(a) >= start_frame.ratom)));
      start_needs[a]  = compared && unkeyed(start_frame.iter[a]);
      start_passed[a] = start_range && other && unkeyed(start_frame.iter[a]);
    end
  end

  // Within the lane the donor of a COPY is the context of the step, so its
  // returned positions are checked here. Between lanes the donor's checker
  // checks each iterator beat as it is sent.
  logic copy_returned;

  always_comb begin
    copy_returned = 1'b1;
    for (int a = 0; a < ATOMS; a++) begin
      if (start_passed[a] && !returned_at(p5_ctx, ATOM_W'(a), start_frame.iter[a].pos)) begin
        copy_returned = 1'b0;
      end
    end
  end

  a_hand_last_key :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    start_valid |-> ((start_needs == '0)
                     || ((start_op == OP_PRIOR) && (start_needs == (ATOMS'(1) << start_sub))))
                    && ((start_passed == '0)
                        || (start_leaf && ((p5_op == OP_FILL) || copy_returned)))
  )
  else
    $error("handed position without its last key, at neither its begin, a PRIOR nor a return");

  logic  send_passed;
  iter_t send_iter;

  assign send_iter = iter_t'(send_beat.body[$bits(iter_t)-1:0]);
  assign send_passed = p5_valid && (p5_op == OP_SEND) && (send_beat.kind == BEAT_ITER)
                    && (p5_depth == hand_depth)
                    && ((hand_form == HAND_HALF) || (hand_form == HAND_REST))
                    && (3'(send_beat.atom) < vars[p5_query][p5_depth].natoms)
                    && (send_beat.atom != p5_driver) && unkeyed(send_iter);

  a_hand_returned :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    send_passed |-> start_leaf && returned_at(p5_ctx, send_beat.atom, send_iter.pos)
  )
  else $error("iterator beat without its last key that is not a merge return");

  c_hand_returned :
  cover property (
    @(posedge clk) disable iff (!rst_n) send_passed || (start_valid && (start_passed != '0))
  );

  // ==========================================================================
  // Holding flags
  // ==========================================================================
  // An item counts busy in idle from the cycle after its handshake, through
  // its wait and check in the intake register, until its context takes it.
  logic [QUERIES-1:0] holding_expect;

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      logic holds;
      holds = (item_take && (item_query == QID_W'(q)))
           || ((intake_wait || (alloc_sel != '0)) && (intake_query == QID_W'(q)));
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        holds |= (ctx_state[c] != CTX_IDLE) && (ctx_query[c] == QID_W'(q));
      end
      holding_expect[q] <= holds;
    end
  end

  a_holding :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      holding == holding_expect)
  else
    $error(
        "holding %b, expected %b from the contexts and items of the cycle before",
        $sampled(holding),
        $sampled(holding_expect)
    );

  // ==========================================================================
  // Waiting flags
  // ==========================================================================
  // Read from the state register alone, so a donor taken as it enters WAIT
  // counts and a merge block waiting for its owner's credit does not.
  logic [QUERIES-1:0] waiting_expect;

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      logic waits;
      waits = 1'b0;
      for (int c = 0; c < CTX_PER_LANE; c++) begin
        waits |= (ctx_state[c] == CTX_WAIT) && (ctx_query[c] == QID_W'(q));
      end
      waiting_expect[q] <= waits;
    end
  end

  a_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid[0]))
      waiting == waiting_expect)
  else
    $error(
        "waiting %b, expected %b from the context states of the cycle before",
        $sampled(waiting),
        $sampled(waiting_expect)
    );

endmodule
