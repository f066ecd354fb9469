[options]
mode bmc
depth 8
timeout 900

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS --top rd2d_lane_map_props rd2d_pkg.sv rd2d_seed_pkg.sv rd2d_lane_map.sv rd2d_lane_map_props.sv
prep -top rd2d_lane_map_props

[files]
rtl/rd2d_pkg.sv
rtl/rd2d_seed_pkg.sv
rtl/rd2d_lane_map.sv
formal/rd2d_lane_map_props.sv
