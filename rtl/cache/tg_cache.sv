// ============================================================================
// tg_cache.sv : Adjacency cache with lane and memory crossbars
// ============================================================================

module tg_cache
  import tg_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          tg_line_if.cache line [LANES],
          tg_fill_if.cache fill,
          tg_csr_if.cache  csr
);

  localparam int LOCAL_W = LINE_ADDR_W - BANK_W;
  localparam int GROUP_BANKS = CACHE_BANKS / READ_PORTS;
  localparam int MEMBER_W = $clog2(GROUP_BANKS);

  typedef enum logic [1:0] {
    INV_IDLE  = 2'd0,
    INV_DRAIN = 2'd1,
    INV_CLEAR = 2'd2
  } inv_state_e;

  // ==========================================================================
  // Bank connections
  // ==========================================================================
  logic       [CACHE_BANKS-1:0]                 bank_lookup_ready;
  logic       [CACHE_BANKS-1:0]                 bank_lookup_valid;
  logic       [CACHE_BANKS-1:0][    LANE_W-1:0] bank_lookup_lane;
  line_req_t  [CACHE_BANKS-1:0]                 bank_lookup_req;
  logic       [CACHE_BANKS-1:0]                 bank_fill_ready;
  logic       [CACHE_BANKS-1:0]                 bank_fill_valid;
  logic       [CACHE_BANKS-1:0][    PORT_W-1:0] bank_fill_channel;
  logic       [CACHE_BANKS-1:0]                 bank_mem_valid;
  logic       [CACHE_BANKS-1:0]                 bank_mem_ready;
  logic       [CACHE_BANKS-1:0][   LOCAL_W-1:0] bank_mem_line;
  logic       [CACHE_BANKS-1:0][     QID_W-1:0] bank_mem_query;
  logic       [CACHE_BANKS-1:0][    MSHR_W-1:0] bank_mem_mshr;
  logic       [CACHE_BANKS-1:0]                 bank_rsp_valid;
  logic       [CACHE_BANKS-1:0]                 bank_rsp_ready;
  logic       [CACHE_BANKS-1:0][    LANE_W-1:0] bank_rsp_lane;
  logic       [CACHE_BANKS-1:0][LANE_TAG_W-1:0] bank_rsp_tag;
  rsp_e       [CACHE_BANKS-1:0]                 bank_rsp_status;
  logic       [CACHE_BANKS-1:0][    LINE_W-1:0] bank_rsp_data;
  logic       [CACHE_BANKS-1:0]                 bank_idle;

  // ==========================================================================
  // Run flag and invalidate
  // ==========================================================================
  // Every ready stays low in reset and in the first cycle after it.
  logic                                         running;
  logic                                         block;
  logic                                         clear_valid;
  inv_state_e                                   inv_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running   <= 1'b0;
      inv_state <= INV_IDLE;
    end else begin
      running <= 1'b1;
      case (inv_state)
        INV_IDLE:  if (csr.invalidate) inv_state <= INV_DRAIN;
        INV_DRAIN: if (&bank_idle) inv_state <= INV_CLEAR;
        default:   inv_state <= INV_IDLE;
      endcase
    end
  end

  // Lookups stop from the pulse on, and the walk clears the valid bits once
  // every miss has come back, so no fill lands after the clear.
  assign block               = csr.invalidate || inv_state != INV_IDLE;
  assign clear_valid         = inv_state == INV_CLEAR;
  assign csr.invalidate_busy = inv_state != INV_IDLE;

  // ==========================================================================
  // Lane input registers
  // ==========================================================================
  logic      [LANES-1:0] ir_valid;
  line_req_t [LANES-1:0] ir_req;
  logic      [LANES-1:0] ir_grant;
  logic      [LANES-1:0] lane_req_valid;
  logic      [LANES-1:0] lane_req_ready;
  line_req_t [LANES-1:0] lane_req;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_in
    logic take;
    assign lane_req_valid[l] = line[l].req_valid;
    assign lane_req[l]       = line[l].req;
    assign lane_req_ready[l] = running && !block && (!ir_valid[l] || ir_grant[l]);
    assign line[l].req_ready = lane_req_ready[l];
    assign take              = lane_req_valid[l] && lane_req_ready[l];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ir_valid[l] <= 1'b0;
      end else if (take) begin
        ir_valid[l] <= 1'b1;
      end else if (ir_grant[l]) begin
        ir_valid[l] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        ir_req[l] <= lane_req[l];
      end
    end
  end

  // ==========================================================================
  // Lanes to banks: round robin per bank
  // ==========================================================================
  logic [CACHE_BANKS-1:0][LANE_W-1:0] lane_ptr;

  always_comb begin
    ir_grant          = '0;
    bank_lookup_valid = '0;
    bank_lookup_lane  = '0;
    for (int b = 0; b < CACHE_BANKS; b++) begin
      for (int k = LANES - 1; k >= 0; k--) begin
        logic [LANE_W:0] index;
        index = (LANE_W + 1)'(lane_ptr[b]) + (LANE_W + 1)'(k);
        if (index >= (LANE_W + 1)'(LANES)) begin
          index -= (LANE_W + 1)'(LANES);
        end
        if (ir_valid[index[LANE_W-1:0]] && ir_req[index[LANE_W-1:0]].line[BANK_W-1:0] == BANK_W'(b)) begin
          bank_lookup_valid[b] = bank_lookup_ready[b] && !block;
          bank_lookup_lane[b]  = index[LANE_W-1:0];
        end
      end
      bank_lookup_req[b] = ir_req[bank_lookup_lane[b]];
      if (bank_lookup_valid[b]) begin
        ir_grant[bank_lookup_lane[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_ptr <= '0;
    end else begin
      for (int b = 0; b < CACHE_BANKS; b++) begin
        if (bank_lookup_valid[b]) begin
          lane_ptr[b] <= (bank_lookup_lane[b] == LANE_W'(LANES - 1)) ? '0 : bank_lookup_lane[b] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Fill channels to banks: round robin per bank on a conflict
  // ==========================================================================
  logic [CACHE_BANKS-1:0][PORT_W-1:0] fill_ptr;

  always_comb begin
    bank_fill_valid   = '0;
    bank_fill_channel = '0;
    for (int b = 0; b < CACHE_BANKS; b++) begin
      for (int k = READ_PORTS - 1; k >= 0; k--) begin
        logic [PORT_W-1:0] c;
        c = fill_ptr[b] + PORT_W'(k);
        if (fill.fill_valid[c] && fill.fill[c].bank == BANK_W'(b)) begin
          bank_fill_valid[b]   = running && bank_fill_ready[b];
          bank_fill_channel[b] = c;
        end
      end
    end
    for (int c = 0; c < READ_PORTS; c++) begin
      fill.fill_ready[c] = fill.fill_valid[c] && bank_fill_valid[fill.fill[c].bank]
          && bank_fill_channel[fill.fill[c].bank] == PORT_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_ptr <= '0;
    end else begin
      for (int b = 0; b < CACHE_BANKS; b++) begin
        if (bank_fill_valid[b]) begin
          fill_ptr[b] <= bank_fill_channel[b] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  for (genvar b = 0; b < CACHE_BANKS; b++) begin : g_bank
    tg_cache_bank u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .lookup_ready(bank_lookup_ready[b]),
        .lookup_valid(bank_lookup_valid[b]),
        .lookup_lane (bank_lookup_lane[b]),
        .lookup_tag  (bank_lookup_req[b].tag),
        .lookup_query(bank_lookup_req[b].query),
        .lookup_line (bank_lookup_req[b].line[LINE_ADDR_W-1:BANK_W]),
        .fill_ready  (bank_fill_ready[b]),
        .fill_valid  (bank_fill_valid[b]),
        .fill_mshr   (fill.fill[bank_fill_channel[b]].mshr),
        .fill_err    (fill.fill[bank_fill_channel[b]].err),
        .fill_data   (fill.fill[bank_fill_channel[b]].data),
        .mem_valid   (bank_mem_valid[b]),
        .mem_ready   (bank_mem_ready[b]),
        .mem_line    (bank_mem_line[b]),
        .mem_query   (bank_mem_query[b]),
        .mem_mshr    (bank_mem_mshr[b]),
        .rsp_valid   (bank_rsp_valid[b]),
        .rsp_ready   (bank_rsp_ready[b]),
        .rsp_lane    (bank_rsp_lane[b]),
        .rsp_tag     (bank_rsp_tag[b]),
        .rsp_status  (bank_rsp_status[b]),
        .rsp_data    (bank_rsp_data[b]),
        .invalidate  (clear_valid),
        .idle        (bank_idle[b])
    );
  end

  // ==========================================================================
  // Banks to miss channels
  // ==========================================================================
  // Channel c serves one group of banks (bank mod READ_PORTS), and the group
  // each channel serves moves on every cycle, so a held channel starves no
  // bank. The banks of a group take turns.
  logic  [    PORT_W-1:0]               rotate;
  logic  [READ_PORTS-1:0][MEMBER_W-1:0] group_ptr;
  logic  [READ_PORTS-1:0]               channel_load;
  logic  [READ_PORTS-1:0][  BANK_W-1:0] channel_bank;
  logic  [READ_PORTS-1:0][MEMBER_W-1:0] channel_member;
  logic  [READ_PORTS-1:0]               cr_valid;
  miss_t [READ_PORTS-1:0]               cr_miss;

  always_comb begin
    bank_mem_ready = '0;
    channel_load   = '0;
    channel_bank   = '0;
    channel_member = '0;
    for (int c = 0; c < READ_PORTS; c++) begin
      logic [PORT_W-1:0] group;
      logic              free;
      group = PORT_W'(c) + rotate;
      free  = running && (!cr_valid[c] || fill.miss_ready[c]);
      for (int k = GROUP_BANKS - 1; k >= 0; k--) begin
        logic [MEMBER_W-1:0] member;
        member = group_ptr[group] + MEMBER_W'(k);
        if (bank_mem_valid[{member, group}]) begin
          channel_load[c]   = free;
          channel_bank[c]   = {member, group};
          channel_member[c] = member;
        end
      end
      if (channel_load[c]) begin
        bank_mem_ready[channel_bank[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate    <= '0;
      group_ptr <= '0;
      cr_valid  <= '0;
    end else begin
      rotate <= rotate + 1'b1;
      for (int c = 0; c < READ_PORTS; c++) begin
        if (channel_load[c]) begin
          group_ptr[PORT_W'(c)+rotate] <= channel_member[c] + 1'b1;
          cr_valid[c] <= 1'b1;
        end else if (fill.miss_ready[c]) begin
          cr_valid[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < READ_PORTS; c++) begin
      if (channel_load[c]) begin
        cr_miss[c].line  <= {bank_mem_line[channel_bank[c]], channel_bank[c]};
        cr_miss[c].query <= bank_mem_query[channel_bank[c]];
        cr_miss[c].bank  <= channel_bank[c];
        cr_miss[c].mshr  <= bank_mem_mshr[channel_bank[c]];
      end
    end
  end

  assign fill.miss_valid = cr_valid;
  assign fill.miss       = cr_miss;

  // ==========================================================================
  // Banks to lanes: round robin per lane, registered
  // ==========================================================================
  logic      [LANES-1:0][BANK_W-1:0] bank_ptr;
  logic      [LANES-1:0]             out_take;
  logic      [LANES-1:0][BANK_W-1:0] out_bank;
  logic      [LANES-1:0]             out_valid;
  line_rsp_t [LANES-1:0]             out_rsp;

  always_comb begin
    out_take       = '0;
    out_bank       = '0;
    bank_rsp_ready = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int k = CACHE_BANKS - 1; k >= 0; k--) begin
        logic [BANK_W-1:0] b;
        b = bank_ptr[l] + BANK_W'(k);
        if (bank_rsp_valid[b] && bank_rsp_lane[b] == LANE_W'(l)) begin
          out_take[l] = 1'b1;
          out_bank[l] = b;
        end
      end
      if (out_take[l]) begin
        bank_rsp_ready[out_bank[l]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_ptr  <= '0;
      out_valid <= '0;
    end else begin
      out_valid <= out_take;
      for (int l = 0; l < LANES; l++) begin
        if (out_take[l]) begin
          bank_ptr[l] <= out_bank[l] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (out_take[l]) begin
        out_rsp[l].tag    <= bank_rsp_tag[out_bank[l]];
        out_rsp[l].status <= bank_rsp_status[out_bank[l]];
        out_rsp[l].data   <= bank_rsp_data[out_bank[l]];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_out
    assign line[l].rsp_valid = out_valid[l];
    assign line[l].rsp       = out_rsp[l];
  end

endmodule
