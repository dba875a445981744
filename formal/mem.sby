# ============================================================================
# mem.sby : Read port tags and beats, stream burst pages, by k-induction
# ============================================================================

[tasks]
port
port_cover
page

[options]
~port_cover: mode prove
port_cover: mode cover
port: depth 3
port_cover: depth 10
page: depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
port: read_slang --top tg_mem_port_formal tg_pkg.sv tg_mem_pkg.sv tg_ram_1r1w.sv tg_fifo.sv tg_skid.sv tg_mem_port.sv tg_mem_port_formal.sv
port_cover: read_slang --top tg_mem_port_formal tg_pkg.sv tg_mem_pkg.sv tg_ram_1r1w.sv tg_fifo.sv tg_skid.sv tg_mem_port.sv tg_mem_port_formal.sv
page: read_slang -D TG_LANES=1 -D TG_STREAM_LINES=16 --top tg_mem_stream_formal tg_pkg.sv tg_mem_pkg.sv tg_ram_1r1w.sv tg_fifo.sv tg_skid.sv tg_mem_stream.sv tg_mem_stream_formal.sv
port: prep -top tg_mem_port_formal
port_cover: prep -top tg_mem_port_formal
page: prep -top tg_mem_stream_formal

[files]
../rtl/common/tg_pkg.sv
../rtl/mem/tg_mem_pkg.sv
../rtl/common/tg_ram_1r1w.sv
../rtl/common/tg_fifo.sv
../rtl/common/tg_skid.sv
../rtl/mem/tg_mem_port.sv
../rtl/mem/tg_mem_stream.sv
tg_mem_port_formal.sv
tg_mem_stream_formal.sv
