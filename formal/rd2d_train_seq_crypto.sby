# The proofs of rd2d_train_seq.sby for the crypto build. The crypto messages go and come
# within the wait for the map, so an attempt keeps its 20 waits, and an integrity failure
# starts training again as a fabric reset does.
[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -G CRYPTO=1 --top rd2d_train_seq_props rd2d_pkg.sv rd2d_train_seq_map.sv rd2d_train_seq_maps.sv rd2d_train_seq_msg.sv rd2d_train_seq_restart.sv rd2d_train_seq_mf.sv rd2d_train_seq_crypt.sv rd2d_train_seq_steps.sv rd2d_train_seq_fsm.sv rd2d_train_seq.sv rd2d_train_seq_wait_pkg.sv rd2d_train_seq_props.sv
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
