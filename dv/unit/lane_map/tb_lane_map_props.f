rtl/rd2d_pkg.sv
rtl/rd2d_seed_pkg.sv
rtl/rd2d_lane_map.sv
formal/rd2d_lane_map_sva.sv
dv/unit/lane_map/tb_lane_map.sv
