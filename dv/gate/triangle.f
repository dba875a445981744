// Top testbench on the pnr netlist, without the unit checkers
+define+TG_LANES=2
+define+TG_CTX_PER_LANE=8
+define+TG_BLOCK_IDS=16
+define+TG_CACHE_KIB=64
+define+TG_STREAM_LINES=64
+define+TG_TB_NETLIST
+incdir+../top
../../rtl/common/tg_pkg.sv
../top/tg_tb_axi_mem.sv
../top/tg_tb_axil_host.sv
../top/tg_tb_axi_chk.sv
../top/tg_tb_hand_pkg.sv
../top/tg_tb_split_pkg.sv
../top/tb.sv
../model/tg_image.c
../model/tg_ref.c
+TEST=triangle
+CASE=rmat_s6
