// Adjacency cache
tg_cache_mshr.sv
tg_cache_bank.sv
tg_cache.sv
