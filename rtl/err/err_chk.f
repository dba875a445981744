tg_err_chk.sv
tg_err_bind.sv
