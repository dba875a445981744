# ============================================================================
# tally.sby : Output unit limb counter against a plain counter
# ============================================================================

[tasks]
lines
tuples

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc yices

[script]
lines: read_slang -G WIDTH=32 -G STEP_W=1 --top tg_out_tally_formal tg_out_tally.sv tg_out_tally_formal.sv
tuples: read_slang -G WIDTH=64 -G STEP_W=5 --top tg_out_tally_formal tg_out_tally.sv tg_out_tally_formal.sv
prep -top tg_out_tally_formal

[files]
../rtl/out/tg_out_tally.sv
tg_out_tally_formal.sv
