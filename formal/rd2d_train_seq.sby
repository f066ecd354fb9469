# Unbounded, by induction over 4 steps, with the full-size 22-bit step timer.
# u_seq has every input free and shows that no step outlives its timeout and that a
# restart of the partner is not counted.
# u_fair has every input free except a step timeout of 1 to 31 (x 64 clocks), with
# any attempt count, and shows that training reaches TS_ACTIVE or TS_FAILED within
# ATTEMPTS x 20 x (64 x STEP_TIMEOUT + 1) clocks of its start or of the last restart
# of the partner, counted in 24 bits.
# Yices did not decide the induction step in 5 minutes, bitwuzla takes under one.
[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top rd2d_train_seq_props rd2d_pkg.sv rd2d_train_seq_map.sv rd2d_train_seq_maps.sv rd2d_train_seq_msg.sv rd2d_train_seq_restart.sv rd2d_train_seq_mf.sv rd2d_train_seq_crypt.sv rd2d_train_seq_steps.sv rd2d_train_seq_fsm.sv rd2d_train_seq.sv rd2d_train_seq_wait_pkg.sv rd2d_train_seq_props.sv
prep -top rd2d_train_seq_props

[files]
rtl/rd2d_pkg.sv
rtl/rd2d_train_seq_map.sv
rtl/rd2d_train_seq_maps.sv
rtl/rd2d_train_seq_msg.sv
rtl/rd2d_train_seq_restart.sv
rtl/rd2d_train_seq_mf.sv
rtl/rd2d_train_seq_crypt.sv
rtl/rd2d_train_seq_steps.sv
rtl/rd2d_train_seq_fsm.sv
rtl/rd2d_train_seq.sv
formal/rd2d_train_seq_wait_pkg.sv
formal/rd2d_train_seq_props.sv
