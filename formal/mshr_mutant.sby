# ============================================================================
# mshr_mutant.sby : MSHR table against a mutant copy, by k-induction
# ============================================================================

[options]
mode prove
depth 2
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -D TG_LANES=2 -D TG_CTX_PER_LANE=4 -G MITER=1 --top tg_cache_mshr_formal tg_pkg.sv tg_cache_mshr.sv tg_cache_mshr_mutant.sv tg_cache_mshr_formal.sv
prep -top tg_cache_mshr_formal

[files]
../rtl/common/tg_pkg.sv
../rtl/cache/tg_cache_mshr.sv
../build/mutant_equal/tg_cache_mshr_mutant.sv
tg_cache_mshr_formal.sv
