// ============================================================================
// tg_out_order.sv : Chunk order list and head chunk per query
// ============================================================================

module tg_out_order
  import tg_pkg::*;
  import tg_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Query state
    input logic [QUERIES-1:0]              start,
    input logic [QUERIES-1:0]              ordered,
    input logic [QUERIES-1:0][EPOCH_W-1:0] epoch,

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
    output logic                            busy
);

  localparam int INSERT_DEPTH = 8;
  localparam int INSERT_CNT_W = $clog2(INSERT_DEPTH + 1);
  localparam int NODE_ADDR_W = QID_W + NODE_W;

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
  logic                                       node_we;
  logic [NODE_ADDR_W-1:0]                     node_waddr;
  logic [     NODE_W-1:0]                     node_wdata;
  logic                                       node_re;
  logic [NODE_ADDR_W-1:0]                     node_raddr;
  logic [     NODE_W-1:0]                     node_rdata;
  logic [    QUERIES-1:0][ROOT_NODES-1:0]     root_linked;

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
  // the head's next pointer and makes that node the head. A removal waits
  // for the inserts queued when its finish was taken, so every registration
  // taken before a head's finish is in the list before the head moves on,
  // and then goes ahead of later inserts, which a stream of splits therefore
  // cannot hold back. A later insert never names the removed head as donor,
  // so the two orders give the same list.
  seq_e                   seq_state;
  logic                   seq_insert;
  logic [   QID_W-1:0]    seq_query;
  logic [ EPOCH_W-1:0]    seq_epoch;
  logic [  NODE_W-1:0]    seq_donor;
  logic [  NODE_W-1:0]    seq_chunk;
  logic                   seq_implicit;
  logic [  NODE_W-1:0]    seq_follow;
  logic [ QUERIES-1:0]    remove_pend;
  logic                   remove_pick_valid;
  logic [   QID_W-1:0]    remove_pick;
  logic                   remove_first;
  logic                   take_insert;
  logic [QUERIES-1:0][INSERT_CNT_W-1:0] ahead;
  logic [   QID_W-1:0]    start_query;
  logic [  NODE_W-1:0]    start_node;
  logic [  NODE_W-1:0]    seq_next;
  logic                   seq_live;
  logic [ QUERIES-1:0]    remove_ready;
  logic                   resolve;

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
    insert_pop  = (seq_state == SEQ_IDLE) && take_insert;
    start_query = take_insert ? insert_head.query : remove_pick;
    start_node  = take_insert ? insert_head.donor : head_node[remove_pick];
    seq_live    = (seq_epoch == epoch[seq_query]);
    seq_next    = seq_implicit ? seq_follow : node_rdata;
    resolve     = (seq_state == SEQ_RESOLVE) && seq_live;
    node_re     = (seq_state == SEQ_READ) && !seq_implicit;
    node_raddr  = {seq_query, seq_donor};

    node_we     = 1'b0;
    node_waddr  = {seq_query, seq_chunk};
    node_wdata  = seq_next;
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
      seq_state <= SEQ_IDLE;
    end else begin
      unique case (seq_state)
        SEQ_IDLE: begin
          if (take_insert) begin
            seq_state <= (insert_head.epoch == epoch[insert_head.query]) ? SEQ_READ : SEQ_IDLE;
          end else if (remove_pick_valid) begin
            seq_state <= SEQ_READ;
          end
        end
        SEQ_READ:       seq_state <= seq_insert ? SEQ_LINK_NEW : SEQ_RESOLVE;
        SEQ_LINK_NEW:   seq_state <= SEQ_LINK_DONOR;
        default:        seq_state <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (seq_state == SEQ_IDLE) begin
      seq_insert   <= take_insert;
      seq_query    <= start_query;
      seq_epoch    <= take_insert ? insert_head.epoch : epoch[remove_pick];
      seq_donor    <= start_node;
      seq_chunk    <= insert_head.chunk;
      seq_implicit <= !start_node[NODE_W-1] &&
          !root_linked[start_query][start_node[NODE_IDX_W-1:0]];
      seq_follow   <= {1'b0, NODE_IDX_W'(start_node[NODE_IDX_W-1:0] + 1'b1)};
    end
  end

  assign busy = (seq_state != SEQ_IDLE) || insert_pending || (remove_pend != '0);

  // ==========================================================================
  // Head chunk per query
  // ==========================================================================
  // Root chunks arrive in identifier order from zero, and the head passes
  // them in the same order, so appended less root_next is the run of root
  // nodes in use. The dispatcher is held off that run before it wraps.
  logic                            append_reg;
  finish_t                         append_entry;
  logic [QUERIES-1:0][CHUNK_W-1:0] appended;
  logic [QUERIES-1:0][CHUNK_W-1:0] root_next;
  logic [QUERIES-1:0]              want_root;
  logic [QUERIES-1:0]              head_reg;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_reg    <= '0;
      head_chunk  <= '0;
      head_node   <= '0;
      head_load   <= '0;
      appended    <= '0;
      root_next   <= '0;
      want_root   <= '0;
      remove_pend <= '0;
      run_stall   <= '0;
      root_linked <= '0;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic app;
        logic removed;
        logic [CHUNK_W-1:0] run;
        app          = append_reg && (append_entry.query == QID_W'(q)) && ordered[q];
        removed      = remove_valid && (remove_query == QID_W'(q));
        head_load[q] <= 1'b0;
        run          = appended[q] - root_next[q];
        run_stall[q] <= ordered[q] && (run >= CHUNK_W'(ROOT_NODES - RUN_MARGIN));
        if (start[q]) begin
          head_reg[q]    <= 1'b0;
          appended[q]    <= '0;
          root_next[q]   <= '0;
          want_root[q]   <= 1'b1;
          remove_pend[q] <= 1'b0;
        end else begin
          if (app) begin
            appended[q] <= appended[q] + 1'b1;
            root_linked[q][append_entry.chunk[NODE_IDX_W-1:0]] <= 1'b0;
          end
          if (removed) begin
            head_reg[q]    <= 1'b0;
            remove_pend[q] <= 1'b1;
          end
          if ((seq_state == SEQ_IDLE) && !take_insert && remove_pick_valid &&
              (remove_pick == QID_W'(q))) begin
            remove_pend[q] <= 1'b0;
          end
          if (resolve && (seq_query == QID_W'(q))) begin
            if (seq_next[NODE_W-1]) begin
              head_reg[q]   <= 1'b1;
              head_load[q]  <= 1'b1;
              head_chunk[q] <= {1'b1, (CHUNK_W - 1)'(seq_next[NODE_IDX_W-1:0])};
              head_node[q]  <= seq_next;
            end else if ((root_next[q] != appended[q]) || app) begin
              head_reg[q]   <= 1'b1;
              head_load[q]  <= 1'b1;
              head_chunk[q] <= root_next[q];
              head_node[q]  <= node_of(root_next[q]);
              root_next[q]  <= root_next[q] + 1'b1;
            end else begin
              want_root[q] <= 1'b1;
            end
          end else if (want_root[q] && app) begin
            head_reg[q]   <= 1'b1;
            head_load[q]  <= 1'b1;
            head_chunk[q] <= root_next[q];
            head_node[q]  <= node_of(root_next[q]);
            root_next[q]  <= root_next[q] + 1'b1;
            want_root[q]  <= 1'b0;
          end
          if ((seq_state == SEQ_LINK_DONOR) && (seq_query == QID_W'(q)) &&
              (seq_epoch == epoch[q]) && !seq_donor[NODE_W-1]) begin
            root_linked[q][seq_donor[NODE_IDX_W-1:0]] <= 1'b1;
          end
        end
      end
    end
  end

  assign head_valid = head_reg & ordered;

  // verilator lint_off UNUSEDSIGNAL
  logic insert_in_ready_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign insert_in_ready_unused = insert_in_ready;

endmodule
