// Dispatcher unit testbench
-F ../../rtl/common/common.f
-F ../common/chk.f
-F ../../rtl/disp/disp.f
-F chk.f
tb_disp.sv
