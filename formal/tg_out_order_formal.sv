// ============================================================================
// tg_out_order_formal.sv : Proof harness of the ordered commit
// ============================================================================

module tg_out_order_formal
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              append_valid,
    input finish_t                           append,
    input logic                              insert_valid,
    input logic    [  QID_W-1:0]             insert_query,
    input logic    [CHUNK_W-1:0]             insert_donor,
    input logic    [CHUNK_W-1:0]             insert_chunk,
    input logic                              remove_valid,
    input logic    [  QID_W-1:0]             remove_query,
    input logic                              store_valid,
    input logic    [ LANE_W-1:0]             store_lane,
    input result_t                           store_entry,
    input logic                              drain_go,
    input logic    [  QID_W-1:0]             drain_pick,
    input logic    [  LANES-1:0]             request_valid,
    input logic    [  LANES-1:0][  QID_W-1:0] request_query,
    input logic    [  LANES-1:0][CHUNK_W-1:0] request_chunk,
    input logic    [  LANES-1:0][  CTX_W-1:0] request_context,
    input logic    [QUERIES-1:0]             slot_active,
    input logic    [QUERIES-1:0]             slot_kill,
    input logic                              track
);

  localparam int ORDER_BOUND = 4 * 8 + 3 * QUERIES + 7;
  localparam int WAIT_W = $clog2(ORDER_BOUND + 2);
  localparam int ANSWER_BOUND = LANES * QUERIES + 4;
  localparam int ANSWER_W = $clog2(ANSWER_BOUND + 2);
  localparam int SUM_W = WIN_CNT_W + 2;
  localparam int NODE_CNT_W = $clog2(NODE_COUNT + 1);
  localparam logic [COUNT_W-1:0] MARK = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] LATER = COUNT_W'(2);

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
  // A kill takes effect a cycle after it is raised and holds until the next
  // start, a slot that goes idle ends its query, and a slot that becomes
  // active again starts the next query with the next epoch. Every query runs
  // ordered.
  logic [QUERIES-1:0]              active;
  logic [QUERIES-1:0]              active_last;
  logic [QUERIES-1:0]              killed;
  logic [QUERIES-1:0]              start;
  logic [QUERIES-1:0]              start_last;
  logic [QUERIES-1:0]              gone;
  logic [QUERIES-1:0][EPOCH_W-1:0] epoch;

  assign start = first ? '1 : (active & ~active_last);
  assign gone  = killed | ~active;

  always_ff @(posedge clk) begin
    if (!started) begin
      active      <= '1;
      active_last <= '0;
      killed      <= '0;
      start_last  <= '0;
    end else begin
      active      <= slot_active;
      active_last <= active;
      start_last  <= start;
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
  logic    [QUERIES-1:0][   CHUNK_W-1:0]             head_chunk;
  logic    [QUERIES-1:0][    NODE_W-1:0]             head_node;
  logic    [QUERIES-1:0]                             head_load;
  logic    [QUERIES-1:0]                             run_stall;
  logic                                              order_busy;
  logic    [QUERIES-1:0][NODE_COUNT-1:0]             admitted;
  logic                                              horizon_valid;
  logic    [  QID_W-1:0]                             horizon_query;
  logic    [CHUNK_W-1:0]                             horizon_chunk;
  logic    [QUERIES-1:0]                             drain_ready;
  logic    [QUERIES-1:0]                             head_stored;
  logic                                              drain_pop;
  logic    [  QID_W-1:0]                             drain_query;
  result_t                                           drain_entry;
  logic    [QUERIES-1:0][ WIN_CNT_W-1:0]             held;
  logic    [QUERIES-1:0]                             releasing;
  logic    [  LANES-1:0]                             answer_valid;
  logic    [  LANES-1:0]                             answer_granted;
  logic    [  LANES-1:0][     CTX_W-1:0]             answer_context;
  logic    [  LANES-1:0][   QUERIES-1:0][GRANT_W-1:0] unused;
  logic    [QUERIES-1:0][ WIN_CNT_W-1:0]             reserved;
  logic    [ WIN_CNT_W+1:0]                          total;
  logic    [QUERIES-1:0]                             admit_room;
  logic    [QUERIES-1:0]                             grant_busy;

  assign insert_live = insert_valid && active[insert_query] && !killed[insert_query];

  tg_out_order u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .active       (active),
      .killed       (killed),
      .ordered      ('1),
      .epoch        (epoch),
      .admit_room   (admit_room),
      .append_valid (append_valid),
      .append       (append),
      .insert_valid (insert_live),
      .insert_query (insert_query),
      .insert_epoch (epoch[insert_query]),
      .insert_donor (insert_donor),
      .insert_chunk (insert_chunk),
      .insert_full  (insert_full),
      .remove_valid (remove_valid),
      .remove_query (remove_query),
      .head_valid   (head_valid),
      .head_chunk   (head_chunk),
      .head_node    (head_node),
      .head_load    (head_load),
      .run_stall    (run_stall),
      .busy         (order_busy),
      .admitted     (admitted),
      .horizon_valid(horizon_valid),
      .horizon_query(horizon_query),
      .horizon_chunk(horizon_chunk)
  );

  tg_out_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .active     (active),
      .killed     (killed),
      .ordered    ('1),
      .epoch      (epoch),
      .store_valid(store_valid),
      .store_entry(store_entry),
      .head_valid (head_valid),
      .head_node  (head_node),
      .head_load  (head_load),
      .drain_ready(drain_ready),
      .head_stored(head_stored),
      .drain_pop  (drain_pop),
      .drain_query(drain_query),
      .drain_entry(drain_entry),
      .held       (held),
      .releasing  (releasing)
  );

  tg_out_grant u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .active         (active),
      .killed         (killed),
      .ordered        ('1),
      .epoch          (epoch),
      .request_valid  (request_valid),
      .request_query  (request_query),
      .request_chunk  (request_chunk),
      .request_context(request_context),
      .answer_valid   (answer_valid),
      .answer_granted (answer_granted),
      .answer_context (answer_context),
      .admitted       (admitted),
      .head_valid     (head_valid),
      .head_node      (head_node),
      .store_valid    (store_valid),
      .store_lane     (store_lane),
      .store_query    (store_entry.query),
      .store_epoch    (store_entry.epoch),
      .held           (held),
      .unused         (unused),
      .reserved       (reserved),
      .total          (total),
      .admit_room     (admit_room),
      .busy           (grant_busy)
  );

  // ==========================================================================
  // Drain arbiter
  // ==========================================================================
  // A ready drain is granted and popped in the cycle after its grant, as the
  // intake arbiter does. The popped entry is presented a cycle later.
  logic             pop_grant;
  logic             pop_reg;
  logic [QID_W-1:0] pop_query;
  logic             take_reg;
  logic [QID_W-1:0] take_query;
  logic [NODE_W-1:0] take_head;
  logic             take_head_valid;

  assign pop_grant = drain_go && drain_ready[drain_pick];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_reg  <= 1'b0;
      take_reg <= 1'b0;
    end else begin
      pop_reg  <= pop_grant;
      take_reg <= pop_reg && !killed[pop_query];
    end
    pop_query       <= drain_pick;
    take_query      <= pop_query;
    take_head       <= head_node[pop_query];
    take_head_valid <= head_valid[pop_query];
  end

  assign drain_pop   = pop_reg;
  assign drain_query = pop_query;

  // ==========================================================================
  // Reference list of the tracked query
  // ==========================================================================
  // The list as registered: chunks are linked as their registrations arrive,
  // which is the order that a head change must follow. A root node points
  // at the next root node until a split is inserted after it.
  logic [QID_W-1:0]                      mark_query;
  logic [QUERIES-1:0][NODE_COUNT-1:0]    member;
  logic [NODE_COUNT-1:0]                 in_list;
  logic [NODE_COUNT-1:0][NODE_W-1:0]     next_of;
  logic [QUERIES-1:0][CHUNK_W-1:0]       roots;
  logic [NODE_W-1:0]                     expect_node;
  logic                                  removed;
  logic                                  app_mark;
  logic                                  ins_mark;
  logic                                  rem_mark;
  logic [NODE_W-1:0]                     donor_node;
  logic [NODE_W-1:0]                     new_node;
  logic [NODE_W-1:0]                     mark_head;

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

  always_ff @(posedge clk) begin
    if (!rst_n || start[mark_query]) begin
      expect_node <= '0;
      removed     <= 1'b0;
      for (int n = 0; n < NODE_COUNT; n++) begin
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
        roots[append.query] <= roots[append.query] + 1'b1;
      end
      if (insert_live) begin
        member[insert_query][new_node] <= 1'b1;
      end
      if (remove_valid) begin
        member[remove_query][head_node[remove_query]] <= 1'b0;
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          member[q] <= '0;
          roots[q]  <= '0;
        end
      end
    end
  end

  // The list as applied: the horizon follows the list that the sequencer
  // has written, so inserts and removals take effect here when the
  // sequencer applies them.
  logic                              link_mark;
  logic                              resolve_mark;
  logic [NODE_COUNT-1:0]             placed;
  logic [NODE_COUNT-1:0][NODE_W-1:0] placed_next;
  logic [NODE_W-1:0]                 seq_donor;
  logic [NODE_W-1:0]                 seq_chunk;

  assign seq_donor    = u_order.seq_donor;
  assign seq_chunk    = u_order.seq_chunk;
  assign link_mark    = u_order.link_donor && (u_order.seq_query == mark_query);
  assign resolve_mark = u_order.resolve && (u_order.seq_query == mark_query);

  always_ff @(posedge clk) begin
    if (!rst_n || start[mark_query]) begin
      placed <= '0;
      for (int n = 0; n < NODE_COUNT; n++) begin
        placed_next[n] <= NODE_W'((n + 1) % ROOT_NODES);
      end
    end else begin
      if (app_mark) begin
        placed[node_of(append.chunk)] <= 1'b1;
        placed_next[node_of(append.chunk)] <=
            NODE_W'((append.chunk[NODE_IDX_W-1:0] + 1'b1) % ROOT_NODES);
      end
      if (link_mark) begin
        placed[seq_chunk]      <= 1'b1;
        placed_next[seq_chunk] <= placed_next[seq_donor];
        placed_next[seq_donor] <= seq_chunk;
      end
      if (resolve_mark) begin
        placed[mark_head] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Contract of the lanes and the dispatcher
  // ==========================================================================
  logic [NODE_W-1:0] store_node;

  assign store_node = node_of(store_entry.chunk);

  // A slot ends only once it is quiet for the window, as the drain and flush
  // steps of the command unit ensure
  always_comb begin
    if (started && rst_n) begin
      for (int q = 0; q < QUERIES; q++) begin
        if (active[q] && !slot_active[q]) begin
          assume (held[q] == '0);
          assume (!releasing[q]);
          assume (!grant_busy[q]);
          assume (!(store_valid && (store_entry.query == QID_W'(q))));
          assume (!(pop_grant && (drain_pick == QID_W'(q))));
          assume (!(pop_reg && (pop_query == QID_W'(q))));
          for (int l = 0; l < LANES; l++) begin
            assume (!(request_valid[l] && (request_query[l] == QID_W'(q))));
          end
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
      for (int l = 0; l < LANES; l++) begin
        assume (!(request_valid[l] && start[request_query[l]]));
      end
    end
  end

  always_comb begin
    if (checking) begin
      // Root chunks of a live query in identifier order, held off a full run
      if (append_valid) begin
        assume (active[append.query] && !killed[append.query]);
        assume (!run_stall[append.query]);
        assume (append.chunk == roots[append.query]);
      end

      // Registrations while the queue has room, a fresh split chunk after a
      // chunk in the list
      if (insert_valid) begin
        assume (!insert_full);
        assume (insert_chunk[CHUNK_W-1]);
        assume (insert_chunk[CHUNK_W-2:NODE_IDX_W] == '0);
      end
      if (insert_live) begin
        assume (member[insert_query][donor_node]);
        assume (!member[insert_query][new_node]);
      end

      // A finish of the head chunk after its window entries
      if (remove_valid) begin
        assume (active[remove_query]);
        assume (head_valid[remove_query]);
        assume (!head_stored[remove_query]);
        assume (!(pop_reg && (pop_query == remove_query)));
        assume (!(store_valid && (store_entry.query == remove_query) &&
                  (store_node == head_node[remove_query])));
      end

      // Window entries of the current epoch against a grant, for a chunk in
      // the list. Entries of an earlier query in the slot are free.
      if (store_valid) begin
        assume (store_lane < LANE_W'(LANES));
        assume (store_entry.window);
        assume (store_entry.kind != RES_SPLIT);
        assume (store_entry.keys == '0 && store_entry.prefix == '0 && store_entry.mask == '0);
        assume (store_entry.new_chunk == '0 && store_entry.group == '0);
      end
      if (store_valid && (store_entry.epoch == epoch[store_entry.query])) begin
        assume (unused[store_lane][store_entry.query] != '0);
        assume (member[store_entry.query][store_node]);
      end
    end
  end

  // ==========================================================================
  // Window requests
  // ==========================================================================
  // One request is held per lane and query, and a context has one request at
  // a time. A live query asks for a chunk in its list, a split chunk with
  // its identifier's middle bits clear.
  logic [LANES-1:0][QUERIES-1:0]              asked;
  logic [LANES-1:0][QUERIES-1:0][NODE_W-1:0]  asked_node;
  logic [LANES-1:0][QUERIES-1:0][CTX_W-1:0]   asked_context;
  logic [LANES-1:0][QUERIES-1:0]              answer_hit;
  logic [LANES-1:0][QUERIES-1:0]              asked_admitted;
  logic [LANES-1:0][QUERIES-1:0]              asked_head;
  logic [LANES-1:0][QUERIES-1:0]              admitted_last;
  logic [LANES-1:0][QUERIES-1:0]              head_last;
  logic [LANES-1:0][QUERIES-1:0]              head_pick;
  logic [LANES-1:0][QUERIES-1:0][ANSWER_W-1:0] gone_wait;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int q = 0; q < QUERIES; q++) begin
        answer_hit[l][q]     = answer_valid[l] && asked[l][q] &&
            (asked_context[l][q] == answer_context[l]);
        asked_admitted[l][q] = admitted[q][asked_node[l][q]];
        asked_head[l][q]     = head_valid[q] && (head_node[q] == asked_node[l][q]);
      end
    end
  end

  always_comb begin
    if (checking) begin
      for (int l = 0; l < LANES; l++) begin
        if (request_valid[l]) begin
          assume (!asked[l][request_query[l]]);
          assume (request_chunk[l][CHUNK_W-2:NODE_IDX_W] == '0);
          assume (member[request_query[l]][node_of(request_chunk[l])]);
          if (!request_chunk[l][CHUNK_W-1]) begin
            assume (request_chunk[l] < roots[request_query[l]]);
          end
          for (int q = 0; q < QUERIES; q++) begin
            assume (!(asked[l][q] && (asked_context[l][q] == request_context[l])));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked     <= '0;
      gone_wait <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int q = 0; q < QUERIES; q++) begin
          if (answer_hit[l][q]) begin
            asked[l][q] <= 1'b0;
          end
          if (request_valid[l] && (request_query[l] == QID_W'(q))) begin
            asked[l][q]         <= 1'b1;
            asked_node[l][q]    <= node_of(request_chunk[l]);
            asked_context[l][q] <= request_context[l];
          end
          if (asked[l][q] && gone[q] && !answer_hit[l][q]) begin
            if (gone_wait[l][q] != '1) begin
              gone_wait[l][q] <= gone_wait[l][q] + 1'b1;
            end
          end else begin
            gone_wait[l][q] <= '0;
          end
        end
      end
    end
  end

  // Flags of each held request in the decision and pick cycles of an answer
  always_ff @(posedge clk) begin
    admitted_last <= asked_admitted;
    head_last     <= asked_head;
    head_pick     <= head_last;
  end

  // ==========================================================================
  // Tracked window entry
  // ==========================================================================
  // The first entry stored for the tracked query while track is set carries
  // the count MARK, and each later entry of its chunk carries LATER. No
  // other entry carries either. No LATER entry may leave while the MARK
  // entry is still held, and the MARK entry leaves once.
  logic              watching;
  logic              mark_out;
  logic [NODE_W-1:0] mark_node;
  logic              store_mark;

  assign store_mark = store_valid && !gone[mark_query] && (store_entry.query == mark_query) &&
      (store_entry.epoch == epoch[mark_query]);

  always_comb begin
    if (checking && store_valid) begin
      if (!watching && !mark_out && track && store_mark) begin
        assume (store_entry.count == MARK);
      end else if (watching && store_mark && (store_node == mark_node)) begin
        assume (store_entry.count == LATER);
      end else begin
        assume (store_entry.count != MARK && store_entry.count != LATER);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start[mark_query] || gone[mark_query]) begin
      watching <= 1'b0;
      mark_out <= 1'b0;
    end else begin
      if (take_reg && (take_query == mark_query) && (drain_entry.count == MARK)) begin
        watching <= 1'b0;
        mark_out <= 1'b1;
      end
      if (!watching && !mark_out && track && store_mark) begin
        watching  <= 1'b1;
        mark_node <= store_node;
      end
    end
  end

  // ==========================================================================
  // Tracked word index
  // ==========================================================================
  // One word index, picked freely, is in use, prepared for the next store,
  // not yet handed out since reset or held in the free FIFO, and in exactly
  // one of these.
  logic [WIN_W-1:0] mark_word;
  logic [      1:0] fifo_copies;
  logic [      2:0] places;

  always_ff @(posedge clk) begin
    mark_word <= mark_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_copies <= '0;
    end else begin
      fifo_copies <= fifo_copies +
          2'(u_window.free_valid && (u_window.free_word == mark_word)) -
          2'(u_window.fifo_pop && (u_window.fifo_word == mark_word));
    end
  end

  assign places = 3'(u_window.word_used[mark_word]) + 3'(fifo_copies) +
      3'(u_window.alloc_valid && (u_window.alloc == mark_word)) +
      3'(WIN_CNT_W'(mark_word) >= u_window.fresh);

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
  // Horizon bookkeeping of the tracked query
  // ==========================================================================
  // Chunks allowed over HORIZON_CHUNKS, one per insert admitted at
  // HORIZON_CHUNKS or more and one fewer per head move while any is left,
  // and the insert of the cycle before.
  logic [NODE_CNT_W-1:0] over;
  logic                  insert_admit;
  logic                  insert_admit_last;
  logic [NODE_W-1:0]     insert_node_last;
  logic [HCOUNT_W-1:0]   mark_count;
  logic [NODE_CNT_W-1:0] mark_admitted;
  logic [NODE_CNT_W-1:0] behind;

  assign mark_count   = u_order.horizon_count[mark_query];
  assign insert_admit = link_mark && admitted[mark_query][seq_donor];

  always_ff @(posedge clk) begin
    if (!rst_n || start[mark_query]) begin
      over              <= '0;
      insert_admit_last <= 1'b0;
    end else begin
      if (insert_admit && (mark_count >= HCOUNT_W'(HORIZON_CHUNKS))) begin
        over <= over + 1'b1;
      end else if (resolve_mark && (over != '0)) begin
        over <= over - 1'b1;
      end
      insert_admit_last <= insert_admit;
    end
    insert_node_last <= seq_chunk;
  end

  always_comb begin
    mark_admitted = '0;
    behind        = '0;
    for (int n = 0; n < NODE_COUNT; n++) begin
      mark_admitted = mark_admitted + NODE_CNT_W'(admitted[mark_query][n]);
      behind        = behind + NODE_CNT_W'(admitted[mark_query][n] && (NODE_W'(n) != mark_head));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [SUM_W-1:0]                  total_held;
  logic [SUM_W-1:0]                  all_used;
  logic [QUERIES-1:0][SUM_W-1:0]     used_words;
  logic [QUERIES-1:0][WIN_CNT_W-1:0] unused_query;

  always_comb begin
    total_held   = '0;
    all_used     = '0;
    used_words   = '0;
    unused_query = '0;
    for (int q = 0; q < QUERIES; q++) begin
      total_held = total_held + SUM_W'(held[q]);
      for (int l = 0; l < LANES; l++) begin
        unused_query[q] = unused_query[q] + WIN_CNT_W'(unused[l][q]);
      end
    end
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      all_used = all_used + SUM_W'(u_window.word_used[w]);
    end
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      for (int q = 0; q < QUERIES; q++) begin
        used_words[q] = used_words[q] + SUM_W'(u_window.word_used[w] &&
            (u_window.word_query[w] == QID_W'(q)));
      end
    end
  end

  always_comb begin
    if (checking) begin
      // a_head_progress
      assert (waited <= WAIT_W'(ORDER_BOUND));

      // Commit order: a new head is the next chunk of the registered list
      if (head_load[mark_query]) begin
        assert (in_list[mark_head]);
        if (removed) begin
          assert (mark_head == expect_node);
        end else begin
          assert (mark_head == '0);
        end
      end

      // a_pop_head, a_pop_order: window entries leave from the head chunk,
      // the tracked one before every later one of its chunk and only once
      if (take_reg) begin
        assert (take_head_valid);
        assert (drain_entry.query == take_query);
        assert (drain_entry.epoch == epoch[take_query]);
        assert (node_of(drain_entry.chunk) == take_head);
        if (take_query == mark_query) begin
          assert (!(watching && (drain_entry.count == LATER)));
          assert (!(mark_out && (drain_entry.count == MARK)));
        end
      end

      // a_words_counted
      for (int q = 0; q < QUERIES; q++) begin
        assert (used_words[q] == SUM_W'(held[q]));
      end

      // a_free_unique
      assert (places == 3'd1);

      // Window counts equal the words and grants they stand for
      assert (SUM_W'(u_window.fresh) <= SUM_W'(WINDOW_WORDS));
      assert (all_used + SUM_W'(u_window.fifo_count) + SUM_W'(u_window.alloc_valid) +
              SUM_W'(WINDOW_WORDS) - SUM_W'(u_window.fresh) == SUM_W'(WINDOW_WORDS));
      if (u_window.free_valid) begin
        assert (u_window.word_used[u_window.free_word]);
        assert (u_window.word_query[u_window.free_word] == u_window.free_query);
      end
      if (u_window.alloc_valid) begin
        assert (!u_window.word_used[u_window.alloc]);
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (u_window.buffer_count[q] != '0) begin
          assert (u_window.word_used[u_window.buffer_word[q][0]]);
          assert (u_window.word_query[u_window.buffer_word[q][0]] == QID_W'(q));
        end
        assert (u_grant.unused_sum[q] == unused_query[q]);
      end

      // a_insert_room, a_root_run
      if (insert_live) begin
        assert (u_order.insert_in_ready);
      end
      for (int q = 0; q < QUERIES; q++) begin
        assert ((u_order.appended[q] - u_order.root_next[q]) < CHUNK_W'(ROOT_NODES));
      end

      // a_share
      for (int q = 0; q < QUERIES; q++) begin
        assert (reserved[q] <= WIN_CNT_W'(WIN_SHARE));
      end
      assert (total <= (WIN_CNT_W + 2)'(WINDOW_WORDS));
      assert (SUM_W'(total) >= total_held);

      // a_walk_done: a killed query is released only once it holds no word
      for (int q = 0; q < QUERIES; q++) begin
        if (killed[q] && !releasing[q]) begin
          assert (held[q] == '0);
        end
      end

      // a_grant_admitted, a_head_refused, a_request_answered
      for (int l = 0; l < LANES; l++) begin
        if (answer_valid[l]) begin
          assert (answer_hit[l] != '0);
        end
        for (int q = 0; q < QUERIES; q++) begin
          if (answer_hit[l][q] && answer_granted[l]) begin
            assert (admitted_last[l][q]);
            assert (!head_pick[l][q]);
          end
          if (asked[l][q]) begin
            assert (grant_busy[q]);
          end
          assert (gone_wait[l][q] <= ANSWER_W'(ANSWER_BOUND));
        end
      end

      // Every held request sits in a stage of the grant logic
      for (int l = 0; l < LANES; l++) begin
        for (int q = 0; q < QUERIES; q++) begin
          if (u_grant.hold_valid[l*QUERIES+q]) begin
            assert (asked[l][q]);
            assert (u_grant.hold_node[l*QUERIES+q] == asked_node[l][q]);
            assert (u_grant.hold_context[l*QUERIES+q] == asked_context[l][q]);
          end
          if (asked[l][q]) begin
            assert (u_grant.hold_valid[l*QUERIES+q] ||
                    (u_grant.entry_valid[l] && (u_grant.entry_query[l] == QID_W'(q))) ||
                    (answer_valid[l] && (u_grant.answer_query[l] == QID_W'(q))));
          end
        end
        if (u_grant.entry_valid[l]) begin
          assert (asked[l][u_grant.entry_query[l]]);
          assert (!u_grant.hold_valid[l*QUERIES+int'(u_grant.entry_query[l])]);
          assert (u_grant.entry_node[l] == asked_node[l][u_grant.entry_query[l]]);
          assert (u_grant.entry_context[l] == asked_context[l][u_grant.entry_query[l]]);
        end
        if (answer_valid[l]) begin
          assert (asked[l][u_grant.answer_query[l]]);
          assert (!u_grant.hold_valid[l*QUERIES+int'(u_grant.answer_query[l])]);
          assert (asked_context[l][u_grant.answer_query[l]] == answer_context[l]);
        end
      end

      // a_horizon_start
      for (int q = 0; q < QUERIES; q++) begin
        if (start_last[q]) begin
          assert (admitted[q] == '0);
        end
      end

      // a_horizon_head
      for (int q = 0; q < QUERIES; q++) begin
        if (head_valid[q]) begin
          assert (admitted[q][head_node[q]]);
        end
        if (u_order.want_root[q]) begin
          assert (admitted[q] == '0);
          assert (u_order.horizon_count[q] == '0);
        end
      end

      // a_horizon_insert
      if (insert_admit_last && !start_last[mark_query]) begin
        assert (admitted[mark_query][insert_node_last]);
      end

      // a_horizon_bound
      assert (mark_count <= HCOUNT_W'(HORIZON_CHUNKS) + HCOUNT_W'(over));
      assert (NODE_CNT_W'(mark_count) == behind);

      // a_horizon_run: admitted nodes are in the list, and the node ahead of
      // every admitted node but the head is admitted
      for (int n = 0; n < NODE_COUNT; n++) begin
        if (admitted[mark_query][n]) begin
          assert (placed[n]);
        end
        if (placed[n] && placed[placed_next[n]] && admitted[mark_query][placed_next[n]] &&
            (placed_next[n] != mark_head)) begin
          assert (admitted[mark_query][n]);
        end
      end
    end
  end

  // ==========================================================================
  // Grant, drain, kill and restart reached
  // ==========================================================================
  logic popped;
  logic moved;
  logic restarted;
  logic granted;

  always_ff @(posedge clk) begin
    if (!rst_n || first) begin
      popped    <= 1'b0;
      moved     <= 1'b0;
      restarted <= 1'b0;
      granted   <= 1'b0;
    end else begin
      if (take_reg && (take_query == mark_query)) begin
        popped <= 1'b1;
      end
      if (rem_mark) begin
        moved <= 1'b1;
      end
      if (start[mark_query] && moved) begin
        restarted <= 1'b1;
      end
      if (answer_valid[0] && answer_granted[0] && answer_hit[0][mark_query]) begin
        granted <= 1'b1;
      end
    end
  end

  always_comb begin
    if (checking) begin
      cover (granted);
      cover (popped);
      cover (popped && killed[mark_query]);
      cover (restarted && head_load[mark_query]);
      cover (insert_admit_last && (mark_count != '0));
    end
  end

endmodule
