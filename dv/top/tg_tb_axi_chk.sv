// ============================================================================
// tg_tb_axi_chk.sv : AXI4 and AXI4-Lite port protocol checker
// ============================================================================

module tg_tb_axi_chk
  import tg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [           31:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [           31:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,

    input logic [READ_PORTS-1:0]               m_axi_arvalid,
    input logic [READ_PORTS-1:0]               m_axi_arready,
    input logic [READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_arid,
    input logic [READ_PORTS-1:0][  ADDR_W-1:0] m_axi_araddr,
    input logic [READ_PORTS-1:0][         7:0] m_axi_arlen,
    input logic [READ_PORTS-1:0][         2:0] m_axi_arsize,
    input logic [READ_PORTS-1:0][         1:0] m_axi_arburst,
    input logic [READ_PORTS-1:0]               m_axi_rvalid,
    input logic [READ_PORTS-1:0]               m_axi_rready,
    input logic [READ_PORTS-1:0][AXI_ID_W-1:0] m_axi_rid,
    input logic [READ_PORTS-1:0][  LINE_W-1:0] m_axi_rdata,
    input logic [READ_PORTS-1:0][         1:0] m_axi_rresp,
    input logic [READ_PORTS-1:0]               m_axi_rlast,

    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [    ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [    LINE_W-1:0] m_axi_wdata,
    input logic [LINE_BYTES-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp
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

  // ==========================================================================
  // Payload held while VALID waits for READY
  // ==========================================================================
  property hold_p(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
        valid && !ready |=> valid && $stable(payload);
  endproperty

  a_axil_aw_hold :
  assert property (hold_p(s_axil_awvalid, s_axil_awready, s_axil_awaddr));
  a_axil_w_hold :
  assert property (hold_p(s_axil_wvalid, s_axil_wready, {s_axil_wdata, s_axil_wstrb}));
  a_axil_b_hold :
  assert property (hold_p(s_axil_bvalid, s_axil_bready, s_axil_bresp));
  a_axil_ar_hold :
  assert property (hold_p(s_axil_arvalid, s_axil_arready, s_axil_araddr));
  a_axil_r_hold :
  assert property (hold_p(s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp}));

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_port
    a_ar_hold :
    assert property (hold_p(
        m_axi_arvalid[p],
        m_axi_arready[p],
        {
          m_axi_arid[p], m_axi_araddr[p], m_axi_arlen[p], m_axi_arsize[p], m_axi_arburst[p]
        }
    ));
    a_r_hold :
    assert property (hold_p(
        m_axi_rvalid[p],
        m_axi_rready[p],
        {
          m_axi_rid[p], m_axi_rdata[p], m_axi_rresp[p], m_axi_rlast[p]
        }
    ));
  end

  a_aw_hold :
  assert property (hold_p(m_axi_awvalid, m_axi_awready, {m_axi_awid, m_axi_awaddr, m_axi_awlen}));
  a_w_hold :
  assert property (hold_p(m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast}));
  a_b_hold :
  assert property (hold_p(m_axi_bvalid, m_axi_bready, {m_axi_bid, m_axi_bresp}));

  // ==========================================================================
  // Quiet in reset
  // ==========================================================================
  // From the second cycle of reset on, every VALID and READY output must be
  // low. With +STRICT_RESET the first cycle of reset is held to the same rule,
  // which a block with registered outputs can meet only by gating them.
  bit strict_reset;
  int reset_cycles;

  initial strict_reset = $test$plusargs("STRICT_RESET");

  always @(posedge clk) reset_cycles <= rst_n ? 0 : reset_cycles + 1;

  wire block_active = s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid ||
                      (|m_axi_arvalid) || (|m_axi_rready) || m_axi_awvalid || m_axi_wvalid || m_axi_bready;

  wire tb_active = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || (|m_axi_arready) || (|m_axi_rvalid) ||
                   m_axi_awready || m_axi_wready || m_axi_bvalid;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_cycles > 0 |-> !block_active)
  else
    $error(
        "VALID or READY output high in reset: axil aw/w/b/ar/r %b%b%b%b%b, arvalid %b, rready %b, awvalid %b, wvalid %b, bready %b",
        $sampled(
            s_axil_awready
        ),
        $sampled(
            s_axil_wready
        ),
        $sampled(
            s_axil_bvalid
        ),
        $sampled(
            s_axil_arready
        ),
        $sampled(
            s_axil_rvalid
        ),
        $sampled(
            m_axi_arvalid
        ),
        $sampled(
            m_axi_rready
        ),
        $sampled(
            m_axi_awvalid
        ),
        $sampled(
            m_axi_wvalid
        ),
        $sampled(
            m_axi_bready
        )
    );

  a_reset_quiet_first :
  assert property (@(posedge clk) strict_reset && !rst_n |-> !block_active)
  else
    $error(
        "VALID or READY output high in the first cycle of reset: axil aw/w/b/ar/r %b%b%b%b%b, arvalid %b, rready %b, awvalid %b, wvalid %b, bready %b",
        $sampled(
            s_axil_awready
        ),
        $sampled(
            s_axil_wready
        ),
        $sampled(
            s_axil_bvalid
        ),
        $sampled(
            s_axil_arready
        ),
        $sampled(
            s_axil_rvalid
        ),
        $sampled(
            m_axi_arvalid
        ),
        $sampled(
            m_axi_rready
        ),
        $sampled(
            m_axi_awvalid
        ),
        $sampled(
            m_axi_wvalid
        ),
        $sampled(
            m_axi_bready
        )
    );

  a_reset_quiet_tb :
  assert property (@(posedge clk) !rst_n && reset_cycles > 0 |-> !tb_active);

  // ==========================================================================
  // Known values on valid channels
  // ==========================================================================
  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_axi_arvalid
  ) && !$isunknown(
      m_axi_rready
  ) && !$isunknown(
      m_axi_awvalid
  ) && !$isunknown(
      m_axi_wvalid
  ) && !$isunknown(
      m_axi_bready
  ) && !$isunknown(
      s_axil_rvalid
  ) && !$isunknown(
      s_axil_bvalid
  ) && !$isunknown(
      s_axil_awready
  ) && !$isunknown(
      s_axil_wready
  ) && !$isunknown(
      s_axil_arready
  ));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_r_interleave :
  cover property (@(posedge clk) disable iff (!rst_n || !$sampled(past_valid))
    m_axi_rvalid[0] && m_axi_rready[0] && !m_axi_rlast[0] ##1
    m_axi_rvalid[0] && m_axi_rready[0] && m_axi_rid[0] != $past(
      m_axi_rid[0]
  ));
  c_aw_wait :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);
  c_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && m_axi_wready && m_axi_wstrb != '1);

endmodule
