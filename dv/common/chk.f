// Checkers of the shared wrappers and their binds, for testbench file lists
../../rtl/common/tg_handshake_chk.sv
../../rtl/common/tg_fifo_chk.sv
../../rtl/common/tg_ram_chk.sv
tg_common_bind.sv
