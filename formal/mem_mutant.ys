# ============================================================================
# mem_mutant.ys : Memory unit against a mutant copy, by induction
# ============================================================================

# Design and mutant, each in the same wrapper, with the read ports, the
# allocator, the command reads and the streams kept as shared black boxes
read_slang --keep-hierarchy -D TG_LANES=1 -D TG_STREAM_LINES=16 -G MUTANT=0 --top tg_mem_mutant_formal ../rtl/common/tg_pkg.sv ../rtl/common/tg_fill_if.sv ../rtl/common/tg_cmd_rd_if.sv ../rtl/common/tg_stream_if.sv ../rtl/common/tg_read_count_if.sv ../rtl/common/tg_ram_1r1w.sv ../rtl/common/tg_fifo.sv ../rtl/common/tg_skid.sv ../rtl/macros/fakeregfile_128x64.sv ../rtl/macros/fakeregfile_64x64.sv ../rtl/mem/tg_mem_pkg.sv ../rtl/mem/tg_mem_alloc.sv ../rtl/mem/tg_mem_port.sv ../rtl/mem/tg_mem_stream.sv ../rtl/mem/tg_mem_cmd.sv ../rtl/mem/tg_mem.sv ../build/mutant_equal/tg_mem_mutant.sv tg_mem_mutant_formal.sv
hierarchy -top tg_mem_mutant_formal
blackbox tg_mem_alloc$* tg_mem_port$* tg_mem_stream$* tg_mem_cmd$* tg_skid$*
proc
flatten
rename tg_mem_mutant_formal gold
design -stash gold

read_slang --keep-hierarchy -D TG_LANES=1 -D TG_STREAM_LINES=16 -G MUTANT=1 --top tg_mem_mutant_formal ../rtl/common/tg_pkg.sv ../rtl/common/tg_fill_if.sv ../rtl/common/tg_cmd_rd_if.sv ../rtl/common/tg_stream_if.sv ../rtl/common/tg_read_count_if.sv ../rtl/common/tg_ram_1r1w.sv ../rtl/common/tg_fifo.sv ../rtl/common/tg_skid.sv ../rtl/macros/fakeregfile_128x64.sv ../rtl/macros/fakeregfile_64x64.sv ../rtl/mem/tg_mem_pkg.sv ../rtl/mem/tg_mem_alloc.sv ../rtl/mem/tg_mem_port.sv ../rtl/mem/tg_mem_stream.sv ../rtl/mem/tg_mem_cmd.sv ../rtl/mem/tg_mem.sv ../build/mutant_equal/tg_mem_mutant.sv tg_mem_mutant_formal.sv
hierarchy -top tg_mem_mutant_formal
blackbox tg_mem_alloc$* tg_mem_port$* tg_mem_stream$* tg_mem_cmd$* tg_skid$*
proc
flatten
rename tg_mem_mutant_formal gate
design -copy-from gold -as gold gold
memory -nomap
memory_map
opt_clean

# Every register and net is matched by name except the mutated flag, whose
# reset value differs, and proved equal over three cycles
equiv_make -blacklist mem_mutant.blacklist gold gate equiv
hierarchy -top equiv
equiv_induct -ignore-unknown-cells -seq 3
equiv_status -assert
