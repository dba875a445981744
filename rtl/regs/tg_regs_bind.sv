// ============================================================================
// tg_regs_bind.sv : Checker binding for the register slave
// ============================================================================

bind tg_regs tg_regs_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .awvalid    (s_axil_awvalid),
    .awready    (s_axil_awready),
    .wvalid     (s_axil_wvalid),
    .wready     (s_axil_wready),
    .bvalid     (s_axil_bvalid),
    .bready     (s_axil_bready),
    .bresp      (s_axil_bresp),
    .arvalid    (s_axil_arvalid),
    .arready    (s_axil_arready),
    .rvalid     (s_axil_rvalid),
    .rready     (s_axil_rready),
    .rdata      (s_axil_rdata),
    .rresp      (s_axil_rresp),
    .abort_pulse(abort_pulse),
    .invalidate (invalidate_pulse),
    .q_state    (csr.q_state)
);
