tg_regs_counter.sv
tg_regs.sv
