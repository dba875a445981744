// Checkers of the read ports and their binds, for testbench file lists
../../rtl/mem/tg_mem_chk.sv
../../rtl/mem/tg_mem_stream_chk.sv
tg_mem_bind.sv
