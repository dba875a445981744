// ============================================================================
// tg_mem_port.sv : One AXI4 read port with its tags
// ============================================================================

module tg_mem_port
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Assignment, and the request a cycle later
    input  logic                      take,
    input  port_req_t                 req,
    output logic                      ready,
    output logic      [TAG_CNT_W-1:0] free_tags,

    // AXI4 read address
    output logic                arvalid,
    input  logic                arready,
    output logic [AXI_ID_W-1:0] arid,
    output logic [  ADDR_W-1:0] araddr,
    output logic [         7:0] arlen,
    output logic [         2:0] arsize,
    output logic [         1:0] arburst,

    // Read counts
    output logic        count_valid,
    output read_count_t count,

    // AXI4 read data
    input  logic                rvalid,
    output logic                rready,
    input  logic [AXI_ID_W-1:0] rid,
    input  logic [  LINE_W-1:0] rdata,
    // Only bit 1 matters: SLVERR and DECERR set it, OKAY and EXOKAY do not
    // verilator lint_off UNUSEDSIGNAL
    input  logic [         1:0] rresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                rlast,

    // Routed beats
    output logic  beat_valid,
    output beat_t beat,

    // Counted bursts placed and ended
    output logic             place_valid,
    output logic [QID_W-1:0] place_query,
    output logic             end_valid,
    output logic [QID_W-1:0] end_query,

    // Fill channel
    output logic  fill_valid,
    input  logic  fill_ready,
    output fill_t fill,
    output logic  landing_full
);

  localparam int BEAT_W = $clog2(BURST_MAX);

  logic                                   take_q;
  (* keep *)
  logic                                   take_copy;
  logic                                   held_valid;
  port_req_t                              held;
  logic                                   pending;
  port_req_t                              req_now;
  logic                                   issue;
  logic      [ TAG_CNT_W-1:0]             tags_kept;
  logic      [ TAG_CNT_W-1:0]             tags_taken;
  logic                                   tags_left;

  logic      [ PORT_TAGS-1:0]             free_mask;
  logic      [  AXI_ID_W-1:0]             alloc_id;
  logic      [ PORT_TAGS-1:0][BEAT_W-1:0] beat_count;

  logic                                   ar_in_ready;
  ar_t                                    ar_in;
  ar_t                                    ar_out;

  logic                                   r_fire;
  logic                                   s1_valid;
  logic      [  AXI_ID_W-1:0]             s1_id;
  logic                                   s1_err;
  logic                                   s1_last;
  logic      [    LINE_W-1:0]             s1_data;
  tag_entry_t                             entry_in;
  tag_entry_t                             s1_entry;
  dest_t                                  s1_dest;

  logic                                   s2_valid;
  beat_t                                  s2_beat;

  logic                                   land_push;
  logic                                   land_valid;
  logic                                   land_ready;
  fill_t                                  land_fill;
  logic      [LAND_CNT_W-1:0]             land_count;
  logic      [LAND_CNT_W+1:0]             land_claim;

  // ==========================================================================
  // Placed request
  // ==========================================================================
  // A request placed in one cycle arrives on req in the next, where it takes
  // its tag and enters the AR skid buffer. While the skid buffer is full it
  // waits in the held register, and the port takes no new request. free_tags
  // already counts the tag of a waiting request as taken. A copy of take_q
  // selects and loads the request, so that take_q drives only the control of
  // the tag count and the port's ready, which the next assignment reads.
  assign pending = take_q || held_valid;
  assign req_now = take_copy ? req : held;
  assign issue   = pending && ar_in_ready;
  assign ready   = !(pending && !ar_in_ready) && tags_left;

  assign place_valid = take_copy && req.counted;
  assign place_query = req.query;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q     <= 1'b0;
      take_copy  <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      take_q     <= take;
      take_copy  <= take;
      held_valid <= pending && !ar_in_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (take_copy) begin
      held <= req;
    end
  end

  // ==========================================================================
  // Tag allocation
  // ==========================================================================
  always_comb begin
    alloc_id = '0;
    for (int t = PORT_TAGS - 1; t >= 0; t--) begin
      if (free_mask[t]) begin
        alloc_id = AXI_ID_W'(t);
      end
    end
  end

  // Both counts are summed from flops, so the take only chooses between them.
  // Whether a tag is left is registered beside the count, so that the port's
  // ready starts from a flop and not from a compare of the count.
  assign tags_kept  = free_tags + TAG_CNT_W'(s1_valid && s1_last);
  assign tags_taken = tags_kept - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_mask <= '1;
      free_tags <= TAG_CNT_W'(PORT_TAGS);
      tags_left <= 1'b1;
    end else begin
      if (issue) begin
        free_mask[alloc_id] <= 1'b0;
      end
      if (s1_valid && s1_last) begin
        free_mask[s1_id] <= 1'b1;
      end
      free_tags <= take ? tags_taken : tags_kept;
      tags_left <= take ? (tags_taken != '0) : (tags_kept != '0);
    end
  end

  // ==========================================================================
  // Read address channel
  // ==========================================================================
  assign ar_in = '{
          id: alloc_id,
          line: req_now.line,
          len: req_now.len,
          query: req_now.query,
          counted: req_now.counted
      };

  tg_skid #(
      .WIDTH($bits(ar_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(arvalid),
      .out_ready(arready),
      .out_data (ar_out)
  );

  assign arid        = ar_out.id;
  assign araddr      = {ar_out.line, 6'b0};
  assign arlen       = 8'(ar_out.len);
  assign arsize      = 3'd6;
  assign arburst     = 2'b01;
  assign count_valid = arvalid && arready && ar_out.counted;
  assign count       = '{query: ar_out.query, lines: 4'(ar_out.len) + 4'd1};

  // ==========================================================================
  // Tag table
  // ==========================================================================
  assign r_fire      = rvalid && rready;

  assign entry_in = '{query: req_now.query, counted: req_now.counted, dest: req_now.dest};

  tg_ram_1r1w #(
      .WORDS(PORT_TAGS),
      .WIDTH($bits(tag_entry_t))
  ) u_tag_table (
      .clk  (clk),
      .we   (issue),
      .waddr(alloc_id),
      .wdata(entry_in),
      .re   (r_fire),
      .raddr(rid),
      .rdata(s1_entry)
  );

  assign s1_dest   = s1_entry.dest;
  assign end_valid = s1_valid && s1_last && s1_entry.counted;
  assign end_query = s1_entry.query;

  // ==========================================================================
  // Read data pipeline
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= r_fire;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      s1_id   <= rid;
      s1_err  <= rresp[1];
      s1_last <= rlast;
      s1_data <= rdata;
    end
    if (s1_valid) begin
      s2_beat.dest       <= s1_dest;
      s2_beat.dest.index <= s1_dest.index + PART_W'(beat_count[s1_id]);
      s2_beat.last       <= s1_last;
      s2_beat.err        <= s1_err;
      s2_beat.data       <= s1_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (s1_valid) begin
      beat_count[s1_id] <= s1_last ? '0 : beat_count[s1_id] + 1'b1;
    end
  end

  assign beat_valid = s2_valid && (s2_beat.dest.kind != DEST_MISS);
  assign beat = s2_beat;

  // ==========================================================================
  // Fill landing buffer
  // ==========================================================================
  // The two pipeline stages count against the landing buffer, because a beat
  // is known to be a fill only after its tag lookup.
  assign land_push = s2_valid && (s2_beat.dest.kind == DEST_MISS);
  assign land_claim   = (LAND_CNT_W + 2)'(land_count) + (LAND_CNT_W + 2)'(s1_valid) +
                        (LAND_CNT_W + 2)'(s2_valid);
  assign landing_full = land_claim >= (LAND_CNT_W + 2)'(LAND_DEPTH);
  assign rready = rst_n && !landing_full;

  // Space is claimed before a beat is accepted, so in_ready is never needed.
  tg_fifo #(
      .WIDTH($bits(fill_t)),
      .DEPTH(LAND_DEPTH)
  ) u_landing (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (land_push),
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  ({s2_beat.dest.bank, s2_beat.dest.mshr, s2_beat.err, s2_beat.data}),
      .out_valid(land_valid),
      .out_ready(land_ready),
      .out_data (land_fill),
      .count    (land_count)
  );

  // The fill channel leaves from flops, because the cache's fill_ready is
  // combinational from fill_valid and the fill's bank.
  tg_skid #(
      .WIDTH($bits(fill_t))
  ) u_fill_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (land_valid),
      .in_ready (land_ready),
      .in_data  (land_fill),
      .out_valid(fill_valid),
      .out_ready(fill_ready),
      .out_data (fill)
  );

endmodule
