# ============================================================================
# out.sby : Output unit intake queues, bounded at 13 cycles
# ============================================================================

[tasks]
intake
intake_cover

[options]
intake: mode bmc
intake_cover: mode cover
depth 13
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D TG_LANES=2 -D TG_BLOCK_IDS=4 --top tg_out_intake_formal tg_pkg.sv tg_result_if.sv tg_out_pkg.sv tg_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tg_out_intake.sv tg_out_intake_formal.sv
prep -top tg_out_intake_formal

[files]
../rtl/common/tg_pkg.sv
../rtl/common/tg_result_if.sv
../rtl/out/tg_out_pkg.sv
../rtl/common/tg_ram_1r1w.sv
../rtl/macros/fakeregfile_64x64.sv
../rtl/macros/fakeregfile_128x64.sv
../rtl/out/tg_out_intake.sv
tg_out_intake_formal.sv
