// Two-lane split test: the lane and its shared wrappers, then the testbench
-F ../../rtl/common/common.f
-F ../../rtl/lane/lane.f
-F ../../rtl/lane/lane_chk.f
tb_lane_order.sv
tb_lane_split.sv
