// ============================================================================
// tg_cmd_bind.sv : Checker binding for the command unit
// ============================================================================

bind tg_cmd tg_cmd_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (rd.req_valid),
    .req_ready     (rd.req_ready),
    .req           (rd.req),
    .rsp_valid     (rd.rsp_valid),
    .rsp_tag       (rd.rsp.tag),
    .plan_valid    (plan.valid),
    .plan_query    (plan.wr.query),
    .flush_valid   (flush.flush_valid),
    .flush_ready   (flush.flush_ready),
    .flush_query   (flush.flush_query),
    .done_valid    (flush.done_valid),
    .done_query    (flush.done_query),
    .done          (flush.done),
    .end_code      (end_code),
    .end_addr      (end_addr),
    .rec_valid     (flush.rec_valid),
    .rec_ready     (flush.rec_ready),
    .rec           (flush.rec),
    .rec_done_valid(flush.rec_done_valid),
    .active        (active),
    .q_state       (slot_state),
    .quiet         (quiet),
    .cmpl_prod     (cmpl_prod),
    .cmpl_cons     (csr.cmpl_cons),
    .cmpl_log2     (csr.cmpl_log2),
    .cmpl_event    (cmpl_event),
    .fatal         (fatal)
);
