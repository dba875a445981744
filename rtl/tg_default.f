// Default build: 8 lanes of 32 contexts, 16-ID blocks, 512 KiB cache
+define+TG_LANES=8
+define+TG_CTX_PER_LANE=32
+define+TG_BLOCK_IDS=16
+define+TG_CACHE_KIB=512
+define+TG_STREAM_LINES=128
-F tg_sources.f
