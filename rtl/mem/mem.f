tg_mem_pkg.sv
tg_mem_alloc.sv
tg_mem_port.sv
tg_mem_stream.sv
tg_mem_cmd.sv
tg_mem.sv
