// Decode pipeline testbench, 16-ID blocks
-F ../../rtl/common/common.f
-F ../../rtl/lane/lane.f
-F ../../rtl/lane/lane_chk.f
tb_unpack.sv
