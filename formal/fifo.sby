# ============================================================================
# fifo.sby : FIFO and skid wrappers
# ============================================================================

[tasks]
flops_d4
flops_d5
flops_d1
ram_d64
skid

[options]
mode prove
ram_d64: depth 4
timeout 1200

[engines]
~ram_d64: abc pdr
ram_d64: smtbmc bitwuzla

[script]
flops_d4: read_slang -G WIDTH=8 -G DEPTH=4 --top tg_fifo_formal tg_ram_1r1w.sv tg_fifo.sv tg_skid.sv tg_fifo_formal.sv
flops_d5: read_slang -G WIDTH=8 -G DEPTH=5 --top tg_fifo_formal tg_ram_1r1w.sv tg_fifo.sv tg_skid.sv tg_fifo_formal.sv
flops_d1: read_slang -G WIDTH=8 -G DEPTH=1 --top tg_fifo_formal tg_ram_1r1w.sv tg_fifo.sv tg_skid.sv tg_fifo_formal.sv
ram_d64: read_slang -G WIDTH=65 -G DEPTH=64 --top tg_fifo_formal tg_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tg_fifo.sv tg_skid.sv tg_fifo_formal.sv
skid: read_slang -G WIDTH=8 -G SKID=1 --top tg_fifo_formal tg_ram_1r1w.sv tg_fifo.sv tg_skid.sv tg_fifo_formal.sv
prep -top tg_fifo_formal

[files]
../rtl/common/tg_ram_1r1w.sv
../rtl/common/tg_fifo.sv
../rtl/common/tg_skid.sv
../rtl/macros/fakeregfile_64x64.sv
../rtl/macros/fakeregfile_128x64.sv
tg_fifo_formal.sv
