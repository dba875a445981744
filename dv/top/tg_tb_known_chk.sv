// ============================================================================
// tg_tb_known_chk.sv : Known control outputs after reset
// ============================================================================

module tg_tb_known_chk
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       s_axil_awready,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic [1:0] s_axil_bresp,
    input logic       s_axil_arready,
    input logic       s_axil_rvalid,
    input logic [1:0] s_axil_rresp,

    input logic [READ_PORTS-1:0]               m_axi_arvalid,
    input logic [READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_arid,
    input logic [READ_PORTS-1:0][  ADDR_W-1:0] m_axi_araddr,
    input logic [READ_PORTS-1:0][         7:0] m_axi_arlen,
    input logic [READ_PORTS-1:0][         2:0] m_axi_arsize,
    input logic [READ_PORTS-1:0][         1:0] m_axi_arburst,
    input logic [READ_PORTS-1:0]               m_axi_rready,

    input logic                  m_axi_awvalid,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [    ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_wvalid,
    input logic [LINE_BYTES-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bready,
    input logic                  irq
);

  wire [10+2*READ_PORTS-1:0] handshakes = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  // ==========================================================================
  // Start from X
  // ==========================================================================
  // With +FROM_X the block must start unknown, or the checks below would pass
  // on a two-state start without showing anything. The outputs are read as the
  // first edge wakes this process, before any register takes its reset value.
  initial
    if ($test$plusargs("FROM_X")) begin
      @(posedge clk);
      if (!$isunknown(handshakes))
        $error("FROM_X given, but every control output is known before the first clock edge");
      else $display("from X: control outputs unknown before the first clock edge");
    end

  // ==========================================================================
  // Known from the first cycle after reset
  // ==========================================================================
  // rst_n is sampled, so the first check falls on the edge that ends the
  // first cycle with rst_n high.
  a_handshakes_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(handshakes))
  else $error("control output unknown after reset: %b", $sampled(handshakes));

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_port
    a_ar_known :
    assert property (@(posedge clk) rst_n && m_axi_arvalid[p] |-> !$isunknown(
        {m_axi_arid[p], m_axi_araddr[p], m_axi_arlen[p], m_axi_arsize[p], m_axi_arburst[p]}
    ));
  end

  a_aw_known :
  assert property (@(posedge clk) rst_n && m_axi_awvalid |-> !$isunknown(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  a_w_known :
  assert property (@(posedge clk) rst_n && m_axi_wvalid |-> !$isunknown({m_axi_wstrb, m_axi_wlast}));

  a_axil_b_known :
  assert property (@(posedge clk) rst_n && s_axil_bvalid |-> !$isunknown(s_axil_bresp));

  a_axil_r_known :
  assert property (@(posedge clk) rst_n && s_axil_rvalid |-> !$isunknown(s_axil_rresp));

endmodule

bind tb tg_tb_known_chk u_known_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rresp  (s_axil_rresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_rready  (m_axi_rready),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bready  (m_axi_bready),
    .irq           (irq)
);
