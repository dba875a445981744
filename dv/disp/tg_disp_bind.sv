// ============================================================================
// tg_disp_bind.sv : Checker binding for the dispatcher
// ============================================================================

bind tg_disp tg_disp_chk #(
    .LIVE_W(LIVE_W),
    .IDLE_W(IDLE_W)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .item_valid        (item_valid),
    .item_ready        (item_ready),
    .item              (item),
    .stop              (stop),
    .active            (active),
    .start             (start),
    .epoch             (epoch),
    .stalled_r         (stalled_r),
    .handout           (handout),
    .split_handout     (split_handout),
    .live              (live),
    .release_r         (release_r),
    .finish_valid_r    (finish_valid_r),
    .finish_query_r    (finish_query_r),
    .req_valid         (req_valid),
    .req_ready         (req_ready),
    .req               (req),
    .rep_valid         (rep_valid),
    .rep               (rep),
    .donor_valid       (donor_valid),
    .donor_ready       (donor_ready),
    .donor_beat        (donor_beat),
    .beat_valid        (beat_valid),
    .beat_ready        (beat_ready),
    .beat_last         (beat_last),
    .beat_data         (beat_data),
    .resv              (resv),
    .avail             (avail),
    .grouped           (grouped),
    .group_any         (group_any),
    .group_used        (group_used),
    .group_free_valid_r(group_free_valid_r),
    .group_free_r      (group_free_r),
    .drained           (drained),
    .quiet             (quiet)
);
