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

    // Horizon
    input logic [QUERIES-1:0][NODE_COUNT-1:0] admitted,
    input logic [QUERIES-1:0][  HCOUNT_W-1:0] horizon_count,
    input logic [QUERIES-1:0][    NODE_W-1:0] horizon_last,
    input logic [QUERIES-1:0]                 remove_pend,
    input logic                               seq_busy,
    input logic                               seq_remove,
    input logic                               link_donor,
    input logic [ NODE_W-1:0]                 seq_donor,
    input logic [ NODE_W-1:0]                 seq_chunk,
    input logic [QUERIES-1:0]                 start,
    input logic                               append_valid,
    input logic [  QID_W-1:0]                 append_query,
    input logic [CHUNK_W-1:0]                 append_chunk,

    // Window requests
    input logic              decide_valid,
    input logic              decide_grant,
    input logic              decide_head,
    input logic [ QID_W-1:0] decide_query,
    input logic [NODE_W-1:0] decide_node,

    // Window words
    input logic [     QUERIES-1:0]                head_valid,
    input logic [     QUERIES-1:0][   NODE_W-1:0] head_node,
    input logic [     QUERIES-1:0]                drain_ready,
    input logic [     QUERIES-1:0]                head_stored,
    input logic                                   drain_pop,
    input logic [       QID_W-1:0]                drain_query,
    input logic [       WIN_W-1:0]                pop_word,
    input logic                                   store_live,
    input logic [       QID_W-1:0]                store_query,
    input logic [      NODE_W-1:0]                store_node,
    input logic                                   alloc_valid,
    input logic [       WIN_W-1:0]                alloc,
    input logic                                   free_valid,
    input logic [       WIN_W-1:0]                free_word,
    input logic                                   fifo_pop,
    input logic [       WIN_W-1:0]                fifo_word,
    input logic [WINDOW_WORDS-1:0]                word_used,
    input logic [     QUERIES-1:0][WIN_CNT_W-1:0] held,
    input logic [     QUERIES-1:0]                releasing
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Low in the first cycle after reset. disable iff reads current values, so
  // the properties that look back take its sampled value.
  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  typedef logic [NODE_W-1:0] node_list_t[$];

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
  // Horizon
  // ==========================================================================
  for (genvar q = 0; q < QUERIES; q++) begin : g_horizon
    logic [HCOUNT_W-1:0] flags;
    logic [HCOUNT_W-1:0] over;
    logic                removing;

    assign flags = HCOUNT_W'($countones(admitted[q]));
    assign removing = remove_pend[q] || (seq_busy && seq_remove && (seq_query == QID_W'(q)));

    a_horizon_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[q] |-> admitted[q][head_node[q]])
    else $error("%m: query %0d head not admitted", q);

    a_horizon_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        !head_reg[q] && !removing |-> (horizon_count[q] == '0) && (flags == '0))
    else $error("%m: query %0d without a head holds %0d admitted nodes", q, flags);

    a_horizon_start :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid)) $past(
        start[q]
    ) |-> (admitted[q] == '0) && (horizon_count[q] == '0))
    else $error("%m: query %0d admitted nodes after its start", q);

    a_horizon_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_reg[q] || removing |-> (flags == horizon_count[q] + 1'b1))
    else
      $error("%m: query %0d counts %0d behind the head with %0d flags", q, horizon_count[q], flags);

    a_horizon_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_reg[q] |-> admitted[q][horizon_last[q]])
    else $error("%m: query %0d last admitted node %0h not admitted", q, horizon_last[q]);

    a_horizon_insert :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        link_donor && (seq_query == QID_W'(q)) && admitted[q][seq_donor] && !start[q] |=>
        admitted[q][$past(
        seq_chunk
    )])
    else $error("%m: query %0d insert behind an admitted donor left out", q);

    // Chunks allowed over HORIZON_CHUNKS: one per admitted insert made at
    // HORIZON_CHUNKS or more, one fewer per head move while any is left.
    // Counting the inserts alone would let the allowance grow for as long as
    // inserts keep pace with the head, and wrap.
    always_ff @(posedge clk) begin
      if (!rst_n || start[q]) begin
        over <= '0;
      end else if (link_donor && (seq_query == QID_W'(q)) && admitted[q][seq_donor]) begin
        if (horizon_count[q] >= HCOUNT_W'(HORIZON_CHUNKS)) begin
          over <= over + 1'b1;
        end
      end else if (resolve && (seq_query == QID_W'(q)) && (over != '0)) begin
        over <= over - 1'b1;
      end
    end

    a_horizon_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        horizon_count[q] <= HCOUNT_W'(HORIZON_CHUNKS) + over)
    else $error("%m: query %0d counts %0d behind the head", q, horizon_count[q]);
  end

  // Reference order list of each query, built from the appends, inserts and
  // removals. The admitted nodes are the head and the count nodes after it.
  node_list_t ref_list[QUERIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUERIES; q++) begin
        ref_list[q].delete();
      end
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          ref_list[q].delete();
        end else begin
          if (resolve && (seq_query == QID_W'(q)) && (ref_list[q].size() != 0)) begin
            void'(ref_list[q].pop_front());
          end
          if (link_donor && (seq_query == QID_W'(q))) begin
            for (int i = 0; i < ref_list[q].size(); i++) begin
              if (ref_list[q][i] == seq_donor) begin
                ref_list[q].insert(i + 1, seq_chunk);
                break;
              end
            end
          end
          if (append_valid && (append_query == QID_W'(q)) && ordered[q]) begin
            ref_list[q].push_back(node_of(append_chunk));
          end
        end
      end
    end
  end

  for (genvar q = 0; q < QUERIES; q++) begin : g_run
    logic run_ok;

    always_comb begin
      run_ok = 1'b1;
      for (int i = 0; i < ref_list[q].size(); i++) begin
        if (admitted[q][ref_list[q][i]] != (i <= int'(horizon_count[q]))) begin
          run_ok = 1'b0;
        end
      end
      if (ref_list[q].size() <= int'(horizon_count[q])) begin
        run_ok = 1'b0;
      end
    end

    a_horizon_run :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        head_reg[q] && !remove_pend[q] && !(seq_busy && seq_remove && (seq_query == QID_W'(q))) &&
        $past(
        head_reg[q]
    ) |-> run_ok)
    else
      $error(
          "%m: query %0d admitted nodes are not the head and the %0d nodes after it",
          q,
          horizon_count[q]
      );
  end

  // ==========================================================================
  // Window requests
  // ==========================================================================
  a_grant_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && decide_grant |-> admitted[decide_query][decide_node])
  else $error("%m: grant to node %0h of query %0d outside the horizon", decide_node, decide_query);

  a_head_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && decide_head |-> !decide_grant)
  else $error("%m: grant to the head chunk of query %0d", decide_query);

  // ==========================================================================
  // Window words
  // ==========================================================================
  localparam int READY_BOUND = 2 * QUERIES + 6;

  logic [WINDOW_WORDS-1:0]              in_fifo;
  logic [WINDOW_WORDS-1:0]              popped;
  logic [WINDOW_WORDS-1:0][  QID_W-1:0] word_query;
  logic [WINDOW_WORDS-1:0][ NODE_W-1:0] word_node;
  logic [WINDOW_WORDS-1:0][STAMP_W-1:0] word_stamp;
  logic [     STAMP_W-1:0]              stamp;
  logic [       SUM_W-1:0]              held_sum;
  logic                                 pop_oldest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_fifo <= '0;
      popped  <= '0;
      stamp   <= '0;
    end else begin
      if (free_valid) begin
        in_fifo[free_word] <= 1'b1;
      end
      if (fifo_pop) begin
        in_fifo[fifo_word] <= 1'b0;
      end
      if (drain_pop) begin
        popped[pop_word] <= 1'b1;
      end
      if (store_live) begin
        popped[alloc]     <= 1'b0;
        stamp             <= stamp + 1'b1;
        word_query[alloc] <= store_query;
        word_node[alloc]  <= store_node;
        word_stamp[alloc] <= stamp;
      end
    end
  end

  always_comb begin
    held_sum = '0;
    for (int q = 0; q < QUERIES; q++) begin
      held_sum = held_sum + SUM_W'(held[q]);
    end
    pop_oldest = 1'b1;
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      if (word_used[w] && !popped[w] && (w != int'(pop_word)) &&
          (word_query[w] == word_query[pop_word]) &&
          (word_node[w] == word_node[pop_word]) &&
          ((word_stamp[w] - word_stamp[pop_word]) >= (STAMP_W'(1) << (STAMP_W - 1)))) begin
        pop_oldest = 1'b0;
      end
    end
  end

  a_words_counted :
  assert property (@(posedge clk) disable iff (!rst_n) SUM_W'($countones(word_used)) == held_sum)
  else $error("%m: %0d window words in use, %0d counted", $countones(word_used), held_sum);

  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_live |-> alloc_valid && !word_used[alloc] && !in_fifo[alloc])
  else $error("%m: store into word %0d, which is not free", alloc);

  a_free_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> word_used[free_word] && !in_fifo[free_word])
  else $error("%m: word %0d freed twice", free_word);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_pop && !killed[drain_query] |-> word_used[pop_word] &&
      (word_query[pop_word] == drain_query) && (word_node[pop_word] == head_node[drain_query]))
  else $error("%m: query %0d pops word %0d off its head chunk", drain_query, pop_word);

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_pop && !killed[drain_query] |-> pop_oldest)
  else $error("%m: query %0d pops word %0d ahead of an older word", drain_query, pop_word);

  for (genvar q = 0; q < QUERIES; q++) begin : g_words
    logic                             head_word;
    logic [$clog2(READY_BOUND+2)-1:0] unready;

    always_comb begin
      head_word = 1'b0;
      for (int w = 0; w < WINDOW_WORDS; w++) begin
        head_word = head_word || (word_used[w] && !popped[w] &&
                                  (word_query[w] == QID_W'(q)) &&
                                  (word_node[w] == head_node[q]));
      end
    end

    // A head chunk with a word in the window is soon ready to drain
    always_ff @(posedge clk) begin
      if (!rst_n || !head_valid[q] || !head_word || killed[q] || drain_ready[q]) begin
        unready <= '0;
      end else if (unready != '1) begin
        unready <= unready + 1'b1;
      end
    end

    a_drain_ready :
    assert property (@(posedge clk) disable iff (!rst_n) unready <= ($clog2(
        READY_BOUND + 2
    ))'(READY_BOUND))
    else $error("%m: query %0d head chunk words not ready to drain", q);

    a_head_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[q] && head_word && !killed[q] |-> head_stored[q])
    else $error("%m: query %0d head chunk words not seen by the intake", q);

    a_walk_done :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid)) $fell(
        releasing[q]
    ) |-> ##1 (held[q] == '0))
    else $error("%m: query %0d holds %0d words after its kill walk", q, held[q]);
  end

endmodule
