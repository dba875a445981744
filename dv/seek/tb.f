// Seek and block compare testbench
-F ../../rtl/common/common.f
../../rtl/lane/tg_lane_pkg.sv
../../rtl/lane/tg_seek.sv
../../rtl/lane/tg_isect.sv
../../rtl/lane/tg_seek_chk.sv
tb_seek_packed_pkg.sv
tb_seek.sv
