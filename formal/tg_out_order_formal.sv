// ============================================================================
// tg_out_order_formal.sv : Proof harness of the ordered commit
// ============================================================================

module tg_out_order_formal
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               append_valid,
    input finish_t                            append,
    input logic                               insert_valid,
    input logic    [  QID_W-1:0]              insert_query,
    input logic    [CHUNK_W-1:0]              insert_donor,
    input logic    [CHUNK_W-1:0]              insert_chunk,
    input logic                               remove_valid,
    input logic    [  QID_W-1:0]              remove_query,
    input logic                               store_valid,
    input logic    [ LANE_W-1:0]              store_lane,
    input result_t                            store_entry,
    input logic                               drain_go,
    input logic    [  QID_W-1:0]              drain_pick,
    input logic    [  LANES-1:0][QUERIES-1:0] window_wait,
    input logic    [  LANES-1:0]              return_busy,
    input logic    [QUERIES-1:0]              slot_active,
    input logic    [QUERIES-1:0]              slot_kill,
    input logic                               track
);

  localparam int ORDER_BOUND = 4 * 8 + 3 * QUERIES + 4;
  localparam int WAIT_W = $clog2(ORDER_BOUND + 2);
  localparam int NODES = 2 * ROOT_NODES;
  localparam int POP_W = $clog2(WINDOW_WORDS + 1);

  // ==========================================================================
  // Reset in the first cycle, start of every query in the second
  // ==========================================================================
  logic started = 1'b0;
  logic first = 1'b1;
  logic checking;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    first   <= !started;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  assign checking = started && rst_n && !first;

  // ==========================================================================
  // Query slots
  // ==========================================================================
  // The slots follow the slot controls: a kill takes effect a cycle after it
  // is raised and holds until the next start, a slot that goes idle ends its
  // query, and a slot that becomes active again starts the next query with
  // the next epoch. Every query runs ordered.
  logic [QUERIES-1:0]              active;
  logic [QUERIES-1:0]              active_last;
  logic [QUERIES-1:0]              killed;
  logic [QUERIES-1:0]              start;
  logic [QUERIES-1:0]              gone;
  logic [QUERIES-1:0]              gone_last;
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch;

  assign start = first ? '1 : (active & ~active_last);
  assign gone  = killed | ~active;

  always_ff @(posedge clk) begin
    if (!started) begin
      active      <= '1;
      active_last <= '0;
      killed      <= '0;
      gone_last   <= '0;
    end else begin
      active      <= slot_active;
      active_last <= active;
      gone_last   <= gone;
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          killed[q] <= 1'b0;
        end else if (slot_kill[q] && active[q]) begin
          killed[q] <= 1'b1;
        end
        if (slot_active[q] && !active[q]) begin
          epoch[q] <= epoch[q] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Units
  // ==========================================================================
  // Registrations reach the order list only for a live query, as the output
  // unit passes them.
  logic                                              insert_live;
  logic                                              insert_full;
  logic    [QUERIES-1:0]                             head_valid;
  logic    [QUERIES-1:0][  CHUNK_W-1:0]              head_chunk;
  logic    [QUERIES-1:0][   NODE_W-1:0]              head_node;
  logic    [QUERIES-1:0]                             head_load;
  logic    [QUERIES-1:0]                             run_stall;
  logic                                              busy;
  logic    [QUERIES-1:0]                             drain_ready;
  logic    [QUERIES-1:0]                             head_stored;
  logic                                              drain_pop;
  logic    [  QID_W-1:0]                             drain_query;
  logic    [QUERIES-1:0]                             drain_hot;
  result_t                                           drain_entry;
  logic    [  LANES-1:0]                             grant_valid;
  logic    [  LANES-1:0][    QID_W-1:0]              grant_query;
  logic    [QUERIES-1:0]                             window_empty;
  logic    [  LANES-1:0][  QUERIES-1:0][WCRED_W-1:0] unused;
  logic    [QUERIES-1:0][WIN_CNT_W-1:0]              reserved;
  logic    [QUERIES-1:0][WIN_CNT_W-1:0]              stored;

  assign insert_live = insert_valid && active[insert_query] && !killed[insert_query];

  tg_out_order u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .ordered     ('1),
      .epoch       (epoch),
      .append_valid(append_valid),
      .append      (append),
      .insert_valid(insert_live),
      .insert_query(insert_query),
      .insert_epoch(epoch[insert_query]),
      .insert_donor(insert_donor),
      .insert_chunk(insert_chunk),
      .insert_full (insert_full),
      .remove_valid(remove_valid),
      .remove_query(remove_query),
      .head_valid  (head_valid),
      .head_chunk  (head_chunk),
      .head_node   (head_node),
      .head_load   (head_load),
      .run_stall   (run_stall),
      .busy        (busy)
  );

  tg_out_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .active      (active),
      .killed      (killed),
      .ordered     ('1),
      .epoch       (epoch),
      .store_valid (store_valid),
      .store_lane  (store_lane),
      .store_entry (store_entry),
      .head_valid  (head_valid),
      .head_node   (head_node),
      .head_load   (head_load),
      .drain_ready (drain_ready),
      .head_stored (head_stored),
      .drain_pop   (drain_pop),
      .drain_query (drain_query),
      .drain_hot   (drain_hot),
      .drain_entry (drain_entry),
      .window_wait (window_wait),
      .return_busy (return_busy),
      .grant_valid (grant_valid),
      .grant_query (grant_query),
      .window_empty(window_empty),
      .unused      (unused),
      .reserved    (reserved),
      .stored      (stored)
  );

  // ==========================================================================
  // Drain arbiter
  // ==========================================================================
  // A ready drain is granted at most every second cycle and popped in the
  // cycle after its grant, as the intake arbiter does.
  logic             pop_grant;
  logic             pop_reg;
  logic [QID_W-1:0] pop_query;

  assign pop_grant = drain_go && drain_ready[drain_pick] && !drain_hot[drain_pick];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_reg <= 1'b0;
    end else begin
      pop_reg <= pop_grant;
    end
    pop_query <= drain_pick;
  end

  assign drain_pop   = pop_reg;
  assign drain_query = pop_query;
  assign drain_hot   = pop_reg ? (QUERIES'(1) << pop_query) : '0;

  // ==========================================================================
  // Reference list of the tracked query
  // ==========================================================================
  // The tracked query's chunks are kept as a set of nodes with a next node
  // each, applied as the registrations arrive. A root node points at the
  // next root node until a split is inserted after it.
  logic [  QID_W-1:0]              mark_query;
  logic [QUERIES-1:0][  NODES-1:0] member;
  logic [  NODES-1:0]              in_list;
  logic [  NODES-1:0][ NODE_W-1:0] next_of;
  logic [QUERIES-1:0][CHUNK_W-1:0] roots;
  logic [ NODE_W-1:0]              expect_node;
  logic                            removed;
  logic                            app_mark;
  logic                            ins_mark;
  logic                            rem_mark;
  logic [ NODE_W-1:0]              donor_node;
  logic [ NODE_W-1:0]              new_node;
  logic [ NODE_W-1:0]              mark_head;

  always_ff @(posedge clk) begin
    mark_query <= mark_query;
  end

  assign app_mark   = append_valid && (append.query == mark_query);
  assign ins_mark   = insert_live && (insert_query == mark_query);
  assign rem_mark   = remove_valid && (remove_query == mark_query);
  assign donor_node = node_of(insert_donor);
  assign new_node   = node_of(insert_chunk);
  assign mark_head  = head_node[mark_query];
  assign in_list    = member[mark_query];

  // A start of a query empties its list
  always_ff @(posedge clk) begin
    if (!rst_n || start[mark_query]) begin
      expect_node <= '0;
      removed     <= 1'b0;
      for (int n = 0; n < NODES; n++) begin
        next_of[n] <= NODE_W'((n + 1) % ROOT_NODES);
      end
    end else begin
      if (app_mark) begin
        next_of[node_of(append.chunk)] <=
            NODE_W'((append.chunk[NODE_IDX_W-1:0] + 1'b1) % ROOT_NODES);
      end
      if (ins_mark) begin
        next_of[new_node]   <= next_of[donor_node];
        next_of[donor_node] <= new_node;
      end
      if (rem_mark) begin
        expect_node <= next_of[mark_head];
        removed     <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member <= '0;
      roots  <= '0;
    end else begin
      if (append_valid) begin
        member[append.query][node_of(append.chunk)] <= 1'b1;
      end
      if (insert_live) begin
        member[insert_query][new_node] <= 1'b1;
      end
      if (remove_valid) begin
        member[remove_query][head_node[remove_query]] <= 1'b0;
      end
      if (append_valid) begin
        roots[append.query] <= roots[append.query] + 1'b1;
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          member[q] <= '0;
          roots[q]  <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Contract of the lanes and the dispatcher
  // ==========================================================================
  logic [NODE_W-1:0] store_node;

  assign store_node = node_of(store_entry.chunk);

  // A slot ends only once its window words have drained or its kill has
  // released them, as the drain and flush steps of the command unit ensure
  always_comb begin
    if (started && rst_n) begin
      for (int q = 0; q < QUERIES; q++) begin
        if (active[q] && !slot_active[q]) begin
          assume (stored[q] == '0);
          assume (!(store_valid && (store_entry.query == QID_W'(q))));
          assume (!(pop_grant && (drain_pick == QID_W'(q))));
          assume (!(pop_reg && (pop_query == QID_W'(q))));
        end
      end
    end
  end

  // Nothing arrives for a query in the cycle of its start
  always_comb begin
    if (started && rst_n) begin
      assume (!(append_valid && start[append.query]));
      assume (!(insert_valid && start[insert_query]));
      assume (!(remove_valid && start[remove_query]));
      assume (!(store_valid && start[store_entry.query]));
    end
  end

  always_comb begin
    if (checking) begin
      // Root chunks of a live query in identifier order, held off a full run
      if (append_valid) begin
        assume (active[append.query] && !killed[append.query]);
        assume (!run_stall[append.query]);
      end
      if (append_valid) begin
        assume (append.chunk == roots[append.query]);
      end

      // Registrations while the queue has room, a fresh split chunk after a
      // chunk in the list
      if (insert_valid) begin
        assume (!insert_full);
        assume (insert_chunk[CHUNK_W-1]);
      end
      if (insert_live) begin
        assume (member[insert_query][donor_node]);
        assume (!member[insert_query][new_node]);
      end

      // A finish of the head chunk after its window entries
      if (remove_valid) begin
        assume (active[remove_query]);
        assume (head_valid[remove_query]);
        assume (!head_stored[remove_query] && !drain_hot[remove_query]);
        assume (!(store_valid && (store_entry.query == remove_query) &&
                  (store_node == head_node[remove_query])));
        for (int w = 0; w < WINDOW_WORDS; w++) begin
          assume (!(u_window.word_live[w] && (u_window.word_query[w] == remove_query) &&
                    (u_window.word_node[w] == head_node[remove_query])));
        end
      end

      // Window entries of the current epoch against a window credit, for a
      // chunk in the list. Entries of an earlier query in the slot are free.
      if (store_valid) begin
        assume (store_lane < LANE_W'(LANES));
        assume (store_entry.window);
        assume (store_entry.kind != RES_SPLIT);
      end
      if (store_valid && (store_entry.epoch == epoch[store_entry.query])) begin
        assume (unused[store_lane][store_entry.query] != '0);
        assume (member[store_entry.query][store_node]);
      end
    end
  end

  // ==========================================================================
  // Tracked window word
  // ==========================================================================
  // The first word stored while track is set is marked, and each later word
  // of its chunk is flagged. No flagged word may leave while the marked one
  // is still stored. A kill or end of the query releases them all.
  logic                    watching;
  logic [       WIN_W-1:0] mark_word;
  logic [WINDOW_WORDS-1:0] later;
  logic                    store_live;

  assign store_live = u_window.store_live;

  always_ff @(posedge clk) begin
    if (!rst_n || start[mark_query] || gone[mark_query]) begin
      watching <= 1'b0;
      later    <= '0;
    end else begin
      if (drain_pop && (drain_query == mark_query) && (u_window.pop_word == mark_word)) begin
        watching <= 1'b0;
        later    <= '0;
      end else if (watching && store_live && (store_entry.query == mark_query) &&
                   (store_node == u_window.word_node[mark_word])) begin
        later[u_window.alloc] <= 1'b1;
      end
      if (!watching && track && store_live && (store_entry.query == mark_query)) begin
        watching  <= 1'b1;
        mark_word <= u_window.alloc;
        later     <= '0;
      end
    end
  end

  // ==========================================================================
  // Bounded wait of the tracked query for its next head
  // ==========================================================================
  logic [WAIT_W-1:0] waited;

  always_ff @(posedge clk) begin
    if (!rst_n || start[mark_query] || gone[mark_query] || head_valid[mark_query] ||
        (in_list == '0)) begin
      waited <= '0;
    end else if (waited != '1) begin
      waited <= waited + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [POP_W+1:0] live_words;
  logic [POP_W+1:0] stored_words;
  logic [POP_W+1:0] total;
  logic             head_word;

  always_comb begin
    live_words   = '0;
    stored_words = '0;
    total        = '0;
    head_word    = 1'b0;
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      live_words = live_words + (POP_W + 2)'(u_window.word_live[w]);
      head_word  = head_word || (u_window.word_live[w] &&
                                 (u_window.word_query[w] == mark_query) &&
                                 (u_window.word_node[w] == mark_head));
    end
    for (int q = 0; q < QUERIES; q++) begin
      stored_words = stored_words + (POP_W + 2)'(stored[q]);
      total        = total + (POP_W + 2)'(reserved[q]);
    end
  end

  always_comb begin
    if (checking) begin
      // Head progress
      assert (waited <= WAIT_W'(ORDER_BOUND));
      if (head_valid[mark_query] && head_word && !head_load[mark_query] &&
          !killed[mark_query]) begin
        assert (drain_ready[mark_query]);
      end

      // Half the window per query, the window for all
      for (int q = 0; q < QUERIES; q++) begin
        assert (reserved[q] <= WIN_CNT_W'(WIN_SHARE));
        assert (stored[q] <= reserved[q]);
      end
      assert (total <= (POP_W + 2)'(WINDOW_WORDS));

      // Commit order of the tracked query's chunks
      if (head_load[mark_query]) begin
        assert (in_list[mark_head]);
        if (removed) begin
          assert (mark_head == expect_node);
        end else begin
          assert (mark_head == '0);
        end
      end

      // Window entries leave from the head chunk in the order stored
      if (drain_pop && !killed[drain_query]) begin
        assert (head_valid[drain_query]);
        assert (u_window.word_live[u_window.pop_word]);
        assert (u_window.word_query[u_window.pop_word] == drain_query);
        assert (u_window.word_node[u_window.pop_word] == head_node[drain_query]);
        if (watching && (drain_query == mark_query)) begin
          assert (!later[u_window.pop_word]);
        end
      end

      // No window word or list node lost or taken twice
      assert (live_words == stored_words);
      if (store_live) begin
        assert (!u_window.word_live[u_window.alloc]);
        assert (u_window.taken == (WINDOW_WORDS'(1) << u_window.alloc));
      end
      if (insert_live) begin
        assert (u_order.insert_in_ready);
      end

      // A killed or ended query holds no window word from its second cycle
      for (int q = 0; q < QUERIES; q++) begin
        if (gone_last[q] && gone[q]) begin
          assert (stored[q] == '0);
        end
      end
      for (int w = 0; w < WINDOW_WORDS; w++) begin
        if (u_window.word_live[w]) begin
          assert (!(gone_last[u_window.word_query[w]] && gone[u_window.word_query[w]]));
        end
      end
      for (int q = 0; q < QUERIES; q++) begin
        assert ((u_order.appended[q] - u_order.root_next[q]) < CHUNK_W'(ROOT_NODES));
      end
    end
  end

  // ==========================================================================
  // Kill and restart reached
  // ==========================================================================
  logic popped;
  logic moved;
  logic restarted;

  always_ff @(posedge clk) begin
    if (!rst_n || first) begin
      popped    <= 1'b0;
      moved     <= 1'b0;
      restarted <= 1'b0;
    end else begin
      if (drain_pop && (drain_query == mark_query)) begin
        popped <= 1'b1;
      end
      if (rem_mark) begin
        moved <= 1'b1;
      end
      if (start[mark_query] && moved) begin
        restarted <= 1'b1;
      end
    end
  end

  always_comb begin
    if (checking) begin
      cover (popped && killed[mark_query] && gone_last[mark_query]);
      cover (restarted && head_load[mark_query]);
    end
  end

endmodule
