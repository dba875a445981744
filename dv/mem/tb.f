// Read port unit testbench
-F ../../rtl/common/common.f
-F ../common/chk.f
-F ../../rtl/mem/mem.f
-F chk.f
tb_mem.sv
