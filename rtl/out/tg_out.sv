// ============================================================================
// tg_out.sv : Result intake, tuple packer and query output
// ============================================================================

module tg_out
  import tg_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
           tg_plan_if.unit                plan,
           tg_ctl_if.unit                 ctl,
           tg_result_if.out               result [LANES],
           tg_finish_if.out               finish,
           tg_flush_if.out                flush,
           tg_csr_if.out                  csr,
           tg_err_if.src                  err,
    output logic            [QUERIES-1:0] stalled,
    output logic            [QUERIES-1:0] quiet,

    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [    LINE_W-1:0] m_axi_wdata,
    output logic [LINE_BYTES-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================
  localparam int SOURCES = LANES * QUERIES;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int SLOT_DEPTH = 4;
  localparam int RESV_W = $clog2(SLOT_DEPTH + 1);
  localparam int TUPLE_W = $clog2(BLOCK_IDS + 1);
  localparam int WORD_W = $clog2(BLOCK_IDS * LEVELS + 1);
  localparam int INDEX_W = $clog2(BLOCK_IDS + LINE_IDS + LEVELS);
  localparam int QSEL_W = $clog2(QUERIES);
  localparam int INTAKE_CNT_W = $clog2(RESULT_CREDITS + 1);

  typedef struct packed {
    result_kind_e                    kind;
    logic [CHUNK_W-1:0]              chunk;
    logic [LEVELS-2:0][KEY_W-1:0]    prefix;
    logic [BLOCK_IDS-1:0][KEY_W-1:0] keys;
    logic [TUPLE_W-1:0]              tuples;
    logic [WORD_W-1:0]               words;
    logic [COUNT_W-1:0]              count;
  } slot_t;

  // Quotient and remainder of a small word offset by the tuple size
  function automatic logic [7:0] split_words(input logic [2:0] size, input logic [4:0] words);
    logic [4:0] whole;
    logic [2:0] rest;
    whole = '0;
    rest  = '0;
    for (int n = 1; n <= LEVELS; n++) begin
      if (size == 3'(n)) begin
        for (int w = 0; w < 32; w++) begin
          if (words == 5'(w)) begin
            whole = 5'(w / n);
            rest  = 3'(w % n);
          end
        end
      end
    end
    return {whole, rest};
  endfunction

  // ==========================================================================
  // Plan copy and slot events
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

  // Slot controls are registered on entry, so a start or a kill acts one
  // cycle after it is raised.
  logic [QUERIES-1:0]              active;
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch;
  logic [QUERIES-1:0]              active_d;
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch_d;
  logic [QUERIES-1:0]              start;
  logic [QUERIES-1:0]              killed;
  logic [QUERIES-1:0]              stop;
  logic [QUERIES-1:0]              tuple_form;
  logic [QUERIES-1:0]              count_form;
  logic [QUERIES-1:0][        2:0] nvars;
  logic [QUERIES-1:0][ ADDR_W-1:0] out_base;
  logic [QUERIES-1:0][        4:0] out_log2;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      start[q]      = active[q] && (!active_d[q] || (epoch[q] != epoch_d[q]));
      stop[q]       = killed[q];
      tuple_form[q] = (qry[q].form == FORM_TUPLES);
      count_form[q] = (qry[q].form == FORM_COUNT);
      nvars[q]      = qry[q].nvars;
      out_base[q]   = qry[q].out_base;
      out_log2[q]   = qry[q].out_log2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= '0;
      epoch    <= '0;
      active_d <= '0;
      epoch_d  <= '0;
      killed   <= '0;
    end else begin
      active   <= ctl.active;
      epoch    <= ctl.epoch;
      active_d <= active;
      epoch_d  <= epoch;
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          killed[q] <= 1'b0;
        end else if (ctl.kill[q] && active[q]) begin
          killed[q] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Intake queues, one per lane and query
  // ==========================================================================
  logic    [SOURCES-1:0]                   head_valid;
  result_t [SOURCES-1:0]                   head;
  logic    [SOURCES-1:0]                   head_pop;
  logic    [SOURCES-1:0]                   queue_ready;
  logic    [SOURCES-1:0][INTAKE_CNT_W-1:0] queue_count;
  logic    [  LANES-1:0]                   credit_valid;
  // Intake transfers, watched by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic    [  LANES-1:0]                   lane_push;
  logic    [  LANES-1:0]                   lane_valid;
  logic    [  LANES-1:0]                   lane_accept;
  result_t [  LANES-1:0]                   lane_entry;
  logic    [  LANES-1:0][       QID_W-1:0] lane_query;
  // verilator lint_on UNUSEDSIGNAL
  logic    [  LANES-1:0][       QID_W-1:0] credit_query;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [QUERIES-1:0] lane_ready;

    for (genvar q = 0; q < QUERIES; q++) begin : g_query
      localparam int S = l * QUERIES + q;

      tg_fifo #(
          .WIDTH($bits(result_t)),
          .DEPTH(RESULT_CREDITS)
      ) u_intake (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (result[l].valid && (result[l].result.query == QID_W'(q))),
          .in_ready (queue_ready[S]),
          .in_data  (result[l].result),
          .out_valid(head_valid[S]),
          .out_ready(head_pop[S]),
          .out_data (head[S]),
          .count    (queue_count[S])
      );

      assign lane_ready[q] = queue_ready[S];
    end

    assign result[l].ready        = result[l].valid && lane_ready[result[l].result.query];
    assign lane_push[l]           = result[l].valid && result[l].ready;
    assign lane_valid[l]          = result[l].valid;
    assign lane_accept[l]         = result[l].ready;
    assign lane_entry[l]          = result[l].result;
    assign lane_query[l]          = result[l].result.query;
    assign result[l].credit_valid = credit_valid[l];
    assign result[l].credit_query = credit_query[l];
  end

  // ==========================================================================
  // Intake arbiter
  // ==========================================================================
  // Entries that are dropped need no packer slot. Every entry taken out of a
  // queue returns one credit to its lane.
  logic [ QUERIES-1:0][RESV_W-1:0] reserved;
  logic [ SOURCES-1:0]             drop;
  logic [ SOURCES-1:0]             request;
  logic [SOURCE_W-1:0]             last_grant;
  logic                            grant_valid;
  logic [SOURCE_W-1:0]             grant;
  logic [  LANE_W-1:0]             grant_lane;
  logic [   QID_W-1:0]             grant_query;
  logic                            grant_drop;
  logic [ QUERIES-1:0]             slot_pop;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      int q;
      q = s % QUERIES;
      drop[s] = !active[q] || stop[q] || (head[s].epoch != epoch[q]) ||
          (head[s].kind == RES_COUNT) || ((head[s].kind == RES_BLOCK) && !tuple_form[q]);
      request[s] = head_valid[s] && (drop[s] || (reserved[q] != RESV_W'(SLOT_DEPTH)));
    end
  end

  // Round robin from the source after the last grant
  always_comb begin
    logic [2*SOURCES-1:0] doubled;
    logic [2*SOURCES-1:0] masked;
    grant_valid = 1'b0;
    grant       = '0;
    doubled     = {request, request};
    masked      = doubled & ({2 * SOURCES{1'b1}} << (int'(last_grant) + 1));
    for (int s = 2 * SOURCES - 1; s >= 0; s--) begin
      if (masked[s]) begin
        grant_valid = 1'b1;
        grant       = SOURCE_W'(s);
      end
    end
    grant_lane  = LANE_W'({1'b0, grant} >> QID_W);
    grant_query = QID_W'(grant);
    grant_drop  = drop[grant];
    for (int s = 0; s < SOURCES; s++) begin
      head_pop[s] = grant_valid && (grant == SOURCE_W'(s));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant   <= '0;
      credit_valid <= '0;
      credit_query <= '0;
      reserved     <= '0;
    end else begin
      if (grant_valid) begin
        last_grant <= grant;
      end
      for (int l = 0; l < LANES; l++) begin
        credit_valid[l] <= grant_valid && (grant_lane == LANE_W'(l));
        credit_query[l] <= grant_query;
      end
      for (int q = 0; q < QUERIES; q++) begin
        reserved[q] <= reserved[q]
            + RESV_W'(grant_valid && !grant_drop && (grant_query == QID_W'(q)))
            - RESV_W'(slot_pop[q]);
      end
    end
  end

  // ==========================================================================
  // Block compaction
  // ==========================================================================
  logic                                 take_valid;
  logic    [    QID_W-1:0]              take_query;
  result_t                              take;
  logic                                 rank_valid;
  logic    [    QID_W-1:0]              rank_query;
  // The query, epoch and depth fields are spent at the arbiter
  // verilator lint_off UNUSEDSIGNAL
  result_t                              rank_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic    [BLOCK_IDS-1:0][TUPLE_W-1:0] rank;
  logic    [  TUPLE_W-1:0]              rank_tuples;
  logic    [   WORD_W-1:0]              rank_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
      rank_valid <= 1'b0;
    end else begin
      take_valid <= grant_valid && !grant_drop;
      rank_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    take_query <= grant_query;
    take       <= head[grant];
  end

  // Rank of every key among the set mask bits, and the block's word count
  always_ff @(posedge clk) begin
    logic [TUPLE_W-1:0] running;
    running = '0;
    for (int i = 0; i < BLOCK_IDS; i++) begin
      rank[i] <= running;
      running = running + TUPLE_W'(take.mask[i]);
    end
    if (take.kind != RES_BLOCK) begin
      running = '0;
    end
    rank_tuples <= running;
    rank_words  <= WORD_W'(running) * WORD_W'(nvars[take_query]);
    rank_query  <= take_query;
    rank_entry  <= take;
  end

  slot_t packed_entry;

  always_comb begin
    packed_entry.kind   = rank_entry.kind;
    packed_entry.chunk  = rank_entry.chunk;
    packed_entry.prefix = rank_entry.prefix;
    packed_entry.tuples = rank_tuples;
    packed_entry.words  = rank_words;
    packed_entry.count  = rank_entry.count;
    for (int t = 0; t < BLOCK_IDS; t++) begin
      packed_entry.keys[t] = '0;
      for (int i = 0; i < BLOCK_IDS; i++) begin
        if (rank_entry.mask[i] && (rank[i] == TUPLE_W'(t))) begin
          packed_entry.keys[t] = packed_entry.keys[t] | rank_entry.keys[i];
        end
      end
    end
  end

  // ==========================================================================
  // Packer slots, one queue per query
  // ==========================================================================
  logic  [QUERIES-1:0] slot_valid;
  slot_t [QUERIES-1:0] slot_head;

  for (genvar q = 0; q < QUERIES; q++) begin : g_slot
    // verilator lint_off UNUSEDSIGNAL
    logic                            slot_in_ready;
    logic [$clog2(SLOT_DEPTH+1)-1:0] slot_count;
    // verilator lint_on UNUSEDSIGNAL

    tg_fifo #(
        .WIDTH($bits(slot_t)),
        .DEPTH(SLOT_DEPTH)
    ) u_slot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rank_valid && (rank_query == QID_W'(q))),
        .in_ready (slot_in_ready),
        .in_data  (packed_entry),
        .out_valid(slot_valid[q]),
        .out_ready(slot_pop[q]),
        .out_data (slot_head[q]),
        .count    (slot_count)
    );
  end

  // ==========================================================================
  // Ring space
  // ==========================================================================
  // Room is known three cycles late, so the lines sent in the last two cycles
  // are taken off again.
  logic [QUERIES-1:0][31:0] lines_made;
  logic [QUERIES-1:0][31:0] cons;
  logic [QUERIES-1:0][31:0] used;
  logic [QUERIES-1:0][32:0] ring_size;
  logic [QUERIES-1:0][ 1:0] room;
  logic [QUERIES-1:0]       sent_1;
  logic [QUERIES-1:0]       sent_2;
  logic [QUERIES-1:0]       room_ok;
  logic [QUERIES-1:0]       sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cons <= '0;
      used <= '0;
      ring_size <= '0;
      room <= '0;
      sent_1 <= '0;
      sent_2 <= '0;
    end else begin
      cons   <= csr.out_cons;
      sent_1 <= sent;
      for (int q = 0; q < QUERIES; q++) begin
        ring_size[q] <= 33'd1 << out_log2[q];
      end
      sent_2 <= sent_1;
      for (int q = 0; q < QUERIES; q++) begin
        logic [32:0] left;
        used[q] <= lines_made[q] - cons[q];
        left = ring_size[q] - {1'b0, used[q]};
        if (left[32]) begin
          room[q] <= 2'd0;
        end else if (left > 33'd3) begin
          room[q] <= 2'd3;
        end else begin
          room[q] <= left[1:0];
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      room_ok[q] = room[q] > (2'(sent_1[q]) + 2'(sent_2[q]));
    end
  end

  // ==========================================================================
  // Packer choice
  // ==========================================================================
  logic [QUERIES-1:0]      flush_want;
  logic [QUERIES-1:0]      flush_line_done;
  logic [QUERIES-1:0]      intake_empty;
  logic [QUERIES-1:0]      line_free;
  logic                    line_room;
  logic [QUERIES-1:0]      can_block;
  logic [QUERIES-1:0]      can_flush;
  logic [QUERIES-1:0]      candidate;
  logic [ QSEL_W-1:0]      last_pick;
  logic                    pick_valid;
  logic [ QSEL_W-1:0]      pick;
  logic [QUERIES-1:0][3:0] fill;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      intake_empty[q] = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        if (queue_count[l*QUERIES+q] != '0) begin
          intake_empty[q] = 1'b0;
        end
      end
      line_free[q] = room_ok[q] && line_room;
      can_block[q] = slot_valid[q] && (stop[q] || (slot_head[q].kind != RES_BLOCK) || line_free[q]);
      can_flush[q] = flush_want[q] && !flush_line_done[q] && intake_empty[q] &&
          (reserved[q] == '0) && ((fill[q] == '0) || line_free[q] || (stop[q] && !room_ok[q]));
      candidate[q] = can_block[q] || can_flush[q];
    end
  end

  always_comb begin
    logic [2*QUERIES-1:0] doubled;
    logic [2*QUERIES-1:0] masked;
    pick_valid = 1'b0;
    pick       = '0;
    doubled    = {candidate, candidate};
    masked     = doubled & ({2 * QUERIES{1'b1}} << (int'(last_pick) + 1));
    for (int s = 2 * QUERIES - 1; s >= 0; s--) begin
      if (masked[s]) begin
        pick_valid = 1'b1;
        pick       = QSEL_W'(s);
      end
    end
  end

  logic              merge_valid;
  logic [QSEL_W-1:0] merge_query;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick   <= '0;
      merge_valid <= 1'b0;
      merge_query <= '0;
    end else begin
      merge_valid <= pick_valid;
      merge_query <= pick;
      if (pick_valid) begin
        last_pick <= pick;
      end
    end
  end

  // ==========================================================================
  // Packer
  // ==========================================================================
  logic  [ QUERIES-1:0]                     block_started;
  logic  [ QUERIES-1:0][ TUPLE_W-1:0]       block_tuple;
  logic  [ QUERIES-1:0][         2:0]       block_field;
  logic  [ QUERIES-1:0][  WORD_W-1:0]       block_left;
  logic  [ QUERIES-1:0][LINE_IDS-1:0][31:0] acc;

  // verilator lint_off UNUSEDSIGNAL
  slot_t                                    cur;
  // verilator lint_on UNUSEDSIGNAL
  logic  [         2:0]                     cur_nvars;
  logic  [         3:0]                     cur_fill;
  logic  [  WORD_W-1:0]                     cur_left;
  logic  [ TUPLE_W-1:0]                     cur_tuple;
  logic  [         2:0]                     cur_field;
  logic  [         4:0]                     space;
  logic                                     emit;
  logic  [         4:0]                     taken_words;
  logic  [LINE_IDS-1:0][        31:0]       merged;
  logic  [         7:0]                     end_split;
  logic                                     op_drop;
  logic                                     op_finish;
  logic                                     op_block;
  logic                                     op_flush;
  logic                                     flush_emit;
  logic                                     flush_discard;

  // The prefix is padded to eight words so that every field index reads a
  // defined word.
  logic  [         7:0][   KEY_W-1:0]       prefix_ext;

  assign prefix_ext = {{((8 - (LEVELS - 1)) * KEY_W) {1'b0}}, slot_head[merge_query].prefix};

  always_comb begin
    cur       = slot_head[merge_query];
    cur_nvars = nvars[merge_query];
    cur_fill  = fill[merge_query];
    if (block_started[merge_query]) begin
      cur_left  = block_left[merge_query];
      cur_tuple = block_tuple[merge_query];
      cur_field = block_field[merge_query];
    end else begin
      cur_left  = cur.words;
      cur_tuple = '0;
      cur_field = '0;
    end
    space       = 5'd16 - 5'(cur_fill);
    emit        = (WORD_W'(space) <= cur_left);
    taken_words = emit ? space : 5'(cur_left);

    // Line words: the carried partial line, then the block's tuple stream
    for (int i = 0; i < LINE_IDS; i++) begin
      logic [        4:0] offset;
      logic [        7:0] split;
      // verilator lint_off UNUSEDSIGNAL
      logic [INDEX_W-1:0] index;
      // verilator lint_on UNUSEDSIGNAL
      offset = 5'(cur_field) + 5'(i) - 5'(cur_fill);
      split  = split_words(cur_nvars, offset);
      index  = INDEX_W'(cur_tuple) + INDEX_W'(split[7:3]);
      if (i < int'(cur_fill)) begin
        merged[i] = acc[merge_query][i];
      end else begin
        if (split[2:0] < cur_nvars - 3'd1) begin
          merged[i] = prefix_ext[split[2:0]];
        end else begin
          merged[i] = cur.keys[index[$clog2(BLOCK_IDS)-1:0]];
        end
      end
    end
    end_split = split_words(cur_nvars, 5'(cur_field) + taken_words);

    op_drop   = merge_valid && slot_valid[merge_query] &&
        (stop[merge_query] ||
         ((cur.kind != RES_BLOCK) && (cur.kind != RES_FINISH)));
    op_finish = merge_valid && slot_valid[merge_query] && !stop[merge_query] &&
        (cur.kind == RES_FINISH);
    op_block  = merge_valid && slot_valid[merge_query] && !stop[merge_query] &&
        (cur.kind == RES_BLOCK) && line_free[merge_query];
    op_flush = merge_valid && !slot_valid[merge_query] && can_flush[merge_query];
    flush_emit = op_flush && (cur_fill != '0) && line_free[merge_query];
    flush_discard = op_flush && (cur_fill != '0) && !line_free[merge_query];

    for (int q = 0; q < QUERIES; q++) begin
      slot_pop[q] = (merge_query == QSEL_W'(q)) &&
          (op_drop || op_finish || (op_block && (cur_left == WORD_W'(taken_words))));
      sent[q] = (merge_query == QSEL_W'(q)) && ((op_block && emit) || flush_emit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_started   <= '0;
      block_tuple     <= '0;
      block_field     <= '0;
      block_left      <= '0;
      fill            <= '0;
      lines_made      <= '0;
      flush_line_done <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          block_started[q]   <= 1'b0;
          fill[q]            <= '0;
          lines_made[q]      <= '0;
          flush_line_done[q] <= 1'b0;
        end else if (merge_query == QSEL_W'(q)) begin
          if (op_drop || op_finish) begin
            block_started[q] <= 1'b0;
          end
          if (op_block) begin
            if (cur_left == WORD_W'(taken_words)) begin
              block_started[q] <= 1'b0;
            end else begin
              block_started[q] <= 1'b1;
              block_tuple[q]   <= cur_tuple + TUPLE_W'(end_split[7:3]);
              block_field[q]   <= end_split[2:0];
              block_left[q]    <= cur_left - WORD_W'(taken_words);
            end
            fill[q] <= emit ? 4'd0 : cur_fill + 4'(taken_words);
          end
          if (op_flush) begin
            flush_line_done[q] <= 1'b1;
            fill[q]            <= '0;
          end
          if (sent[q]) begin
            lines_made[q] <= lines_made[q] + 32'd1;
          end
        end
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (flush.done_valid && (flush.done_query == QID_W'(q))) begin
          flush_line_done[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_block && !emit) begin
      acc[merge_query] <= merged;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic flush_discard_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign flush_discard_unused = flush_discard;

  // ==========================================================================
  // Chunk finishes and counts
  // ==========================================================================
  logic                     count_valid;
  logic [ QSEL_W-1:0]       count_query;
  logic [COUNT_W-1:0]       count_value;
  logic                     high_valid;
  logic [ QSEL_W-1:0]       high_query;
  logic [       31:0]       high_value;
  logic                     high_carry;
  logic [QUERIES-1:0][31:0] sum_low;
  logic [QUERIES-1:0][31:0] sum_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish.valid <= 1'b0;
      count_valid  <= 1'b0;
      high_valid   <= 1'b0;
    end else begin
      finish.valid <= op_finish;
      count_valid  <= op_finish && count_form[merge_query];
      high_valid   <= count_valid;
    end
  end

  always_ff @(posedge clk) begin
    finish.finish.query <= QID_W'(merge_query);
    finish.finish.chunk <= cur.chunk;
    count_query         <= merge_query;
    count_value         <= cur.count;
  end

  // Low half first, then the high half with the carry a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_low  <= '0;
      sum_high <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          sum_low[q]  <= '0;
          sum_high[q] <= '0;
        end else begin
          if (count_valid && (count_query == QSEL_W'(q))) begin
            sum_low[q] <= sum_low[q] + count_value[31:0];
          end
          if (high_valid && (high_query == QSEL_W'(q))) begin
            sum_high[q] <= sum_high[q] + high_value + 32'(high_carry);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    // verilator lint_off UNUSEDSIGNAL
    logic [32:0] low_total;
    // verilator lint_on UNUSEDSIGNAL
    low_total = {1'b0, sum_low[count_query]} + {1'b0, count_value[31:0]};
    high_query <= count_query;
    high_value <= count_value[63:32];
    high_carry <= low_total[32];
  end

  // ==========================================================================
  // Write port
  // ==========================================================================
  logic [QUERIES-1:0]              write_idle;
  logic [QUERIES-1:0][       31:0] lines_written;
  logic [QUERIES-1:0][COUNT_W-1:0] tuples_written;
  logic [QUERIES-1:0]              write_err;

  tg_out_write u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .nvars         (nvars),
      .out_base      (out_base),
      .out_log2      (out_log2),
      .line_room     (line_room),
      .line_valid    (op_block && emit || flush_emit),
      .line_query    (QID_W'(merge_query)),
      .line_index    (lines_made[merge_query]),
      .line_data     (op_flush ? acc[merge_query] : merged),
      .line_words    (5'(cur_fill)),
      .line_last     (op_flush),
      .rec_valid     (flush.rec_valid),
      .rec_ready     (flush.rec_ready),
      .rec           (flush.rec),
      .rec_done_valid(flush.rec_done_valid),
      .rec_done_err  (flush.rec_done_err),
      .idle          (write_idle),
      .lines_written (lines_written),
      .tuples_written(tuples_written),
      .write_err     (write_err),
      .err_valid     (err.valid),
      .err_ev        (err.ev),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp)
  );

  // ==========================================================================
  // Checker taps
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  logic                           tap_flush_valid;
  logic                           tap_flush_ready;
  logic       [  QID_W-1:0]       tap_flush_query;
  logic                           tap_rec_valid;
  logic                           tap_rec_ready;
  record_wr_t                     tap_rec;
  logic                           tap_finish_valid;
  logic                           tap_done_valid;
  logic       [QUERIES-1:0][31:0] tap_out_cons;
  // verilator lint_on UNUSEDSIGNAL

  assign tap_flush_valid  = flush.flush_valid;
  assign tap_flush_ready  = flush.flush_ready;
  assign tap_flush_query  = flush.flush_query;
  assign tap_rec_valid    = flush.rec_valid;
  assign tap_rec_ready    = flush.rec_ready;
  assign tap_rec          = flush.rec;
  assign tap_finish_valid = finish.valid;
  assign tap_done_valid   = flush.done_valid;
  assign tap_out_cons     = csr.out_cons;

  // ==========================================================================
  // Flush and query status
  // ==========================================================================
  logic [QUERIES-1:0] count_busy;
  logic [QUERIES-1:0] done_ready;
  logic               flush_accept;

  assign flush_accept = flush.flush_valid && flush.flush_ready;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      count_busy[q] = (count_valid && (count_query == QSEL_W'(q))) ||
          (high_valid && (high_query == QSEL_W'(q)));
      done_ready[q] = flush_want[q] && flush_line_done[q] && write_idle[q] && !count_busy[q] &&
          !flush_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush.flush_ready <= 1'b0;
      flush_want        <= '0;
      flush.done_valid  <= 1'b0;
      flush.done_query  <= '0;
      flush.done        <= '0;
    end else begin
      flush.flush_ready <= 1'b1;
      flush.done_valid  <= 1'b0;
      for (int q = QUERIES - 1; q >= 0; q--) begin
        if (done_ready[q] && !flush.done_valid) begin
          flush.done_valid     <= 1'b1;
          flush.done_query     <= QID_W'(q);
          flush.done.count     <= count_form[q] ? {sum_high[q], sum_low[q]} : tuples_written[q];
          flush.done.write_err <= write_err[q];
          flush.done.limit_hit <= 1'b0;
        end
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q] || (flush.done_valid && (flush.done_query == QID_W'(q)))) begin
          flush_want[q] <= 1'b0;
        end else if (flush_accept && (flush.flush_query == QID_W'(q))) begin
          flush_want[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled      <= '0;
      quiet        <= '0;
      csr.out_prod <= '0;
      csr.q_count  <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        stalled[q] <= active[q] && tuple_form[q] && (room[q] == '0);
        quiet[q] <= intake_empty[q] && (reserved[q] == '0) && write_idle[q] && !count_busy[q];
        csr.out_prod[q] <= lines_written[q];
        csr.q_count[q] <= count_form[q] ? {sum_high[q], sum_low[q]} : tuples_written[q];
      end
    end
  end

endmodule
