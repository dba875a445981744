// ============================================================================
// tg_out_pack.sv : Packer choice, tuple packer and line words
// ============================================================================

module tg_out_pack
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Query state
    input logic [QUERIES-1:0]       start,
    input logic [QUERIES-1:0]       stop,
    input logic [QUERIES-1:0]       killed,
    input logic [QUERIES-1:0][ 2:0] nvars,

    // Packer slot heads
    input  logic  [QUERIES-1:0] slot_valid,
    input  slot_t [QUERIES-1:0] slot_head,
    output logic  [QUERIES-1:0] slot_pop,

    // Ring room and write queue room
    input  logic [QUERIES-1:0]       room_ok,
    input  logic [QUERIES-1:0]       room_two,
    input  logic [QUERIES-1:0]       need_two,
    input  logic                     line_room,
    output logic [QUERIES-1:0]       block_free,
    output logic [QUERIES-1:0]       sent,
    output logic [QUERIES-1:0][31:0] lines_made,

    // Flush steps
    input  logic [QUERIES-1:0] flush_want,
    input  logic [QUERIES-1:0] queues_empty,
    input  logic               done_valid,
    input  logic [  QID_W-1:0] done_query,
    output logic [QUERIES-1:0] flush_line_done,
    output logic               op_flush,
    output logic               flush_emit,

    // Chunk finishes
    output logic               op_finish,
    output logic [  QID_W-1:0] merge_query,
    output logic [CHUNK_W-1:0] finish_chunk,
    output logic [COUNT_W-1:0] finish_count,

    // Lines to the write unit
    output logic              line_reserve,
    output logic              move_line,
    output logic              move_flush,
    output logic [ QID_W-1:0] move_query,
    output logic [      31:0] move_index,
    output logic [       3:0] move_fill,
    output logic [LINE_W-1:0] line_data
);

  // ==========================================================================
  // Packer choice
  // ==========================================================================
  logic [QUERIES-1:0]      line_free;
  logic [QUERIES-1:0]      can_block;
  logic [QUERIES-1:0]      can_flush;
  logic [QUERIES-1:0]      candidate;
  logic [  QID_W-1:0]      last_pick;
  logic                    pick_valid;
  logic [  QID_W-1:0]      pick;
  logic [QUERIES-1:0][3:0] fill;
  // Words left in the partial line, kept beside the fill to spare a subtract
  logic [QUERIES-1:0][4:0] space;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      line_free[q] = room_ok[q] && line_room;
      block_free[q] = (need_two[q] ? room_two[q] : room_ok[q]) && line_room;
      can_block[q]  = slot_valid[q] && (stop[q] || (slot_head[q].kind != RES_BLOCK) || block_free[q]);
      can_flush[q] = flush_want[q] && !flush_line_done[q] && queues_empty[q] &&
          ((fill[q] == '0) || line_free[q] || (stop[q] && !room_ok[q]));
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
        pick       = QID_W'(s);
      end
    end
  end

  logic merge_valid;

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
  logic  [ QUERIES-1:0]                      block_started;
  logic  [ QUERIES-1:0][  TUPLE_W-1:0]       block_tuple;
  logic  [ QUERIES-1:0][          2:0]       block_field;
  logic  [ QUERIES-1:0][   WORD_W-1:0]       block_left;

  // verilator lint_off UNUSEDSIGNAL
  slot_t                                     cur;
  // verilator lint_on UNUSEDSIGNAL
  logic  [         3:0]                      cur_fill;
  logic                                      emit;
  logic                                      tail_cut;
  logic                                      op_drop;
  logic                                      op_block;
  logic                                      op_tail;
  logic                                      flush_discard;

  // The prefix is padded to eight words so that every field index reads a
  // defined word.
  logic  [         7:0][    KEY_W-1:0]       prefix_ext;

  assign prefix_ext = {{((8 - (LEVELS - 1)) * KEY_W) {1'b0}}, slot_head[merge_query].prefix};

  // Every query's step is worked out from its own flops, and the chosen
  // query's result is selected afterwards, to keep the query select out of
  // the word table and block position paths.
  logic [QUERIES-1:0][ WORD_W-1:0] step_left;
  logic [QUERIES-1:0][TUPLE_W-1:0] step_tuple;
  logic [QUERIES-1:0][        2:0] step_field;
  logic [QUERIES-1:0]              step_tail;
  logic [QUERIES-1:0]              step_emit;
  logic [QUERIES-1:0][        4:0] step_taken;
  logic [QUERIES-1:0]              step_last;
  logic [QUERIES-1:0][        7:0] step_split;
  logic [QUERIES-1:0][TUPLE_W-1:0] step_next;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      logic [4:0] room_words;
      logic [7:0] split_emit;
      logic [7:0] split_rest;
      if (block_started[q]) begin
        step_left[q]  = block_left[q];
        step_tuple[q] = block_tuple[q];
        step_field[q] = block_field[q];
      end else begin
        step_left[q]  = slot_head[q].words;
        step_tuple[q] = '0;
        step_field[q] = '0;
      end

      // A killed query that stopped inside a tuple takes only the rest of
      // that tuple into the partial line, for the flush to write.
      step_tail[q] = stop[q] && block_started[q] && (step_field[q] != '0);
      if (step_tail[q]) begin
        step_left[q] = WORD_W'(nvars[q] - step_field[q]);
      end
      // Both word table reads are made before the line-end compare is known
      room_words    = space[q];
      step_emit[q]  = (WORD_W'(room_words) <= step_left[q]);
      step_taken[q] = step_emit[q] ? room_words : 5'(step_left[q]);
      step_last[q]  = (step_left[q] == WORD_W'(step_taken[q]));
      // A tail step ends its tuple, at offset nvars, which spares the table
      // read the subtract of the tail length.
      split_emit    = split_words(nvars[q], 5'(step_field[q]) + room_words);
      split_rest    = step_tail[q] ? 8'b0000_1000 :
          split_words(nvars[q], 5'(step_field[q]) + 5'(block_started[q] ? block_left[q] :
                                                      slot_head[q].words));
      step_split[q] = step_emit[q] ? split_emit : split_rest;
      // The next tuple is added for both table reads, ahead of the select
      step_next[q]  = step_emit[q] ? step_tuple[q] + TUPLE_W'(split_emit[7:3]) :
          step_tuple[q] + TUPLE_W'(split_rest[7:3]);
    end
  end

  always_comb begin
    cur         = slot_head[merge_query];
    cur_fill    = fill[merge_query];
    tail_cut    = step_tail[merge_query];
    emit        = step_emit[merge_query];


    op_tail = merge_valid && slot_valid[merge_query] && tail_cut && (cur.kind == RES_BLOCK);
    op_drop   = merge_valid && slot_valid[merge_query] && !op_tail &&
        (stop[merge_query] || ((cur.kind == RES_FINISH) && killed[merge_query]) ||
         ((cur.kind != RES_BLOCK) && (cur.kind != RES_FINISH)));
    op_finish = merge_valid && slot_valid[merge_query] && !killed[merge_query] &&
        (cur.kind == RES_FINISH);
    op_block  = merge_valid && slot_valid[merge_query] && !stop[merge_query] &&
        (cur.kind == RES_BLOCK) && block_free[merge_query];
    op_flush = merge_valid && !slot_valid[merge_query] && can_flush[merge_query];
    flush_emit = op_flush && (cur_fill != '0) && line_free[merge_query];
    flush_discard = op_flush && (cur_fill != '0) && !line_free[merge_query];

    for (int q = 0; q < QUERIES; q++) begin
      slot_pop[q] = (merge_query == QID_W'(q)) &&
          (op_drop || op_finish || op_tail || (op_block && step_last[q]));
      sent[q] = (merge_query == QID_W'(q)) && ((op_block && emit) || flush_emit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_started   <= '0;
      block_tuple     <= '0;
      block_field     <= '0;
      block_left      <= '0;
      fill            <= '0;
      space           <= {QUERIES{5'd16}};
      flush_line_done <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          block_started[q]   <= 1'b0;
          fill[q]            <= '0;
          space[q]           <= 5'd16;
          flush_line_done[q] <= 1'b0;
        end else if (merge_query == QID_W'(q)) begin
          if (op_drop || op_finish) begin
            block_started[q] <= 1'b0;
          end
          if (op_block || op_tail) begin
            if (step_last[q]) begin
              block_started[q] <= 1'b0;
            end else begin
              block_started[q] <= 1'b1;
              block_tuple[q]   <= step_next[q];
              block_field[q]   <= step_split[q][2:0];
              block_left[q]    <= step_left[q] - WORD_W'(step_taken[q]);
            end
            fill[q]  <= step_emit[q] ? 4'd0 : fill[q] + 4'(step_taken[q]);
            space[q] <= step_emit[q] ? 5'd16 : space[q] - step_taken[q];
          end
          if (op_flush) begin
            flush_line_done[q] <= 1'b1;
            fill[q]            <= '0;
            space[q]           <= 5'd16;
          end
        end
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (done_valid && (done_query == QID_W'(q))) begin
          flush_line_done[q] <= 1'b0;
        end
      end
    end
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_lines
    tg_out_tally #(
        .WIDTH (32),
        .STEP_W(1)
    ) u_lines (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(start[q]),
        .add  (sent[q]),
        .step (1'b1),
        .value(lines_made[q])
    );
  end

  // ==========================================================================
  // Packer words
  // ==========================================================================
  tg_out_words u_words (
      .clk        (clk),
      .rst_n      (rst_n),
      .nvars      (nvars),
      .fill       (fill),
      .step_field (step_field),
      .step_tuple (step_tuple),
      .pick_query (merge_query),
      .pick_index (lines_made[merge_query]),
      .pick_fill  (cur_fill),
      .pick_prefix(prefix_ext),
      .pick_keys  (cur.keys),
      .to_partial ((op_block || op_tail) && !emit),
      .to_line    ((op_block && emit) || flush_emit),
      .to_flush   (op_flush),
      .move_line  (move_line),
      .move_flush (move_flush),
      .move_query (move_query),
      .move_index (move_index),
      .move_fill  (move_fill),
      .line_data  (line_data)
  );

  // verilator lint_off UNUSEDSIGNAL
  logic flush_discard_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign flush_discard_unused = flush_discard;


  assign line_reserve = (op_block && emit) || flush_emit;
  assign finish_chunk = cur.chunk;
  assign finish_count = cur.count;

endmodule
