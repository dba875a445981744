tg_regs_chk.sv
tg_regs_bind.sv
