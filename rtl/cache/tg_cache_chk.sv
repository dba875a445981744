// ============================================================================
// tg_cache_chk.sv : Cache port rules, bound to tg_cache
// ============================================================================

module tg_cache_chk
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lanes
    input logic      [LANES-1:0] lane_req_valid,
    input logic      [LANES-1:0] lane_req_ready,
    input line_req_t [LANES-1:0] lane_req,
    input logic      [LANES-1:0] out_valid,
    input line_rsp_t [LANES-1:0] out_rsp,

    // Memory side
    input logic  [ READ_PORTS-1:0] miss_valid,
    input logic  [ READ_PORTS-1:0] miss_ready,
    input miss_t [ READ_PORTS-1:0] miss,
    input logic  [ READ_PORTS-1:0] fill_valid,
    input logic  [ READ_PORTS-1:0] fill_ready,
    input fill_t [ READ_PORTS-1:0] fill,
    input logic  [CACHE_BANKS-1:0] bank_fill_ready,

    // Fill channel queue heads
    input logic  [READ_PORTS-1:0] head_valid,
    input logic  [READ_PORTS-1:0] head_ready,
    input fill_t [READ_PORTS-1:0] head,

    // Invalidate
    input logic invalidate,
    input logic invalidate_busy
);

  localparam int TAGS = 1 << LANE_TAG_W;

  // Every nibble of the line address folded, written apart from the unit
  function automatic logic [BANK_W-1:0] bank_of(logic [LINE_ADDR_W-1:0] line_addr);
    logic [BANK_W-1:0] bank;
    bank = '0;
    for (int i = 0; i < LINE_ADDR_W; i++) begin
      bank[i%BANK_W] ^= line_addr[i];
    end
    return bank;
  endfunction

  // ==========================================================================
  // Outstanding tags per lane
  // ==========================================================================
  logic [      LANES-1:0][       TAGS-1:0] outstanding;
  logic [CACHE_BANKS-1:0][CACHE_MSHRS-1:0] miss_open;
  logic                                    past_valid;

  // Low in the first cycle after reset, which has every ready low.
  // disable iff reads current values, so the properties that look back take
  // its sampled value.
  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (out_valid[l]) begin
          outstanding[l][out_rsp[l].tag] <= 1'b0;
        end
        if (lane_req_valid[l] && lane_req_ready[l]) begin
          outstanding[l][lane_req[l].tag] <= 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_tag_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_req_valid[l] && lane_req_ready[l] |-> !outstanding[l][lane_req[l].tag])
    else $error("%m: lane %0d reuses tag %0d before its response", l, lane_req[l].tag);

    a_response_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[l] |-> outstanding[l][out_rsp[l].tag])
    else $error("%m: lane %0d response for tag %0d with no request", l, out_rsp[l].tag);

    a_status_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[l] |-> out_rsp[l].status inside {RSP_OK, RSP_RETRY, RSP_MEMERR})
    else $error("%m: lane %0d response with an unknown status", l);

    a_invalidate_holds :
    assert property (@(posedge clk) disable iff (!rst_n) invalidate_busy |-> !lane_req_ready[l])
    else $error("%m: lane %0d request taken during an invalidate", l);

    a_ready_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !lane_req_ready[l] && !out_valid[l])
    else $error("%m: lane %0d handshake active in reset", l);
  end

  // ==========================================================================
  // Misses and fills
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_open <= '0;
    end else begin
      for (int c = 0; c < READ_PORTS; c++) begin
        if (fill_valid[c] && fill_ready[c]) begin
          miss_open[fill[c].bank][fill[c].mshr] <= 1'b0;
        end
      end
      for (int c = 0; c < READ_PORTS; c++) begin
        if (miss_valid[c] && miss_ready[c]) begin
          miss_open[miss[c].bank][miss[c].mshr] <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < READ_PORTS; c++) begin : g_channel
    logic conflict;
    always_comb begin
      conflict = 1'b0;
      for (int d = 0; d < READ_PORTS; d++) begin
        if (d != c && head_valid[d] && head[d].bank == head[c].bank) begin
          conflict = 1'b1;
        end
      end
    end

    a_fill_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[c] && !conflict && bank_fill_ready[head[c].bank] && past_valid |-> head_ready[c])
    else $error("%m: fill on channel %0d not taken by a free bank without a conflict", c);

    a_fill_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_valid[c] && fill_ready[c] |-> miss_open[fill[c].bank][fill[c].mshr])
    else $error("%m: fill for bank %0d MSHR %0d that has no miss", fill[c].bank, fill[c].mshr);

    a_miss_new :
    assert property (@(posedge clk) disable iff (!rst_n)
        miss_valid[c] |-> !miss_open[miss[c].bank][miss[c].mshr])
    else $error("%m: second miss for bank %0d MSHR %0d", miss[c].bank, miss[c].mshr);

    a_miss_bank :
    assert property (@(posedge clk) disable iff (!rst_n) miss_valid[c] |-> bank_of(
        miss[c].line
    ) == miss[c].bank)
    else $error("%m: miss line outside its bank");

    a_fill_ready_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !fill_ready[c] && !miss_valid[c])
    else $error("%m: channel %0d active in reset", c);
  end

  // A bank's fill register is busy for one cycle at most
  for (genvar b = 0; b < CACHE_BANKS; b++) begin : g_bank
    a_fill_register_frees :
    assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        !bank_fill_ready[b] |=> bank_fill_ready[b])
    else $error("%m: bank %0d refused fills for two cycles", b);
  end

  // One fill per bank per cycle, and a free bank with fills takes one of them
  always_ff @(posedge clk) begin
    logic [CACHE_BANKS-1:0]      offered;
    logic [CACHE_BANKS-1:0][2:0] taken;
    offered = '0;
    taken   = '0;
    for (int c = 0; c < READ_PORTS; c++) begin
      if (head_valid[c]) begin
        offered[head[c].bank] = 1'b1;
        taken[head[c].bank] += 3'(head_ready[c]);
      end
    end
    if (rst_n && past_valid) begin
      for (int b = 0; b < CACHE_BANKS; b++) begin
        a_fill_one :
        assert (!offered[b] || taken[b] == 3'(bank_fill_ready[b]))
        else $error("%m: bank %0d took %0d fills", b, taken[b]);
      end
    end
  end

endmodule
