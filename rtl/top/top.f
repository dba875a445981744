// Top-level wiring
tg_top.sv
