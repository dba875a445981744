tg_cmd_chk.sv
tg_cmd_bind.sv
