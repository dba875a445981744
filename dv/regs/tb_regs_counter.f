// Split counter testbench
../../rtl/common/tg_pkg.sv
../../rtl/regs/tg_regs_counter.sv
tb_regs_counter.sv
