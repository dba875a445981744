// ============================================================================
// tg_out_window.sv : Reorder window words, chunk lists and drain
// ============================================================================

module tg_out_window
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Query state
    input logic [QUERIES-1:0]              start,
    input logic [QUERIES-1:0]              active,
    input logic [QUERIES-1:0]              killed,
    input logic [QUERIES-1:0]              ordered,
    input logic [QUERIES-1:0][EPOCH_W-1:0] epoch,

    // Window entries from the intake's write stage
    input logic    store_valid,
    input result_t store_entry,

    // Head chunk of each query
    input logic [QUERIES-1:0]             head_valid,
    input logic [QUERIES-1:0][NODE_W-1:0] head_node,
    input logic [QUERIES-1:0]             head_load,

    // Drain of the head chunk's entries, popped by the arbiter
    output logic    [QUERIES-1:0] drain_ready,
    output logic    [QUERIES-1:0] head_stored,
    input  logic                  drain_pop,
    input  logic    [  QID_W-1:0] drain_query,
    output result_t               drain_entry,

    // Words held per query, and queries whose words return by the walk
    output logic [QUERIES-1:0][WIN_CNT_W-1:0] held,
    output logic [QUERIES-1:0]                releasing
);

  localparam int NODE_TOTAL = QUERIES << NODE_W;
  localparam int FIRST_W = 2 * WIN_W;

  // Chunk tail record: second half started, parity of the next store and the
  // last word of each half
  typedef struct packed {
    logic             second;
    logic             parity;
    logic [WIN_W-1:0] last1;
    logic [WIN_W-1:0] last0;
  } tail_t;

  typedef enum logic [1:0] {
    HALF_EMPTY,
    HALF_READY,
    HALF_FLIGHT
  } half_e;

  // ==========================================================================
  // Free words
  // ==========================================================================
  // A store takes the word prepared a cycle ahead, from the fresh counter
  // while words are left there and from the free FIFO after that.

  logic                              alloc_valid;
  logic [                 WIN_W-1:0] alloc;
  logic [             WIN_CNT_W-1:0] fresh;
  logic                              free_valid;
  logic [                 WIN_W-1:0] free_word;
  logic [                 QID_W-1:0] free_query;
  logic                              fifo_valid;
  logic [                 WIN_W-1:0] fifo_word;
  logic                              fifo_pop;
  logic                              refill;
  logic                              store_live;
  // The FIFO holds every word, so it is never full
  // verilator lint_off UNUSEDSIGNAL
  logic                              fifo_in_ready;
  logic [$clog2(WINDOW_WORDS+1)-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    refill   = !alloc_valid || store_live;
    fifo_pop = refill && (fresh == WIN_CNT_W'(WINDOW_WORDS)) && fifo_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      alloc       <= '0;
      fresh       <= '0;
    end else if (refill) begin
      if (fresh != WIN_CNT_W'(WINDOW_WORDS)) begin
        alloc_valid <= 1'b1;
        alloc       <= WIN_W'(fresh);
        fresh       <= fresh + 1'b1;
      end else begin
        alloc_valid <= fifo_valid;
        alloc       <= fifo_word;
      end
    end
  end

  tg_fifo #(
      .WIDTH(WIN_W),
      .DEPTH(WINDOW_WORDS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_valid),
      .in_ready (fifo_in_ready),
      .in_data  (free_word),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_word),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Store, first stage
  // ==========================================================================
  // The entry is written and the node's tail record and stored flag are
  // read. A store to the head chunk updates the drain's own list instead.

  logic  [      QID_W-1:0]                 store_query;
  logic  [     NODE_W-1:0]                 store_node;
  logic  [NODE_ADDR_W-1:0]                 store_addr;
  logic                                    store_head;
  logic  [    QUERIES-1:0][NODE_COUNT-1:0] stored;
  logic                                    store_flag;
  logic                                    two_valid;
  logic                                    two_head;
  logic  [NODE_ADDR_W-1:0]                 two_addr;
  logic  [      QID_W-1:0]                 two_query;
  logic  [      WIN_W-1:0]                 two_word;
  logic                                    two_flag;
  logic                                    two_forward;
  tail_t                                   two_forward_tail;
  tail_t                                   tail_read;
  tail_t                                   tail_now;
  tail_t                                   tail_write;
  logic                                    first_we;
  logic  [    FIRST_W-1:0]                 first_wdata;
  logic                                    link_we;
  logic  [      WIN_W-1:0]                 link_waddr;
  logic                                    table_we;

  // Second stage registers

  always_comb begin
    store_query = store_entry.query;
    store_node = node_of(store_entry.chunk);
    store_addr = {store_query, store_node};
    store_live  = store_valid && active[store_query] && !killed[store_query] &&
        ordered[store_query] && (store_entry.epoch == epoch[store_query]);
    store_head = head_valid[store_query] && (head_node[store_query] == store_node);
    store_flag = stored[store_query][store_node] || (table_we && (two_addr == store_addr));
  end

  tg_ram_1r1w #(
      .WORDS(NODE_TOTAL),
      .WIDTH($bits(tail_t))
  ) u_tail_store (
      .clk  (clk),
      .we   (table_we),
      .waddr(two_addr),
      .wdata(tail_write),
      .re   (store_live && !store_head),
      .raddr(store_addr),
      .rdata(tail_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      two_valid <= 1'b0;
    end else begin
      two_valid <= store_live;
    end
  end

  // A store right behind another to the same node takes the tail record
  // from that store's table write, which the read has missed.
  always_ff @(posedge clk) begin
    two_head         <= store_head;
    two_addr         <= store_addr;
    two_query        <= store_query;
    two_word         <= alloc;
    two_flag         <= store_flag;
    two_forward      <= table_we && (two_addr == store_addr);
    two_forward_tail <= tail_write;
  end

  // ==========================================================================
  // Store, second stage
  // ==========================================================================
  // A chunk's words form two lists, the even and the odd places of its
  // arrival order, so that the drain reads each list every second cycle and
  // no link read drives the next read address in its own cycle.

  // Each field of the tail record takes one select, set by the stored flag
  // and the list of the word, in place of a chain of selects per case,
  // because the record drives both tail tables at a wide fan-out. A node's
  // first word and every later word at an even place go to the even list.
  logic even_store;

  always_comb begin
    tail_now   = two_forward ? two_forward_tail : tail_read;
    table_we   = two_valid && !two_head;
    even_store = !two_flag || (tail_now.second && !tail_now.parity);

    // First record for the first two words, links for the later ones
    first_we    = table_we && !(two_flag && tail_now.second);
    first_wdata = {WIN_W'(0), two_word};
    if (two_flag && !tail_now.second) begin
      first_wdata = {two_word, tail_now.last0};
    end
    link_we    = table_we && two_flag && tail_now.second;
    link_waddr = tail_now.parity ? tail_now.last1 : tail_now.last0;

    // Tail record
    tail_write.second = two_flag;
    tail_write.parity = even_store;
    tail_write.last0  = even_store ? two_word : tail_now.last0;
    tail_write.last1  = !two_flag ? '0 : even_store ? tail_now.last1 : two_word;
  end

  logic                    load_now;
  logic  [      QID_W-1:0] load_now_query;
  logic  [NODE_ADDR_W-1:0] load_now_addr;
  logic                    load_valid;
  logic  [      QID_W-1:0] load_query;
  logic  [     NODE_W-1:0] load_node;
  logic                    load_flag;
  logic                    load_first_forward;
  logic                    load_tail_forward;
  logic  [    FIRST_W-1:0] load_first_data;
  tail_t                   load_tail_data;
  logic  [    FIRST_W-1:0] first_read;
  tail_t                   tail_load_read;
  logic  [    FIRST_W-1:0] load_first;
  tail_t                   load_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored <= '0;
    end else begin
      if (table_we) begin
        stored[two_addr[NODE_ADDR_W-1:NODE_W]][two_addr[NODE_W-1:0]] <= 1'b1;
      end
      if (load_valid) begin
        stored[load_query][load_node] <= 1'b0;
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (killed[q] || start[q]) begin
          stored[q] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Head load
  // ==========================================================================
  // At a head change the node's first words and tail record are read. A
  // table write of the same cycle is taken from the store stage instead,
  // because the read returns the old contents.

  always_comb begin
    load_now       = 1'b0;
    load_now_query = '0;
    for (int q = QUERIES - 1; q >= 0; q--) begin
      if (head_load[q]) begin
        load_now       = 1'b1;
        load_now_query = QID_W'(q);
      end
    end
    load_now_addr = {load_now_query, head_node[load_now_query]};
  end

  tg_ram_1r1w #(
      .WORDS(NODE_TOTAL),
      .WIDTH(FIRST_W)
  ) u_first (
      .clk  (clk),
      .we   (first_we),
      .waddr(two_addr),
      .wdata(first_wdata),
      .re   (load_now),
      .raddr(load_now_addr),
      .rdata(first_read)
  );

  tg_ram_1r1w #(
      .WORDS(NODE_TOTAL),
      .WIDTH($bits(tail_t))
  ) u_tail_load (
      .clk  (clk),
      .we   (table_we),
      .waddr(two_addr),
      .wdata(tail_write),
      .re   (load_now),
      .raddr(load_now_addr),
      .rdata(tail_load_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= load_now;
    end
  end

  always_ff @(posedge clk) begin
    load_query <= load_now_query;
    load_node <= head_node[load_now_query];
    load_flag          <= stored[load_now_query][head_node[load_now_query]] ||
        (table_we && (two_addr == load_now_addr));
    load_first_forward <= first_we && (two_addr == load_now_addr);
    load_tail_forward <= table_we && (two_addr == load_now_addr);
    load_first_data <= first_wdata;
    load_tail_data <= tail_write;
  end

  assign load_first = load_first_forward ? load_first_data : first_read;
  assign load_tail  = load_tail_forward ? load_tail_data : tail_load_read;

  // ==========================================================================
  // Drain lists of the head chunks
  // ==========================================================================
  // Each half of the head's list has the next word to read and its last
  // word. A half read at its last word is empty until a store appends to
  // it, which then names the new word directly. A half whose word is read
  // waits a cycle for the link, which a register takes before it is used as
  // an address.

  half_e   [QUERIES-1:0][1:0]            half_state;
  logic    [QUERIES-1:0][1:0][WIN_W-1:0] half_next;
  logic    [QUERIES-1:0][1:0][WIN_W-1:0] half_last;
  logic    [QUERIES-1:0]                 store_parity;
  logic    [QUERIES-1:0]                 read_parity;
  half_e   [QUERIES-1:0][1:0]            base_state;
  logic    [QUERIES-1:0][1:0][WIN_W-1:0] base_next;
  logic    [QUERIES-1:0][1:0][WIN_W-1:0] base_last;
  logic    [QUERIES-1:0]                 base_store_parity;
  logic    [QUERIES-1:0]                 base_read_parity;
  logic                                  head_link;
  logic    [  WIN_W-1:0]                 head_link_addr;
  logic                                  head_store_empty;

  logic                                  read_issue;
  logic    [  WIN_W-1:0]                 read_word;
  logic    [  QID_W-1:0]                 read_query;
  logic                                  read_half;
  logic                                  read_ends;
  logic    [QUERIES-1:0]                 read_want;
  logic    [QUERIES-1:0]                 read_after;
  // Only the valid bit, the index and the entries above the pick are used
  /* verilator lint_off UNUSEDSIGNAL */
  pick_t                                 read_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  read_valid;
  logic    [  QID_W-1:0]                 read_valid_query;
  logic    [  WIN_W-1:0]                 read_valid_word;
  logic                                  read_valid_half;
  logic                                  read_valid_follow;
  result_t                               read_entry;
  logic    [  WIN_W-1:0]                 link_read;
  result_t [QUERIES-1:0][1:0]            buffer_entry;
  logic    [QUERIES-1:0][1:0][WIN_W-1:0] buffer_word;
  logic    [QUERIES-1:0][1:0]            buffer_count;
  logic    [QUERIES-1:0]                 pop_now;
  logic    [QUERIES-1:0]                 push_now;
  logic                                  pop_free;

  // List state after this cycle's head load and arriving link

  // Read stage

  // Prefetch buffer of two entries per query

  // Link write of a store to the head

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      base_state[q]        = half_state[q];
      base_next[q]         = half_next[q];
      base_last[q]         = half_last[q];
      base_store_parity[q] = store_parity[q];
      base_read_parity[q]  = read_parity[q];
      if (read_valid && read_valid_follow && (read_valid_query == QID_W'(q))) begin
        base_state[q][read_valid_half] = HALF_READY;
        base_next[q][read_valid_half]  = link_read;
      end
      if (load_valid && (load_query == QID_W'(q))) begin
        base_read_parity[q] = 1'b0;
        if (load_flag) begin
          base_state[q][0]     = HALF_READY;
          base_next[q][0]      = load_first[WIN_W-1:0];
          base_last[q][0]      = load_tail.last0;
          base_state[q][1]     = load_tail.second ? HALF_READY : HALF_EMPTY;
          base_next[q][1]      = load_first[FIRST_W-1:WIN_W];
          base_last[q][1]      = load_tail.last1;
          base_store_parity[q] = load_tail.parity;
        end else begin
          base_state[q]        = {HALF_EMPTY, HALF_EMPTY};
          base_store_parity[q] = 1'b0;
        end
      end
    end
  end

  // One read a cycle, round robin over the queries whose next half is ready
  // and whose buffer has room counting the entry in flight
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      logic [2:0] occupied;
      pop_now[q] = drain_pop && (drain_query == QID_W'(q));
      push_now[q] = read_valid && (read_valid_query == QID_W'(q)) && !killed[q];
      occupied = 3'(buffer_count[q]) + 3'(push_now[q]) - 3'(pop_now[q]);
      read_want[q] = (half_state[q][read_parity[q]] == HALF_READY) && !killed[q] &&
          !(load_valid && (load_query == QID_W'(q))) && (occupied < 3'd2);
    end
    read_pick  = rotate_pick(PAIRS'(read_want), PAIRS'(read_after));
    read_issue = read_pick.valid;
    read_query = QID_W'(read_pick.index);
    read_half  = read_parity[read_query];
    read_word  = half_next[read_query][read_half];
    read_ends  = (half_next[read_query][read_half] == half_last[read_query][read_half]);
  end

  // A store to the head links behind the last word of its half unless that
  // half is empty after this cycle's read
  always_comb begin
    logic par;
    par = base_store_parity[two_query];
    head_store_empty = (base_state[two_query][par] == HALF_EMPTY) ||
        (read_issue && (read_query == two_query) && (read_half == par) && read_ends);
    head_link = two_valid && two_head && !head_store_empty && !killed[two_query];
    head_link_addr = base_last[two_query][par];
  end

  tg_ram_1r1w #(
      .WORDS(WINDOW_WORDS),
      .WIDTH($bits(result_t))
  ) u_entries (
      .clk  (clk),
      .we   (store_live),
      .waddr(alloc),
      .wdata(store_entry),
      .re   (read_issue),
      .raddr(read_word),
      .rdata(read_entry)
  );

  tg_ram_1r1w #(
      .WORDS(WINDOW_WORDS),
      .WIDTH(WIN_W)
  ) u_links (
      .clk  (clk),
      .we   (link_we || head_link),
      .waddr(head_link ? head_link_addr : link_waddr),
      .wdata(two_word),
      .re   (read_issue),
      .raddr(read_word),
      .rdata(link_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      // As after a pick of query 0
      read_after <= ~QUERIES'(1);
    end else begin
      read_valid <= read_issue;
      if (read_issue) begin
        read_after <= QUERIES'(read_pick.after);
      end
    end
  end

  always_ff @(posedge clk) begin
    read_valid_query  <= read_query;
    read_valid_word   <= read_word;
    read_valid_half   <= read_half;
    read_valid_follow <= !read_ends;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_state   <= {QUERIES{HALF_EMPTY, HALF_EMPTY}};
      half_next    <= '0;
      half_last    <= '0;
      store_parity <= '0;
      read_parity  <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        half_e [1:0]            state;
        logic  [1:0][WIN_W-1:0] next;
        logic  [1:0][WIN_W-1:0] last;
        logic                   store_par;
        logic                   read_par;
        state     = base_state[q];
        next      = base_next[q];
        last      = base_last[q];
        store_par = base_store_parity[q];
        read_par  = base_read_parity[q];

        if (read_issue && (read_query == QID_W'(q))) begin
          state[read_par] = read_ends ? HALF_EMPTY : HALF_FLIGHT;
          read_par        = !read_par;
        end

        if (two_valid && two_head && (two_query == QID_W'(q))) begin
          if (state[store_par] == HALF_EMPTY) begin
            state[store_par] = HALF_READY;
            next[store_par]  = two_word;
          end
          last[store_par] = two_word;
          store_par       = !store_par;
        end

        if (killed[q] || start[q]) begin
          state = {HALF_EMPTY, HALF_EMPTY};
        end

        half_state[q]   <= state;
        half_next[q]    <= next;
        half_last[q]    <= last;
        store_parity[q] <= store_par;
        read_parity[q]  <= read_par;
      end
    end
  end

  // ==========================================================================
  // Prefetch buffer and pops
  // ==========================================================================
  // The arbiter pops an entry from a register, so a query's drain can be
  // granted in every cycle. The popped word goes to the free FIFO in the
  // next cycle.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_count <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (killed[q] || start[q]) begin
          buffer_count[q] <= '0;
        end else begin
          buffer_count[q] <= buffer_count[q] + 2'(push_now[q]) - 2'(pop_now[q]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUERIES; q++) begin
      logic place;
      if (pop_now[q]) begin
        buffer_entry[q][0] <= buffer_entry[q][1];
        buffer_word[q][0]  <= buffer_word[q][1];
      end
      place = buffer_count[q][0] ^ pop_now[q];
      if (push_now[q]) begin
        buffer_entry[q][place] <= read_entry;
        buffer_word[q][place]  <= read_valid_word;
      end
    end
  end

  always_ff @(posedge clk) begin
    drain_entry <= buffer_entry[drain_query][0];
  end

  assign pop_free = drain_pop;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      drain_ready[q] = (buffer_count[q] + 2'(push_now[q]) > 2'(pop_now[q])) && !killed[q];
      head_stored[q] = (buffer_count[q] != '0) || push_now[q] ||
          (half_state[q][0] != HALF_EMPTY) || (half_state[q][1] != HALF_EMPTY) ||
          (two_valid && two_head && (two_query == QID_W'(q))) ||
          (load_valid && (load_query == QID_W'(q)) && load_flag) || head_load[q];
    end
  end

  // ==========================================================================
  // Word tags and the kill walk
  // ==========================================================================
  // Each word's query and in-use flag stay in flops. After a kill, a
  // counter passes every word once, one a cycle, and sends the words of
  // the killed query to the free FIFO. It starts two cycles after the kill,
  // when a word popped before the kill is already clear, and gives way to
  // a pop that frees a word in the same cycle. A query that holds no word
  // by then needs no walk.

  logic [WINDOW_WORDS-1:0]                word_used;
  logic [WINDOW_WORDS-1:0][    QID_W-1:0] word_query;
  logic [     QUERIES-1:0]                kill_last;
  logic [     QUERIES-1:0]                kill_seen;
  logic [     QUERIES-1:0][WIN_CNT_W-1:0] walk_left;
  logic [       WIN_W-1:0]                walk_word;
  logic                                   walk_on;
  logic                                   walk_free;
  logic                                   walk_step;
  logic [       QID_W-1:0]                walk_query;

  always_comb begin
    walk_on = 1'b0;
    for (int q = 0; q < QUERIES; q++) begin
      walk_on = walk_on || (walk_left[q] != '0);
    end
    walk_query = word_query[walk_word];
    walk_free  = walk_on && word_used[walk_word] && (walk_left[walk_query] != '0);
    walk_step  = walk_on && !(walk_free && pop_free);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_last <= '0;
      kill_seen <= '0;
      walk_left <= '0;
      walk_word <= '0;
    end else begin
      kill_last <= killed;
      kill_seen <= killed & ~kill_last;
      if (walk_step) begin
        walk_word <= (walk_word == WIN_W'(WINDOW_WORDS - 1)) ? '0 : walk_word + 1'b1;
      end
      for (int q = 0; q < QUERIES; q++) begin
        if (kill_seen[q] && (held[q] != '0)) begin
          walk_left[q] <= WIN_CNT_W'(WINDOW_WORDS);
        end else if (walk_step && (walk_left[q] != '0)) begin
          walk_left[q] <= walk_left[q] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_word  <= '0;
      free_query <= '0;
    end else begin
      free_valid <= pop_free || (walk_free && walk_step);
      if (pop_free) begin
        free_word  <= buffer_word[drain_query][0];
        free_query <= drain_query;
      end else begin
        free_word  <= walk_word;
        free_query <= walk_query;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_used <= '0;
      held      <= '0;
    end else begin
      if (store_live) begin
        word_used[alloc] <= 1'b1;
      end
      if (free_valid) begin
        word_used[free_word] <= 1'b0;
      end
      for (int q = 0; q < QUERIES; q++) begin
        held[q] <= held[q] + WIN_CNT_W'(store_live && (store_query == QID_W'(q))) -
            WIN_CNT_W'(free_valid && (free_query == QID_W'(q)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_live) begin
      word_query[alloc] <= store_query;
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      releasing[q] = (killed[q] && !kill_last[q]) || kill_seen[q] || (walk_left[q] != '0);
    end
  end

endmodule
