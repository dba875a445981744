# ============================================================================
# mshr.sby : MSHR table of one cache bank, by k-induction
# ============================================================================

[tasks]
table
waiters
waiters_cover

[options]
~waiters_cover: mode prove
~waiters_cover: depth 2
waiters_cover: mode cover
waiters_cover: depth 12
timeout 1500

[engines]
smtbmc bitwuzla

[script]
table: read_slang -D TG_LANES=2 -D TG_CTX_PER_LANE=4 --top tg_cache_mshr_formal tg_pkg.sv tg_cache_mshr.sv tg_cache_mshr_formal.sv
waiters: read_slang -D TG_LANES=2 -D TG_CTX_PER_LANE=4 -G WAITERS=1 --top tg_cache_mshr_formal tg_pkg.sv tg_cache_mshr.sv tg_cache_mshr_formal.sv
waiters_cover: read_slang -D TG_LANES=2 -D TG_CTX_PER_LANE=4 -G WAITERS=1 --top tg_cache_mshr_formal tg_pkg.sv tg_cache_mshr.sv tg_cache_mshr_formal.sv
prep -top tg_cache_mshr_formal

[files]
../rtl/common/tg_pkg.sv
../rtl/cache/tg_cache_mshr.sv
tg_cache_mshr_formal.sv
