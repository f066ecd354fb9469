module rd2d_top_cov
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1
) (
    input logic                                                i_clk,
    input logic                                                i_fab_clk,
    input logic                                                i_link_rst_n,
    input logic                                                i_fab_rst_n,
    input logic                                                i_sb_rst_n,
    input train_state_e                                        i_state,
    input rate_e                                               i_rate,
    input lane_map_t    [MODULES-1:0]                          i_tx_map,
    input lane_map_t    [MODULES-1:0]                          i_rx_map,
    input place_e                                              i_tx_place,
    input place_e                                              i_rx_place,
    input link_cfg_t                                           i_cfg,
    input logic                                                i_sb_msg_valid,
    input logic                                                i_sb_msg_ready,
    input sb_msg_t                                             i_sb_msg,
    input logic         [MODULES-1:0]                          i_ev_timer,
    input logic         [MODULES-1:0]                          i_ev_late,
    input logic         [MODULES-1:0][  LANES-1:0][DCODE_W-1:0] i_dcode
);

  localparam int unsigned STACKS = MODULES;

  // Every cover point is a cover property of its own, outside any generate loop. Covergroups
  // of a module bound into both dies were seen to count samples of one instance in the other
  // under the coverage build, and the points of a generate loop are merged there into one
  // whose name differs between the builds.
  train_state_e state_r;
  logic         entered;
  logic         linked;

  always @(posedge i_clk) state_r <= i_state;

  assign entered = i_state != state_r;
  assign linked  = i_state == TS_ACTIVE && state_r != TS_ACTIVE;

  // link layer of each stack
  // The stacks sit in generate blocks whose count follows MODULES, which a bind port list
  // cannot follow, so their signals are read by name from the bound rd2d_top.
  logic       [STACKS-1:0]                       pack_valid;
  logic       [STACKS-1:0]                       pack_ready;
  logic       [STACKS-1:0][SLOTS-1:0][TAG_W-1:0] pack_tags;
  logic       [STACKS-1:0]                       chk_valid;
  logic       [STACKS-1:0]                       chk_crc_ok;
  flit_kind_e [STACKS-1:0]                       chk_kind;
  logic       [STACKS-1:0][SEQ_W-1:0]            chk_seq;
  logic       [STACKS-1:0][SEQ_W-1:0]            exp_seq;
  logic       [STACKS-1:0]                       chk_nak;
  logic       [STACKS-1:0]                       hdr_nak;
  logic       [STACKS-1:0]                       chk_force;

  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    assign pack_valid[s] = rd2d_top.g_stack[s].pack_valid;
    assign pack_ready[s] = rd2d_top.g_stack[s].pack_ready;
    assign pack_tags[s]  = rd2d_top.g_stack[s].pack_tags;
    assign chk_valid[s]  = rd2d_top.g_stack[s].chk_valid;
    assign chk_crc_ok[s] = rd2d_top.g_stack[s].chk_crc_ok;
    assign chk_kind[s]   = rd2d_top.g_stack[s].chk_kind;
    assign chk_seq[s]    = rd2d_top.g_stack[s].chk_seq;
    assign exp_seq[s]    = rd2d_top.g_stack[s].exp_seq;
    assign chk_nak[s]    = rd2d_top.g_stack[s].chk_nak;
    assign hdr_nak[s]    = rd2d_top.g_stack[s].hdr_nak;
    assign chk_force[s]  = rd2d_top.g_stack[s].chk_force;
  end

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

  // widths at link-up, on any module
  logic [WIDTH_NONE:0] tx_width;
  logic [WIDTH_NONE:0] rx_width;

  always_comb begin
    tx_width = '0;
    rx_width = '0;
    for (int module_index = 0; module_index < MODULES; module_index++) begin
      tx_width[i_tx_map[module_index].width] = 1'b1;
      rx_width[i_rx_map[module_index].width] = 1'b1;
    end
  end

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
  cover property (@(posedge i_clk) linked && tx_width[WIDTH_X64]);
  c_rx_linkup_x64 :
  cover property (@(posedge i_clk) linked && rx_width[WIDTH_X64]);
  c_tx_linkup_x32_lo :
  cover property (@(posedge i_clk) linked && tx_width[WIDTH_X32_LO]);
  c_rx_linkup_x32_lo :
  cover property (@(posedge i_clk) linked && rx_width[WIDTH_X32_LO]);
  c_tx_linkup_x32_hi :
  cover property (@(posedge i_clk) linked && tx_width[WIDTH_X32_HI]);
  c_rx_linkup_x32_hi :
  cover property (@(posedge i_clk) linked && rx_width[WIDTH_X32_HI]);

  // flit kinds checked, on any stack
  logic [KIND_MARKER:0] kind_checked;

  always_comb begin
    kind_checked = '0;
    for (int s = 0; s < STACKS; s++) begin
      if (chk_valid[s] && chk_crc_ok[s]) kind_checked[chk_kind[s]] = 1'b1;
    end
  end

  c_checked_idle :
  cover property (@(posedge i_clk) kind_checked[KIND_IDLE]);
  c_checked_data :
  cover property (@(posedge i_clk) kind_checked[KIND_DATA]);
  c_checked_replay :
  cover property (@(posedge i_clk) kind_checked[KIND_REPLAY]);
  c_checked_marker :
  cover property (@(posedge i_clk) kind_checked[KIND_MARKER]);

  // slot tags packed
  logic [TAG_S_DATA_LAST:0] tag_packed;

  always_comb begin
    tag_packed = '0;
    for (int s = 0; s < STACKS; s++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int tag = 0; tag <= TAG_S_DATA_LAST; tag++) begin
          if (pack_valid[s] && pack_ready[s] && pack_tags[s][slot] == TAG_W'(tag)) tag_packed[tag] = 1'b1;
        end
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
  logic [STACKS-1:0]            hdr_nak_r;
  logic [STACKS-1:0][SEQ_W-1:0] behind;
  logic                         nak_received;
  logic                         duplicate;

  always @(posedge i_clk) hdr_nak_r <= hdr_nak;

  always_comb begin
    nak_received = 1'b0;
    duplicate    = 1'b0;
    for (int s = 0; s < STACKS; s++) begin
      behind[s] = exp_seq[s] - chk_seq[s];
      if (chk_valid[s] && chk_crc_ok[s] && chk_nak[s]) nak_received = 1'b1;
      if (chk_valid[s] && chk_crc_ok[s] && chk_kind[s] inside {KIND_DATA, KIND_REPLAY}
          && behind[s] >= SEQ_W'(1) && behind[s] <= SEQ_W'(REPLAY_DEPTH)) begin
        duplicate = 1'b1;
      end
    end
  end

  c_nak_sent :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) |(hdr_nak & ~hdr_nak_r));
  c_nak_received :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) nak_received);
  c_replay_timer :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) |i_ev_timer);
  c_duplicate :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) duplicate);

  // late flits count only in deterministic mode
  c_late_deterministic :
  cover property (@(posedge i_clk) disable iff (!i_link_rst_n) |i_ev_late && i_cfg.lat_det);

  // lane code wraps
  logic [MODULES-1:0][LANES-1:0][DCODE_W-1:0] dcode_r;
  logic                                       wrap_up;
  logic                                       wrap_down;

  always_comb begin
    wrap_up   = 1'b0;
    wrap_down = 1'b0;
    for (int module_index = 0; module_index < MODULES; module_index++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (dcode_r[module_index][lane] == '1 && i_dcode[module_index][lane] == '0) wrap_up = 1'b1;
        if (dcode_r[module_index][lane] == '0 && i_dcode[module_index][lane] == '1) wrap_down = 1'b1;
      end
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

  if (MODULES > 1) begin : g_bond
    // placement of each direction at link-up
    c_tx_place_split :
    cover property (@(posedge i_clk) linked && i_tx_place == PLACE_SPLIT);
    c_tx_place_m0 :
    cover property (@(posedge i_clk) linked && i_tx_place == PLACE_M0);
    c_tx_place_m1 :
    cover property (@(posedge i_clk) linked && i_tx_place == PLACE_M1);
    c_rx_place_split :
    cover property (@(posedge i_clk) linked && i_rx_place == PLACE_SPLIT);
    c_rx_place_m0 :
    cover property (@(posedge i_clk) linked && i_rx_place == PLACE_M0);
    c_rx_place_m1 :
    cover property (@(posedge i_clk) linked && i_rx_place == PLACE_M1);

    // both stacks on one module, by its width
    logic   rx_shared;
    width_e rx_shared_width;

    assign rx_shared = i_rx_place != PLACE_SPLIT;
    assign rx_shared_width = i_rx_map[i_rx_place == PLACE_M1].width;

    c_shared_x64 :
    cover property (@(posedge i_clk) linked && rx_shared && rx_shared_width == WIDTH_X64);
    c_shared_x32 :
    cover property (@(posedge i_clk)
      linked && rx_shared && rx_shared_width inside {WIDTH_X32_LO, WIDTH_X32_HI});

    // split stacks at different widths
    c_split_mixed_widths :
    cover property (@(posedge i_clk)
      linked && !rx_shared && i_rx_map[0].width != i_rx_map[1].width);

    // D check passed, with the stacks apart and on one module
    c_d_check_split :
    cover property (@(posedge i_clk) linked && state_r == TS_MARKER && !rx_shared);
    c_d_check_shared :
    cover property (@(posedge i_clk) linked && state_r == TS_MARKER && rx_shared);

    // failures of the bonded build
    c_fail_d_unequal :
    cover property (@(posedge i_clk) fail_sent && fail_reason == FAIL_D_UNEQUAL);
    c_fail_build :
    cover property (@(posedge i_clk) fail_sent && fail_reason == FAIL_BUILD);

    // forced drops in lockstep
    c_force_split :
    cover property (@(posedge i_clk) disable iff (!i_link_rst_n) |chk_force && !rx_shared);
    c_force_shared :
    cover property (@(posedge i_clk) disable iff (!i_link_rst_n) |chk_force && rx_shared);

    // an entry that the merge holds behind the other stack, counted in deterministic mode
    logic held_counted;

    assign held_counted = |rd2d_top.ev_held_det;

    c_held_deterministic :
    cover property (@(posedge i_clk) disable iff (!i_link_rst_n) held_counted);

    // retrains that move the stacks of the receive direction
    logic   active_seen_r;
    place_e rx_place_r;

    always @(posedge i_clk) begin
      if (!i_link_rst_n) begin
        active_seen_r <= 1'b0;
      end else if (linked) begin
        active_seen_r <= 1'b1;
        rx_place_r    <= i_rx_place;
      end
    end

    c_retrain_to_shared :
    cover property (@(posedge i_clk) linked && active_seen_r && rx_place_r == PLACE_SPLIT && rx_shared);
    c_retrain_to_split :
    cover property (@(posedge i_clk) linked && active_seen_r && rx_place_r != PLACE_SPLIT && !rx_shared);

    // deal and merge turns of every channel
    logic [NUM_CH-1:0]              deal_turn;
    logic [NUM_CH-1:0]              merge_turn;
    logic [NUM_CH-1:0][STACKS-1:0] queue_ready;
    logic [NUM_CH-1:0][STACKS-1:0] buffer_valid;
    logic [NUM_CH-1:0]              offered;
    logic                           restart;

    assign deal_turn[CH_AW] = rd2d_top.u_proto.u_bond.u_deal_aw.g_turn.turn;
    assign deal_turn[CH_W]  = rd2d_top.u_proto.u_bond.u_deal_w.g_turn.turn;
    assign deal_turn[CH_B]  = rd2d_top.u_proto.u_bond.u_deal_b.g_turn.turn;
    assign deal_turn[CH_AR] = rd2d_top.u_proto.u_bond.u_deal_ar.g_turn.turn;
    assign deal_turn[CH_R]  = rd2d_top.u_proto.u_bond.u_deal_r.g_turn.turn;
    assign deal_turn[CH_S]  = rd2d_top.u_proto.u_bond.u_deal_s.g_turn.turn;

    assign merge_turn[CH_AW] = rd2d_top.u_proto.u_bond.u_merge_aw.g_turn.turn;
    assign merge_turn[CH_W]  = rd2d_top.u_proto.u_bond.u_merge_w.g_turn.turn;
    assign merge_turn[CH_B]  = rd2d_top.u_proto.u_bond.u_merge_b.g_turn.turn;
    assign merge_turn[CH_AR] = rd2d_top.u_proto.u_bond.u_merge_ar.g_turn.turn;
    assign merge_turn[CH_R]  = rd2d_top.u_proto.u_bond.u_merge_r.g_turn.turn;
    assign merge_turn[CH_S]  = rd2d_top.u_proto.u_bond.u_merge_s.g_turn.turn;

    assign queue_ready[CH_AW] = rd2d_top.u_proto.u_bond.stack_tx_aw_ready;
    assign queue_ready[CH_W]  = rd2d_top.u_proto.u_bond.stack_tx_w_ready;
    assign queue_ready[CH_B]  = rd2d_top.u_proto.u_bond.stack_tx_b_ready;
    assign queue_ready[CH_AR] = rd2d_top.u_proto.u_bond.stack_tx_ar_ready;
    assign queue_ready[CH_R]  = rd2d_top.u_proto.u_bond.stack_tx_r_ready;
    assign queue_ready[CH_S]  = rd2d_top.u_proto.u_bond.stack_tx_s_ready;

    assign buffer_valid[CH_AW] = rd2d_top.u_proto.u_bond.stack_rx_aw_valid;
    assign buffer_valid[CH_W]  = rd2d_top.u_proto.u_bond.stack_rx_w_valid;
    assign buffer_valid[CH_B]  = rd2d_top.u_proto.u_bond.stack_rx_b_valid;
    assign buffer_valid[CH_AR] = rd2d_top.u_proto.u_bond.stack_rx_ar_valid;
    assign buffer_valid[CH_R]  = rd2d_top.u_proto.u_bond.stack_rx_r_valid;
    assign buffer_valid[CH_S]  = rd2d_top.u_proto.u_bond.stack_rx_s_valid;

    // an entry waits at the fabric port of each dealt channel
    assign offered[CH_AW] = rd2d_top.i_s_axi_awvalid;
    assign offered[CH_W]  = rd2d_top.i_s_axi_wvalid;
    assign offered[CH_B]  = rd2d_top.i_m_axi_bvalid;
    assign offered[CH_AR] = rd2d_top.i_s_axi_arvalid;
    assign offered[CH_R]  = rd2d_top.i_m_axi_rvalid;
    assign offered[CH_S]  = rd2d_top.i_s_axis_tvalid;

    assign restart = rd2d_top.u_proto.turn_restart;

    logic deal_held;
    logic merge_held;
    logic turn_away;

    always_comb begin
      deal_held  = 1'b0;
      merge_held = 1'b0;
      turn_away  = 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (offered[ch] && !queue_ready[ch][deal_turn[ch]] && queue_ready[ch][!deal_turn[ch]]) begin
          deal_held = 1'b1;
        end
        if (!buffer_valid[ch][merge_turn[ch]] && buffer_valid[ch][!merge_turn[ch]]) begin
          merge_held = 1'b1;
        end
        if (deal_turn[ch] || merge_turn[ch]) turn_away = 1'b1;
      end
    end

    c_deal_held_full :
    cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) !restart && deal_held);
    c_merge_held_empty :
    cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) !restart && merge_held);

    // a link reset that brings a turn back from stack 1
    c_turn_restart :
    cover property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) $rose(restart) && turn_away);
  end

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

bind rd2d_top rd2d_top_cov #(
    .MODULES(MODULES)
) u_cov (
    .i_clk         (i_link_clk),
    .i_fab_clk     (i_fab_clk),
    .i_link_rst_n  (i_link_rst_n),
    .i_fab_rst_n   (i_fab_rst_n),
    .i_sb_rst_n    (i_sb_rst_n),
    .i_state       (train_state),
    .i_rate        (link_rate),
    .i_tx_map      (tx_map),
    .i_rx_map      (rx_map),
    .i_tx_place    (tx_place),
    .i_rx_place    (rx_place),
    .i_cfg         (cfg),
    .i_sb_msg_valid(sbm_tx_valid),
    .i_sb_msg_ready(sbm_tx_ready),
    .i_sb_msg      (sbm_tx),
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
