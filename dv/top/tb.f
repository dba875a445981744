// Top-level testbench, its reference model and the unit checkers
+incdir+.
-F ../common/chk.f
-F ../../rtl/cmd/cmd_chk.f
-F ../../rtl/err/err_chk.f
-F ../../rtl/regs/regs_chk.f
-F ../../rtl/lane/lane_chk.f
-F ../cache/chk.f
-F ../mem/chk.f
-F ../disp/chk.f
-F ../out/chk.f
tg_tb_axi_mem.sv
tg_tb_axil_host.sv
tg_tb_axi_chk.sv
tg_tb_cov.sv
tg_tb_known_chk.sv
tg_tb_cache_mon.sv
tg_tb_split_pkg.sv
tg_tb_split_unit_probe.sv
tg_tb_split_step_probe.sv
tg_tb_split_ctx_probe.sv
tg_tb_split_disp_probe.sv
tg_tb_split_mon.sv
tg_tb_hand_pkg.sv
tg_tb_hand_mon.sv
tb.sv
../model/tg_image.c
../model/tg_ref.c
