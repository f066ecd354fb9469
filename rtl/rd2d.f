rtl/rd2d_pkg.sv
rtl/rd2d_crypt_pkg.sv
rtl/rd2d_seed_pkg.sv
rtl/lib/rd2d_sync.sv
rtl/lib/rd2d_reset_seen.sv
rtl/lib/rd2d_cdc_bundle.sv
rtl/lib/rd2d_ram_1p.sv
rtl/lib/rd2d_ram_2c.sv
rtl/lib/rd2d_async_fifo_rst.sv
rtl/lib/rd2d_async_fifo_ptr.sv
rtl/lib/rd2d_async_fifo.sv
rtl/rd2d_regs_link.sv
rtl/rd2d_regs_cfg.sv
rtl/rd2d_regs_remote.sv
rtl/rd2d_regs_status.sv
rtl/rd2d_regs_key.sv
rtl/rd2d_regs_crypt.sv
rtl/rd2d_regs.sv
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
rtl/rd2d_clk_cal.sv
rtl/rd2d_eye_lane.sv
rtl/rd2d_eye_sweep.sv
rtl/rd2d_deskew_lane.sv
rtl/rd2d_deskew.sv
rtl/rd2d_lane_map.sv
rtl/rd2d_crc32.sv
rtl/rd2d_flit_tx_credit.sv
rtl/rd2d_flit_tx_bacc.sv
rtl/rd2d_flit_tx_epoch.sv
rtl/rd2d_flit_tx_pack.sv
rtl/rd2d_flit_tx.sv
rtl/rd2d_retry.sv
rtl/rd2d_flit_rx_unpack.sv
rtl/rd2d_flit_rx_write.sv
rtl/rd2d_flit_rx_release.sv
rtl/rd2d_flit_rx.sv
rtl/rd2d_proto_turn.sv
rtl/rd2d_proto_hold.sv
rtl/rd2d_proto_rxb.sv
rtl/rd2d_proto_sub.sv
rtl/rd2d_proto_mgr.sv
rtl/rd2d_proto_stream.sv
rtl/rd2d_proto_txq.sv
rtl/rd2d_proto_stack.sv
rtl/rd2d_proto_deal.sv
rtl/rd2d_proto_merge.sv
rtl/rd2d_proto_held.sv
rtl/rd2d_proto_bond.sv
rtl/rd2d_proto.sv
rtl/rd2d_bond_xbar.sv
rtl/rd2d_crypt_field_pkg.sv
rtl/rd2d_crypt_sbox.sv
rtl/rd2d_crypt_round.sv
rtl/rd2d_crypt_aes.sv
rtl/rd2d_crypt_expand.sv
rtl/rd2d_crypt_gfmul.sv
rtl/rd2d_crypt_powers.sv
rtl/rd2d_crypt_key.sv
rtl/rd2d_crypt_ghash.sv
rtl/rd2d_crypt_tx_mac.sv
rtl/rd2d_crypt_tx.sv
rtl/rd2d_crypt_rx_check.sv
rtl/rd2d_crypt_rx.sv
rtl/rd2d_top.sv
