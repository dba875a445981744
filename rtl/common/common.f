// Package, unit interfaces and shared wrappers. The package comes first.
tg_pkg.sv
tg_csr_if.sv
tg_read_count_if.sv
tg_plan_if.sv
tg_ctl_if.sv
tg_cmd_rd_if.sv
tg_flush_if.sv
tg_finish_if.sv
tg_fill_if.sv
tg_line_if.sv
tg_work_if.sv
tg_result_if.sv
tg_split_if.sv
tg_stream_if.sv
tg_err_if.sv
tg_plan_table.sv
tg_slot_ctl.sv
tg_ram_1p.sv
tg_ram_1r1w.sv
tg_fifo.sv
tg_skid.sv
tg_first_set.sv
