rtl/rd2d_pkg.sv
rtl/rd2d_seed_pkg.sv
rtl/rd2d_lane_map.sv
dv/unit/lane_map/tb_lane_map.sv
