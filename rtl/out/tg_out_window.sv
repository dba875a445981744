// ============================================================================
// tg_out_window.sv : Reorder window, its chunk lists and window credits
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
    input logic                store_valid,
    input logic   [LANE_W-1:0] store_lane,
    input result_t             store_entry,

    // Head chunk of each query
    input logic [QUERIES-1:0]             head_valid,
    input logic [QUERIES-1:0][NODE_W-1:0] head_node,
    input logic [QUERIES-1:0]             head_load,

    // Drain of the head chunk's entries, popped by the arbiter
    output logic         [QUERIES-1:0] drain_ready,
    output logic         [QUERIES-1:0] head_stored,
    input  logic                       drain_pop,
    input  logic         [  QID_W-1:0] drain_query,
    input  logic         [QUERIES-1:0] drain_hot,
    output result_t                    drain_entry,

    // Window credits, one grant a cycle, each held for its lane until the
    // lane's credit channel is free
    input  logic [  LANES-1:0][QUERIES-1:0] window_wait,
    input  logic [  LANES-1:0]              return_busy,
    output logic [  LANES-1:0]              grant_valid,
    output logic [  LANES-1:0][  QID_W-1:0] grant_query,
    output logic [QUERIES-1:0]              window_empty,

    // Reservations, watched by the checker
    output logic [  LANES-1:0][QUERIES-1:0][  WCRED_W-1:0] unused,
    output logic [QUERIES-1:0]             [WIN_CNT_W-1:0] reserved,
    output logic [QUERIES-1:0]             [WIN_CNT_W-1:0] stored
);

  localparam int PAIRS = LANES * QUERIES;

  // ==========================================================================
  // Word tags
  // ==========================================================================
  // The entries sit in the SRAM, and each word's query, chunk node and kind
  // stay in flops with its list links. A chunk's words form a list in arrival
  // order, whose first word is marked for the cycle in which the chunk
  // becomes head, and whose last word takes the next arrival's link.
  logic         [WINDOW_WORDS-1:0]                  word_valid;
  logic         [WINDOW_WORDS-1:0][        QID_W-1:0] word_query;
  logic         [WINDOW_WORDS-1:0][       NODE_W-1:0] word_node;
  logic         [WINDOW_WORDS-1:0]                  word_first;
  logic         [WINDOW_WORDS-1:0]                  word_last;
  logic         [WINDOW_WORDS-1:0][        WIN_W-1:0] word_link;
  logic         [       WIN_W-1:0]                  alloc;

  logic                                             store_live;
  logic                                             store_drop;
  logic         [       QID_W-1:0]                  store_query;
  logic         [      NODE_W-1:0]                  store_node;
  logic         [WINDOW_WORDS-1:0]                  tail_match;
  logic                                             tail_found;
  logic                                             store_head;

  // A released word leaves the valid bits a cycle late, and the compares
  // skip it from the cycle of its release.
  logic [WINDOW_WORDS-1:0] word_live;
  logic [WINDOW_WORDS-1:0] release_reg;

  assign word_live = word_valid & ~release_reg;

  always_comb begin
    store_query = store_entry.query;
    store_node  = node_of(store_entry.chunk);
    store_live  = store_valid && active[store_query] && !killed[store_query] &&
        ordered[store_query] && (store_entry.epoch == epoch[store_query]);
    store_drop  = store_valid && !store_live && (store_entry.epoch == epoch[store_query]);
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      tail_match[w] = word_live[w] && word_last[w] && (word_query[w] == store_query) &&
          (word_node[w] == store_node);
    end
    tail_found = (tail_match != '0);
    store_head = store_live && head_valid[store_query] && (head_node[store_query] == store_node);
  end

  // ==========================================================================
  // Drain lists of the head chunks
  // ==========================================================================
  // In the first cycle of a new head its first stored word is found by
  // compare. After that the drain follows the links, and a word stored for
  // the head while its list is empty starts it again.
  logic [QUERIES-1:0]                    drain_valid;
  logic [QUERIES-1:0][        WIN_W-1:0] drain_ptr;
  logic [QUERIES-1:0][ WINDOW_WORDS-1:0] drain_word;
  logic [QUERIES-1:0][WINDOW_WORDS-1:0]  first_hit;
  logic [QUERIES-1:0]                    first_found;
  logic [QUERIES-1:0][        WIN_W-1:0] first_ptr;
  logic [        WIN_W-1:0]              pop_word;

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      first_ptr[q] = '0;
      for (int w = 0; w < WINDOW_WORDS; w++) begin
        first_hit[q][w] = word_live[w] && word_first[w] && (word_query[w] == QID_W'(q)) &&
            (word_node[w] == head_node[q]);
        if (first_hit[q][w]) begin
          first_ptr[q] = first_ptr[q] | WIN_W'(w);
        end
      end
      first_found[q] = (first_hit[q] != '0);
      drain_ready[q] = drain_valid[q] && head_valid[q] && !killed[q];
      head_stored[q] = drain_valid[q];
    end
    pop_word = drain_ptr[drain_query];
  end

  // The link and last flag of every query's drain word are read a cycle
  // ahead, so a pop only selects them. A store that links behind that word
  // in the same cycle is noted beside them.
  logic [QUERIES-1:0][WIN_W-1:0] ahead_link;
  logic [QUERIES-1:0]            ahead_last;
  logic [QUERIES-1:0]            ahead_linked;
  logic [      WIN_W-1:0]        ahead_alloc;

  always_ff @(posedge clk) begin
    ahead_alloc <= alloc;
    for (int q = 0; q < QUERIES; q++) begin
      ahead_link[q]   <= word_link[drain_ptr[q]];
      ahead_last[q]   <= word_last[drain_ptr[q]];
      ahead_linked[q] <= store_live && tail_match[drain_ptr[q]];
    end
  end

  // Each drain pointer is also kept one-hot, for the release of its word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_valid <= '0;
      drain_ptr   <= '0;
      drain_word  <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic             head_here;
        logic             load;
        logic [WIN_W-1:0] next;
        head_here = store_head && (store_query == QID_W'(q));
        load      = 1'b0;
        next      = alloc;
        if (start[q] || killed[q]) begin
          drain_valid[q] <= 1'b0;
        end else if (head_load[q]) begin
          drain_valid[q] <= first_found[q] || head_here;
          load = 1'b1;
          next = first_found[q] ? first_ptr[q] : alloc;
        end else if (drain_hot[q]) begin
          if (ahead_linked[q]) begin
            load = 1'b1;
            next = ahead_alloc;
          end else if (!ahead_last[q]) begin
            load = 1'b1;
            next = ahead_link[q];
          end else if (head_here) begin
            load = 1'b1;
          end else begin
            drain_valid[q] <= 1'b0;
          end
        end else if (head_here && !drain_valid[q]) begin
          drain_valid[q] <= 1'b1;
          load = 1'b1;
        end
        if (load) begin
          drain_ptr[q]  <= next;
          drain_word[q] <= WINDOW_WORDS'(1) << next;
        end
      end
    end
  end

  // ==========================================================================
  // Word allocation, links and release
  // ==========================================================================
  // The next free word is found from registered bits both with and without
  // this cycle's store, and the store picks one, so a store in every cycle
  // always has its word. The word in hand is also kept one-hot. Words are
  // released a cycle after their pop, and the words of a killed or ended
  // query all at once.
  logic [WINDOW_WORDS-1:0] release_now;
  logic [WINDOW_WORDS-1:0] taken;
  logic [WINDOW_WORDS-1:0] free_kept;
  logic [WINDOW_WORDS-1:0] free_used;
  logic [       WIN_W-1:0] kept_index;
  logic [       WIN_W-1:0] used_index;
  logic                    kept_found;
  logic                    used_found;
  logic [WINDOW_WORDS-1:0] alloc_next;

  tg_first_set #(
      .WIDTH(WINDOW_WORDS)
  ) u_free_kept (
      .set  (~word_live),
      .found(kept_found),
      .hot  (free_kept),
      .index(kept_index)
  );

  tg_first_set #(
      .WIDTH(WINDOW_WORDS)
  ) u_free_used (
      .set  (~word_live & ~taken),
      .found(used_found),
      .hot  (free_used),
      .index(used_index)
  );

  always_comb begin
    release_now = '0;
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      if (word_live[w] && (killed[word_query[w]] || !active[word_query[w]])) begin
        release_now[w] = 1'b1;
      end
    end
    for (int q = 0; q < QUERIES; q++) begin
      if (drain_hot[q]) begin
        release_now = release_now | drain_word[q];
      end
    end
    alloc_next = store_live ? free_used : free_kept;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid  <= '0;
      release_reg <= '0;
      taken       <= WINDOW_WORDS'(1);
      alloc       <= '0;
    end else begin
      word_valid  <= word_live | (store_live ? taken : '0);
      release_reg <= release_now;
      taken       <= alloc_next;
      alloc       <= store_live ? used_index : kept_index;
    end
  end

  always_ff @(posedge clk) begin
    if (store_live) begin
      word_query[alloc] <= store_query;
      word_node[alloc]  <= store_node;
      word_first[alloc] <= !tail_found;
      word_last[alloc]  <= 1'b1;
      for (int w = 0; w < WINDOW_WORDS; w++) begin
        if (tail_match[w]) begin
          word_link[w] <= alloc;
          word_last[w] <= 1'b0;
        end
      end
    end
  end

  tg_ram_1r1w #(
      .WORDS(WINDOW_WORDS),
      .WIDTH($bits(result_t))
  ) u_ram (
      .clk  (clk),
      .we   (store_live),
      .waddr(alloc),
      .wdata(store_entry),
      .re   (drain_pop),
      .raddr(pop_word),
      .rdata(drain_entry)
  );

  // ==========================================================================
  // Reservations and window credits
  // ==========================================================================
  // A query's reservation is its unused window credits and its stored words.
  // A window entry that arrives for a killed query frees its reservation.
  // The requests are registered, and a grant enters the counts a cycle after
  // it is decided, so the counts a request is formed from can miss the
  // grants of the two cycles before. The lanes granted in those cycles are
  // left out, and the share and total are tested two words short, which
  // keeps every count within its limit.
  logic [LANES-1:0][QUERIES-1:0] wait_reg;
  logic [WIN_CNT_W+1:0]          total;
  logic [PAIRS-1:0]              want;
  logic [PAIRS-1:0]              after_last;
  logic [PAIRS-1:0]              granted;
  logic [PAIRS-1:0]              granted_reg;
  logic                          pick_valid;

  always_comb begin
    total = '0;
    for (int q = 0; q < QUERIES; q++) begin
      total = total + (WIN_CNT_W + 2)'(reserved[q]);
      window_empty[q] = (stored[q] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int q = 0; q < QUERIES; q++) begin
          want[l*QUERIES+q] <= wait_reg[l][q] && active[q] && !killed[q] && ordered[q] &&
              !(grant_valid[l] && return_busy[l]) &&
              (granted_reg[l*QUERIES+:QUERIES] == '0) &&
              (unused[l][q] < WCRED_W'(WINDOW_CREDITS)) &&
              (reserved[q] < WIN_CNT_W'(WIN_SHARE - 2)) &&
              (total < (WIN_CNT_W + 2)'(WINDOW_WORDS - 2));
        end
      end
    end
  end

  // Round robin from the pair after the last grant, one-hot, and one grant
  // at most per lane held at a time. A lane granted in the cycle before is
  // left out here, because its grant is not yet in the registered requests.
  // Pairs are numbered lane by lane, so the low bits of a pick's index are
  // its query.
  localparam int PAIR_W = $clog2(PAIRS);

  logic [ PAIRS-1:0] open;
  logic [ PAIRS-1:0] masked;
  logic [ PAIRS-1:0] open_first;
  logic [ PAIRS-1:0] masked_first;
  logic              masked_found;
  logic [PAIR_W-1:0] open_index;
  logic [PAIR_W-1:0] masked_index;
  logic [ QID_W-1:0] granted_query;

  // The credits keep a word free for every store, and a pair's lane is
  // taken from its one-hot bits
  logic unused_pick;
  assign unused_pick = ^{kept_found, used_found, open_index, masked_index};

  tg_first_set #(
      .WIDTH(PAIRS)
  ) u_open_first (
      .set  (open),
      .found(pick_valid),
      .hot  (open_first),
      .index(open_index)
  );

  tg_first_set #(
      .WIDTH(PAIRS)
  ) u_masked_first (
      .set  (masked),
      .found(masked_found),
      .hot  (masked_first),
      .index(masked_index)
  );

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      open[p] = want[p] && (granted_reg[(p/QUERIES)*QUERIES+:QUERIES] == '0);
    end
    masked        = open & after_last;
    granted       = masked_found ? masked_first : open_first;
    granted_query = masked_found ? masked_index[QID_W-1:0] : open_index[QID_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_reg    <= '0;
      after_last  <= '0;
      grant_valid <= '0;
      grant_query <= '0;
    end else begin
      wait_reg <= window_wait;
      if (pick_valid) begin
        logic seen;
        seen = 1'b0;
        for (int p = 0; p < PAIRS; p++) begin
          after_last[p] <= seen;
          seen = seen || granted[p];
        end
      end
      for (int l = 0; l < LANES; l++) begin
        logic [QUERIES-1:0] lane_pick;
        lane_pick = granted[l*QUERIES+:QUERIES];
        if (start[grant_query[l]] || !active[grant_query[l]]) begin
          grant_valid[l] <= 1'b0;
        end else if (grant_valid[l] && !return_busy[l]) begin
          grant_valid[l] <= 1'b0;
        end
        if (lane_pick != '0) begin
          grant_valid[l] <= 1'b1;
          grant_query[l] <= granted_query;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_reg <= '0;
      unused      <= '0;
      reserved    <= '0;
      stored      <= '0;
    end else begin
      granted_reg <= granted;
      for (int q = 0; q < QUERIES; q++) begin
        logic                 granted_q;
        logic                 kept;
        logic                 freed;
        logic [WIN_CNT_W-1:0] stored_next;
        logic [WIN_CNT_W-1:0] reserved_next;
        granted_q = 1'b0;
        kept      = store_live && (store_query == QID_W'(q));
        freed     = drain_hot[q];
        for (int l = 0; l < LANES; l++) begin
          logic used;
          granted_q = granted_q || granted_reg[l*QUERIES+q];
          used = store_valid && (store_lane == LANE_W'(l)) && (store_query == QID_W'(q)) &&
              (store_entry.epoch == epoch[q]);
          if (start[q] || !active[q]) begin
            unused[l][q] <= '0;
          end else begin
            unused[l][q] <= unused[l][q] + WCRED_W'(granted_reg[l*QUERIES+q]) -
                WCRED_W'(used);
          end
        end
        stored_next   = stored[q] + WIN_CNT_W'(kept) - WIN_CNT_W'(freed);
        reserved_next = (reserved[q] - WIN_CNT_W'(store_drop && (store_query == QID_W'(q))) -
                         WIN_CNT_W'(freed)) + WIN_CNT_W'(granted_q);
        if (start[q] || !active[q]) begin
          stored[q]   <= '0;
          reserved[q] <= '0;
        end else if (killed[q]) begin
          stored[q]   <= '0;
          reserved[q] <= reserved_next - stored_next;
        end else begin
          stored[q]   <= stored_next;
          reserved[q] <= reserved_next;
        end
      end
    end
  end

endmodule
