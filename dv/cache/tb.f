// Adjacency cache testbench
-F ../../rtl/common/common.f
-F ../../rtl/cache/cache.f
-F ../common/chk.f
../../rtl/cache/tg_cache_chk.sv
../../rtl/cache/tg_cache_bank_chk.sv
tg_cache_bind.sv
tb_cache.sv
