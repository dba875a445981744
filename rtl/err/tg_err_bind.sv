// ============================================================================
// tg_err_bind.sv : Checker binding for the error unit
// ============================================================================

bind tg_err tg_err_chk u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .active  (ctl.active),
    .kill    (kill),
    .err_code(code),
    .err_addr(addr)
);
