// Checkers of the output unit and their binds, for testbench file lists
../../rtl/out/tg_out_chk.sv
../../rtl/out/tg_out_order_chk.sv
tg_out_bind.sv
