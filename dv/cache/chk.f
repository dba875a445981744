// Checkers of the adjacency cache and their binds, for testbench file lists
../../rtl/cache/tg_cache_chk.sv
../../rtl/cache/tg_cache_bank_chk.sv
tg_cache_bind.sv
