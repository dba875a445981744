tg_disp_pool.sv
tg_disp_split.sv
tg_disp_handover.sv
tg_disp_cursor.sv
tg_disp_free.sv
tg_disp.sv
