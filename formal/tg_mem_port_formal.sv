// ============================================================================
// tg_mem_port_formal.sv : Proof harness of one AXI4 read port
// ============================================================================

module tg_mem_port_formal
  import tg_pkg::*;
  import tg_mem_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     take_in,
    input port_req_t                req,
    input logic                     arready,
    input logic                     rvalid,
    input logic      [AXI_ID_W-1:0] rid,
    input logic      [  LINE_W-1:0] rdata,
    input logic      [         1:0] rresp,
    input logic                     rlast,
    input logic                     fill_ready
);

  localparam int LEFT_W = $clog2(BURST_MAX + 1);

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign checking = started && rst_n;

  // ==========================================================================
  // Port
  // ==========================================================================
  logic                        take;
  logic                        ready;
  logic        [TAG_CNT_W-1:0] free_tags;
  logic                        arvalid;
  logic        [ AXI_ID_W-1:0] arid;
  logic        [   ADDR_W-1:0] araddr;
  logic        [          7:0] arlen;
  logic        [          2:0] arsize;
  logic        [          1:0] arburst;
  logic                        count_valid;
  read_count_t                 count;
  logic                        rready;
  logic                        beat_valid;
  beat_t                       beat;
  logic                        fill_valid;
  fill_t                       fill;
  logic                        landing_full;
  logic                        place_valid;
  logic        [   QID_W-1:0]  place_query;
  logic                        end_valid;
  logic        [   QID_W-1:0]  end_query;

  assign take = take_in && ready;

  tg_mem_port u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .take        (take),
      .req         (req),
      .ready       (ready),
      .free_tags   (free_tags),
      .arvalid     (arvalid),
      .arready     (arready),
      .arid        (arid),
      .araddr      (araddr),
      .arlen       (arlen),
      .arsize      (arsize),
      .arburst     (arburst),
      .count_valid (count_valid),
      .count       (count),
      .rvalid      (rvalid),
      .rready      (rready),
      .rid         (rid),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .beat_valid  (beat_valid),
      .beat        (beat),
      .place_valid (place_valid),
      .place_query (place_query),
      .end_valid   (end_valid),
      .end_query   (end_query),
      .fill_valid  (fill_valid),
      .fill_ready  (fill_ready),
      .fill        (fill),
      .landing_full(landing_full)
  );

  // ==========================================================================
  // Memory side
  // ==========================================================================
  // Read data comes only for an outstanding burst, in order within its ID,
  // with RLAST on its last beat.
  logic [PORT_TAGS-1:0]             outstanding;
  logic [PORT_TAGS-1:0][LEFT_W-1:0] left;
  logic                             ar_fire;
  logic                             r_fire;

  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (ar_fire) begin
        outstanding[arid] <= 1'b1;
        left[arid]        <= LEFT_W'(arlen[LEN_W-1:0]) + LEFT_W'(1);
      end
      if (r_fire) begin
        left[rid] <= left[rid] - LEFT_W'(1);
        if (rlast) begin
          outstanding[rid] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (checking && rvalid) begin
      assume (outstanding[rid]);
      assume (rlast == (left[rid] == LEFT_W'(1)));
    end
  end

  // ==========================================================================
  // One tracked tag
  // ==========================================================================
  // The mark has no reset and holds its value, so the solver picks any tag.
  logic  [AXI_ID_W-1:0] mark;
  logic                 allocated;
  dest_t                mark_dest;
  tag_entry_t           mark_entry;
  logic  [   LEN_W-1:0] mark_len;
  logic  [  LEFT_W-1:0] received;
  logic                 stage1;
  logic  [  LEFT_W-1:0] stage1_beat;
  logic                 stage2;
  logic  [  LEFT_W-1:0] stage2_beat;
  logic                 in_skid;

  always_ff @(posedge clk) begin
    mark <= mark;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= 1'b0;
      stage1    <= 1'b0;
      stage2    <= 1'b0;
    end else begin
      stage1      <= r_fire && (rid == mark);
      stage1_beat <= received;
      stage2      <= stage1;
      stage2_beat <= stage1_beat;
      if (u_dut.issue && (u_dut.alloc_id == mark)) begin
        allocated <= 1'b1;
        mark_dest <= u_dut.req_now.dest;
        mark_entry <= u_dut.entry_in;
        mark_len  <= u_dut.req_now.len;
        received  <= '0;
      end else if (r_fire && (rid == mark)) begin
        received <= received + LEFT_W'(1);
      end
      if (stage1 && u_dut.s1_last) begin
        allocated <= 1'b0;
      end
    end
  end

  // The AR skid buffer holds the tag from its issue to its address handshake
  ar_t skid_entry;

  assign skid_entry = u_dut.u_ar_skid.skid_data;
  assign in_skid = (u_dut.arvalid && (u_dut.ar_out.id == mark)) ||
      (u_dut.u_ar_skid.skid_valid && (skid_entry.id == mark));

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (checking) begin
      // One allocation of a tag at a time, and its address sent once
      assert (!(u_dut.issue && (u_dut.alloc_id == mark)) || !allocated);
      assert (!(ar_fire && (arid == mark)) || (allocated && !outstanding[mark]));
      assert (!ar_fire || (arlen[7:LEN_W] == '0));

      // Every beat of the tag leaves once, in order, to its own destination
      if (stage2) begin
        assert (u_dut.s2_valid);
        assert (u_dut.s2_beat.dest.kind == mark_dest.kind);
        assert (u_dut.s2_beat.dest.bank == mark_dest.bank);
        assert (u_dut.s2_beat.dest.mshr == mark_dest.mshr);
        assert (u_dut.s2_beat.dest.slot == mark_dest.slot);
        assert (u_dut.s2_beat.dest.sid == mark_dest.sid);
        assert (u_dut.s2_beat.dest.gen == mark_dest.gen);
        assert (u_dut.s2_beat.dest.index == mark_dest.index + PART_W'(stage2_beat));
        assert (u_dut.s2_beat.last == (stage2_beat == LEFT_W'(mark_len)));
      end

      // The last beat of the tag ends a counted burst of its own query
      if (stage1 && u_dut.s1_last) begin
        assert (end_valid == mark_entry.counted);
        assert (!end_valid || (end_query == mark_entry.query));
      end

      // No fill beat is pushed into a full landing buffer
      assert (!u_dut.land_push || u_dut.u_landing.in_ready);
      assert (!ready || (u_dut.free_mask != '0));
      assert (32'(free_tags) + 32'(u_dut.pending) == $countones(u_dut.free_mask));
    end
  end

  // The last beat of a tracked burst of two or more beats leaves the port
  always_comb begin
    if (checking) begin
      cover (stage2 && u_dut.s2_beat.last && (mark_len != '0));
    end
  end

  // Invariants that make the properties inductive
  always_comb begin
    if (checking) begin
      assert (u_dut.take_copy == u_dut.take_q);
      assert (u_dut.tags_left == (free_tags != '0));
      assert (allocated == !u_dut.free_mask[mark]);
      assert (!allocated || (u_dut.u_tag_table.g_flops.mem[mark] == mark_entry));
      assert (!allocated || (mark_entry.dest == mark_dest));
      assert (in_skid == (allocated && !outstanding[mark] && (received == '0)));
      assert (!(u_dut.arvalid && (u_dut.ar_out.id == mark) && u_dut.u_ar_skid.skid_valid &&
                (skid_entry.id == mark)));
      assert (!(u_dut.arvalid && (u_dut.ar_out.id == mark)) || (u_dut.ar_out.len == mark_len));
      assert (!(u_dut.u_ar_skid.skid_valid && (skid_entry.id == mark)) ||
              (skid_entry.len == mark_len));
      assert (!outstanding[mark] || allocated);
      assert (!outstanding[mark] || (left[mark] == LEFT_W'(mark_len) + LEFT_W'(1) - received));
      assert (!allocated || (received <= LEFT_W'(mark_len) + LEFT_W'(1)));
      assert (!outstanding[mark] || (received <= LEFT_W'(mark_len)));
      assert (!(allocated && !outstanding[mark] && (received != '0)) ||
              (stage1 && (received == LEFT_W'(mark_len) + LEFT_W'(1))));
      assert (stage1 == (u_dut.s1_valid && (u_dut.s1_id == mark)));
      assert (!stage1 || allocated);
      assert (!stage1 || (u_dut.s1_dest == mark_dest));
      assert (!stage1 || (u_dut.s1_last == (stage1_beat == LEFT_W'(mark_len))));
      assert (!stage1 || (stage1_beat + LEFT_W'(1) == received));
      assert (!stage2 || u_dut.s2_valid);
      assert (!allocated || (u_dut.beat_count[mark] == PART_W'(received - LEFT_W'(stage1))));
      assert (allocated || (u_dut.beat_count[mark] == '0));
      assert (allocated || !stage1);

      // Every tag in flight is allocated, so the free count stays exact
      for (int t = 0; t < PORT_TAGS; t++) begin
        assert (!outstanding[t] || !u_dut.free_mask[t]);
        assert (!outstanding[t] || ((left[t] != '0) && (left[t] <= LEFT_W'(BURST_MAX))));
      end
      assert (!u_dut.s1_valid || !u_dut.free_mask[u_dut.s1_id]);
      assert (!u_dut.s1_valid || (outstanding[u_dut.s1_id] != u_dut.s1_last));
      assert (!u_dut.arvalid ||
              (!u_dut.free_mask[u_dut.ar_out.id] && !outstanding[u_dut.ar_out.id]));
      assert (!u_dut.u_ar_skid.skid_valid ||
              (!u_dut.free_mask[skid_entry.id] &&
               !outstanding[skid_entry.id]));
      assert (!(u_dut.arvalid && u_dut.u_ar_skid.skid_valid && (u_dut.ar_out.id == skid_entry.id)));
    end
  end

endmodule
