# Unbounded, by induction over 4 steps. Every input is free.
[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top rd2d_train_seq_props rd2d_pkg.sv rd2d_train_seq_map.sv rd2d_train_seq_msg.sv rd2d_train_seq_mf.sv rd2d_train_seq_steps.sv rd2d_train_seq.sv rd2d_train_seq_props.sv
prep -top rd2d_train_seq_props

[files]
rtl/rd2d_pkg.sv
rtl/rd2d_train_seq_map.sv
rtl/rd2d_train_seq_msg.sv
rtl/rd2d_train_seq_mf.sv
rtl/rd2d_train_seq_steps.sv
rtl/rd2d_train_seq.sv
formal/rd2d_train_seq_props.sv
