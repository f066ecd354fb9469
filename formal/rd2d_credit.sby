# Bounded at 8 steps from reset. The checks are clocked, so the last state checked is
# that of step 6.
[options]
mode bmc
depth 8
timeout 900

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS --top rd2d_credit_props rd2d_pkg.sv rd2d_flit_tx_credit.sv rd2d_credit_props.sv
prep -top rd2d_credit_props

[files]
rtl/rd2d_pkg.sv
rtl/rd2d_flit_tx_credit.sv
formal/rd2d_credit_props.sv
