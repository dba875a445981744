// ============================================================================
// tg_out_words.sv : Packer word moves and partial lines
// ============================================================================

module tg_out_words
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Every query's step position
    input logic [QUERIES-1:0][        2:0] nvars,
    input logic [QUERIES-1:0][        3:0] fill,
    input logic [QUERIES-1:0][        2:0] step_field,
    input logic [QUERIES-1:0][TUPLE_W-1:0] step_tuple,

    // The step chosen this cycle
    input logic [    QID_W-1:0]                pick_query,
    input logic [         31:0]                pick_index,
    input logic [          3:0]                pick_fill,
    input logic [          7:0][    KEY_W-1:0] pick_prefix,
    input logic [BLOCK_IDS-1:0][    KEY_W-1:0] pick_keys,
    input logic                                to_partial,
    input logic                                to_line,
    input logic                                to_flush,

    // Line to the write unit, a cycle later
    output logic              move_line,
    output logic              move_flush,
    output logic [ QID_W-1:0] move_query,
    output logic [      31:0] move_index,
    output logic [       3:0] move_fill,
    output logic [LINE_W-1:0] line_data
);

  localparam int INDEX_W = $clog2(BLOCK_IDS + LINE_IDS + LEVELS);
  localparam int KEY_SEL_W = (BLOCK_IDS > 1) ? $clog2(BLOCK_IDS) : 1;

  // ==========================================================================
  // Word moves
  // ==========================================================================
  // The word moves of a step take the cycle after its choice. The partial
  // line is written there, so the next step of the query reads it in time.
  logic [ QUERIES-1:0][ LINE_IDS-1:0][         31:0] acc;
  logic                                              move_acc;
  logic [ LINE_IDS-1:0]                              word_acc;
  logic [ LINE_IDS-1:0]                              word_prefix;
  logic [ LINE_IDS-1:0][          2:0]               word_field;
  logic [ LINE_IDS-1:0][KEY_SEL_W-1:0]               word_key;
  logic [ LINE_IDS-1:0][          4:0]               word_tuple;
  logic [  TUPLE_W-1:0]                              move_tuple;
  logic [          7:0][    KEY_W-1:0]               move_prefix;
  logic [BLOCK_IDS-1:0][    KEY_W-1:0]               move_keys;
  logic [ LINE_IDS-1:0][         31:0]               merged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_acc   <= 1'b0;
      move_line  <= 1'b0;
      move_flush <= 1'b0;
    end else begin
      move_acc   <= to_partial;
      move_line  <= to_line;
      move_flush <= to_flush;
    end
  end

  always_ff @(posedge clk) begin
    move_query  <= pick_query;
    move_index  <= pick_index;
    move_fill   <= pick_fill;
    move_prefix <= pick_prefix;
    move_keys   <= pick_keys;
  end

  // Line words: the carried partial line, then the block's tuple stream. The
  // source of every word is worked out for every query from its own flops
  // and selected in the choice cycle.
  logic [QUERIES-1:0][LINE_IDS-1:0]      step_word_acc;
  logic [QUERIES-1:0][LINE_IDS-1:0]      step_word_prefix;
  logic [QUERIES-1:0][LINE_IDS-1:0][2:0] step_word_field;
  logic [QUERIES-1:0][LINE_IDS-1:0][4:0] step_word_tuple;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      for (int i = 0; i < LINE_IDS; i++) begin
        logic [4:0] offset;
        logic [7:0] split;
        offset                 = 5'(step_field[q]) + 5'(i) - 5'(fill[q]);
        split                  = split_words(nvars[q], offset);
        step_word_acc[q][i]    = (i < int'(fill[q]));
        step_word_prefix[q][i] = (split[2:0] < nvars[q] - 3'd1);
        step_word_field[q][i]  = split[2:0];
        step_word_tuple[q][i]  = split[7:3];
      end
    end
  end

  always_ff @(posedge clk) begin
    word_acc    <= step_word_acc[pick_query];
    word_prefix <= step_word_prefix[pick_query];
    word_field  <= step_word_field[pick_query];
    word_tuple  <= step_word_tuple[pick_query];
    move_tuple  <= step_tuple[pick_query];
  end

  // The key of a word is its tuple within the block, added in the move cycle
  always_comb begin
    for (int i = 0; i < LINE_IDS; i++) begin
      // verilator lint_off UNUSEDSIGNAL
      logic [INDEX_W-1:0] index;
      // verilator lint_on UNUSEDSIGNAL
      index       = INDEX_W'(move_tuple) + INDEX_W'(word_tuple[i]);
      word_key[i] = index[KEY_SEL_W-1:0];
    end
  end

  always_comb begin
    for (int i = 0; i < LINE_IDS; i++) begin
      if (word_acc[i]) begin
        merged[i] = acc[move_query][i];
      end else if (word_prefix[i]) begin
        merged[i] = move_prefix[word_field[i]];
      end else begin
        merged[i] = move_keys[word_key[i]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move_acc) begin
      acc[move_query] <= merged;
    end
  end

  assign line_data = move_flush ? acc[move_query] : merged;

endmodule
