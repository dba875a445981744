// Netlist from unknown state, with the pnr build's package
+define+TG_LANES=2
+define+TG_CTX_PER_LANE=8
+define+TG_BLOCK_IDS=16
+define+TG_CACHE_KIB=64
+define+TG_STREAM_LINES=64
../../rtl/common/tg_pkg.sv
tg_tb_gate_x.sv
