// ============================================================================
// tg_mem.sv : Read ports, tags, fills and stream prefetch
// ============================================================================

module tg_mem
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tg_fill_if.mem       fill,
    tg_cmd_rd_if.mem     cmd_rd,
    tg_stream_if.mem     stream    [LANES],
    tg_read_count_if.mem read_count,

    // No counted burst of the query in flight
    output logic [QUERIES-1:0] quiet,

    // AXI4 read masters
    output logic [READ_PORTS-1:0]               m_axi_arvalid,
    input  logic [READ_PORTS-1:0]               m_axi_arready,
    output logic [READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_arid,
    output logic [READ_PORTS-1:0][  ADDR_W-1:0] m_axi_araddr,
    output logic [READ_PORTS-1:0][         7:0] m_axi_arlen,
    output logic [READ_PORTS-1:0][         2:0] m_axi_arsize,
    output logic [READ_PORTS-1:0][         1:0] m_axi_arburst,
    input  logic [READ_PORTS-1:0]               m_axi_rvalid,
    output logic [READ_PORTS-1:0]               m_axi_rready,
    input  logic [READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_rid,
    input  logic [READ_PORTS-1:0][  LINE_W-1:0] m_axi_rdata,
    input  logic [READ_PORTS-1:0][         1:0] m_axi_rresp,
    input  logic [READ_PORTS-1:0]               m_axi_rlast
);

  // Requesters
  logic        [  READ_PORTS-1:0]                miss_in_ready;
  logic        [  READ_PORTS-1:0]                miss_valid;
  miss_t       [  READ_PORTS-1:0]                miss;
  logic                                          cmd_in_ready;
  logic                                          cmd_valid;
  cmd_rd_req_t                                   cmd_req;
  logic                                          cmd_slot_free;
  logic        [   CMD_TAG_W-1:0]                cmd_slot;

  // Stream candidate
  logic        [STREAM_TOTAL-1:0]                sreq_valid;
  stream_req_t [STREAM_TOTAL-1:0]                sreq;
  logic        [STREAM_TOTAL-1:0]                sreq_live;
  logic        [STREAM_TOTAL-1:0]                close_all;
  logic        [STREAM_TOTAL-1:0]                close_q;
  (* keep *)
  logic        [STREAM_TOTAL-1:0][           1:0] clear_q;
  logic        [STREAM_TOTAL-1:0]                pending;
  logic        [STREAM_TOTAL-1:0]                order_mask;
  logic        [STREAM_TOTAL-1:0]                win_grant;
  logic        [       SID_W-1:0]                win;
  logic                                          win_valid;
  logic                                          cand_valid;
  logic        [       SID_W-1:0]                cand_sid;
  stream_req_t                                   cand;
  logic                                          issue_valid;
  logic        [      PORT_W-1:0]                issue_port;

  // Assignment
  logic        [  READ_PORTS-1:0][TAG_CNT_W-1:0] free_tags;
  logic        [  READ_PORTS-1:0]                port_ready;
  logic        [ DIRECT_SRCS-1:0]                direct_valid;
  logic        [ DIRECT_SRCS-1:0]                direct_take;
  logic        [  READ_PORTS-1:0]                port_take;
  logic        [  READ_PORTS-1:0][    SRC_W-1:0] port_src;
  logic                                          stream_take;
  logic        [      PORT_W-1:0]                stream_port;
  port_req_t   [  READ_PORTS-1:0]                port_req;

  // Requester heads and assignment, registered for the ports' second stage
  miss_t       [  READ_PORTS-1:0]                miss_q;
  // The command tag and the stream's free ports are spent in the cycle of
  // the assignment, so their copies are not read
  // verilator lint_off UNUSEDSIGNAL
  cmd_rd_req_t                                   cmd_req_q;
  logic        [   CMD_TAG_W-1:0]                cmd_slot_q;
  stream_req_t                                   cand_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [       SID_W-1:0]                cand_sid_q;
  logic        [  READ_PORTS-1:0][    SRC_W-1:0] port_src_q;

  // Returned beats
  logic        [  READ_PORTS-1:0]                beat_valid;
  beat_t       [  READ_PORTS-1:0]                beat;
  logic        [  READ_PORTS-1:0]                cmd_wr;
  logic        [  READ_PORTS-1:0]                fill_valid_int;
  logic        [  READ_PORTS-1:0]                count_valid;
  logic        [  READ_PORTS-1:0]                arvalid;
  // Observed only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic        [  READ_PORTS-1:0]                landing_full;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          rsp_valid;
  logic        [  READ_PORTS-1:0]                stream_beat;
  logic        [  READ_PORTS-1:0][     LINE_W:0] stream_line;

  // Bursts in flight per query
  logic        [  READ_PORTS-1:0]                place_valid;
  logic        [  READ_PORTS-1:0][    QID_W-1:0] place_query;
  logic        [  READ_PORTS-1:0]                end_valid;
  logic        [  READ_PORTS-1:0][    QID_W-1:0] end_query;
  logic        [     QUERIES-1:0][     PORT_W:0] placed;
  logic        [     QUERIES-1:0][     PORT_W:0] ended;
  logic        [     QUERIES-1:0][ FLIGHT_W-1:0] flight;

  // ==========================================================================
  // Miss and command inputs
  // ==========================================================================
  // The inputs are two-entry FIFOs rather than skid buffers, because a take
  // then moves only a read pointer, and the assignment drives no wide load.
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_miss
    tg_fifo #(
        .WIDTH($bits(miss_t)),
        .DEPTH(2)
    ) u_miss_in (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fill.miss_valid[p]),
        .in_ready (miss_in_ready[p]),
        .in_data  (fill.miss[p]),
        .out_valid(miss_valid[p]),
        .out_ready(direct_take[p]),
        .out_data (miss[p]),
        // verilator lint_off PINCONNECTEMPTY
        .count    ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  assign fill.miss_ready = rst_n ? miss_in_ready : '0;

  tg_fifo #(
      .WIDTH($bits(cmd_rd_req_t)),
      .DEPTH(2)
  ) u_cmd_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_rd.req_valid),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_rd.req),
      .out_valid(cmd_valid),
      .out_ready(direct_take[SRC_CMD]),
      .out_data (cmd_req),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign cmd_rd.req_ready = rst_n && cmd_in_ready;

  // ==========================================================================
  // Stream candidate
  // ==========================================================================
  // One stream burst is offered per cycle. A stream stays out of the choice
  // while its request is held here, so its next request is never stale. A
  // candidate is held for one cycle only, taken or not, because a stream whose
  // room lies only on busy ports must not hold back the other streams.
  // Closes are seen here a cycle late to keep the unit ports off the port
  // choice. A burst placed in the cycle after a close belongs to the old
  // generation, so its lines are dropped like any other line in flight. A
  // placed burst reaches its stream's counts a cycle later, and the stream
  // stays out of the choice until then.
  //
  // Round robin: the lowest live stream above the last winner, else the
  // lowest, one-hot. The prefix ORs are built by doubling, and the candidate
  // is copied through an AND-OR select of the one-hot grant.
  always_comb begin
    logic [STREAM_TOTAL-1:0] pool;
    logic [STREAM_TOTAL-1:0] below;
    sreq_live = sreq_valid & ~close_q;
    pool      = ((sreq_live & order_mask) != '0) ? (sreq_live & order_mask) : sreq_live;
    below     = pool << 1;
    for (int step = 1; step < STREAM_TOTAL; step *= 2) begin
      below |= below << step;
    end
    win_grant = pool & ~below;
    win_valid = 1'b0;
    win       = '0;
    for (int s = 0; s < STREAM_TOTAL; s++) begin
      if (win_grant[s]) begin
        win_valid = 1'b1;
        win       = win | SID_W'(s);
      end
    end
    for (int s = 0; s < STREAM_TOTAL; s++) begin
      pending[s] = (cand_valid && (cand_sid == SID_W'(s))) || win_grant[s] ||
          (issue_valid && (cand_sid_q == SID_W'(s)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      order_mask <= '0;
    end else begin
      cand_valid <= win_valid;
      if (win_valid) begin
        logic [STREAM_TOTAL-1:0] above;
        above = win_grant << 1;
        for (int step = 1; step < STREAM_TOTAL; step *= 2) begin
          above |= above << step;
        end
        order_mask <= above;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= stream_take;
    end
  end

  always_ff @(posedge clk) begin
    if (win_valid) begin
      stream_req_t pick;
      pick = '0;
      for (int s = 0; s < STREAM_TOTAL; s++) begin
        pick |= win_grant[s] ? sreq[s] : '0;
      end
      cand_sid <= win;
      cand     <= pick;
    end
  end

  // ==========================================================================
  // Port assignment
  // ==========================================================================
  assign direct_valid = {cmd_valid && cmd_slot_free, miss_valid};

  tg_mem_alloc u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_tags   (free_tags),
      .port_ready  (port_ready),
      .direct_valid(direct_valid),
      .stream_valid(cand_valid),
      .stream_ports(cand.ports),
      .port_take   (port_take),
      .port_src    (port_src),
      .direct_take (direct_take),
      .stream_take (stream_take),
      .stream_port (stream_port)
  );

  // The assignment ends in the ports' request flags and the requesters'
  // handshakes. Every requester's head is copied in every cycle, so that the
  // ports build their requests in the next cycle from flops, and no wide
  // select hangs on the assignment.
  always_ff @(posedge clk) begin
    miss_q     <= miss;
    cmd_req_q  <= cmd_req;
    cmd_slot_q <= cmd_slot;
    cand_q     <= cand;
    cand_sid_q <= cand_sid;
    port_src_q <= port_src;
    issue_port <= stream_port;
  end

  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      port_req[p] = '0;
      if (port_src_q[p] == SRC_W'(SRC_STREAM)) begin
        port_req[p].line       = cand_q.line;
        port_req[p].len        = cand_q.len;
        port_req[p].query      = cand_q.query;
        port_req[p].counted    = 1'b1;
        port_req[p].dest.kind  = DEST_STREAM;
        port_req[p].dest.sid   = cand_sid_q;
        port_req[p].dest.gen   = cand_q.gen;
        port_req[p].dest.index = cand_q.index[p];
      end else if (port_src_q[p] == SRC_W'(SRC_CMD)) begin
        port_req[p].line      = cmd_req_q.line;
        port_req[p].query     = cmd_req_q.query;
        port_req[p].counted   = cmd_req_q.counted;
        port_req[p].dest.kind = DEST_CMD;
        port_req[p].dest.slot = cmd_slot_q;
      end else begin
        for (int k = 0; k < READ_PORTS; k++) begin
          if (port_src_q[p] == SRC_W'(k)) begin
            port_req[p].line      = miss_q[k].line;
            port_req[p].query     = miss_q[k].query;
            port_req[p].counted   = 1'b1;
            port_req[p].dest.kind = DEST_MISS;
            port_req[p].dest.bank = miss_q[k].bank;
            port_req[p].dest.mshr = miss_q[k].mshr;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_port
    tg_mem_port u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .take        (port_take[p]),
        .req         (port_req[p]),
        .ready       (port_ready[p]),
        .free_tags   (free_tags[p]),
        .arvalid     (arvalid[p]),
        .arready     (m_axi_arready[p]),
        .arid        (m_axi_arid[p]),
        .araddr      (m_axi_araddr[p]),
        .arlen       (m_axi_arlen[p]),
        .arsize      (m_axi_arsize[p]),
        .arburst     (m_axi_arburst[p]),
        .count_valid (count_valid[p]),
        .count       (read_count.count[p]),
        .rvalid      (m_axi_rvalid[p]),
        .rready      (m_axi_rready[p]),
        .rid         (m_axi_rid[p]),
        .rdata       (m_axi_rdata[p]),
        .rresp       (m_axi_rresp[p]),
        .rlast       (m_axi_rlast[p]),
        .beat_valid  (beat_valid[p]),
        .beat        (beat[p]),
        .place_valid (place_valid[p]),
        .place_query (place_query[p]),
        .end_valid   (end_valid[p]),
        .end_query   (end_query[p]),
        .fill_valid  (fill_valid_int[p]),
        .fill_ready  (fill.fill_ready[p]),
        .fill        (fill.fill[p]),
        .landing_full(landing_full[p])
    );

    assign cmd_wr[p] = beat_valid[p] && (beat[p].dest.kind == DEST_CMD);
  end

  assign m_axi_arvalid    = rst_n ? arvalid : '0;
  assign read_count.valid = rst_n ? count_valid : '0;
  assign fill.fill_valid  = rst_n ? fill_valid_int : '0;

  // ==========================================================================
  // Command reads
  // ==========================================================================
  tg_mem_cmd u_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_free(cmd_slot_free),
      .slot     (cmd_slot),
      .take     (direct_take[SRC_CMD]),
      .take_tag (cmd_req.tag),
      .wr_valid (cmd_wr),
      .wr_beat  (beat),
      .rsp_valid(rsp_valid),
      .rsp      (cmd_rd.rsp)
  );

  assign cmd_rd.rsp_valid = rst_n && rsp_valid;

  // ==========================================================================
  // Stream beats
  // ==========================================================================
  // A stream beat takes one more stage here. Its line is held once per port,
  // and its destination fields are held by every stream, so that no flop
  // drives the present bits and write ports of all the streams.
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      stream_beat[p] = beat_valid[p] && (beat[p].dest.kind == DEST_STREAM);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < READ_PORTS; p++) begin
      if (stream_beat[p]) begin
        stream_line[p] <= {beat[p].err, beat[p].data};
      end
    end
  end

  // ==========================================================================
  // Stream prefetch
  // ==========================================================================
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic         [STREAMS-1:0] open_ok;
    logic         [STREAMS-1:0] data_valid;
    logic                       held_valid;
    (* keep *)
    logic         [        3:0] held_free;
    stream_open_t               held;
    logic                       held_cancel;
    logic                       open_fire;

    // Open request register
    // An open waits here until its stream is idle, so open_ready comes from a
    // flop. A close of the named stream cancels a waiting open a cycle later.
    // An open that fires in the close cycle is undone by the close itself,
    // which reaches the stream in the next cycle and wins over the open.
    assign open_fire               = held_valid && open_ok[held.stream];
    assign stream[lane].open_ready = rst_n && !held_valid;
    assign stream[lane].data_valid = rst_n ? data_valid : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_valid  <= 1'b0;
        held_cancel <= 1'b0;
      end else begin
        held_cancel <= held_valid && !open_fire && stream[lane].close[held.stream];
        if (held_valid) begin
          held_valid <= !(open_fire || held_cancel);
        end else begin
          held_valid <= stream[lane].open_valid && stream[lane].open_ready;
        end
      end
    end

    // The open register loads while it is empty. Its enable comes from four
    // copies of the flag held inverted, one per quarter of the register, so
    // that the flag itself drives only the control.
    always_ff @(posedge clk) begin
      for (int k = 0; k < 4; k++) begin
        if (!rst_n) begin
          held_free[k] <= 1'b1;
        end else if (held_free[k]) begin
          held_free[k] <= !(stream[lane].open_valid && stream[lane].open_ready);
        end else begin
          held_free[k] <= open_fire || held_cancel;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < $bits(held); i++) begin
        if (held_free[i*4/$bits(held)]) begin
          held[i] <= stream[lane].open[i];
        end
      end
    end

    for (genvar s = 0; s < STREAMS; s++) begin : g_stream
      localparam int SID = lane * STREAMS + s;

      logic         [READ_PORTS-1:0] wr_valid;
      stream_beat_t [READ_PORTS-1:0] wr_beat;
      logic         [READ_PORTS-1:0] wr_mine;

      always_comb begin
        for (int p = 0; p < READ_PORTS; p++) begin
          wr_mine[p] = stream_beat[p] && (beat[p].dest.sid == SID_W'(SID));
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          wr_valid <= '0;
        end else begin
          wr_valid <= wr_mine;
        end
      end

      always_ff @(posedge clk) begin
        for (int p = 0; p < READ_PORTS; p++) begin
          if (wr_mine[p]) begin
            wr_beat[p] <= '{
                last: beat[p].last,
                gen: beat[p].dest.gen,
                index: beat[p].dest.index
            };
          end
        end
      end

      assign close_all[SID] = stream[lane].close[s];

      // The close reaches the stream a cycle late, so that a unit port does
      // not drive the reset of its counters. Two copies of it clear the
      // stream's state, so that each drives a part of it.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          close_q[SID] <= 1'b0;
          clear_q[SID] <= '0;
        end else begin
          close_q[SID] <= close_all[SID];
          clear_q[SID] <= {2{close_all[SID]}};
        end
      end

      tg_mem_stream u_stream (
          .clk       (clk),
          .rst_n     (rst_n),
          .open_fire (open_fire && (held.stream == STREAM_W'(s))),
          .open      (held),
          .open_ok   (open_ok[s]),
          .close     (close_q[SID]),
          .clear     (clear_q[SID]),
          .pending   (pending[SID]),
          .req_valid (sreq_valid[SID]),
          .req       (sreq[SID]),
          .issue     (issue_valid && (cand_sid_q == SID_W'(SID))),
          .issue_port(issue_port),
          .issue_len (cand_q.len),
          .issue_gen (cand_q.gen),
          .wr_valid  (wr_valid),
          .wr_beat   (wr_beat),
          .wr_line   (stream_line),
          .data_valid(data_valid[s]),
          .data_ready(stream[lane].data_ready[s]),
          .data_err  (stream[lane].data_err[s]),
          .data      (stream[lane].data[s])
      );
    end
  end

  // ==========================================================================
  // Bursts in flight per query
  // ==========================================================================
  // The sums over the ports are registered before they reach the counts.
  // quiet also looks at the stream candidate and the requests arriving at the
  // ports, so that a stream burst placed in the cycle after its close is
  // covered before the lane can report its query quiet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      placed <= '0;
      ended  <= '0;
      flight <= '0;
      quiet  <= '1;
    end else begin
      for (int q = 0; q < QUERIES; q++) begin
        logic [PORT_W:0] place_sum;
        logic [PORT_W:0] end_sum;
        logic            arriving;
        place_sum = '0;
        end_sum   = '0;
        arriving  = cand_valid && (cand.query == QID_W'(q));
        for (int p = 0; p < READ_PORTS; p++) begin
          place_sum += (PORT_W + 1)'(place_valid[p] && (place_query[p] == QID_W'(q)));
          end_sum   += (PORT_W + 1)'(end_valid[p] && (end_query[p] == QID_W'(q)));
          arriving  |= place_valid[p] && (place_query[p] == QID_W'(q));
        end
        placed[q] <= place_sum;
        ended[q]  <= end_sum;
        flight[q] <= flight[q] + FLIGHT_W'(placed[q]) - FLIGHT_W'(ended[q]);
        quiet[q]  <= (flight[q] == '0) && (placed[q] == '0) && !arriving;
      end
    end
  end

endmodule
