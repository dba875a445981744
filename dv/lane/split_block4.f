// Two-lane split test with 4-ID blocks
+define+TG_BLOCK_IDS=4
-F split.f
