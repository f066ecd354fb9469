module rd2d_train_seq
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
    output logic         [       31:0]            o_linkup_cycles
);

  localparam int unsigned EPOCH_W = TRAIN_EPOCH_W;
  localparam int unsigned STEPS = 5;
  localparam int unsigned TIMER_W = 22;
  localparam int unsigned TIMER_SHIFT = 6;
  localparam int unsigned LINK_RESET_CYCLES = 16;
  localparam int unsigned PHASE_W = 3;

  localparam lane_map_t MAP_DEFAULT = '{width: WIDTH_X64, failed: '0};
  localparam logic BONDED = (MODULES > 1);

  // sequencer state
  train_state_e                    state_r;
  logic         [     PHASE_W-1:0] phase_r;
  logic         [     TIMER_W-1:0] timer_r;
  logic         [             3:0] attempts_r;
  logic                            fresh_r;
  link_cfg_t                       cfg_r;
  logic         [            31:0] linkup_cnt_r;
  logic                            linkup_clear_r;
  logic                            cfg_load_r;
  logic         [            31:0] linkup_cycles_r;
  logic                            ev_retrain_r;

  // capability handshake
  logic         [     EPOCH_W-1:0] epoch_r;
  logic                            peer_epoch_valid_r;
  logic                            caps_rx_r;
  logic                            caps_ok_r;
  logic                            caps_resend_r;

  // messages recorded from the partner's current attempt
  logic         [         STEPS:1] step_rx_r;
  logic         [     MODULES-1:0] map_rx_r;
  logic         [     MODULES-1:0] echo_rx_r;

  // outgoing message and a pending fail
  logic                            tx_valid_r;
  sb_msg_t                         tx_msg_r;
  logic                            fail_pend_r;
  fail_reason_e                    fail_reason_r;
  logic                            fail_last_r;

  // outputs held in registers
  logic         [             1:0] phy_rate_r;
  logic         [     MODULES-1:0] cal_req_r;
  logic         [     MODULES-1:0] track_enable_r;
  logic         [     MODULES-1:0] cal_failed_r;
  tx_mode_e                        tx_mode_r;
  lane_map_t    [     MODULES-1:0] tx_map_r;
  lane_map_t    [     MODULES-1:0] rx_map_r;
  place_e                          tx_place_r;
  place_e                          rx_place_r;
  logic                            rx_enable_r;
  logic                            marker_req_r;
  logic         [     MODULES-1:0] marker_seen_r;
  logic                            link_reset_r;

  // message handling
  train_msg_t                      rx;
  logic                            caps_seen_next;
  peer_caps_t                      peer;
  logic         [SB_PAYLOAD_W-1:0] caps_payload;
  logic         [SB_PAYLOAD_W-1:0] caps_payload_now;
  logic         [             3:0] attempts_limit;
  logic                            last_attempt;

  // maps and echoes from the partner
  map_body_t    [     MODULES-1:0] map_payload_rx;
  map_body_t    [     MODULES-1:0] echo_payload;

  rd2d_train_seq_msg #(
      .MODULES(MODULES),
      .EPOCH_W(EPOCH_W),
      .STEPS  (STEPS)
  ) u_msg (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sb_msg_valid    (i_sb_msg_valid),
      .i_sb_msg          (i_sb_msg),
      .i_state           (state_r),
      .i_last_attempt    (last_attempt),
      .i_peer_epoch_valid(peer_epoch_valid_r),
      .i_epoch           (epoch_r),
      .i_fresh           (fresh_r),
      .i_rate            (cfg_r.rate),
      .i_force_x32       (cfg_r.force_x32),
      .o_rx              (rx),
      .o_caps_seen_next  (caps_seen_next),
      .o_peer            (peer),
      .o_map_payload     (map_payload_rx),
      .o_echo_payload    (echo_payload),
      .o_caps_payload    (caps_payload),
      .o_caps_payload_now(caps_payload_now)
  );

  assign o_sb_msg_ready = 1'b1;

  // state groups
  logic training;
  logic caps_phase;
  logic timed_out;
  logic [TIMER_W-1:0] timer_count;
  logic tx_free;
  logic retrain_local;
  logic [3:0] retrain_cause;
  logic sb_lost;
  logic fab_restart;

  assign training = (state_r != TS_RESET) && (state_r != TS_ACTIVE) && (state_r != TS_FAILED);
  assign caps_phase = (state_r == TS_SB_UP) || (state_r == TS_CAPS);
  // a step timeout of zero disables the timeouts
  assign timed_out = training && (cfg_r.step_timeout != '0)
                  && (timer_r[TIMER_W-1:TIMER_SHIFT] >= cfg_r.step_timeout);
  assign tx_free = !tx_valid_r && !fail_pend_r;
  assign timer_count = (timer_r != '1) ? timer_r + 1'b1 : timer_r;

  // Zero attempts behaves as one. The settings are taken a clock after training
  // starts, so a restart in that clock is counted against the new limit.
  assign attempts_limit = cfg_load_r ? i_cfg_pending.attempts : cfg_r.attempts;
  assign last_attempt = ({1'b0, attempts_r} + 5'd1) >= {1'b0, attempts_limit};
  assign sb_lost = training && (state_r != TS_SB_UP) && !i_sb_up;

  // retrain causes and fabric resets
  logic fab_reset;

  rd2d_train_seq_restart #(
      .MODULES          (MODULES),
      .LINK_RESET_CYCLES(LINK_RESET_CYCLES)
  ) u_restart (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_state        (state_r),
      .i_phase        (phase_r),
      .i_training     (training),
      .i_fresh        (fresh_r),
      .i_tx_free      (tx_free),
      .i_link_reset   (link_reset_r),
      .i_sw_retrain   (i_sw_retrain),
      .i_rate_change  (i_cfg_pending.rate != cfg_r.rate),
      .i_retry_retrain(i_retry_retrain),
      .i_drift_retrain(i_drift_retrain),
      .i_fab_down     (i_fab_down),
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

  assign force_x32 = cfg_r.force_x32 || peer.x32;

  rd2d_train_seq_steps #(
      .MODULES          (MODULES),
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
      .i_state         (state_r),
      .i_phase         (phase_r),
      .i_timer         (timer_r),
      .i_tx_free       (tx_free),
      .i_epoch         (epoch_r),
      .i_fresh         (fresh_r),
      .i_fab_restart   (fab_restart),
      .i_force_x32     (force_x32),
      .i_tx_mode       (tx_mode_r),
      .i_step_rx       (step_rx_r),
      .i_map_rx        (map_rx_r),
      .i_echo_rx       (echo_rx_r),
      .i_map_body      (map_payload_rx),
      .i_echo_body     (echo_payload),
      .i_marker_seen   (marker_seen_r),
      .i_marker_latency(i_marker_latency),
      .i_cal_req       (cal_req_r),
      .i_phy_cal_done  (i_phy_cal_done),
      .i_phy_ready     (i_phy_ready),
      .i_cal_done      (i_cal_done),
      .i_cal_fail      (i_cal_fail),
      .i_eye_done      (i_eye_done),
      .i_dsk_exclude   (o_dsk_exclude),
      .i_dsk_done      (i_dsk_done),
      .i_dsk_fail      (i_dsk_fail),
      .i_marker_sent   (i_marker_sent),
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r            <= TS_RESET;
      phase_r            <= '0;
      timer_r            <= '0;
      attempts_r         <= '0;
      fresh_r            <= 1'b1;
      cfg_r              <= LINK_CFG_DEFAULT;
      linkup_cnt_r       <= '0;
      linkup_clear_r     <= 1'b0;
      cfg_load_r         <= 1'b0;
      linkup_cycles_r    <= '0;
      ev_retrain_r       <= 1'b0;
      epoch_r            <= '0;
      peer_epoch_valid_r <= 1'b0;
      caps_rx_r          <= 1'b0;
      caps_ok_r          <= 1'b0;
      caps_resend_r      <= 1'b0;
      step_rx_r          <= '0;
      map_rx_r           <= '0;
      echo_rx_r          <= '0;
      tx_valid_r         <= 1'b0;
      tx_msg_r           <= '0;
      fail_pend_r        <= 1'b0;
      fail_reason_r      <= FAIL_NONE;
      fail_last_r        <= 1'b0;
      phy_rate_r         <= RATE_17G07;
      cal_req_r          <= '0;
      track_enable_r     <= '0;
      cal_failed_r       <= '0;
      tx_mode_r          <= TXM_PRBS;
      tx_map_r           <= {MODULES{MAP_DEFAULT}};
      rx_map_r           <= {MODULES{MAP_DEFAULT}};
      tx_place_r         <= PLACE_SPLIT;
      rx_place_r         <= PLACE_SPLIT;
      rx_enable_r        <= 1'b0;
      marker_req_r       <= 1'b0;
      marker_seen_r      <= '0;
      link_reset_r       <= 1'b0;
    end else begin
      ev_retrain_r   <= 1'b0;
      linkup_clear_r <= 1'b0;
      cfg_load_r     <= 1'b0;

      if (training) begin
        timer_r <= timer_count;
      end

      // Training starts a clock before its settings are taken and its link-up count
      // restarts, to keep the message decode off the enables of these wide registers.
      // The count restarts at 1 to make up for that clock.
      if (linkup_clear_r) begin
        linkup_cnt_r <= 32'd1;
      end else if (linkup_cnt_r != '1) begin
        linkup_cnt_r <= linkup_cnt_r + 1'b1;
      end
      if (cfg_load_r) begin
        cfg_r <= i_cfg_pending;
      end

      // outgoing message handshake; a message still waiting when the sideband drops is void
      if (tx_valid_r && (i_sb_msg_ready || !i_sb_up)) begin
        tx_valid_r <= 1'b0;
      end else if (!tx_valid_r && fail_pend_r) begin
        tx_valid_r <= 1'b1;
        tx_msg_r.code <= SBM_FAIL;
        tx_msg_r.payload <= fail_payload_t'{
            epoch: epoch_r,
            unused: '0,
            last: fail_last_r,
            reason: fail_reason_r
        };
        fail_pend_r <= 1'b0;
      end

      if (rx_enable_r) begin
        marker_seen_r <= marker_seen_r | i_marker_seen;
      end

      // main sequence
      unique case (state_r)
        // the settings mirror reaches the link domain a few sideband clocks after reset
        TS_RESET: begin
          if (i_cfg_seen) begin
            begin_training(1'b0);
          end
        end

        // The capabilities carry the settings, so they wait for them. The timer runs on
        // into TS_CAPS, so both states together get one step timeout per attempt.
        TS_SB_UP: begin
          if (i_sb_up && tx_free && !cfg_load_r) begin
            epoch_r       <= epoch_r + 1'b1;
            caps_ok_r     <= caps_rx_r && caps_seen_next;
            caps_resend_r <= 1'b0;
            send(SBM_CAPS, caps_payload);
            state_r <= TS_CAPS;
          end
        end

        TS_CAPS: begin
          if (caps_resend_r && tx_free) begin
            caps_resend_r <= 1'b0;
            send(SBM_CAPS, caps_payload_now);
          end else if (caps_ok_r && !caps_resend_r && tx_free) begin
            if (peer.bonded != BONDED) begin
              fail_attempt(FAIL_BUILD);
            end else begin
              tx_idle();
              caps_rx_r  <= 1'b0;
              caps_ok_r  <= 1'b0;
              phy_rate_r <= (peer.rate < cfg_r.rate) ? peer.rate : cfg_r.rate;
              if (peer.fresh) begin
                fresh_r <= 1'b1;
              end
              go(TS_PHY_RATE);
            end
          end
        end

        TS_PHY_RATE, TS_CLK_CAL, TS_EYE, TS_DESKEW, TS_REPAIR, TS_AGREE, TS_LL_INIT, TS_MARKER: begin
          take_step();
        end

        TS_ACTIVE: begin
          if (retrain_local) begin
            send(SBM_RETRAIN, SB_PAYLOAD_W'(retrain_cause));
            begin_training(1'b1);
            ev_retrain_r <= 1'b1;
          end
        end

        TS_FAILED: begin
          if (i_sw_retrain) begin
            begin_training(1'b0);
          end
        end

        default: begin
          begin_training(1'b0);
        end
      endcase

      // waits that run out and a sideband that drops
      if (timed_out) begin
        fail_attempt(FAIL_TIMEOUT);
      end else if (sb_lost) begin
        if (state_r == TS_CAPS) begin
          back_to_sb_up();
        end else begin
          restart_attempt();
        end
      end

      // partner's sideband restarted; what it sent before is void
      if (i_sb_partner_new) begin
        peer_epoch_valid_r <= 1'b0;
        if (caps_phase) begin
          // a timeout has already restarted the attempt
          if (!timed_out) begin
            back_to_sb_up();
          end
        end else if (training) begin
          restart_attempt();
        end
      end
      if (rx.receive) begin
        receive();
      end

      // flits from a reset link layer would confuse the partner's replay, so send PRBS
      if (fab_restart) begin
        begin_training(1'b0);
        fresh_r      <= 1'b1;
        ev_retrain_r <= 1'b0;
      end
    end
  end

  // helpers for the sequencer; each only schedules register updates

  task automatic take_step();
    if (step.cal_req_set) begin
      cal_req_r <= '1;
    end
    if (step.cal_req_clear) begin
      cal_req_r <= cal_req_r & ~i_phy_cal_done;
    end
    // a module whose clock calibration found no edge is left out of this attempt
    if (step.track_enable) begin
      track_enable_r <= ~i_cal_fail;
      cal_failed_r   <= i_cal_fail;
    end
    if (step.tx_mode_set) begin
      tx_mode_r <= step.tx_mode;
    end
    if (step.tx_map_set) begin
      tx_map_r   <= tx_map_next;
      tx_place_r <= tx_place_next;
    end
    if (step.rx_map_set) begin
      rx_map_r   <= rx_map_next;
      rx_place_r <= rx_place_next;
    end
    if (step.link_reset_set) begin
      link_reset_r <= step.link_reset;
    end
    if (step.rx_enable) begin
      rx_enable_r <= 1'b1;
    end
    if (step.marker_req_set) begin
      marker_req_r <= 1'b1;
    end
    if (step.marker_req_clear) begin
      marker_req_r <= 1'b0;
    end
    if (step.step_clear != '0) begin
      step_rx_r <= step_rx_r & ~step.step_clear;
    end
    if (step.agreed) begin
      map_rx_r  <= '0;
      echo_rx_r <= '0;
    end
    if (step.send) begin
      send(step.send_code, step.send_payload);
    end
    if (step.enter_active) begin
      fresh_r         <= 1'b0;
      attempts_r      <= '0;
      linkup_cycles_r <= linkup_cnt_r;
    end
    if (step.fail) begin
      fail_attempt(step.fail_reason);
    end else if (step.go) begin
      go(step.go_state);
    end else if (step.next) begin
      next_phase(step.next_phase);
    end
  endtask

  task automatic send(input logic [SB_CODE_W-1:0] code, input logic [SB_PAYLOAD_W-1:0] payload);
    tx_valid_r       <= 1'b1;
    tx_msg_r.code    <= code;
    tx_msg_r.payload <= payload;
  endtask

  task automatic next_phase(input logic [PHASE_W-1:0] phase);
    phase_r <= phase;
    timer_r <= '0;
  endtask

  task automatic go(input train_state_e state);
    state_r <= state;
    phase_r <= '0;
    timer_r <= '0;
  endtask

  task automatic clear_recorded();
    caps_rx_r     <= 1'b0;
    caps_ok_r     <= 1'b0;
    caps_resend_r <= 1'b0;
    step_rx_r     <= '0;
    map_rx_r      <= '0;
    echo_rx_r     <= '0;
  endtask

  task automatic clear_attempt();
    clear_recorded();
    cal_req_r      <= '0;
    track_enable_r <= '0;
    cal_failed_r   <= '0;
    rx_map_r       <= {MODULES{MAP_DEFAULT}};
    rx_place_r     <= PLACE_SPLIT;
    rx_enable_r    <= 1'b0;
    marker_req_r   <= 1'b0;
    marker_seen_r  <= '0;
    link_reset_r   <= 1'b0;
  endtask

  task automatic tx_idle();
    tx_mode_r  <= TXM_PRBS;
    tx_map_r   <= {MODULES{MAP_DEFAULT}};
    tx_place_r <= PLACE_SPLIT;
  endtask

  // The attempt's timer keeps running back in TS_SB_UP, also over a move to
  // TS_PHY_RATE made earlier in the same clock, so that a partner that keeps
  // restarting cannot hold the die in the capabilities exchange.
  task automatic back_to_sb_up();
    clear_recorded();
    state_r <= TS_SB_UP;
    phase_r <= '0;
    timer_r <= timer_count;
  endtask

  task automatic enter_failed(input logic tell_partner);
    clear_attempt();
    tx_idle();
    fresh_r <= 1'b1;
    if (tell_partner) begin
      fail_pend_r   <= 1'b1;
      fail_reason_r <= FAIL_NONE;
      fail_last_r   <= 1'b1;
    end
    go(TS_FAILED);
  endtask

  // what the partner sent for the abandoned attempt is stale until its next CAPS
  task automatic restart_attempt();
    clear_attempt();
    tx_idle();
    peer_epoch_valid_r <= 1'b0;
    if (last_attempt) begin
      enter_failed(1'b1);
    end else begin
      attempts_r <= attempts_r + 1'b1;
      go(TS_SB_UP);
    end
  endtask

  task automatic fail_attempt(input fail_reason_e reason);
    if (!last_attempt) begin
      fail_pend_r   <= 1'b1;
      fail_reason_r <= reason;
      fail_last_r   <= 1'b0;
    end
    restart_attempt();
  endtask

  // a retrain keeps sending idle flits on the old map until the partner has left ACTIVE
  task automatic begin_training(input logic retrain);
    clear_attempt();
    peer_epoch_valid_r <= 1'b0;
    if (!retrain) begin
      tx_idle();
    end
    attempts_r <= '0;
    cfg_load_r <= 1'b1;
    if (state_r != TS_RESET) begin
      linkup_clear_r <= 1'b1;
    end
    go(TS_SB_UP);
  endtask

  task automatic take_caps();
    caps_rx_r <= 1'b1;
    caps_ok_r <= (state_r == TS_CAPS) && rx.caps_seen_now;
  endtask

  task automatic receive();
    if (rx.caps) begin
      if (caps_phase) begin
        if (rx.caps_new) begin
          clear_recorded();
          caps_resend_r <= (state_r == TS_CAPS);
        end
        take_caps();
      end else if (state_r == TS_ACTIVE) begin
        begin_training(1'b1);
        take_caps();
      end else if (state_r == TS_FAILED) begin
        begin_training(1'b0);
        take_caps();
      end else if (rx.caps_new && training) begin
        restart_attempt();
        if (!last_attempt) begin
          take_caps();
        end
      end
      peer_epoch_valid_r <= 1'b1;
    end else if (rx.fail) begin
      if (rx.fail_final) begin
        // a die still waiting for its settings has not trained, so it starts as usual
        if (state_r != TS_FAILED && state_r != TS_RESET) begin
          enter_failed(1'b0);
        end
      end else if (rx.current && state_r == TS_ACTIVE) begin
        begin_training(1'b1);
      end else if (rx.current && training) begin
        restart_attempt();
      end
    end else if (rx.retrain) begin
      if (state_r == TS_ACTIVE) begin
        begin_training(1'b1);
        ev_retrain_r <= 1'b1;
      end
    end else if (rx.step) begin
      step_rx_r[rx.step_index] <= 1'b1;
    end else if (rx.map) begin
      map_rx_r[0] <= 1'b1;
    end else if (rx.echo) begin
      echo_rx_r[0] <= 1'b1;
    end else if (rx.map1) begin
      map_rx_r[MODULES-1] <= 1'b1;
    end else if (rx.echo1) begin
      echo_rx_r[MODULES-1] <= 1'b1;
    end
  endtask

  // outputs
  assign o_cfg = cfg_r;
  assign o_sb_msg_valid = tx_valid_r;
  assign o_sb_msg = tx_msg_r;
  assign o_phy_rate = phy_rate_r;
  assign o_phy_cal_req = cal_req_r;
  assign o_track_enable = track_enable_r;
  assign o_tx_mode = tx_mode_r;
  assign o_tx_map = tx_map_r;
  assign o_rx_map = rx_map_r;
  assign o_tx_place = tx_place_r;
  assign o_rx_place = rx_place_r;
  assign o_rx_enable = rx_enable_r;
  assign o_credit_init = peer.credit;
  assign o_marker_req = {MODULES{marker_req_r}};

  for (genvar m = 0; m < MODULES; m++) begin : g_exclude
    assign o_dsk_exclude[m] = i_eye_fail[m] | {LANES{cal_failed_r[m]}};
  end
  assign o_state = state_r;
  assign o_active = (state_r == TS_ACTIVE);
  assign o_failed = (state_r == TS_FAILED);
  assign o_rate = rate_e'(phy_rate_r);
  assign o_ev_retrain = ev_retrain_r;
  assign o_linkup_cycles = linkup_cycles_r;

  always_comb begin
    o_ll_ctrl = '0;
    // the link layer stays discarded for as long as training has failed, so no
    // stale commit position reaches the fabric side when training restarts
    o_ll_ctrl.link_reset = link_reset_r || fab_reset || (state_r == TS_FAILED);
    o_ll_ctrl.failed = (state_r == TS_FAILED);
    o_ll_ctrl.active = (state_r == TS_ACTIVE);
    o_ll_ctrl.resume = resume;
  end

  // assertions
`ifndef SYNTHESIS
  function automatic logic legal_step(input train_state_e from, input train_state_e to);
    unique case (from)
      TS_RESET: legal_step = (to == TS_SB_UP);
      TS_SB_UP: legal_step = (to == TS_CAPS) || (to == TS_FAILED);
      TS_CAPS: legal_step = (to == TS_PHY_RATE) || (to == TS_SB_UP) || (to == TS_FAILED);
      TS_PHY_RATE: legal_step = (to == TS_CLK_CAL) || (to == TS_SB_UP) || (to == TS_FAILED);
      TS_CLK_CAL: legal_step = (to == TS_EYE) || (to == TS_SB_UP) || (to == TS_FAILED);
      TS_EYE: legal_step = (to == TS_DESKEW) || (to == TS_SB_UP) || (to == TS_FAILED);
      TS_DESKEW: legal_step = (to == TS_REPAIR) || (to == TS_SB_UP) || (to == TS_FAILED);
      TS_REPAIR: legal_step = (to == TS_AGREE) || (to == TS_SB_UP) || (to == TS_FAILED);
      TS_AGREE: legal_step = (to == TS_LL_INIT) || (to == TS_SB_UP) || (to == TS_FAILED);
      TS_LL_INIT: legal_step = (to == TS_MARKER) || (to == TS_SB_UP) || (to == TS_FAILED);
      TS_MARKER: legal_step = (to == TS_ACTIVE) || (to == TS_SB_UP) || (to == TS_FAILED);
      TS_ACTIVE: legal_step = (to == TS_SB_UP) || (to == TS_FAILED);
      TS_FAILED: legal_step = (to == TS_SB_UP);
      default: legal_step = 1'b0;
    endcase
  endfunction

  a_legal_transition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != $past(
      state_r
  ) |-> legal_step(
      $past(state_r), state_r
  ));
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
      o_phy_cal_req[m] && !i_phy_cal_done[m] |=> o_phy_cal_req[m] || state_r != TS_PHY_RATE);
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
