# Unbounded, by induction over 4 steps. Every input is free.
[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top rd2d_train_seq_props rd2d_pkg.sv rd2d_train_seq_map.sv rd2d_train_seq.sv rd2d_train_seq_props.sv
prep -top rd2d_train_seq_props

[files]
rtl/rd2d_pkg.sv
rtl/rd2d_train_seq_map.sv
rtl/rd2d_train_seq.sv
formal/rd2d_train_seq_props.sv
