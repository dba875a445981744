// Read port unit testbench
-F ../../rtl/common/common.f
-F ../common/chk.f
-F ../../rtl/mem/mem.f
../../rtl/mem/tg_mem_chk.sv
../../rtl/mem/tg_mem_stream_chk.sv
tg_mem_bind.sv
tb_mem.sv
