module rd2d_train_seq_view
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_ref_pulse,
    input  link_cfg_t                             i_cfg_pending,
    input  logic                                  i_cfg_seen,
    input  logic                                  i_sw_retrain,
    input  logic                                  i_fab_down,
    output link_cfg_t                             o_cfg,
    output logic         [   MF_W-1:0]            o_mf_cnt,
    output logic                                  o_sb_msg_valid,
    output sb_msg_t                               o_sb_msg,
    input  logic                                  i_sb_msg_ready,
    input  logic                                  i_sb_msg_valid,
    input  sb_msg_t                               i_sb_msg,
    output logic                                  o_sb_msg_ready,
    input  logic                                  i_sb_up,
    input  logic                                  i_sb_partner_new,
    output logic         [        1:0]            o_phy_rate,
    output logic         [MODULES-1:0]            o_phy_cal_req,
    input  logic         [MODULES-1:0]            i_phy_cal_done,
    input  logic         [MODULES-1:0]            i_phy_ready,
    output logic         [MODULES-1:0]            o_cal_start,
    input  logic         [MODULES-1:0]            i_cal_done,
    input  logic         [MODULES-1:0]            i_cal_fail,
    output logic         [MODULES-1:0]            o_track_enable,
    output logic         [MODULES-1:0]            o_eye_start,
    input  logic         [MODULES-1:0]            i_eye_done,
    input  logic         [MODULES-1:0][LANES-1:0] i_eye_fail,
    output logic                                  o_dsk_start,
    input  logic                                  i_dsk_done,
    input  logic         [MODULES-1:0][LANES-1:0] i_dsk_fail,
    output logic         [MODULES-1:0][LANES-1:0] o_dsk_exclude,
    input  logic         [MODULES-1:0]            i_drift_retrain,
    output tx_mode_e                              o_tx_mode,
    output lane_map_t    [MODULES-1:0]            o_tx_map,
    output lane_map_t    [MODULES-1:0]            o_rx_map,
    output place_e                                o_tx_place,
    output place_e                                o_rx_place,
    output ll_ctrl_t                              o_ll_ctrl,
    output logic                                  o_rx_enable,
    output credit_vec_t                           o_credit_init,
    output logic                                  o_credit_load,
    output logic         [MODULES-1:0]            o_marker_req,
    input  logic         [MODULES-1:0]            i_marker_sent,
    input  logic         [MODULES-1:0]            i_marker_seen,
    input  logic         [MODULES-1:0][ MF_W-1:0] i_marker_latency,
    input  logic         [MODULES-1:0]            i_retry_retrain,
    output train_state_e                          o_state,
    output logic                                  o_active,
    output logic                                  o_failed,
    output rate_e                                 o_rate,
    output logic                                  o_ev_retrain,
    output logic         [       31:0]            o_linkup_cycles,
    output logic         [MODULES-1:0][LANES-1:0] o_lane_failed,
    output map_body_t    [MODULES-1:0]            o_fail_index,
    output map_body_t    [MODULES-1:0]            o_map_body,
    output map_body_t    [MODULES-1:0]            o_echo_body,
    output logic                                  o_caps_resend
);

  // The first cycle is a reset, and nothing is compared before it. Registers that no
  // reset sets start from any value.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  rd2d_train_seq #(
      .MODULES(MODULES)
  ) u_seq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n && started_r),
      .i_epoch_rst_n(i_rst_n && started_r),
      .i_ref_pulse(i_ref_pulse),
      .i_cfg_pending(i_cfg_pending),
      .i_cfg_seen(i_cfg_seen),
      .i_sw_retrain(i_sw_retrain),
      .i_fab_down(i_fab_down),
      .o_cfg(o_cfg),
      .o_mf_cnt(o_mf_cnt),
      .o_sb_msg_valid(o_sb_msg_valid),
      .o_sb_msg(o_sb_msg),
      .i_sb_msg_ready(i_sb_msg_ready),
      .i_sb_msg_valid(i_sb_msg_valid),
      .i_sb_msg(i_sb_msg),
      .o_sb_msg_ready(o_sb_msg_ready),
      .i_sb_up(i_sb_up),
      .i_sb_partner_new(i_sb_partner_new),
      .o_phy_rate(o_phy_rate),
      .o_phy_cal_req(o_phy_cal_req),
      .i_phy_cal_done(i_phy_cal_done),
      .i_phy_ready(i_phy_ready),
      .o_cal_start(o_cal_start),
      .i_cal_done(i_cal_done),
      .i_cal_fail(i_cal_fail),
      .o_track_enable(o_track_enable),
      .o_eye_start(o_eye_start),
      .i_eye_done(i_eye_done),
      .i_eye_fail(i_eye_fail),
      .o_dsk_start(o_dsk_start),
      .i_dsk_done(i_dsk_done),
      .i_dsk_fail(i_dsk_fail),
      .o_dsk_exclude(o_dsk_exclude),
      .i_drift_retrain(i_drift_retrain),
      .o_tx_mode(o_tx_mode),
      .o_tx_map(o_tx_map),
      .o_rx_map(o_rx_map),
      .o_tx_place(o_tx_place),
      .o_rx_place(o_rx_place),
      .o_ll_ctrl(o_ll_ctrl),
      .o_rx_enable(o_rx_enable),
      .o_credit_init(o_credit_init),
      .o_credit_load(o_credit_load),
      .o_marker_req(o_marker_req),
      .i_marker_sent(i_marker_sent),
      .i_marker_seen(i_marker_seen),
      .i_marker_latency(i_marker_latency),
      .i_retry_retrain(i_retry_retrain),
      .o_state(o_state),
      .o_active(o_active),
      .o_failed(o_failed),
      .o_rate(o_rate),
      .o_ev_retrain(o_ev_retrain),
      .o_linkup_cycles(o_linkup_cycles),
      .i_crypt_cfg_pending  (CRYPT_CFG_DEFAULT),
      .i_crypt_match_pending(CRYPT_MATCH_DEFAULT),
      .i_tx_ctr             ('0),
      .i_tx_set             ('0),
      .i_tx_key_valid       ('0),
      .i_rx_key_valid       ('0),
      .i_next_seq           ('0),
      .i_integrity          (1'b0),
      .i_integrity_stream   ('0),
      .o_crypt_cfg          (),
      .o_crypt_match        (),
      .o_crypt_bypass       (),
      .o_crypt_set_held     (),
      .o_crypt_ev_set_held  (),
      .o_crypt_change_valid (),
      .o_crypt_change_secure(),
      .o_crypt_change_seq   (),
      .o_crypt_drain        (),
      .o_exchange           ()
  );

  // Data registers without a reset are compared only while they hold what a load put
  // there, that is the lane data from the deskew on, the listed failed lanes below the
  // count, and the partner's maps and echoes once they are recorded.
  logic repair_on;

  assign repair_on = u_seq.u_fsm.state_r inside {TS_REPAIR, TS_AGREE, TS_LL_INIT, TS_MARKER};

  for (genvar m = 0; m < MODULES; m++) begin : g_module
    assign o_lane_failed[m] = repair_on ? u_seq.u_steps.u_maps.g_module[m].u_map.lane_failed_r : '0;

    always_comb begin
      o_fail_index[m] = '0;
      for (int slot = 0; slot < MAP_MAX_FAILED; slot++) begin
        if (MAP_COUNT_W'(slot) < u_seq.u_steps.u_maps.g_module[m].u_map.fail_count_r) begin
          o_fail_index[m].index[slot] = u_seq.u_steps.u_maps.g_module[m].u_map.fail_index_r[slot];
        end
      end
    end

    assign o_map_body[m]  = u_seq.u_fsm.map_rx_r[m] ? u_seq.map_payload_rx[m] : '0;
    assign o_echo_body[m] = u_seq.u_fsm.echo_rx_r[m] ? u_seq.echo_payload[m] : '0;
  end

  // the capabilities-resend flag is read in TS_CAPS only
  assign o_caps_resend = (u_seq.u_fsm.state_r == TS_CAPS) && u_seq.u_fsm.caps_resend_r;

  // The sent maps are read from the second clock after the receive maps are set until
  // the attempt leaves TS_AGREE, and the maps they are built from hold still in that time.
  // From then on the register equals them, whether it is loaded once or in every clock.
  logic sent_window;
  logic sent_window_r = 1'b0;

  assign sent_window = (u_seq.u_fsm.state_r == TS_REPAIR && u_seq.u_fsm.phase_r >= 3'd2)
                    || (u_seq.u_fsm.state_r == TS_AGREE);

  always_ff @(posedge i_clk) begin
    sent_window_r <= started_r && sent_window;
  end

  always_comb begin
    if (started_r) begin
      if (sent_window && sent_window_r) begin
        assert (u_seq.u_steps.u_maps.o_map_sent == u_seq.u_steps.u_maps.sent);
      end
      if (u_seq.u_fsm.state_r == TS_AGREE && u_seq.u_fsm.phase_r != '0) begin
        assert (&u_seq.u_fsm.map_rx_r);
      end
    end
  end

endmodule
