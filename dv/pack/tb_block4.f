// Decode pipeline testbench, 4-ID compare blocks
+define+TG_BLOCK_IDS=4
-F tb.f
