// One lane of 32 contexts, 16-ID blocks, 64 KiB cache
+define+TG_LANES=1
+define+TG_CTX_PER_LANE=32
+define+TG_BLOCK_IDS=16
+define+TG_CACHE_KIB=64
+define+TG_STREAM_LINES=128
-F tg_sources.f
