// ============================================================================
// tg_mem_bind.sv : Checker binding for the read ports
// ============================================================================

bind tg_mem tg_mem_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .miss_valid   (fill.miss_valid),
    .miss_ready   (fill.miss_ready),
    .miss         (fill.miss),
    .fill_valid   (fill.fill_valid),
    .fill_ready   (fill.fill_ready),
    .fill         (fill.fill),
    .cmd_req_ready(cmd_rd.req_ready),
    .cmd_rsp_valid(cmd_rd.rsp_valid),
    .landing_full (landing_full),
    .count_valid  (read_count.valid),
    .count        (read_count.count),
    .quiet        (quiet)
);

bind tg_mem_stream tg_mem_stream_chk u_stream_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .active     (active),
    .close      (close),
    .open_fire  (open_fire),
    .open_ok    (open_ok),
    .data_valid (data_valid),
    .data_ready (data_ready),
    .data_err   (data_err),
    .data       (data),
    .used       (used),
    .present    (present),
    .order_count(order_count),
    .flight     (flight),
    .done       (done),
    .issue_here (issue_here),
    .issue_len  (issue_len),
    .req_len    (req.len)
);
