// Output unit testbench
-F ../../rtl/common/common.f
-F ../common/chk.f
-F ../../rtl/out/out.f
../../rtl/out/tg_out_chk.sv
tg_out_bind.sv
tb_out.sv
