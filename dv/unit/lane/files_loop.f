dv/unit/lane/tb_lane_pkg.sv
dv/unit/lane/tb_lane_phy.sv
dv/unit/lane/tb_lane_side.sv
dv/unit/lane/tb_lane_loop.sv
