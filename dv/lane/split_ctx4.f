// Two-lane split test with 4 contexts
+define+TG_CTX_PER_LANE=4
-F split.f
