// Lane smoke test with 4-ID blocks
+define+TG_BLOCK_IDS=4
-F smoke.f
