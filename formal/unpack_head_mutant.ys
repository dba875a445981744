# ============================================================================
# unpack_head_mutant.ys : Header stage against a mutant copy, by induction
# ============================================================================

# Design and mutant from the default build's defines
read_slang -D TG_LANES=8 -D TG_CTX_PER_LANE=32 -D TG_BLOCK_IDS=16 -D TG_CACHE_KIB=512 -D TG_STREAM_LINES=128 --top tg_unpack_head --top tg_unpack_head_mutant ../rtl/common/tg_pkg.sv ../rtl/lane/tg_lane_pkg.sv ../rtl/lane/tg_unpack_head.sv ../build/mutant_equal/tg_unpack_head_mutant.sv
proc
opt_clean
rename tg_unpack_head gold
rename tg_unpack_head_mutant gate

# Every register and output matched by name and proved equal
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
