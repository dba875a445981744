tg_lane_pkg.sv
tg_unpack_csa.sv
tg_unpack_head.sv
tg_unpack_fields.sv
tg_unpack_sum.sv
tg_unpack_pick.sv
tg_unpack_keys.sv
tg_unpack.sv
tg_unpack_join.sv
tg_lane_pick.sv
tg_lane_port.sv
tg_seek.sv
tg_isect.sv
tg_err_lane.sv
tg_split_scan.sv
tg_step_hand.sv
tg_step_wb.sv
tg_step_frames.sv
tg_merge.sv
tg_step.sv
tg_ctx_sched.sv
tg_ctx_window.sv
tg_ctx_res.sv
tg_ctx_decode.sv
tg_ctx.sv
tg_lane_split.sv
tg_lane.sv
