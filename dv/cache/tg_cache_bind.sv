// ============================================================================
// tg_cache_bind.sv : Checker binds for the adjacency cache
// ============================================================================

bind tg_cache tg_cache_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lane_req_valid (lane_req_valid),
    .lane_req_ready (lane_req_ready),
    .lane_req       (lane_req),
    .out_valid      (out_valid),
    .out_rsp        (out_rsp),
    .miss_valid     (fill.miss_valid),
    .miss_ready     (fill.miss_ready),
    .miss           (fill.miss),
    .fill_valid     (fill.fill_valid),
    .fill_ready     (fill.fill_ready),
    .fill           (fill.fill),
    .bank_fill_ready(bank_fill_ready),
    .head_valid     (fq_valid),
    .head_ready     (fq_take),
    .head           (fq_fill),
    .invalidate     (csr.invalidate),
    .invalidate_busy(csr.invalidate_busy)
);

bind tg_cache_bank tg_cache_bank_chk #(
    .SETS     (SETS),
    .RSP_DEPTH(RSP_DEPTH)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .install     (install),
    .fr_line     (fr_line),
    .victim      (victim),
    .victim_way  (victim_way),
    .valid_bits  (valid_bits),
    .tag_wdata   (tag_wdata),
    .reset_clear (reset_q),
    .s0_take     (take_fill || take_replay || take_lookup),
    .fill_ready  (fill_ready),
    .fill_valid  (fill_valid),
    .fill_mshr   (fill_mshr),
    .fill_read   (fill_read),
    .fill_write  (take_fill),
    .push        (rsp_push && !rsp_bypass),
    .rsp_count   (rsp_count),
    .rsp_valid   (rsp_valid),
    .rsp_spare   (out_count == 2'd2),
    .rsp_ready   (rsp_ready),
    .rsp_head    ({rsp_lane, rsp_tag}),
    .in_flight   (3'(s1_valid && !s1_fill) + 3'(s2_valid && !s2_fill) + 3'(s3_valid)),
    .credits_used(credits_used + CREDIT_W'(credit_take_q)),
    .mshr_state  (u_mshr.state),
    .mshr_count  (u_mshr.count),
    .mshr_line   (u_mshr.line),
    .wait_take   (u_mshr.do_join || u_mshr.do_alloc),
    .wait_lane   (s2_lane),
    .wait_tag    (s2_tag),
    .answer      (take_replay),
    .answer_lane (replay_lane),
    .answer_tag  (replay_tag)
);
