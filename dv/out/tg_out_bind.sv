// ============================================================================
// tg_out_bind.sv : Checker binding for the output unit
// ============================================================================

bind tg_out tg_out_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_push    (lane_push),
    .lane_query   (lane_query),
    .credit_valid (credit_valid),
    .credit_query (credit_query),
    .sent         (sent),
    .start        (start),
    .lines_made   (lines_made),
    .out_cons     (csr.out_cons),
    .out_log2     (out_log2),
    .stop         (stop),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid)
);
