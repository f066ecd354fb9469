rtl/rd2d_pkg.sv
rtl/rd2d_seed_pkg.sv
rtl/lib/rd2d_sync.sv
rtl/lib/rd2d_cdc_bundle.sv
rtl/rd2d_regs.sv
rtl/rd2d_sideband.sv
rtl/rd2d_train_seq.sv
rtl/rd2d_clk_cal.sv
rtl/rd2d_eye_sweep.sv
rtl/rd2d_deskew.sv
rtl/rd2d_lane_map.sv
rtl/rd2d_flit_tx.sv
rtl/rd2d_retry.sv
rtl/rd2d_flit_rx.sv
rtl/rd2d_proto.sv
rtl/rd2d_top.sv
