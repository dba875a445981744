// Register unit testbench
-F ../../rtl/common/common.f
-F ../../rtl/regs/regs.f
-F ../../rtl/regs/regs_chk.f
tb_regs.sv
