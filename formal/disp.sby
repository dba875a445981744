# ============================================================================
# disp.sby : Chunk identifier pool and split request records
# ============================================================================

[tasks]
pool
split

[options]
mode prove
split: depth 4
timeout 1200

[engines]
pool: abc pdr
split: smtbmc bitwuzla

[script]
pool: read_slang -D TG_LANES=2 -D TG_CTX_PER_LANE=4 -G IDS=32 --top tg_disp_pool_formal tg_pkg.sv tg_first_set.sv tg_disp_pool.sv tg_disp_pool_formal.sv
split: read_slang -D TG_LANES=2 -D TG_CTX_PER_LANE=4 --top tg_disp_split_formal tg_pkg.sv tg_disp_split.sv tg_disp_split_formal.sv
pool: prep -top tg_disp_pool_formal
split: prep -top tg_disp_split_formal

[files]
../rtl/common/tg_pkg.sv
../rtl/common/tg_first_set.sv
../rtl/disp/tg_disp_pool.sv
../rtl/disp/tg_disp_split.sv
tg_disp_pool_formal.sv
tg_disp_split_formal.sv
