module rd2d_top_cov
  import rd2d_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_link_rst_n,
    input logic                                   i_fab_rst_n,
    input logic                                   i_sb_rst_n,
    input train_state_e                           i_state,
    input rate_e                                  i_rate,
    input lane_map_t                              i_tx_map,
    input lane_map_t                              i_rx_map,
    input link_cfg_t                              i_cfg,
    input logic                                   i_sb_msg_valid,
    input logic                                   i_sb_msg_ready,
    input sb_msg_t                                i_sb_msg,
    input logic                                   i_pack_valid,
    input logic                                   i_pack_ready,
    input logic         [SLOTS-1:0][  TAG_W-1:0] i_pack_tags,
    input logic                                   i_chk_valid,
    input logic                                   i_chk_crc_ok,
    input flit_kind_e                             i_chk_kind,
    input logic         [SEQ_W-1:0]               i_chk_seq,
    input logic         [SEQ_W-1:0]               i_exp_seq,
    input logic                                   i_chk_nak,
    input logic                                   i_hdr_nak,
    input logic                                   i_ev_timer,
    input logic                                   i_ev_late,
    input logic         [LANES-1:0][DCODE_W-1:0] i_dcode
);

  // Every cover point is a cover property of its own. Covergroups of a module bound into both
  // dies were seen to count samples of one instance in the other under the coverage build, and
  // the points of a generate loop are merged there into one.
  train_state_e state_r;
  logic         entered;
  logic         linked;

  always @(posedge i_clk) state_r <= i_state;

  assign entered = i_state != state_r;
  assign linked  = i_state == TS_ACTIVE && state_r != TS_ACTIVE;

  // training states entered
  c_state_reset :
  cover property (@(posedge i_clk) entered && i_state == TS_RESET);
  c_state_sb_up :
  cover property (@(posedge i_clk) entered && i_state == TS_SB_UP);
  c_state_caps :
  cover property (@(posedge i_clk) entered && i_state == TS_CAPS);
  c_state_phy_rate :
  cover property (@(posedge i_clk) entered && i_state == TS_PHY_RATE);
  c_state_clk_cal :
  cover property (@(posedge i_clk) entered && i_state == TS_CLK_CAL);
  c_state_eye :
  cover property (@(posedge i_clk) entered && i_state == TS_EYE);
  c_state_deskew :
  cover property (@(posedge i_clk) entered && i_state == TS_DESKEW);
  c_state_repair :
  cover property (@(posedge i_clk) entered && i_state == TS_REPAIR);
  c_state_agree :
  cover property (@(posedge i_clk) entered && i_state == TS_AGREE);
  c_state_marker :
  cover property (@(posedge i_clk) entered && i_state == TS_MARKER);
  c_state_ll_init :
  cover property (@(posedge i_clk) entered && i_state == TS_LL_INIT);
  c_state_active :
  cover property (@(posedge i_clk) entered && i_state == TS_ACTIVE);
  c_state_failed :
  cover property (@(posedge i_clk) entered && i_state == TS_FAILED);

  // failure messages sent
  logic       fail_sent;
  logic [2:0] fail_reason;
  logic       fail_final;

  assign fail_sent   = i_sb_msg_valid && i_sb_msg_ready && i_sb_msg.code == SBM_FAIL;
  assign fail_reason = i_sb_msg.payload[2:0];
  assign fail_final  = i_sb_msg.payload[3];

  c_fail_timeout :
  cover property (@(posedge i_clk) fail_sent && fail_reason == 3'd1);
  c_fail_clk_cal :
  cover property (@(posedge i_clk) fail_sent && fail_reason == 3'd2);
  c_fail_lane_map :
  cover property (@(posedge i_clk) fail_sent && fail_reason == 3'd3);
  c_fail_echo :
  cover property (@(posedge i_clk) fail_sent && fail_reason == 3'd4);
  c_fail_attempt :
  cover property (@(posedge i_clk) fail_sent && !fail_final);
  c_fail_final :
  cover property (@(posedge i_clk) fail_sent && fail_final);

  // rate and width at link-up
  c_linkup_4g27 :
  cover property (@(posedge i_clk) linked && i_rate == RATE_4G27);
  c_linkup_8g53 :
  cover property (@(posedge i_clk) linked && i_rate == RATE_8G53);
  c_linkup_12g8 :
  cover property (@(posedge i_clk) linked && i_rate == RATE_12G8);
  c_linkup_17g07 :
  cover property (@(posedge i_clk) linked && i_rate == RATE_17G07);
  c_tx_linkup_x64 :
  cover property (@(posedge i_clk) linked && i_tx_map.width == WIDTH_X64);
  c_rx_linkup_x64 :
  cover property (@(posedge i_clk) linked && i_rx_map.width == WIDTH_X64);
  c_tx_linkup_x32_lo :
  cover property (@(posedge i_clk) linked && i_tx_map.width == WIDTH_X32_LO);
  c_rx_linkup_x32_lo :
  cover property (@(posedge i_clk) linked && i_rx_map.width == WIDTH_X32_LO);
  c_tx_linkup_x32_hi :
  cover property (@(posedge i_clk) linked && i_tx_map.width == WIDTH_X32_HI);
  c_rx_linkup_x32_hi :
  cover property (@(posedge i_clk) linked && i_rx_map.width == WIDTH_X32_HI);

  // flit kinds checked
  c_checked_idle :
  cover property (@(posedge i_clk) i_chk_valid && i_chk_crc_ok && i_chk_kind == KIND_IDLE);
  c_checked_data :
  cover property (@(posedge i_clk) i_chk_valid && i_chk_crc_ok && i_chk_kind == KIND_DATA);
  c_checked_replay :
  cover property (@(posedge i_clk) i_chk_valid && i_chk_crc_ok && i_chk_kind == KIND_REPLAY);
  c_checked_marker :
  cover property (@(posedge i_clk) i_chk_valid && i_chk_crc_ok && i_chk_kind == KIND_MARKER);

  // slot tags packed
  logic [TAG_S_DATA_LAST:0] tag_packed;

  always_comb begin
    tag_packed = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int tag = 0; tag <= TAG_S_DATA_LAST; tag++) begin
        if (i_pack_valid && i_pack_ready && i_pack_tags[slot] == TAG_W'(tag)) tag_packed[tag] = 1'b1;
      end
    end
  end

  c_packed_empty :
  cover property (@(posedge i_clk) tag_packed[TAG_EMPTY]);
  c_packed_aw :
  cover property (@(posedge i_clk) tag_packed[TAG_AW]);
  c_packed_ar :
  cover property (@(posedge i_clk) tag_packed[TAG_AR]);
  c_packed_b :
  cover property (@(posedge i_clk) tag_packed[TAG_B]);
  c_packed_w_strb :
  cover property (@(posedge i_clk) tag_packed[TAG_W_STRB]);
  c_packed_w_data :
  cover property (@(posedge i_clk) tag_packed[TAG_W_DATA]);
  c_packed_w_data_last :
  cover property (@(posedge i_clk) tag_packed[TAG_W_DATA_LAST]);
  c_packed_r_hdr :
  cover property (@(posedge i_clk) tag_packed[TAG_R_HDR]);
  c_packed_r_data :
  cover property (@(posedge i_clk) tag_packed[TAG_R_DATA]);
  c_packed_r_data_last :
  cover property (@(posedge i_clk) tag_packed[TAG_R_DATA_LAST]);
  c_packed_s_hdr :
  cover property (@(posedge i_clk) tag_packed[TAG_S_HDR]);
  c_packed_s_data :
  cover property (@(posedge i_clk) tag_packed[TAG_S_DATA]);
  c_packed_s_data_last :
  cover property (@(posedge i_clk) tag_packed[TAG_S_DATA_LAST]);

  // replay cases
  logic [SEQ_W-1:0] behind;
  assign behind = i_exp_seq - i_chk_seq;

  c_nak_sent :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) $rose(i_hdr_nak));
  c_nak_received :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n)
    i_chk_valid && i_chk_crc_ok && i_chk_nak);
  c_replay_timer :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) i_ev_timer);
  c_duplicate :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n)
    i_chk_valid && i_chk_crc_ok && i_chk_kind inside {KIND_DATA, KIND_REPLAY}
      && behind >= SEQ_W'(1) && behind <= SEQ_W'(REPLAY_DEPTH));

  // late flits count only in deterministic mode
  c_late_deterministic :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) i_ev_late && i_cfg.lat_det);

  // lane code wraps
  logic [LANES-1:0][DCODE_W-1:0] dcode_r;
  logic                          wrap_up;
  logic                          wrap_down;

  always_comb begin
    wrap_up   = 1'b0;
    wrap_down = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (dcode_r[lane] == '1 && i_dcode[lane] == '0) wrap_up = 1'b1;
      if (dcode_r[lane] == '0 && i_dcode[lane] == '1) wrap_down = 1'b1;
    end
  end

  always @(posedge i_clk) dcode_r <= i_dcode;

  c_drift_wrap_up :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) i_state == TS_ACTIVE && wrap_up);
  c_drift_wrap_down :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) i_state == TS_ACTIVE && wrap_down);

  // each reset alone, entered from an active link
  c_link_reset_alone :
  cover property (@(posedge i_clk)
    state_r == TS_ACTIVE && $fell(i_link_rst_n) && i_fab_rst_n && i_sb_rst_n);
  c_fab_reset_alone :
  cover property (@(posedge i_clk)
    state_r == TS_ACTIVE && $fell(i_fab_rst_n) && i_link_rst_n && i_sb_rst_n);
  c_sb_reset_alone :
  cover property (@(posedge i_clk)
    state_r == TS_ACTIVE && $fell(i_sb_rst_n) && i_link_rst_n && i_fab_rst_n);

