tg_lane_pkg.sv
tg_seek.sv
tg_isect.sv
