tg_disp.sv
