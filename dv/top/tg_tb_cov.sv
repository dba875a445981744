// ============================================================================
// tg_tb_cov.sv : Top-level functional cover points
// ============================================================================

module tg_tb_cov
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awvalid,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [            1:0] s_axil_rresp,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,

    input logic [READ_PORTS-1:0]               m_axi_arvalid,
    input logic [READ_PORTS-1:0]               m_axi_arready,
    input logic [READ_PORTS-1:0][  ADDR_W-1:0] m_axi_araddr,
    input logic [READ_PORTS-1:0][         7:0] m_axi_arlen,
    input logic [READ_PORTS-1:0]               m_axi_rvalid,
    input logic [READ_PORTS-1:0]               m_axi_rready,
    input logic [READ_PORTS-1:0][         1:0] m_axi_rresp,

    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic                irq,
    input logic                wr_done,
    input logic [AXI_ID_W-1:0] wr_id,
    input logic [  LINE_W-1:0] wr_data,
    input logic [LINE_BYTES-1:0] wr_strb,
    input logic [         1:0] wr_resp
);

  // ==========================================================================
  // History after reset
  // ==========================================================================
  // Low in the first cycle after reset. disable iff reads current values, so
  // the properties that look back take its sampled value.
  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  localparam int RECORD_ID = 4;
  localparam int DECODE_STAGES = tg_lane_pkg::UNPACK_STAGES;

  // ==========================================================================
  // Completion records
  // ==========================================================================
  wire       record_done = rst_n && wr_done && wr_id == RECORD_ID && wr_resp == 2'b00;
  wire [7:0] record_slot = wr_data[23:16];
  wire [7:0] record_status = wr_data[31:24];
  wire [7:0] record_fault = wr_data[39:32];
  wire       record_fault_seen = record_status == 8'(ST_DESC_FAULT);

  // Every query status ends in each slot. The errors are grouped, because a
  // test places each kind of error on whichever slot is free.
  covergroup cg_record @(posedge clk iff record_done);
    cp_status: coverpoint record_status {
      bins ok = {0};
      bins limit = {1};
      bins aborted = {2};
      bins mem_error = {3};
      bins write_error = {4};
      bins list_order = {5};
      bins bounds = {6};
      bins desc_fault = {7};
    }
    cp_fault: coverpoint record_fault iff (record_fault_seen) {
      bins code[] = {[1 : 15]};
    }
    cp_slot: coverpoint record_slot iff (!record_fault_seen) {
      bins slot[] = {[0 : QUERIES - 1]};
    }
    cp_end: coverpoint record_status iff (!record_fault_seen) {
      bins ok = {0};
      bins stopped = {[1 : 2]};
      bins error = {[3 : 6]};
    }
    x_slot_end: cross cp_slot, cp_end;
  endgroup

  // ==========================================================================
  // Read ports
  // ==========================================================================
  covergroup cg_read with function sample (int port, logic [7:0] len, logic [ADDR_W-1:0] addr);
    cp_port: coverpoint port {
      bins port[] = {[0 : READ_PORTS - 1]};
    }
    cp_len: coverpoint len {
      bins single = {0};
      bins short = {[1 : 6]};
      bins full = {7};
    }
    cp_page_end: coverpoint addr[11:6] + len[5:0] == 6'd63 {
      bins page_end = {1};
    }
    x_port_len: cross cp_port, cp_len;
  endgroup

  covergroup cg_rdata with function sample (int port, logic [1:0] resp);
    cp_port: coverpoint port {
      bins port[] = {[0 : READ_PORTS - 1]};
    }
    cp_resp: coverpoint resp {
      bins okay = {2'b00};
      bins slverr = {2'b10};
      bins decerr = {2'b11};
    }
  endgroup

  // Read data held back by a full landing buffer
  covergroup cg_rheld with function sample (int port);
    cp_port: coverpoint port {
      bins port[] = {[0 : READ_PORTS - 1]};
    }
  endgroup

  cg_read  read_cov = new;
  cg_rdata rdata_cov = new;
  cg_rheld rheld_cov = new;

  always @(posedge clk)
    if (rst_n)
      for (int p = 0; p < READ_PORTS; p++) begin
        if (m_axi_arvalid[p] && m_axi_arready[p])
          read_cov.sample(p, m_axi_arlen[p], m_axi_araddr[p]);
        if (m_axi_rvalid[p] && m_axi_rready[p]) rdata_cov.sample(p, m_axi_rresp[p]);
        if (m_axi_rvalid[p] && !m_axi_rready[p]) rheld_cov.sample(p);
      end

  // ==========================================================================
  // Write port
  // ==========================================================================
  wire ring_done = rst_n && wr_done && wr_id < RECORD_ID;

  covergroup cg_write @(posedge clk iff rst_n && wr_done);
    cp_ring: coverpoint wr_id iff (ring_done) {
      bins slot[] = {[0 : QUERIES - 1]};
    }
    cp_strobe: coverpoint &wr_strb iff (ring_done) {
      bins partial = {0};
      bins full = {1};
    }
    x_ring_strobe: cross cp_ring, cp_strobe;
  endgroup

  // ==========================================================================
  // Register port
  // ==========================================================================
  covergroup cg_axil with function sample (bit write, logic [1:0] resp);
    cp_dir: coverpoint write {
      bins read = {0};
      bins write = {1};
    }
    cp_resp: coverpoint resp {
      bins okay = {2'b00};
      bins slverr = {2'b10};
    }
    x_dir_resp: cross cp_dir, cp_resp;
  endgroup

  cg_record record_cov = new;
  cg_write  write_cov = new;
  cg_axil   axil_cov = new;

  always @(posedge clk)
    if (rst_n) begin
      if (s_axil_bvalid && s_axil_bready) axil_cov.sample(1'b1, s_axil_bresp);
      if (s_axil_rvalid && s_axil_rready) axil_cov.sample(1'b0, s_axil_rresp);
    end

  // ==========================================================================
  // Lane work, splits, line reads and results
  // ==========================================================================
  // These are read from the unit interfaces inside the block.
  logic         [LANES-1:0] item_take;
  work_t        [LANES-1:0] item;
  logic         [LANES-1:0] split_reply;
  split_rep_t   [LANES-1:0] reply;
  logic         [LANES-1:0] line_rsp;
  rsp_e         [LANES-1:0] line_status;
  logic         [LANES-1:0] result_take;
  result_kind_e [LANES-1:0] result_kind;
  logic         [LANES-1:0] stream_open;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign item_take[l]   = tb.dut.work[l].item_valid && tb.dut.work[l].item_ready;
    assign item[l]        = tb.dut.work[l].item;
    assign split_reply[l] = tb.dut.split_bus[l].rep_valid;
    assign reply[l]       = tb.dut.split_bus[l].rep;
    assign line_rsp[l]    = tb.dut.line[l].rsp_valid;
    assign line_status[l] = tb.dut.line[l].rsp.status;
    assign result_take[l] = tb.dut.result_bus[l].valid && tb.dut.result_bus[l].ready;
    assign result_kind[l] = tb.dut.result_bus[l].result.kind;
    assign stream_open[l] = tb.dut.stream[l].open_valid && tb.dut.stream[l].open_ready;
  end

  // Only a split item can carry a group, so the group is taken from those.
  covergroup cg_item with function sample (bit split, bit grouped);
    cp_item: coverpoint split {
      bins root = {0};
      bins split = {1};
    }
    cp_group: coverpoint grouped iff (split) {
      bins plain = {0};
      bins grouped = {1};
    }
  endgroup

  covergroup cg_split with function sample (bit accepted);
    cp_reply: coverpoint accepted {
      bins refused = {0};
      bins accepted = {1};
    }
  endgroup

  covergroup cg_line with function sample (rsp_e status);
    cp_status: coverpoint status {
      bins ok = {RSP_OK};
      bins retry = {RSP_RETRY};
      bins memerr = {RSP_MEMERR};
    }
  endgroup

  // RES_COUNT is internal to the output unit, so a lane never sends it.
  covergroup cg_result with function sample (result_kind_e kind);
    cp_kind: coverpoint kind {
      bins block = {RES_BLOCK};
      bins finish = {RES_FINISH};
      bins split = {RES_SPLIT};
      bins group = {RES_GROUP};
    }
  endgroup

  cg_item   item_cov = new;
  cg_split  split_cov = new;
  cg_line   line_cov = new;
  cg_result result_cov = new;

  always @(posedge clk)
    if (rst_n)
      for (int l = 0; l < LANES; l++) begin
        if (item_take[l]) item_cov.sample(item[l].split, item[l].group_valid);
        if (split_reply[l]) split_cov.sample(reply[l].accepted);
        if (line_rsp[l]) line_cov.sample(line_status[l]);
        if (result_take[l]) result_cov.sample(result_kind[l]);
      end

  // ==========================================================================
  // Packed lines
  // ==========================================================================
  // Header of every line that enters a lane's decoder, and the block choice of
  // every line that leaves it, with the request's choice carried alongside.
  logic [      3:0][LANES-1:0] packed_blocks;
  logic [LANES-1:0]            packed_width_zero;
  logic [LANES-1:0]            packed_width_full;
  logic [LANES-1:0]            packed_by_position;
  logic [LANES-1:0]            packed_by_target;

  for (genvar l = 0; l < LANES; l++) begin : g_packed
    logic                                     entry;
    logic                 [       LINE_W-1:0] header;
    logic                                     leave;
    tg_lane_pkg::unpack_t                     leave_dec;
    logic                 [DECODE_STAGES-1:0] by_target;

    assign entry     = tb.dut.g_lane[l].u_lane.u_ctx.u_decode.u_unpack.in_valid;
    assign header    = tb.dut.g_lane[l].u_lane.u_ctx.u_decode.u_unpack.in_line;
    assign leave     = tb.dut.g_lane[l].u_lane.u_ctx.u_decode.u_unpack.out_valid;
    assign leave_dec = tb.dut.g_lane[l].u_lane.u_ctx.u_decode.u_unpack.out_dec;

    always_ff @(posedge clk) begin
      by_target <= {
        by_target[DECODE_STAGES-2:0],
        tb.dut.g_lane[l].u_lane.u_ctx.u_decode.u_unpack.in_req.by_target
      };
    end

    always_comb begin
      for (int n = 1; n <= 4; n++) begin
        packed_blocks[n-1][l] = entry && (header[2:0] == 3'(n));
      end
      packed_width_zero[l] = 1'b0;
      packed_width_full[l] = 1'b0;
      for (int j = 0; j < 4; j++) begin
        if (entry && (3'(j) < header[2:0])) begin
          packed_width_zero[l] |= (header[7+10*j+:6] == 6'd0);
          packed_width_full[l] |= (header[7+10*j+:6] == 6'd32);
        end
      end
      packed_by_position[l] = leave && !leave_dec.bad_header && (leave_dec.block != 2'd0)
          && !by_target[DECODE_STAGES-1];
      packed_by_target[l] = leave && !leave_dec.bad_header && (leave_dec.block != 2'd0)
          && by_target[DECODE_STAGES-1];
    end
  end

  c_packed_blocks_1 :
  cover property (@(posedge clk) disable iff (!rst_n) |packed_blocks[0]);

  c_packed_blocks_2 :
  cover property (@(posedge clk) disable iff (!rst_n) |packed_blocks[1]);

  c_packed_blocks_3 :
  cover property (@(posedge clk) disable iff (!rst_n) |packed_blocks[2]);

  c_packed_blocks_4 :
  cover property (@(posedge clk) disable iff (!rst_n) |packed_blocks[3]);

  c_packed_width_0 :
  cover property (@(posedge clk) disable iff (!rst_n) |packed_width_zero);

  c_packed_width_32 :
  cover property (@(posedge clk) disable iff (!rst_n) |packed_width_full);

  c_packed_by_position :
  cover property (@(posedge clk) disable iff (!rst_n) |packed_by_position);

  c_packed_by_target :
  cover property (@(posedge clk) disable iff (!rst_n) |packed_by_target);

  // ==========================================================================
  // Cover properties
  // ==========================================================================
  int reads_open;

  always @(posedge clk) begin
    automatic int change = 0;
    for (int p = 0; p < READ_PORTS; p++) begin
      change += int'(m_axi_arvalid[p] && m_axi_arready[p]) * (int'(m_axi_arlen[p]) + 1);
      change -= int'(m_axi_rvalid[p] && m_axi_rready[p]);
    end
    reads_open <= rst_n ? reads_open + change : 0;
  end

  c_four_active :
  cover property (@(posedge clk) disable iff (!rst_n) &tb.dut.ctl.active);

  c_kill :
  cover property (@(posedge clk) disable iff (!rst_n) |tb.dut.ctl.kill);

  c_stream_open :
  cover property (@(posedge clk) disable iff (!rst_n) |stream_open);

  c_irq_rise :
  cover property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid)) !irq ##1 irq);

  c_reset_in_traffic :
  cover property (@(posedge clk) rst_n && reads_open != 0 ##1 !rst_n);

  c_access_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && (s_axil_arvalid || s_axil_awvalid));

endmodule

bind tb tg_tb_cov u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_araddr (s_axil_araddr),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .irq           (irq),
    .wr_done       (wr_done),
    .wr_id         (wr_id),
    .wr_data       (wr_data),
    .wr_strb       (wr_strb),
    .wr_resp       (wr_resp)
);
