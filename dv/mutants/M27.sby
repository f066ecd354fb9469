# Every register of the two copies but the capabilities-resend flag is compared, and the
# flag through the view, which shows it in TS_CAPS only. The data registers of the crypto
# messages are left out, because no reset sets them and a build with CRYPTO of 0 never
# loads them. Induction over 4 steps.
[tasks]
x64
bonded

[options]
mode prove
depth 4
skip 1

[engines]
smtbmc bitwuzla

[script]
x64: read_slang -DSYNTHESIS --top rd2d_train_seq_view gold/rd2d_pkg.sv gold/rd2d_train_seq_map.sv gold/rd2d_train_seq_maps.sv gold/rd2d_train_seq_msg.sv gold/rd2d_train_seq_restart.sv gold/rd2d_train_seq_mf.sv gold/rd2d_train_seq_crypt.sv gold/rd2d_train_seq_steps.sv gold/rd2d_train_seq_fsm.sv gold/rd2d_train_seq.sv rd2d_train_seq_view.sv
bonded: read_slang -DSYNTHESIS --top rd2d_train_seq_view -G MODULES=2 gold/rd2d_pkg.sv gold/rd2d_train_seq_map.sv gold/rd2d_train_seq_maps.sv gold/rd2d_train_seq_msg.sv gold/rd2d_train_seq_restart.sv gold/rd2d_train_seq_mf.sv gold/rd2d_train_seq_crypt.sv gold/rd2d_train_seq_steps.sv gold/rd2d_train_seq_fsm.sv gold/rd2d_train_seq.sv rd2d_train_seq_view.sv
prep -top rd2d_train_seq_view
flatten
expose -dff w:* w:*.caps_resend_r w:*.o_map_sent w:*.lane_failed_r w:*.fail_index_r w:*.o_map_payload w:*.o_echo_payload w:*.peer_secure_r w:*.peer_seq_r w:*.ctr_half_r w:*.ex_set_r w:*.ex_valid_r w:*.ex_failure_r %u %u %u %u %u %u %u %u %u %u %u %x:+[Q,D] %d
rename rd2d_train_seq_view gold
design -stash gold
x64: read_slang -DSYNTHESIS --top rd2d_train_seq_view rtl/rd2d_pkg.sv rtl/rd2d_train_seq_map.sv rtl/rd2d_train_seq_maps.sv rtl/rd2d_train_seq_msg.sv rtl/rd2d_train_seq_restart.sv rtl/rd2d_train_seq_mf.sv rtl/rd2d_train_seq_crypt.sv rtl/rd2d_train_seq_steps.sv rtl/rd2d_train_seq_fsm.sv rtl/rd2d_train_seq.sv rd2d_train_seq_view.sv
bonded: read_slang -DSYNTHESIS --top rd2d_train_seq_view -G MODULES=2 rtl/rd2d_pkg.sv rtl/rd2d_train_seq_map.sv rtl/rd2d_train_seq_maps.sv rtl/rd2d_train_seq_msg.sv rtl/rd2d_train_seq_restart.sv rtl/rd2d_train_seq_mf.sv rtl/rd2d_train_seq_crypt.sv rtl/rd2d_train_seq_steps.sv rtl/rd2d_train_seq_fsm.sv rtl/rd2d_train_seq.sv rd2d_train_seq_view.sv
prep -top rd2d_train_seq_view
flatten
expose -dff w:* w:*.caps_resend_r w:*.o_map_sent w:*.lane_failed_r w:*.fail_index_r w:*.o_map_payload w:*.o_echo_payload w:*.peer_secure_r w:*.peer_seq_r w:*.ctr_half_r w:*.ex_set_r w:*.ex_valid_r w:*.ex_failure_r %u %u %u %u %u %u %u %u %u %u %u %x:+[Q,D] %d
rename rd2d_train_seq_view gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
gold/rd2d_pkg.sv gold/rd2d_pkg.sv
gold/rd2d_train_seq_map.sv gold/rd2d_train_seq_map.sv
gold/rd2d_train_seq_maps.sv gold/rd2d_train_seq_maps.sv
gold/rd2d_train_seq_msg.sv gold/rd2d_train_seq_msg.sv
gold/rd2d_train_seq_restart.sv gold/rd2d_train_seq_restart.sv
gold/rd2d_train_seq_mf.sv gold/rd2d_train_seq_mf.sv
gold/rd2d_train_seq_crypt.sv gold/rd2d_train_seq_crypt.sv
gold/rd2d_train_seq_steps.sv gold/rd2d_train_seq_steps.sv
gold/rd2d_train_seq_fsm.sv gold/rd2d_train_seq_fsm.sv
gold/rd2d_train_seq.sv gold/rd2d_train_seq.sv
rtl/rd2d_pkg.sv rtl/rd2d_pkg.sv
rtl/rd2d_train_seq_map.sv rtl/rd2d_train_seq_map.sv
rtl/rd2d_train_seq_maps.sv rtl/rd2d_train_seq_maps.sv
rtl/rd2d_train_seq_msg.sv rtl/rd2d_train_seq_msg.sv
rtl/rd2d_train_seq_restart.sv rtl/rd2d_train_seq_restart.sv
rtl/rd2d_train_seq_mf.sv rtl/rd2d_train_seq_mf.sv
rtl/rd2d_train_seq_crypt.sv rtl/rd2d_train_seq_crypt.sv
rtl/rd2d_train_seq_steps.sv rtl/rd2d_train_seq_steps.sv
rtl/rd2d_train_seq_fsm.sv rtl/rd2d_train_seq_fsm.sv
rtl/rd2d_train_seq.sv rtl/rd2d_train_seq.sv
dv/mutants/rd2d_train_seq_view.sv
