// Testbenches of the shared wrappers
-F ../../rtl/common/common.f
-F chk.f
tb_tg_ram_1p.sv
tb_tg_ram_1r1w.sv
tb_tg_fifo.sv
tb_tg_first_set.sv