endmodule

module rd2d_credit_cov
  import rd2d_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input credit_vec_t i_init,
    input credit_vec_t i_avail
);

  // credits run out on each channel
  c_zero_aw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init[CH_AW] != '0 && i_avail[CH_AW] == '0);
  c_zero_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init[CH_W] != '0 && i_avail[CH_W] == '0);
  c_zero_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init[CH_B] != '0 && i_avail[CH_B] == '0);
  c_zero_ar :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init[CH_AR] != '0 && i_avail[CH_AR] == '0);
  c_zero_r :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init[CH_R] != '0 && i_avail[CH_R] == '0);
  c_zero_s :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init[CH_S] != '0 && i_avail[CH_S] == '0);

endmodule

bind rd2d_top rd2d_top_cov u_cov (
    .i_clk         (i_link_clk),
    .i_link_rst_n  (i_link_rst_n),
    .i_fab_rst_n   (i_fab_rst_n),
    .i_sb_rst_n    (i_sb_rst_n),
    .i_state       (train_state),
    .i_rate        (link_rate),
    .i_tx_map      (tx_map),
    .i_rx_map      (rx_map),
    .i_cfg         (cfg),
    .i_sb_msg_valid(sbm_tx_valid),
    .i_sb_msg_ready(sbm_tx_ready),
    .i_sb_msg      (sbm_tx),
    .i_pack_valid  (pack_valid),
    .i_pack_ready  (pack_ready),
    .i_pack_tags   (pack_tags),
    .i_chk_valid   (chk_valid),
    .i_chk_crc_ok  (chk_crc_ok),
    .i_chk_kind    (chk_kind),
    .i_chk_seq     (chk_seq),
    .i_exp_seq     (exp_seq),
    .i_chk_nak     (chk_nak),
    .i_hdr_nak     (hdr_nak),
    .i_ev_timer    (ev_timer),
    .i_ev_late     (ev_late),
    .i_dcode       (o_phy_rx_dcode)
);

bind rd2d_flit_tx_credit rd2d_credit_cov u_cov (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_init (init_r),
    .i_avail(avail_r)
);
