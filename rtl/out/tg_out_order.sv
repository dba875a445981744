// ============================================================================
// tg_out_order.sv : Chunk order list, head chunk and horizon
// ============================================================================

module tg_out_order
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

    // Window reservation of each query below WIN_ADMIT
    input logic [QUERIES-1:0] admit_room,

    // Root chunk appends from the dispatcher
    input logic    append_valid,
    input finish_t append,

    // Registrations of live ordered queries
    input  logic               insert_valid,
    input  logic [  QID_W-1:0] insert_query,
    input  logic [EPOCH_W-1:0] insert_epoch,
    input  logic [CHUNK_W-1:0] insert_donor,
    input  logic [CHUNK_W-1:0] insert_chunk,
    output logic               insert_full,

    // Finish of a head chunk, taken by the arbiter
    input logic             remove_valid,
    input logic [QID_W-1:0] remove_query,

    // Head chunk of each ordered query
    output logic [QUERIES-1:0]              head_valid,
    output logic [QUERIES-1:0][CHUNK_W-1:0] head_chunk,
    output logic [QUERIES-1:0][ NODE_W-1:0] head_node,
    output logic [QUERIES-1:0]              head_load,
    output logic [QUERIES-1:0]              run_stall,
    output logic [QUERIES-1:0][CHUNK_W-1:0] root_base,
    output logic                            busy,

    // Horizon: admitted flags per chunk node and the admission broadcast
    output logic [QUERIES-1:0][NODE_COUNT-1:0] admitted,
    output logic                               horizon_valid,
    output logic [  QID_W-1:0]                 horizon_query,
    output logic [CHUNK_W-1:0]                 horizon_chunk
);

  localparam int INSERT_DEPTH = 8;
  localparam int INSERT_CNT_W = $clog2(INSERT_DEPTH + 1);

  typedef struct packed {
    logic [QID_W-1:0]   query;
    logic [EPOCH_W-1:0] epoch;
    logic [NODE_W-1:0]  donor;
    logic [NODE_W-1:0]  chunk;
  } insert_t;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_READ,
    SEQ_LINK_NEW,
    SEQ_LINK_DONOR,
    SEQ_RESOLVE
  } seq_e;

  // ==========================================================================
  // Registrations waiting for the sequencer
  // ==========================================================================
  // Acceptance stops while the queue is half full, which leaves room for the
  // registrations already between the lane ports and the queue.
  insert_t                    insert_in;
  insert_t                    insert_head;
  logic                       insert_pending;
  logic                       insert_pop;
  logic                       insert_in_ready;
  logic    [INSERT_CNT_W-1:0] insert_count;

  always_comb begin
    insert_in.query = insert_query;
    insert_in.epoch = insert_epoch;
    insert_in.donor = node_of(insert_donor);
    insert_in.chunk = node_of(insert_chunk);
  end

  tg_fifo #(
      .WIDTH($bits(insert_t)),
      .DEPTH(INSERT_DEPTH)
  ) u_insert (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (insert_valid),
      .in_ready (insert_in_ready),
      .in_data  (insert_in),
      .out_valid(insert_pending),
      .out_ready(insert_pop),
      .out_data (insert_head),
      .count    (insert_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_full <= 1'b0;
    end else begin
      insert_full <= (insert_count >= INSERT_CNT_W'(INSERT_DEPTH / 2));
    end
  end

  // ==========================================================================
  // Node table
  // ==========================================================================
  // One next pointer per node. A root node that has had no split inserted
  // after it points implicitly at the next root, which its linked bit tells.
  logic                                   node_we;
  logic [NODE_ADDR_W-1:0]                 node_waddr;
  logic [     NODE_W-1:0]                 node_wdata;
  logic                                   node_re;
  logic [NODE_ADDR_W-1:0]                 node_raddr;
  logic [     NODE_W-1:0]                 node_rdata;
  logic [    QUERIES-1:0][ROOT_NODES-1:0] root_linked;

  tg_ram_1r1w #(
      .WORDS(QUERIES << NODE_W),
      .WIDTH(NODE_W)
  ) u_nodes (
      .clk  (clk),
      .we   (node_we),
      .waddr(node_waddr),
      .wdata(node_wdata),
      .re   (node_re),
      .raddr(node_raddr),
      .rdata(node_rdata)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  // One list operation at a time, taken into registers before the node
  // table is read. An insert reads the donor's next pointer, writes it into
  // the new node and then points the donor at the new node. A removal reads
  // the head's next pointer and makes that node the head. An advance reads
  // the last admitted node's pointer and admits its successor. A removal
  // waits for the inserts queued when its finish was taken, so every
  // registration taken before a head's finish is in the list before the head
  // moves on, and then goes ahead of later inserts, which a stream of splits
  // therefore cannot hold back. A later insert never names the removed head
  // as donor, so the two orders give the same list. Advances come last.
  seq_e                                    seq_state;
  logic                                    seq_insert;
  logic                                    seq_advance;
  logic    [  QID_W-1:0]                   seq_query;
  logic    [EPOCH_W-1:0]                   seq_epoch;
  logic    [ NODE_W-1:0]                   seq_donor;
  logic    [ NODE_W-1:0]                   seq_chunk;
  logic                                    seq_implicit;
  logic    [ NODE_W-1:0]                   seq_follow;
  logic    [QUERIES-1:0]                   remove_pend;
  logic                                    remove_pick_valid;
  logic    [  QID_W-1:0]                   remove_pick;
  logic                                    remove_first;
  logic                                    take_insert;
  logic                                    take_remove;
  logic                                    take_advance;
  logic    [QUERIES-1:0][INSERT_CNT_W-1:0] ahead;
  logic    [  QID_W-1:0]                   start_query;
  logic    [ NODE_W-1:0]                   start_node;
  logic    [ NODE_W-1:0]                   seq_next;
  logic                                    seq_live;
  logic    [QUERIES-1:0]                   remove_ready;
  logic                                    resolve;
  logic                                    link_donor;

  // Head and horizon state per query
  logic                                    append_reg;
  finish_t                                 append_entry;
  logic    [QUERIES-1:0][     CHUNK_W-1:0] appended;
  logic    [QUERIES-1:0][     CHUNK_W-1:0] root_next;
  logic    [QUERIES-1:0]                   want_root;
  logic    [QUERIES-1:0]                   head_reg;
  logic                                    seq_final;
  logic    [QUERIES-1:0]                   root_ready;
  logic    [QUERIES-1:0]                   root_take;
  logic    [QUERIES-1:0][    HCOUNT_W-1:0] horizon_count;
  logic    [QUERIES-1:0][      NODE_W-1:0] horizon_last;
  logic    [QUERIES-1:0]                   advance_ready;
  logic    [QUERIES-1:0]                   advance_idle;
  logic                                    advance_valid;
  logic    [  QID_W-1:0]                   advance_pick;
  logic    [QUERIES-1:0]                   advance_after;
  // Only the valid bit, the index and the entries above the pick are used
  /* verilator lint_off UNUSEDSIGNAL */
  pick_t                                   advance;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    head_reg_any;

  // A removal still pending when its slot starts again belongs to the ended
  // query. It is never picked in the start cycle, where the epoch already
  // reads the new query's, and the start then clears it.
  assign remove_ready = remove_pend & ~start;

  always_comb begin
    remove_pick_valid = 1'b0;
    remove_pick       = '0;
    remove_first      = 1'b0;
    for (int q = QUERIES - 1; q >= 0; q--) begin
      if (remove_ready[q]) begin
        remove_pick_valid = 1'b1;
        remove_pick       = QID_W'(q);
      end
    end
    for (int q = 0; q < QUERIES; q++) begin
      if (remove_ready[q] && (ahead[q] == '0)) begin
        remove_first = 1'b1;
      end
    end
    if (remove_first) begin
      for (int q = QUERIES - 1; q >= 0; q--) begin
        if (remove_ready[q] && (ahead[q] == '0)) begin
          remove_pick = QID_W'(q);
        end
      end
    end
    take_insert = insert_pending && !remove_first;
    take_remove = !take_insert && remove_pick_valid;
  end

  // Advance candidates, round robin from the query after the last one taken.
  // The last admitted node's successor is known to be in the list when it
  // is an appended root that no split follows. Otherwise its pointer is read,
  // and an advance that finds a root not yet appended ends without a change.
  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      logic [NODE_IDX_W-1:0] follow_offset;
      logic                  follow_there;
      follow_offset = horizon_last[q][NODE_IDX_W-1:0] + 1'b1 - root_next[q][NODE_IDX_W-1:0];
      follow_there = horizon_last[q][NODE_W-1] ||
          root_linked[q][horizon_last[q][NODE_IDX_W-1:0]] ||
          (CHUNK_W'(follow_offset) < (appended[q] - root_next[q]));
      advance_ready[q] = ordered[q] && active[q] && !killed[q] && !start[q] && head_reg[q] &&
          !remove_pend[q] && !advance_idle[q] && admit_room[q] && follow_there &&
          (horizon_count[q] < HCOUNT_W'(HORIZON_CHUNKS));
    end
    advance       = rotate_pick(PAIRS'(advance_ready), PAIRS'(advance_after));
    advance_valid = advance.valid;
    advance_pick  = QID_W'(advance.index);
    take_advance  = !take_insert && !take_remove && advance_valid;
  end

  // Inserts queued ahead of each pending removal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (remove_valid && (remove_query == QID_W'(q))) begin
          ahead[q] <= insert_count - INSERT_CNT_W'(insert_pop);
        end else if (insert_pop && (ahead[q] != '0)) begin
          ahead[q] <= ahead[q] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    insert_pop = (seq_state == SEQ_IDLE) && take_insert;
    if (take_insert) begin
      start_query = insert_head.query;
      start_node  = insert_head.donor;
    end else if (take_remove) begin
      start_query = remove_pick;
      start_node  = head_node[remove_pick];
    end else begin
      start_query = advance_pick;
      start_node  = horizon_last[advance_pick];
    end
    seq_live   = (seq_epoch == epoch[seq_query]);
    seq_next   = seq_implicit ? seq_follow : node_rdata;
    resolve    = (seq_state == SEQ_RESOLVE) && seq_live && !seq_advance;
    link_donor = (seq_state == SEQ_LINK_DONOR) && seq_live;
    node_re    = (seq_state == SEQ_READ) && !seq_implicit;
    node_raddr = {seq_query, seq_donor};

    node_we    = 1'b0;
    node_waddr = {seq_query, seq_chunk};
    node_wdata = seq_next;
    if (seq_state == SEQ_LINK_NEW) begin
      node_we = seq_live;
    end else if (seq_state == SEQ_LINK_DONOR) begin
      node_we    = seq_live;
      node_waddr = {seq_query, seq_donor};
      node_wdata = seq_chunk;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_state    <= SEQ_IDLE;
      // As after a pick of query 0
      advance_after <= ~QUERIES'(1);
    end else begin
      unique case (seq_state)
        SEQ_IDLE: begin
          if (take_insert) begin
            seq_state <= (insert_head.epoch == epoch[insert_head.query]) ? SEQ_READ : SEQ_IDLE;
          end else if (take_remove || take_advance) begin
            seq_state <= SEQ_READ;
          end
        end
        SEQ_READ:     seq_state <= seq_insert ? SEQ_LINK_NEW : SEQ_RESOLVE;
        SEQ_LINK_NEW: seq_state <= SEQ_LINK_DONOR;
        default:      seq_state <= SEQ_IDLE;
      endcase
      if ((seq_state == SEQ_IDLE) && take_advance) begin
        advance_after <= QUERIES'(advance.after);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_insert   <= 1'b0;
      seq_advance  <= 1'b0;
      seq_query    <= '0;
      seq_epoch    <= '0;
      seq_donor    <= '0;
      seq_chunk    <= '0;
      seq_implicit <= 1'b0;
      seq_follow   <= '0;
    end else if (seq_state == SEQ_IDLE) begin
      seq_insert <= take_insert;
      seq_advance <= take_advance;
      seq_query <= start_query;
      seq_epoch <= take_insert ? insert_head.epoch : epoch[start_query];
      seq_donor <= start_node;
      seq_chunk <= insert_head.chunk;
      seq_implicit <= !start_node[NODE_W-1] &&
          !root_linked[start_query][start_node[NODE_IDX_W-1:0]];
      seq_follow <= {1'b0, NODE_IDX_W'(start_node[NODE_IDX_W-1:0] + 1'b1)};
    end
  end

  assign busy = (seq_state != SEQ_IDLE) || insert_pending || (remove_pend != '0);

  // ==========================================================================
  // Successor of the node just read
  // ==========================================================================
  // A split successor is always in the list. A root successor is in it once
  // appended, which holds while its offset from the next root to become head
  // is inside the run of appended roots. Root chunks take their identifier
  // from that offset.
  logic [NODE_IDX_W-1:0] next_offset;
  logic [   CHUNK_W-1:0] next_run;
  logic                  next_there;
  logic [   CHUNK_W-1:0] next_chunk;

  always_comb begin
    next_offset = seq_next[NODE_IDX_W-1:0] - root_next[seq_query][NODE_IDX_W-1:0];
    next_run    = appended[seq_query] - root_next[seq_query];
    next_there  = seq_next[NODE_W-1] || (CHUNK_W'(next_offset) < next_run);
    if (seq_next[NODE_W-1]) begin
      next_chunk = {1'b1, (CHUNK_W - 1)'(seq_next[NODE_IDX_W-1:0])};
    end else begin
      next_chunk = root_next[seq_query] + CHUNK_W'(next_offset);
    end
  end

  // ==========================================================================
  // Head chunk and horizon per query
  // ==========================================================================
  // Root chunks arrive in identifier order from zero, and the head passes
  // them in the same order, so appended less root_next is the run of root
  // nodes in use. The dispatcher is held off that run before it wraps.

  // Appends are registered on entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_reg <= 1'b0;
    end else begin
      append_reg <= append_valid;
    end
  end

  always_ff @(posedge clk) begin
    append_entry <= append;
  end

  // A query without a head takes its next root chunk as head once it is
  // appended, one query a cycle and never in a cycle in which the sequencer
  // can admit, so at most one chunk is admitted per cycle.
  always_comb begin
    logic taken;
    seq_final = (seq_state == SEQ_RESOLVE) || (seq_state == SEQ_LINK_DONOR);
    taken     = seq_final;
    for (int q = 0; q < QUERIES; q++) begin
      root_ready[q] = want_root[q] && !start[q] && ordered[q] && (root_next[q] != appended[q]);
      root_take[q]  = root_ready[q] && !taken;
      taken         = taken || root_ready[q];
    end
    head_reg_any = (head_reg != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_reg      <= '0;
      head_chunk    <= '0;
      head_node     <= '0;
      head_load     <= '0;
      appended      <= '0;
      root_next     <= '0;
      want_root     <= '0;
      remove_pend   <= '0;
      run_stall     <= '0;
      root_linked   <= '0;
      admitted      <= '0;
      horizon_count <= '0;
      horizon_last  <= '0;
      horizon_valid <= 1'b0;
      horizon_query <= '0;
      horizon_chunk <= '0;
    end else begin
      horizon_valid <= 1'b0;
      for (int q = 0; q < QUERIES; q++) begin
        logic               app;
        logic               removed;
        logic               here;
        logic [CHUNK_W-1:0] run;
        app     = append_reg && (append_entry.query == QID_W'(q)) && ordered[q];
        removed = remove_valid && (remove_query == QID_W'(q));
        here    = (seq_query == QID_W'(q));
        head_load[q] <= 1'b0;
        run = appended[q] - root_next[q];
        run_stall[q] <= ordered[q] && (run >= CHUNK_W'(ROOT_NODES - RUN_MARGIN));
        if (start[q]) begin
          head_reg[q]      <= 1'b0;
          appended[q]      <= '0;
          root_next[q]     <= '0;
          want_root[q]     <= 1'b1;
          remove_pend[q]   <= 1'b0;
          admitted[q]      <= '0;
          horizon_count[q] <= '0;
          horizon_last[q]  <= '0;
        end else begin
          if (app) begin
            appended[q] <= appended[q] + 1'b1;
            root_linked[q][append_entry.chunk[NODE_IDX_W-1:0]] <= 1'b0;
          end
          if (removed) begin
            head_reg[q]    <= 1'b0;
            remove_pend[q] <= 1'b1;
          end
          if ((seq_state == SEQ_IDLE) && take_remove && (remove_pick == QID_W'(q))) begin
            remove_pend[q] <= 1'b0;
          end

          // Removal: the successor becomes the head, admitted if it was not
          if (resolve && here) begin
            admitted[q][head_node[q]] <= 1'b0;
            if (next_there) begin
              head_reg[q] <= 1'b1;
              head_load[q] <= 1'b1;
              head_chunk[q] <= next_chunk;
              head_node[q] <= seq_next;
              admitted[q][seq_next] <= 1'b1;
              if (!seq_next[NODE_W-1]) begin
                root_next[q] <= root_next[q] + 1'b1;
              end
              if (horizon_count[q] == '0) begin
                horizon_last[q] <= seq_next;
                horizon_valid   <= 1'b1;
                horizon_query   <= QID_W'(q);
                horizon_chunk   <= next_chunk;
              end else begin
                horizon_count[q] <= horizon_count[q] - 1'b1;
              end
            end else begin
              want_root[q]     <= 1'b1;
              horizon_count[q] <= '0;
            end
          end

          // Advance: the last admitted node's successor joins the horizon
          if ((seq_state == SEQ_RESOLVE) && seq_live && seq_advance && here && next_there &&
              head_reg[q] && !admitted[q][seq_next]) begin
            admitted[q][seq_next] <= 1'b1;
            horizon_last[q]       <= seq_next;
            horizon_count[q]      <= horizon_count[q] + 1'b1;
            horizon_valid         <= 1'b1;
            horizon_query         <= QID_W'(q);
            horizon_chunk         <= next_chunk;
          end

          // Insert behind an admitted donor: the new chunk is admitted too
          if (link_donor && here && admitted[q][seq_donor]) begin
            admitted[q][seq_chunk] <= 1'b1;
            horizon_count[q]       <= horizon_count[q] + 1'b1;
            horizon_valid          <= 1'b1;
            horizon_query          <= QID_W'(q);
            horizon_chunk          <= {1'b1, (CHUNK_W - 1)'(seq_chunk[NODE_IDX_W-1:0])};
            if (horizon_last[q] == seq_donor) begin
              horizon_last[q] <= seq_chunk;
            end
          end

          // A root chunk appended while the query has no head becomes the head
          if (root_take[q]) begin
            head_reg[q]                        <= 1'b1;
            head_load[q]                       <= 1'b1;
            head_chunk[q]                      <= root_next[q];
            head_node[q]                       <= node_of(root_next[q]);
            root_next[q]                       <= root_next[q] + 1'b1;
            want_root[q]                       <= 1'b0;
            admitted[q][node_of(root_next[q])] <= 1'b1;
            horizon_count[q]                   <= '0;
            horizon_last[q]                    <= node_of(root_next[q]);
            horizon_valid                      <= 1'b1;
            horizon_query                      <= QID_W'(q);
            horizon_chunk                      <= root_next[q];
          end

          if ((seq_state == SEQ_LINK_DONOR) && here && seq_live && !seq_donor[NODE_W-1]) begin
            root_linked[q][seq_donor[NODE_IDX_W-1:0]] <= 1'b1;
          end
        end
      end
    end
  end

  assign head_valid = head_reg & ordered;

  // An advance that found nothing to admit is not taken again until the
  // list or the head changes. Under the dispatcher's hand-out bound the last
  // admitted node often points at a root chunk not yet handed out, and the
  // sequencer would otherwise spend itself on that read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_idle <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic here;
        here = (seq_query == QID_W'(q));
        if (start[q] || (append_reg && (append_entry.query == QID_W'(q))) ||
            (link_donor && here) || (resolve && here)) begin
          advance_idle[q] <= 1'b0;
        end else if ((seq_state == SEQ_RESOLVE) && seq_live && seq_advance && here &&
                     !(next_there && head_reg[q] && !admitted[q][seq_next])) begin
          advance_idle[q] <= 1'b1;
        end
      end
    end
  end

  // Root chunks committed, for the dispatcher's hand-out bound. Root chunks
  // become the head in identifier order, so the count is root_next, less
  // the head while it is a root chunk.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_base <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        if (start[q]) begin
          root_base[q] <= '0;
        end else begin
          root_base[q] <= root_next[q] - CHUNK_W'(head_reg[q] && !head_node[q][NODE_W-1]);
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic insert_in_ready_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign insert_in_ready_unused = insert_in_ready ^ head_reg_any;

endmodule
