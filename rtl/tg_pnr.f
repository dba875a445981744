// Layout build: 2 lanes of 8 contexts, 16-ID blocks, 64 KiB cache, 64 stream lines
+define+TG_LANES=2
+define+TG_CTX_PER_LANE=8
+define+TG_BLOCK_IDS=16
+define+TG_CACHE_KIB=64
+define+TG_STREAM_LINES=64
-F tg_sources.f
