tg_lane_chk.sv
tg_seek_chk.sv
tg_unpack_chk.sv
tg_unpack_join_chk.sv
tg_merge_chk.sv
tg_lane_window_chk.sv
tg_lane_packed_chk.sv
tg_split_cut_chk.sv
tg_lane_bind.sv
