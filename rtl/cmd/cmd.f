tg_cmd_ring.sv
tg_cmd_plan.sv
tg_cmd_record.sv
tg_cmd.sv
