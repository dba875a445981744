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
    .p5_query       (u_step.p5.query),
    .p5_depth       (u_step.p5.depth),
    .p5_key         (u_step.p5_keys[u_step.p5.depth]),
    .p5_target_depth(u_step.p5_target_depth),
    .p5_target_atom (u_step.p5_target_atom),
    .wr_frame       (u_step.wr_frame),
    .wr_ctx         (u_step.wr_ctx),
    .wr_key         (u_step.wr_data.key),
    .held            (u_ctx.held),
    .split_state     (u_split.state),
    .split_req_take  (u_split.req_take),
    .split_rep       (u_split.rep_fire),
    .split_push      (u_ctx.split_push),
    .split_beat_valid(u_split.beat_valid),
    .split_beat_ready(u_split.beat_ready),
    .send_go         (u_ctx.inj_go && (u_ctx.inj_op == tg_lane_pkg::OP_SEND)),
    .work_beat_take  (u_ctx.beat_take),
    .fill_busy       (u_ctx.fill_busy),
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
