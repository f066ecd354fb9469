+incdir+dv/unit/train_seq
rtl/rd2d_pkg.sv
rtl/lib/rd2d_sync.sv
rtl/lib/rd2d_cdc_bundle.sv
rtl/rd2d_sideband_phy.sv
rtl/rd2d_sideband_engine.sv
rtl/rd2d_sideband.sv
rtl/rd2d_train_seq_map.sv
rtl/rd2d_train_seq_maps.sv
rtl/rd2d_train_seq_mf.sv
rtl/rd2d_train_seq_msg.sv
rtl/rd2d_train_seq_restart.sv
rtl/rd2d_train_seq_crypt.sv
rtl/rd2d_train_seq_steps.sv
rtl/rd2d_train_seq_fsm.sv
rtl/rd2d_train_seq.sv
dv/unit/train_seq/tb_train_seq.sv
formal/rd2d_train_seq_wait_pkg.sv
formal/rd2d_train_seq_sva.sv
