// Adjacency cache testbench
-F ../../rtl/common/common.f
-F ../../rtl/cache/cache.f
-F ../common/chk.f
-F chk.f
tb_cache.sv
