// ============================================================================
// tg_lane_bind.sv : Checker bindings for the lane
// ============================================================================

bind tg_lane tg_lane_chk #(
    .CREDIT_W($bits(u_ctx.credit[0]))
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rel            (rel),
    .vars           (vars),
    .mem_go         (u_ctx.mem_go),
    .mem_pick       (u_ctx.mem_pick),
    .loc_go         (u_ctx.loc_go),
    .loc_pick       (u_ctx.loc_pick),
    .in_pipe        (u_ctx.in_pipe),
    .issued         (u_ctx.issued),
    .need           (u_ctx.need),
    .credit         (u_ctx.credit),
    .credit_take    (u_ctx.credit_take),
    .take_query     (u_ctx.query[u_ctx.loc_pick[tg_pkg::CTX_W-1:0]]),
    .p2_valid       (u_step.p2_valid),
    .p2_op          (u_step.p2.op),
    .p2_it          (u_step.p2_it),
    .p2_seek        (u_step.p2_sc.state),
    .p5_valid       (u_step.p5_valid),
    .p5_op          (u_step.p5.op),
    .p5_ctx         (u_step.p5.ctx),
    .p5_seek        (u_step.p5_sc.state),
    .p5_pos         (u_step.p5_it.pos),
    .seek_result    (u_step.seek_out.result),
    .seek_pos       (u_step.seek_out.pos),
    .wb_local       (u_step.wb.local_op),
    .wb_stored      (u_step.wb.stored),
    .wb_free        (u_step.wb.free),
    .p5_query       (u_step.p5.query),
    .p5_depth       (u_step.p5.depth),
    .p5_key         (u_step.p5_keys[u_step.p5.depth]),
    .p5_target_depth(u_step.p5_target_depth),
    .p5_target_atom (u_step.p5_target_atom),
    .wr_frame       (u_step.wr_frame),
    .wr_ctx         (u_step.wr_ctx),
    .wr_key         (u_step.wr_data.key),
    .req_valid      (line.req_valid),
    .req_ready      (line.req_ready),
    .req            (line.req),
    .res_valid      (result.valid),
    .res_ready      (result.ready),
    .res            (result.result)
);

bind tg_seek tg_seek_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .out_valid   (out_valid),
    .out         (out),
    .out_from_pos(out_from_pos)
);

bind tg_lane tg_merge_chk u_merge_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .idle       (u_merge.state == u_merge.M_IDLE),
    .staged     (u_merge.state == u_merge.M_STAGED),
    .offer_valid(u_merge.offer_valid),
    .go_valid   (u_merge.go_valid),
    .step       (u_merge.step),
    .adv        (u_merge.adv),
    .owner      (u_merge.owner),
    .popped     (u_merge.popped),
    .total      (u_merge.total),
    .lb         (u_merge.st.lb),
    .ub         (u_merge.st.ub),
    .res_valid  (u_merge.res_valid),
    .res        (u_merge.res),
    .open_valid (u_merge.stream.open_valid),
    .open_ready (u_merge.stream.open_ready),
    .open       (u_merge.stream.open),
    .data_ready (u_merge.stream.data_ready),
    .close      (u_merge.stream.close),
    .merging    (u_ctx.merging),
    .split_take (u_ctx.split_take),
    .split_donor(u_ctx.inj_ctx),
    .donor_returning(u_ctx.op[u_ctx.inj_ctx] == tg_lane_pkg::OP_MRET)
);
