// ============================================================================
// tg_mem_stream.sv : One prefetch stream and its buffer
// ============================================================================

module tg_mem_stream
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Open and close
    input  logic         open_fire,
    // The stream field was decoded by the caller
    // verilator lint_off UNUSEDSIGNAL
    input  stream_open_t open,
    // verilator lint_on UNUSEDSIGNAL
    output logic         open_ok,
    input  logic         close,
    // Two copies of close for the state it clears
    input  logic [1:0]   clear,

    // Burst requests
    input  logic                     pending,
    output logic                     req_valid,
    output stream_req_t              req,
    input  logic                     issue,
    input  logic        [PORT_W-1:0] issue_port,
    input  logic        [ LEN_W-1:0] issue_len,
    input  logic        [ GEN_W-1:0] issue_gen,

    // Beats from the ports
    input logic         [READ_PORTS-1:0]           wr_valid,
    input stream_beat_t [READ_PORTS-1:0]           wr_beat,
    input logic         [READ_PORTS-1:0][LINE_W:0] wr_line,

    // Delivery
    output logic              data_valid,
    input  logic              data_ready,
    output logic              data_err,
    output logic [LINE_W-1:0] data
);

  localparam int BURST_CNT_W = $clog2(BURST_MAX + 1);
  localparam int USED_W = PART_W + 1;
  localparam int OUT_DEPTH = 3;
  localparam int LOW_W = LEN_W + 1;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [LEN_W-1:0]  len;
  } order_t;

  // Stream state
  logic                                     active;
  logic   [      GEN_W-1:0]                 gen;
  logic   [      QID_W-1:0]                 query;
  logic   [LINE_ADDR_W-1:0]                 next_line;
  logic   [      POS_W-1:0]                 remaining;
  logic   [      POS_W-1:0]                 undelivered;
  logic   [       GENS-1:0][  FLIGHT_W-1:0] flight;

  // Partitions
  logic   [ READ_PORTS-1:0][    PART_W-1:0] wr_ptr;
  (* keep *)
  logic   [ READ_PORTS-1:0][    PART_W-1:0] rd_ptr;
  (* keep *)
  logic   [ READ_PORTS-1:0][    PART_W-1:0] rd_addr;
  logic   [ READ_PORTS-1:0][    USED_W-1:0] used;
  logic   [ READ_PORTS-1:0][PART_LINES-1:0] present;
  logic   [ READ_PORTS-1:0][      LINE_W:0] part_rdata;
  logic   [ READ_PORTS-1:0]                 accept;

  // Burst order
  logic   [ORDER_CNT_W-1:0]                 order_count;
  logic                                     order_valid;
  order_t                                   order_head;
  logic                                     order_pop;
  logic                                     order_push;
  logic   [      LEN_W-1:0]                 head_count;

  // Reader
  logic                                     read_go;
  logic                                     read_q;
  logic   [     PORT_W-1:0]                 read_port_q;
  logic   [     PART_W-1:0]                 read_slot_q;
  logic   [            1:0]                 out_count;
  logic                                     out_push;
  logic                                     out_pop;
  logic                                     out_valid;
  logic                                     flushing;
  logic                                     head_present;
  logic                                     out_room;
  logic   [LINE_ADDR_W-1:0]                 next_line_after;
  logic   [      POS_W-1:0]                 remaining_after;
  logic   [LINE_ADDR_W-1:LOW_W]             line_high_up;
  logic   [      POS_W-1:LOW_W]             remaining_high_down;
  logic   [ READ_PORTS-1:0]                 next_present;

  // Burst sizing
  logic   [ PAGE_LINES_W:0]                 to_page;
  logic   [BURST_CNT_W-1:0]                 want;
  logic   [BURST_CNT_W-1:0]                 burst;
  logic   [ READ_PORTS-1:0]                 fits;
  logic                                     req_next;
  logic   [       GENS-1:0][           2:0] done;
  logic                                     issue_here;
  logic   [BURST_CNT_W-1:0]                 issue_lines;

  // ==========================================================================
  // Burst sizing
  // ==========================================================================
  always_comb begin
    to_page = (PAGE_LINES_W + 1)'(1 << PAGE_LINES_W) - (PAGE_LINES_W + 1)'(next_line[PAGE_LINES_W-1:0]);
    if (remaining >= POS_W'(BURST_MAX)) begin
      want = BURST_CNT_W'(BURST_MAX);
    end else begin
      want = BURST_CNT_W'(remaining);
    end
    if (to_page < (PAGE_LINES_W + 1)'(want)) begin
      burst = BURST_CNT_W'(to_page);
    end else begin
      burst = want;
    end
    for (int p = 0; p < READ_PORTS; p++) begin
      fits[p] = (USED_W + 1)'(PART_LINES) - (USED_W + 1)'(used[p]) >= (USED_W + 1)'(burst);
    end
    req_next = active && (remaining != '0) && !pending && !close && !open_fire &&
               (order_count < ORDER_CNT_W'(ORDER_DEPTH)) && (|fits);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= req_next;
    end
  end

  always_ff @(posedge clk) begin
    req.line  <= next_line;
    req.len   <= LEN_W'(burst - 1'b1);
    req.query <= query;
    req.gen   <= gen;
    req.ports <= fits;
    req.index <= wr_ptr;
  end

  // ==========================================================================
  // Bursts in flight per generation
  // ==========================================================================
  // A closed stream's bursts still return. Each close moves to the next
  // generation, and a reopen waits until no burst of that generation is left.
  always_comb begin
    done = '0;
    for (int g = 0; g < GENS; g++) begin
      for (int p = 0; p < READ_PORTS; p++) begin
        if (wr_valid[p] && wr_beat[p].last && (wr_beat[p].gen == GEN_W'(g))) begin
          done[g] = done[g] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight <= '0;
    end else begin
      for (int g = 0; g < GENS; g++) begin
        flight[g] <= flight[g] + FLIGHT_W'(issue && (issue_gen == GEN_W'(g))) - FLIGHT_W'(done[g]);
      end
    end
  end

  assign open_ok = !active && !flushing && !close && (flight[gen] == '0);

  // A closed stream may already be back at the generation of bursts still in
  // flight, so beats are taken only while the stream is active.
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      accept[p] = active && wr_valid[p] && (wr_beat[p].gen == gen);
    end
  end

  // ==========================================================================
  // Stream state
  // ==========================================================================
  // A burst reaches the stream a cycle after it was placed. If the stream
  // was closed in between, the burst belongs to the old generation and only
  // counts as in flight.
  assign issue_here  = issue && (issue_gen == gen);
  assign issue_lines = BURST_CNT_W'(issue_len) + 1'b1;
  assign order_push  = issue_here && !close;

  // An open fires only on an idle stream with no burst, line or read left,
  // so nothing else moves in its cycle. It takes no branch of its own, which
  // keeps the lane's open choice off the enables of the pointers. The state
  // is cleared by two copies of the close, pointers and counts apart.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active  <= 1'b0;
      gen     <= '0;
      wr_ptr  <= '0;
      rd_ptr  <= '0;
      rd_addr <= '0;
    end else if (clear[0]) begin
      active  <= 1'b0;
      gen     <= gen + 1'b1;
      wr_ptr  <= '0;
      rd_ptr  <= '0;
      rd_addr <= '0;
    end else begin
      // open
      if (open_fire) begin
        active <= (open.lines != '0);
      end

      // issue
      if (issue_here) begin
        wr_ptr[issue_port] <= wr_ptr[issue_port] + PART_W'(issue_lines);
      end

      // read
      if (read_go) begin
        rd_ptr[order_head.port]  <= rd_ptr[order_head.port] + 1'b1;
        rd_addr[order_head.port] <= rd_addr[order_head.port] + 1'b1;
      end

      // delivery
      if (out_pop && (undelivered == POS_W'(1))) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used       <= '0;
      present    <= '0;
      head_count <= '0;
    end else if (clear[1]) begin
      used       <= '0;
      present    <= '0;
      head_count <= '0;
    end else begin
      // partition occupancy
      for (int p = 0; p < READ_PORTS; p++) begin
        used[p] <= used[p] + ((issue_here && (issue_port == PORT_W'(p))) ? USED_W'(issue_lines) : '0) -
                   USED_W'(read_q && (read_port_q == PORT_W'(p)));
        if (accept[p]) begin
          present[p][wr_beat[p].index] <= 1'b1;
        end
      end

      // read
      if (read_q) begin
        present[read_port_q][read_slot_q] <= 1'b0;
      end
      if (read_go) begin
        head_count <= order_pop ? '0 : head_count + 1'b1;
      end
    end
  end

  // The line and count after the offered burst are summed a cycle ahead from
  // the request register. The stream's state holds still from its request
  // until the burst reaches it, so the sums are settled by then. Only the low
  // LOW_W bits are added with the burst, and the high part takes the carry or
  // borrow through a select of its increment and decrement, which are made a
  // cycle earlier still. A wide add with a carry chain would miss the clock.
  always_ff @(posedge clk) begin
    line_high_up        <= next_line[LINE_ADDR_W-1:LOW_W] + 1'b1;
    remaining_high_down <= remaining[POS_W-1:LOW_W] - 1'b1;
  end

  always_ff @(posedge clk) begin
    logic [LOW_W:0] line_low;
    logic [LOW_W:0] remaining_low;
    line_low      = {1'b0, next_line[LOW_W-1:0]} + (LOW_W + 1)'(req.len) + 1'b1;
    remaining_low = {1'b0, remaining[LOW_W-1:0]} - (LOW_W + 1)'(req.len) - 1'b1;
    next_line_after[LOW_W-1:0] <= line_low[LOW_W-1:0];
    next_line_after[LINE_ADDR_W-1:LOW_W] <= line_low[LOW_W] ? line_high_up :
        next_line[LINE_ADDR_W-1:LOW_W];
    remaining_after[LOW_W-1:0] <= remaining_low[LOW_W-1:0];
    remaining_after[POS_W-1:LOW_W] <= remaining_low[LOW_W] ? remaining_high_down :
        remaining[POS_W-1:LOW_W];
  end

  // An idle stream copies the lane's waiting open in every cycle, so the open
  // only has to set active, and its fire signal drives no wide load. The
  // counts and the line are data, read only while the stream is active, so
  // they carry no reset and the reset port reaches none of their adders.
  always_ff @(posedge clk) begin
    if (!active) begin
      query       <= open.query;
      next_line   <= open.line;
      remaining   <= open.lines;
      undelivered <= open.lines;
    end else begin
      if (issue_here) begin
        next_line <= next_line_after;
        remaining <= remaining_after;
      end
      if (out_pop) begin
        undelivered <= undelivered - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Burst order
  // ==========================================================================
  // Both FIFOs are sized by the issue and read rules, so in_ready is unused.
  tg_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  ({issue_port, issue_len}),
      .out_valid(order_valid),
      .out_ready(order_pop || flushing),
      .out_data (order_head),
      .count    (order_count)
  );

  // ==========================================================================
  // Partition buffers
  // ==========================================================================
  // Each port writes its own partition, so beats of one stream arriving on
  // several ports in the same cycle never compete for a write port. The
  // macros take their read address from a copy of the read pointer, and read
  // whenever the order FIFO's head names their partition, so neither the
  // pointer that the reader looks up nor its read decision drives the macro
  // pins. A read that is not taken leaves a line that nothing consumes.
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_part
    tg_ram_1r1w #(
        .WORDS(PART_LINES),
        .WIDTH(LINE_W + 1)
    ) u_buffer (
        .clk  (clk),
        .we   (accept[p]),
        .waddr(wr_beat[p].index),
        .wdata(wr_line[p]),
        .re   (order_valid && (order_head.port == PORT_W'(p))),
        .raddr(rd_addr[p]),
        .rdata(part_rdata[p])
    );
  end

  // ==========================================================================
  // Reader
  // ==========================================================================
  // The next slot of every partition is looked up from flops, so the order
  // FIFO's head only picks one of four bits.
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      next_present[p] = present[p][rd_ptr[p]];
    end
  end

  assign head_present = next_present[order_head.port];
  assign out_pop = data_valid && data_ready;
  // A read needs room for its line and the line of the read before it. The
  // output FIFO holds three lines, so the room can be counted without this
  // cycle's delivery and the lane's data_ready never reaches the reader, yet
  // one line per cycle still flows.
  assign out_room = (3'(out_count) + 3'(read_q)) < 3'(OUT_DEPTH);
  assign read_go = order_valid && head_present && !close && !flushing && out_room;
  assign order_pop = read_go && (head_count == order_head.len);
  assign out_push = read_q && !close;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_go;
    end
  end

  // A close leaves lines in the output and order FIFOs. They are popped and
  // dropped before the stream can be opened again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1'b0;
    end else if (close) begin
      flushing <= 1'b1;
    end else if ((order_count == '0) && (out_count == '0)) begin
      flushing <= 1'b0;
    end
  end

  assign data_valid = out_valid && !flushing && !close;

  // A read frees its slot and partition space a cycle later, which keeps the
  // read decision off the present bits and the occupancy adders.
  always_ff @(posedge clk) begin
    if (read_go) begin
      read_port_q <= order_head.port;
      read_slot_q <= rd_ptr[order_head.port];
    end
  end

  tg_fifo #(
      .WIDTH(LINE_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (part_rdata[read_port_q]),
      .out_valid(out_valid),
      .out_ready(data_ready || flushing),
      .out_data ({data_err, data}),
      .count    (out_count)
  );

endmodule
