// ============================================================================
// tg_tb_gate_x.sv : Netlist from unknown state through reset
// ============================================================================

`timescale 1ns / 1ps

module tg_tb_gate_x;
  import tg_pkg::*;

  parameter int RESET_CYCLES = 16;
  parameter int RUN_CYCLES = 2000;

  // ==========================================================================
  // Clock, reset and idle peers
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic checking = 1'b0;

  always #0.87 clk = ~clk;

  logic                                 s_axil_awvalid = 1'b0;
  logic                                 s_axil_awready;
  logic [AXIL_ADDR_W-1:0]               s_axil_awaddr = '0;
  logic [            2:0]               s_axil_awprot = '0;
  logic                                 s_axil_wvalid = 1'b0;
  logic                                 s_axil_wready;
  logic [           31:0]               s_axil_wdata = '0;
  logic [            3:0]               s_axil_wstrb = '0;
  logic                                 s_axil_bvalid;
  logic                                 s_axil_bready = 1'b1;
  logic [            1:0]               s_axil_bresp;
  logic                                 s_axil_arvalid = 1'b0;
  logic                                 s_axil_arready;
  logic [AXIL_ADDR_W-1:0]               s_axil_araddr = '0;
  logic [            2:0]               s_axil_arprot = '0;
  logic                                 s_axil_rvalid;
  logic                                 s_axil_rready = 1'b1;
  logic [           31:0]               s_axil_rdata;
  logic [            1:0]               s_axil_rresp;

  logic [ READ_PORTS-1:0]               m_axi_arvalid;
  logic [ READ_PORTS-1:0]               m_axi_arready = '1;
  logic [ READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_arid;
  logic [ READ_PORTS-1:0][  ADDR_W-1:0] m_axi_araddr;
  logic [ READ_PORTS-1:0][         7:0] m_axi_arlen;
  logic [ READ_PORTS-1:0][         2:0] m_axi_arsize;
  logic [ READ_PORTS-1:0][         1:0] m_axi_arburst;
  logic [ READ_PORTS-1:0]               m_axi_rvalid = '0;
  logic [ READ_PORTS-1:0]               m_axi_rready;
  logic [ READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_rid = '0;
  logic [ READ_PORTS-1:0][  LINE_W-1:0] m_axi_rdata = '0;
  logic [ READ_PORTS-1:0][         1:0] m_axi_rresp = '0;
  logic [ READ_PORTS-1:0]               m_axi_rlast = '0;

  logic                                 m_axi_awvalid;
  logic                                 m_axi_awready = 1'b1;
  logic [   AXI_ID_W-1:0]               m_axi_awid;
  logic [     ADDR_W-1:0]               m_axi_awaddr;
  logic [            7:0]               m_axi_awlen;
  logic [            2:0]               m_axi_awsize;
  logic [            1:0]               m_axi_awburst;
  logic                                 m_axi_wvalid;
  logic                                 m_axi_wready = 1'b1;
  logic [     LINE_W-1:0]               m_axi_wdata;
  logic [ LINE_BYTES-1:0]               m_axi_wstrb;
  logic                                 m_axi_wlast;
  logic                                 m_axi_bvalid = 1'b0;
  logic                                 m_axi_bready;
  logic [   AXI_ID_W-1:0]               m_axi_bid = '0;
  logic [            1:0]               m_axi_bresp = '0;

  logic                                 irq;

  tg_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq           (irq)
  );

  int errors = 0;

  // ==========================================================================
  // Control outputs known after reset
  // ==========================================================================
  a_axil_known :
  assert property (@(posedge clk) checking |-> !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}
  ))
  else begin
    errors++;
    $error("unknown AXI4-Lite control output");
  end

  a_read_known :
  assert property (@(posedge clk) checking |-> !$isunknown({m_axi_arvalid, m_axi_rready}))
  else begin
    errors++;
    $error("unknown AXI4 read control output");
  end

  a_write_known :
  assert property (@(posedge clk) checking |-> !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready}
  ))
  else begin
    errors++;
    $error("unknown AXI4 write control output");
  end

  a_irq_known :
  assert property (@(posedge clk) checking |-> !$isunknown(irq))
  else begin
    errors++;
    $error("unknown irq");
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  int checked = 0;

  always @(posedge clk) if (checking) checked <= checked + 1;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    checking <= 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    checking <= 1'b0;
    @(posedge clk);
    if (checked != RUN_CYCLES) $error("checked %0d cycles of %0d", checked, RUN_CYCLES);
    else if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
