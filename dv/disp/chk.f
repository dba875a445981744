// Checkers of the dispatcher and their binds, for testbench file lists
../../rtl/disp/tg_disp_chk.sv
tg_disp_bind.sv
