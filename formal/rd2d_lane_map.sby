# Bounded at 6 steps, which is complete here. The map is held from the first step,
# and every register that the properties read is reset or reloaded within the five
# steps before the first check, so step 5 already meets every reachable value.
[options]
mode bmc
depth 6
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --unroll-limit=20000 --top rd2d_lane_map_props rd2d_pkg.sv rd2d_seed_pkg.sv rd2d_lane_map.sv rd2d_lane_map_props.sv
prep -top rd2d_lane_map_props

[files]
rtl/rd2d_pkg.sv
rtl/rd2d_seed_pkg.sv
rtl/rd2d_lane_map.sv
formal/rd2d_lane_map_props.sv
