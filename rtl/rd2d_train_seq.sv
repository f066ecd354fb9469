module rd2d_train_seq
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned CRYPTO  = 0
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_epoch_rst_n,
    input  logic                                                   i_ref_pulse,
    input  link_cfg_t                                              i_cfg_pending,
    input  logic                                                   i_cfg_seen,
    input  logic                                                   i_sw_retrain,
    input  logic                                                   i_fab_down,
    output link_cfg_t                                              o_cfg,
    output logic            [         MF_W-1:0]                    o_mf_cnt,
    output logic                                                   o_sb_msg_valid,
    output sb_msg_t                                                o_sb_msg,
    input  logic                                                   i_sb_msg_ready,
    input  logic                                                   i_sb_msg_valid,
    input  sb_msg_t                                                i_sb_msg,
    output logic                                                   o_sb_msg_ready,
    input  logic                                                   i_sb_up,
    input  logic                                                   i_sb_partner_new,
    output logic            [              1:0]                    o_phy_rate,
    output logic            [      MODULES-1:0]                    o_phy_cal_req,
    input  logic            [      MODULES-1:0]                    i_phy_cal_done,
    input  logic            [      MODULES-1:0]                    i_phy_ready,
    output logic            [      MODULES-1:0]                    o_cal_start,
    input  logic            [      MODULES-1:0]                    i_cal_done,
    input  logic            [      MODULES-1:0]                    i_cal_fail,
    output logic            [      MODULES-1:0]                    o_track_enable,
    output logic            [      MODULES-1:0]                    o_eye_start,
    input  logic            [      MODULES-1:0]                    i_eye_done,
    input  logic            [      MODULES-1:0][        LANES-1:0] i_eye_fail,
    output logic                                                   o_dsk_start,
    input  logic                                                   i_dsk_done,
    input  logic            [      MODULES-1:0][        LANES-1:0] i_dsk_fail,
    output logic            [      MODULES-1:0][        LANES-1:0] o_dsk_exclude,
    input  logic            [      MODULES-1:0]                    i_drift_retrain,
    output tx_mode_e                                               o_tx_mode,
    output lane_map_t       [      MODULES-1:0]                    o_tx_map,
    output lane_map_t       [      MODULES-1:0]                    o_rx_map,
    output place_e                                                 o_tx_place,
    output place_e                                                 o_rx_place,
    output ll_ctrl_t                                               o_ll_ctrl,
    output logic                                                   o_rx_enable,
    output credit_vec_t                                            o_credit_init,
    output logic                                                   o_credit_load,
    output logic            [      MODULES-1:0]                    o_marker_req,
    input  logic            [      MODULES-1:0]                    i_marker_sent,
    input  logic            [      MODULES-1:0]                    i_marker_seen,
    input  logic            [      MODULES-1:0][         MF_W-1:0] i_marker_latency,
    input  logic            [      MODULES-1:0]                    i_retry_retrain,
    output train_state_e                                           o_state,
    output logic                                                   o_active,
    output logic                                                   o_failed,
    output rate_e                                                  o_rate,
    output logic                                                   o_ev_retrain,
    output logic            [             31:0]                    o_linkup_cycles,
    input  crypt_cfg_t                                             i_crypt_cfg_pending,
    input  crypt_match_t                                           i_crypt_match_pending,
    input  crypt_ctr_t      [      MODULES-1:0][CRYPT_STREAMS-1:0] i_tx_ctr,
    input  stream_mask_t    [      MODULES-1:0]                    i_tx_set,
    input  logic            [CRYPT_STREAMS-1:0][              1:0] i_tx_key_valid,
    input  logic            [CRYPT_STREAMS-1:0][              1:0] i_rx_key_valid,
    input  logic            [      MODULES-1:0][        SEQ_W-1:0] i_next_seq,
    input  logic                                                   i_integrity,
    input  stream_mask_t                                           i_integrity_stream,
    output crypt_cfg_t                                             o_crypt_cfg,
    output crypt_match_t                                           o_crypt_match,
    output logic                                                   o_crypt_bypass,
    output logic                                                   o_crypt_set_held,
    output logic                                                   o_crypt_ev_set_held,
    output logic            [      MODULES-1:0]                    o_crypt_change_valid,
    output stream_mask_t                                           o_crypt_change_secure,
    output logic            [      MODULES-1:0][        SEQ_W-1:0] o_crypt_change_seq,
    output logic                                                   o_crypt_drain,
    output crypt_exchange_t [      MODULES-1:0]                    o_exchange
);

  localparam int unsigned EPOCH_W = TRAIN_EPOCH_W;
  localparam int unsigned STEPS = 5;
  localparam int unsigned TIMER_W = 22;
  localparam int unsigned TIMER_SHIFT = 6;
  localparam int unsigned LINK_RESET_CYCLES = 16;
  localparam int unsigned PHASE_W = 3;

  // sequencer state for the message, restart and step units
  logic                          training;
  logic                          cfg_load;
  logic                          tx_free;
  logic       [     PHASE_W-1:0] phase;
  logic       [     TIMER_W-1:0] timer;
  logic       [     EPOCH_W-1:0] epoch;
  logic                          peer_epoch_valid;
  logic                          fresh;
  logic                          link_reset;
  logic       [         STEPS:1] step_rx;
  logic       [     MODULES-1:0] map_rx;
  logic       [     MODULES-1:0] echo_rx;
  logic       [     MODULES-1:0] marker_seen;
  logic       [     MODULES-1:0] cal_failed;

  // message handling
  train_msg_t                    rx;
  logic                          caps_seen_next;
  peer_caps_t                    peer;
  logic       [SB_PAYLOAD_W-1:0] caps_payload;
  logic       [SB_PAYLOAD_W-1:0] caps_payload_now;

  // maps and echoes from the partner
  map_body_t  [     MODULES-1:0] map_payload_rx;
  map_body_t  [     MODULES-1:0] echo_payload;

  rd2d_train_seq_msg #(
      .MODULES(MODULES),
      .EPOCH_W(EPOCH_W),
      .STEPS  (STEPS)
  ) u_msg (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sb_msg_valid    (i_sb_msg_valid),
      .i_sb_msg          (i_sb_msg),
      .i_state           (o_state),
      .i_peer_epoch_valid(peer_epoch_valid),
      .i_epoch           (epoch),
      .i_fresh           (fresh),
      .i_rate            (o_cfg.rate),
      .i_force_x32       (o_cfg.force_x32),
      .o_rx              (rx),
      .o_caps_seen_next  (caps_seen_next),
      .o_peer            (peer),
      .o_map_payload     (map_payload_rx),
      .o_echo_payload    (echo_payload),
      .o_caps_payload    (caps_payload),
      .o_caps_payload_now(caps_payload_now)
  );

  assign o_sb_msg_ready = 1'b1;

  // retrain causes, fabric resets and integrity failures
  logic integrity;
  logic retrain_local;
  logic [3:0] retrain_cause;
  logic fab_restart;
  logic fab_reset;

  assign integrity = (CRYPTO != 0) && i_integrity;

  rd2d_train_seq_restart #(
      .MODULES          (MODULES),
      .LINK_RESET_CYCLES(LINK_RESET_CYCLES)
  ) u_restart (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_state        (o_state),
      .i_phase        (phase),
      .i_training     (training),
      .i_fresh        (fresh),
      .i_tx_free      (tx_free),
      .i_link_reset   (link_reset),
      .i_sw_retrain   (i_sw_retrain),
      .i_rate_change  (i_cfg_pending.rate != o_cfg.rate),
      .i_retry_retrain(i_retry_retrain),
      .i_drift_retrain(i_drift_retrain),
      .i_fab_down     (i_fab_down),
      .i_integrity    (integrity),
      .o_retrain      (retrain_local),
      .o_retrain_cause(retrain_cause),
      .o_fab_restart  (fab_restart),
      .o_fab_reset    (fab_reset)
  );

  // step engine
  logic                    force_x32;
  step_cmd_t               step;
  logic                    resume;
  lane_map_t [MODULES-1:0] rx_map_next;
  lane_map_t [MODULES-1:0] tx_map_next;
  place_e                  rx_place_next;
  place_e                  tx_place_next;

  assign force_x32 = o_cfg.force_x32 || peer.x32;

  // crypto settings, counter exchange and their messages
  logic        crypt_send;
  sb_msg_t     crypt_msg;
  logic        crypt_done;
  logic        crypt_fail;
  crypt_fail_e crypt_reason;
  logic        agree_wait;

  assign agree_wait = (o_state == TS_AGREE) && (phase == '0);

  rd2d_train_seq_crypt #(
      .MODULES(MODULES),
      .CRYPTO (CRYPTO),
      .EPOCH_W(EPOCH_W),
      .PHASE_W(PHASE_W)
  ) u_crypt (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state           (o_state),
      .i_phase           (phase),
      .i_epoch           (epoch),
      .i_fresh           (fresh),
      .i_cfg_load        (cfg_load),
      .i_receive         (rx.receive),
      .i_current         (rx.current),
      .i_sb_msg          (i_sb_msg),
      .i_map_in          (&map_rx),
      .i_partner_crypto  (map_payload_rx[0].crypto),
      .i_send_taken      (agree_wait && step.send),
      .i_agreed          (agree_wait && step.next),
      .o_send            (crypt_send),
      .o_send_msg        (crypt_msg),
      .o_done            (crypt_done),
      .o_fail            (crypt_fail),
      .o_fail_reason     (crypt_reason),
      .i_cfg_pending     (i_crypt_cfg_pending),
      .i_match_pending   (i_crypt_match_pending),
      .i_tx_ctr          (i_tx_ctr),
      .i_tx_set          (i_tx_set),
      .i_tx_key_valid    (i_tx_key_valid),
      .i_rx_key_valid    (i_rx_key_valid),
      .i_next_seq        (i_next_seq),
      .i_integrity       (integrity),
      .i_integrity_stream(i_integrity_stream),
      .o_cfg             (o_crypt_cfg),
      .o_match           (o_crypt_match),
      .o_bypass          (o_crypt_bypass),
      .o_set_held        (o_crypt_set_held),
      .o_ev_set_held     (o_crypt_ev_set_held),
      .o_change_valid    (o_crypt_change_valid),
      .o_change_secure   (o_crypt_change_secure),
      .o_change_seq      (o_crypt_change_seq),
      .o_drain           (o_crypt_drain),
      .o_exchange        (o_exchange)
  );

  rd2d_train_seq_steps #(
      .MODULES          (MODULES),
      .CRYPTO           (CRYPTO),
      .EPOCH_W          (EPOCH_W),
      .STEPS            (STEPS),
      .PHASE_W          (PHASE_W),
      .TIMER_W          (TIMER_W),
      .LINK_RESET_CYCLES(LINK_RESET_CYCLES)
  ) u_steps (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ref_pulse     (i_ref_pulse),
      .o_mf_cnt        (o_mf_cnt),
      .i_state         (o_state),
      .i_phase         (phase),
      .i_timer         (timer),
      .i_tx_free       (tx_free),
      .i_epoch         (epoch),
      .i_fresh         (fresh),
      .i_fab_restart   (fab_restart),
      .i_force_x32     (force_x32),
      .i_tx_mode       (o_tx_mode),
      .i_step_rx       (step_rx),
      .i_map_rx        (map_rx),
      .i_echo_rx       (echo_rx),
      .i_map_body      (map_payload_rx),
      .i_echo_body     (echo_payload),
      .i_marker_seen   (marker_seen),
      .i_marker_latency(i_marker_latency),
      .i_cal_req       (o_phy_cal_req),
      .i_phy_cal_done  (i_phy_cal_done),
      .i_phy_ready     (i_phy_ready),
      .i_cal_done      (i_cal_done),
      .i_cal_fail      (i_cal_fail),
      .i_eye_done      (i_eye_done),
      .i_dsk_exclude   (o_dsk_exclude),
      .i_dsk_done      (i_dsk_done),
      .i_dsk_fail      (i_dsk_fail),
      .i_marker_sent   (i_marker_sent),
      .i_crypt_send    (crypt_send),
      .i_crypt_msg     (crypt_msg),
      .i_crypt_done    (crypt_done),
      .i_crypt_fail    (crypt_fail),
      .o_cal_start     (o_cal_start),
      .o_eye_start     (o_eye_start),
      .o_dsk_start     (o_dsk_start),
      .o_credit_load   (o_credit_load),
      .o_resume        (resume),
      .o_rx_map        (rx_map_next),
      .o_rx_place      (rx_place_next),
      .o_tx_map        (tx_map_next),
      .o_tx_place      (tx_place_next),
      .o_cmd           (step)
  );

  // sequencer
  rd2d_train_seq_fsm #(
      .MODULES    (MODULES),
      .EPOCH_W    (EPOCH_W),
      .STEPS      (STEPS),
      .TIMER_W    (TIMER_W),
      .TIMER_SHIFT(TIMER_SHIFT),
      .PHASE_W    (PHASE_W)
  ) u_fsm (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_epoch_rst_n     (i_epoch_rst_n),
      .i_cfg_pending     (i_cfg_pending),
      .i_cfg_seen        (i_cfg_seen),
      .i_sw_retrain      (i_sw_retrain),
      .i_sb_msg_ready    (i_sb_msg_ready),
      .i_sb_up           (i_sb_up),
      .i_sb_partner_new  (i_sb_partner_new),
      .i_phy_cal_done    (i_phy_cal_done),
      .i_cal_fail        (i_cal_fail),
      .i_marker_seen     (i_marker_seen),
      .i_rx              (rx),
      .i_caps_seen_next  (caps_seen_next),
      .i_peer            (peer),
      .i_caps_payload    (caps_payload),
      .i_caps_payload_now(caps_payload_now),
      .i_retrain         (retrain_local),
      .i_retrain_cause   (retrain_cause),
      .i_fab_restart     (fab_restart),
      .i_integrity       (integrity),
      .i_crypt_reason    (crypt_reason),
      .i_step            (step),
      .i_rx_map_next     (rx_map_next),
      .i_tx_map_next     (tx_map_next),
      .i_rx_place_next   (rx_place_next),
      .i_tx_place_next   (tx_place_next),
      .o_training        (training),
      .o_cfg_load        (cfg_load),
      .o_tx_free         (tx_free),
      .o_phase           (phase),
      .o_timer           (timer),
      .o_epoch           (epoch),
      .o_peer_epoch_valid(peer_epoch_valid),
      .o_fresh           (fresh),
      .o_link_reset      (link_reset),
      .o_step_rx         (step_rx),
      .o_map_rx          (map_rx),
      .o_echo_rx         (echo_rx),
      .o_marker_seen     (marker_seen),
      .o_cal_failed      (cal_failed),
      .o_cfg             (o_cfg),
      .o_sb_msg_valid    (o_sb_msg_valid),
      .o_sb_msg          (o_sb_msg),
      .o_phy_rate        (o_phy_rate),
      .o_phy_cal_req     (o_phy_cal_req),
      .o_track_enable    (o_track_enable),
      .o_tx_mode         (o_tx_mode),
      .o_tx_map          (o_tx_map),
      .o_rx_map          (o_rx_map),
      .o_tx_place        (o_tx_place),
      .o_rx_place        (o_rx_place),
      .o_rx_enable       (o_rx_enable),
      .o_marker_req      (o_marker_req),
      .o_state           (o_state),
      .o_ev_retrain      (o_ev_retrain),
      .o_linkup_cycles   (o_linkup_cycles)
  );

  // outputs
  assign o_credit_init = peer.credit;

  for (genvar m = 0; m < MODULES; m++) begin : g_exclude
    assign o_dsk_exclude[m] = i_eye_fail[m] | {LANES{cal_failed[m]}};
  end
  assign o_active = (o_state == TS_ACTIVE);
  assign o_failed = (o_state == TS_FAILED);
  assign o_rate   = rate_e'(o_phy_rate);

  always_comb begin
    o_ll_ctrl = '0;
    // the link layer stays discarded for as long as training has failed, so no
    // stale commit position reaches the fabric side when training restarts
    o_ll_ctrl.link_reset = link_reset || fab_reset || (o_state == TS_FAILED);
    o_ll_ctrl.failed = (o_state == TS_FAILED);
    o_ll_ctrl.active = (o_state == TS_ACTIVE);
    o_ll_ctrl.resume = resume;
  end

  // assertions
