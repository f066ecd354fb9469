# Bounded at 5 steps, which is complete here. The map is held from the first step, and
# every register that the properties read is a function of the map and of the inputs one
# step earlier from step 4 on, so step 4 already meets every reachable value.
# The transmit and receive checks run as separate tasks, each with its own time-out,
# because together they did not decide within one time-out on a heavily loaded machine.
[tasks]
tx
rx

[options]
mode bmc
depth 5
timeout 1500

[engines]
smtbmc bitwuzla

[script]
tx: read_slang -DSYNTHESIS --unroll-limit=20000 -G CHECK_RX=0 --top rd2d_lane_map_props rd2d_pkg.sv rd2d_seed_pkg.sv rd2d_lane_map.sv rd2d_lane_map_props.sv
rx: read_slang -DSYNTHESIS --unroll-limit=20000 -G CHECK_TX=0 --top rd2d_lane_map_props rd2d_pkg.sv rd2d_seed_pkg.sv rd2d_lane_map.sv rd2d_lane_map_props.sv
prep -top rd2d_lane_map_props

[files]
rtl/rd2d_pkg.sv
rtl/rd2d_seed_pkg.sv
rtl/rd2d_lane_map.sv
formal/rd2d_lane_map_props.sv
