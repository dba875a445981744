// Two-lane split test: the lane and its shared wrappers, the testbench and the reference model
-F ../../rtl/common/common.f
-F ../../rtl/lane/lane.f
-F ../../rtl/lane/lane_chk.f
tb_lane_order.sv
tb_lane_split.sv
../model/tg_image.c
../model/tg_ref.c
