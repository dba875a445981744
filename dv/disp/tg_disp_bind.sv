// ============================================================================
// tg_disp_bind.sv : Checker binding for the dispatcher
// ============================================================================

bind tg_disp tg_disp_chk #(
    .LIVE_W(LIVE_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .item_valid    (item_valid),
    .item_ready    (item_ready),
    .item          (item),
    .stop          (stop),
    .active        (active),
    .epoch         (epoch),
    .stalled_r     (stalled_r),
    .handout       (handout),
    .live          (live),
    .finish_valid_r(finish_valid_r),
    .finish_query_r(finish_query_r)
);
