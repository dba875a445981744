// Dispatcher unit testbench
-F ../../rtl/common/common.f
-F ../common/chk.f
-F ../../rtl/disp/disp.f
../../rtl/disp/tg_disp_chk.sv
tg_disp_bind.sv
tb_disp.sv
