# Bounded at 36 steps from reset. The checks are clocked, so the last state checked is
# that of step 34.
[options]
mode bmc
depth 36
timeout 3600

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS --top rd2d_retry_props rd2d_pkg.sv rd2d_ram_1p.sv rd2d_retry.sv rd2d_retry_props.sv
prep -top rd2d_retry_props
flatten
opt -full
splitcells
memory_map
opt -full
splitcells
opt_clean -purge

[files]
rtl/rd2d_pkg.sv
rtl/lib/rd2d_ram_1p.sv
rtl/rd2d_retry.sv
formal/rd2d_retry_props.sv
