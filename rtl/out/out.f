tg_out_pkg.sv
tg_out_intake.sv
tg_out_group.sv
tg_out_order.sv
tg_out_window.sv
tg_out_grant.sv
tg_out_room.sv
tg_out_count.sv
tg_out_tally.sv
tg_out_words.sv
tg_out_status.sv
tg_out_write.sv
tg_out_pack.sv
tg_out.sv
