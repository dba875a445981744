tg_err.sv