`ifndef SYNTHESIS
  a_restart_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_sb_partner_new && i_sb_msg_valid));
  a_msg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sb_msg_valid && !i_sb_msg_ready && i_sb_up |=> o_sb_msg_valid && $stable(
      o_sb_msg
  ));
  // the placement that the widths of one direction imply
  function automatic logic place_fits(input place_e place, input lane_map_t [MODULES-1:0] maps);
    logic [MODULES-1:0] trains;
    for (int m = 0; m < MODULES; m++) begin
      trains[m] = (maps[m].width != WIDTH_NONE);
    end
    if (MODULES == 1) begin
      place_fits = trains[0] && (place == PLACE_SPLIT);
    end else begin
      unique case (place)
        PLACE_SPLIT: place_fits = &trains;
        PLACE_M0: place_fits = trains[0] && !trains[MODULES-1];
        PLACE_M1: place_fits = !trains[0] && trains[MODULES-1];
        default: place_fits = 1'b0;
      endcase
    end
  endfunction

  for (genvar m = 0; m < MODULES; m++) begin : g_cal_check
    a_cal_handshake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_phy_cal_req[m] && !i_phy_cal_done[m] |=> o_phy_cal_req[m] || o_state != TS_PHY_RATE);
  end
  a_active_has_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_active |-> place_fits(
      o_rx_place, o_rx_map
  ) && place_fits(
      o_tx_place, o_tx_map
  ));
  a_resume_not_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ll_ctrl.resume |-> o_ll_ctrl.active && !o_ll_ctrl.link_reset);
  a_flit_mode_when_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_enable |-> o_tx_mode == TXM_FLIT);
  a_fab_down_leaves_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fab_down && o_active |=> !o_active);
  a_deskew_even_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_tx_mode == TXM_DESKEW
  ) |=> !o_mf_cnt[0]);
`endif

endmodule
