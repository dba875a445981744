tg_out_write.sv
tg_out.sv
