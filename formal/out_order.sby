# ============================================================================
# out_order.sby : Ordered commit, horizon and window credits
# ============================================================================

[tasks]
commit
commit_cover

[options]
commit: mode bmc
commit_cover: mode cover
commit: depth 16
commit_cover: depth 20
# The bounded proof took 914 s beside two other proofs and ran past 1800 s
# beside four layouts
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D TG_LANES=1 -D TG_CTX_PER_LANE=4 -D TG_BLOCK_IDS=4 --top tg_out_order_formal tg_pkg.sv tg_out_pkg.sv tg_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tg_fifo.sv tg_skid.sv tg_first_set.sv tg_out_order.sv tg_out_window.sv tg_out_grant.sv tg_out_order_formal.sv
prep -top tg_out_order_formal

[files]
../rtl/common/tg_pkg.sv
../rtl/out/tg_out_pkg.sv
../rtl/common/tg_ram_1r1w.sv
../rtl/macros/fakeregfile_64x64.sv
../rtl/macros/fakeregfile_128x64.sv
../rtl/common/tg_fifo.sv
../rtl/common/tg_skid.sv
../rtl/common/tg_first_set.sv
../rtl/out/tg_out_order.sv
../rtl/out/tg_out_window.sv
../rtl/out/tg_out_grant.sv
tg_out_order_formal.sv
