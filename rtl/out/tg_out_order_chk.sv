// ============================================================================
// tg_out_order_chk.sv : Assertions of the order list and window
// ============================================================================

module tg_out_order_chk
  import tg_pkg::*;
  import tg_out_pkg::*;
#(
    parameter  int INSERT_DEPTH = 8,
    localparam int INSERT_CNT_W = $clog2(INSERT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Order list
    input logic [QUERIES-1:0]                   ordered,
    input logic [QUERIES-1:0]                   active,
    input logic [QUERIES-1:0]                   killed,
    input logic                                 insert_valid,
    input logic                                 insert_ready,
    input logic [QUERIES-1:0]                   head_reg,
    input logic [QUERIES-1:0]                   want_root,
    input logic [QUERIES-1:0][     CHUNK_W-1:0] appended,
    input logic [QUERIES-1:0][     CHUNK_W-1:0] root_next,
    input logic                                 resolve,
    input logic [  QID_W-1:0]                   seq_query,
    input logic [QUERIES-1:0][INSERT_CNT_W-1:0] ahead,

    // Window
    input logic [     QUERIES-1:0]                head_valid,
    input logic [     QUERIES-1:0][   NODE_W-1:0] head_node,
    input logic [     QUERIES-1:0]                head_load,
    input logic [     QUERIES-1:0]                drain_ready,
    input logic                                   drain_pop,
    input logic [       QID_W-1:0]                drain_query,
    input logic [       WIN_W-1:0]                pop_word,
    input logic                                   store_live,
    input logic [       WIN_W-1:0]                alloc,
    input logic [WINDOW_WORDS-1:0]                word_live,
    input logic [WINDOW_WORDS-1:0][    QID_W-1:0] word_query,
    input logic [WINDOW_WORDS-1:0][   NODE_W-1:0] word_node,
    input logic [     QUERIES-1:0][WIN_CNT_W-1:0] reserved,
    input logic [     QUERIES-1:0][WIN_CNT_W-1:0] stored
);

  localparam int ORDER_BOUND = 4 * INSERT_DEPTH + 3 * QUERIES + 4;
  localparam int WAIT_W = $clog2(ORDER_BOUND + 2);
  localparam int STAMP_W = 16;
  localparam int SUM_W = $clog2(WINDOW_WORDS + 1) + 2;

  // ==========================================================================
  // Order list
  // ==========================================================================
  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> insert_ready)
  else $error("%m: registration queue overflow");

  for (genvar q = 0; q < QUERIES; q++) begin : g_order
    logic [WAIT_W-1:0] waited;

    // Cycles without a head while the next chunk is in the list
    always_ff @(posedge clk) begin
      if (!rst_n || head_reg[q] || want_root[q] || !ordered[q] || !active[q] || killed[q]) begin
        waited <= '0;
      end else if (waited != '1) begin
        waited <= waited + 1'b1;
      end
    end

    a_head_progress :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= WAIT_W'(ORDER_BOUND))
    else $error("%m: query %0d without a head for %0d cycles", q, waited);

    a_root_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        (appended[q] - root_next[q]) < CHUNK_W'(ROOT_NODES))
    else $error("%m: query %0d root run wraps", q);

    // A head moves on only after the registrations queued before its finish
    a_remove_after_inserts :
    assert property (@(posedge clk) disable iff (!rst_n)
        resolve && (seq_query == QID_W'(q)) |-> (ahead[q] == '0))
    else $error("%m: query %0d head moved ahead of a queued registration", q);
  end

  // ==========================================================================
  // Window share
  // ==========================================================================
  logic [SUM_W-1:0] total;
  logic [SUM_W-1:0] stored_sum;
  logic [SUM_W-1:0] live_sum;

  always_comb begin
    total      = '0;
    stored_sum = '0;
    for (int q = 0; q < QUERIES; q++) begin
      total      = total + SUM_W'(reserved[q]);
      stored_sum = stored_sum + SUM_W'(stored[q]);
    end
    live_sum = SUM_W'($countones(word_live));
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_share
    a_half_window :
    assert property (@(posedge clk) disable iff (!rst_n) reserved[q] <= WIN_CNT_W'(WIN_SHARE))
    else $error("%m: query %0d reserves %0d window words", q, reserved[q]);

    a_stored_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) stored[q] <= reserved[q])
    else $error("%m: query %0d stores more than it reserved", q);
  end

  a_window_total :
  assert property (@(posedge clk) disable iff (!rst_n) total <= SUM_W'(WINDOW_WORDS))
  else $error("%m: %0d window words reserved", total);

  // ==========================================================================
  // Window words
  // ==========================================================================
  a_words_counted :
  assert property (@(posedge clk) disable iff (!rst_n) live_sum == stored_sum)
  else $error("%m: %0d window words held, %0d counted", live_sum, stored_sum);

  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_live |-> !word_live[alloc])
  else $error("%m: store into held word %0d", alloc);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_pop && !killed[drain_query] |-> head_valid[drain_query] && word_live[pop_word] &&
      (word_query[pop_word] == drain_query) && (word_node[pop_word] == head_node[drain_query]))
  else $error("%m: query %0d pops word %0d off its head chunk", drain_query, pop_word);

  // A killed or ended query holds no window word from its second cycle
  for (genvar q = 0; q < QUERIES; q++) begin : g_gone
    logic gone;
    logic gone_last;
    logic holds;

    assign gone = killed[q] || !active[q];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gone_last <= 1'b0;
      end else begin
        gone_last <= gone;
      end
    end

    always_comb begin
      holds = 1'b0;
      for (int w = 0; w < WINDOW_WORDS; w++) begin
        holds = holds || (word_live[w] && (word_query[w] == QID_W'(q)));
      end
    end

    a_gone_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        gone_last && gone |-> (stored[q] == '0) && !holds)
    else $error("%m: query %0d holds window words after its kill or end", q);
  end

  // Each word is stamped as it is stored, and a pop takes the oldest of its chunk
  logic [     STAMP_W-1:0]              stamp;
  logic [WINDOW_WORDS-1:0][STAMP_W-1:0] word_stamp;
  logic                                 pop_oldest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp <= '0;
    end else if (store_live) begin
      stamp             <= stamp + 1'b1;
      word_stamp[alloc] <= stamp;
    end
  end

  always_comb begin
    pop_oldest = 1'b1;
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      if (word_live[w] && (word_query[w] == word_query[pop_word]) &&
          (word_node[w] == word_node[pop_word]) &&
          ((word_stamp[w] - word_stamp[pop_word]) >= (STAMP_W'(1) << (STAMP_W - 1)))) begin
        pop_oldest = 1'b0;
      end
    end
  end

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_pop && !killed[drain_query] |-> pop_oldest)
  else $error("%m: query %0d pops word %0d ahead of an older word", drain_query, pop_word);

  // A head chunk with a stored word is ready to drain from its second cycle
  for (genvar q = 0; q < QUERIES; q++) begin : g_drain
    logic head_word;

    always_comb begin
      head_word = 1'b0;
      for (int w = 0; w < WINDOW_WORDS; w++) begin
        head_word = head_word || (word_live[w] && (word_query[w] == QID_W'(q)) &&
                                  (word_node[w] == head_node[q]));
      end
    end

    a_drain_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[q] && head_word && !head_load[q] && !killed[q] |-> drain_ready[q])
    else $error("%m: query %0d head chunk words not ready", q);
  end

endmodule
