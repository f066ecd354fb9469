module rd2d_train_seq_fsm
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned EPOCH_W = TRAIN_EPOCH_W,
    parameter int unsigned STEPS = 5,
    parameter int unsigned TIMER_W = 22,
    parameter int unsigned TIMER_SHIFT = 6,
    parameter int unsigned PHASE_W = 3
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_epoch_rst_n,
    input  link_cfg_t                       i_cfg_pending,
    input  logic                            i_cfg_seen,
    input  logic                            i_sw_retrain,
    input  logic                            i_sb_msg_ready,
    input  logic                            i_sb_up,
    input  logic                            i_sb_partner_new,
    input  logic         [     MODULES-1:0] i_phy_cal_done,
    input  logic         [     MODULES-1:0] i_cal_fail,
    input  logic         [     MODULES-1:0] i_marker_seen,
    input  train_msg_t                      i_rx,
    input  logic                            i_caps_seen_next,
    // the x32 and credit fields are used outside the state machine
    /* verilator lint_off UNUSEDSIGNAL */
    input  peer_caps_t                      i_peer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [SB_PAYLOAD_W-1:0] i_caps_payload,
    input  logic         [SB_PAYLOAD_W-1:0] i_caps_payload_now,
    input  logic                            i_retrain,
    input  logic         [             3:0] i_retrain_cause,
    input  logic                            i_fab_restart,
    input  logic                            i_integrity,
    input  crypt_fail_e                     i_crypt_reason,
    input  step_cmd_t                       i_step,
    input  lane_map_t    [     MODULES-1:0] i_rx_map_next,
    input  lane_map_t    [     MODULES-1:0] i_tx_map_next,
    input  place_e                          i_rx_place_next,
    input  place_e                          i_tx_place_next,
    output logic                            o_training,
    output logic                            o_cfg_load,
    output logic                            o_tx_free,
    output logic         [     PHASE_W-1:0] o_phase,
    output logic         [     TIMER_W-1:0] o_timer,
    output logic         [     EPOCH_W-1:0] o_epoch,
    output logic                            o_peer_epoch_valid,
    output logic                            o_fresh,
    output logic                            o_link_reset,
    output logic         [         STEPS:1] o_step_rx,
    output logic         [     MODULES-1:0] o_map_rx,
    output logic         [     MODULES-1:0] o_echo_rx,
    output logic         [     MODULES-1:0] o_marker_seen,
    output logic         [     MODULES-1:0] o_cal_failed,
    output link_cfg_t                       o_cfg,
    output logic                            o_sb_msg_valid,
    output sb_msg_t                         o_sb_msg,
    output logic         [             1:0] o_phy_rate,
    output logic         [     MODULES-1:0] o_phy_cal_req,
    output logic         [     MODULES-1:0] o_track_enable,
    output tx_mode_e                        o_tx_mode,
    output lane_map_t    [     MODULES-1:0] o_tx_map,
    output lane_map_t    [     MODULES-1:0] o_rx_map,
    output place_e                          o_tx_place,
    output place_e                          o_rx_place,
    output logic                            o_rx_enable,
    output logic         [     MODULES-1:0] o_marker_req,
    output train_state_e                    o_state,
    output logic                            o_ev_retrain,
    output logic         [            31:0] o_linkup_cycles
);

  localparam lane_map_t MAP_DEFAULT = '{width: WIDTH_X64, failed: '0};
  localparam logic BONDED = (MODULES > 1);

  // sequencer state
  train_state_e               state_r;
  logic         [PHASE_W-1:0] phase_r;
  logic         [TIMER_W-1:0] timer_r;
  logic         [        3:0] attempts_r;
  logic                       fresh_r;
  link_cfg_t                  cfg_r;
  logic         [       31:0] linkup_cnt_r;
  logic                       linkup_clear_r;
  logic                       cfg_load_r;
  logic         [       31:0] linkup_cycles_r;
  logic                       ev_retrain_r;

  // capability handshake
  logic         [EPOCH_W-1:0] epoch_r;
  logic                       peer_epoch_valid_r;
  logic                       caps_rx_r;
  logic                       caps_ok_r;
  logic                       caps_resend_r;

  // messages recorded from the partner's current attempt
  logic         [    STEPS:1] step_rx_r;
  logic         [MODULES-1:0] map_rx_r;
  logic         [MODULES-1:0] echo_rx_r;

  // outgoing message and a pending fail
  logic                       tx_valid_r;
  sb_msg_t                    tx_msg_r;
  logic                       fail_pend_r;
  fail_reason_e               fail_reason_r;
  crypt_fail_e                fail_crypt_r;
  logic                       fail_last_r;

  // outputs held in registers
  logic         [        1:0] phy_rate_r;
  logic         [MODULES-1:0] cal_req_r;
  logic         [MODULES-1:0] track_enable_r;
  logic         [MODULES-1:0] cal_failed_r;
  tx_mode_e                   tx_mode_r;
  lane_map_t    [MODULES-1:0] tx_map_r;
  lane_map_t    [MODULES-1:0] rx_map_r;
  place_e                     tx_place_r;
  place_e                     rx_place_r;
  logic                       rx_enable_r;
  logic                       marker_req_r;
  logic         [MODULES-1:0] marker_seen_r;
  logic                       link_reset_r;

  // state groups
  logic                       training;
  logic                       caps_phase;
  logic                       caps_start;
  logic                       timed_out;
  logic         [TIMER_W-1:0] timer_count;
  logic                       tx_free;
  logic                       sb_lost;
  logic         [        3:0] attempts_limit;
  logic                       last_attempt;
  logic                       own_restart;
  logic                       partner_restart;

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
  assign caps_start = (state_r == TS_SB_UP) && i_sb_up && tx_free && !cfg_load_r;

  // From TS_PHY_RATE on every CAPS is a restart of the partner, which is not counted. A
  // restart of the die's own in the same clock is counted as usual and takes precedence.
  assign own_restart = timed_out || sb_lost || (i_sb_partner_new && training)
                    || (training && !caps_phase && i_step.fail);
  assign partner_restart = i_rx.caps && training && !caps_phase && !own_restart;

  // The epoch outlives a link-domain reset, because the sideband may still deliver
  // messages of the abandoned attempt. It restarts with the sideband session.
  always_ff @(posedge i_clk) begin
    if (!i_epoch_rst_n) begin
      epoch_r <= '0;
    end else if (i_rst_n && caps_start) begin
      epoch_r <= epoch_r + 1'b1;
    end
  end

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
      fail_crypt_r       <= CRYPT_FAIL_NONE;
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
            crypt_reason: fail_crypt_r,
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
          if (caps_start) begin
            caps_ok_r     <= caps_rx_r && i_caps_seen_next;
            caps_resend_r <= 1'b0;
            send(SBM_CAPS, i_caps_payload);
            state_r <= TS_CAPS;
          end
        end

        TS_CAPS: begin
          if (caps_resend_r && tx_free) begin
            caps_resend_r <= 1'b0;
            send(SBM_CAPS, i_caps_payload_now);
          end else if (caps_ok_r && !caps_resend_r && tx_free) begin
            if (i_peer.bonded != BONDED) begin
              fail_attempt(FAIL_BUILD);
            end else begin
              tx_idle();
              caps_rx_r  <= 1'b0;
              caps_ok_r  <= 1'b0;
              phy_rate_r <= (i_peer.rate < cfg_r.rate) ? i_peer.rate : cfg_r.rate;
              if (i_peer.fresh) begin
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
          if (i_retrain) begin
            send(SBM_RETRAIN, SB_PAYLOAD_W'(i_retrain_cause));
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
      if (i_rx.receive) begin
        receive();
      end

      // flits from a reset link layer would confuse the partner's replay, so send PRBS
      if (i_fab_restart) begin
        begin_training(1'b0);
        fresh_r      <= 1'b1;
        ev_retrain_r <= 1'b0;
      end

      // integrity failure
      if (i_integrity && state_r != TS_RESET && state_r != TS_FAILED) begin
        begin_training(1'b0);
        fresh_r      <= 1'b1;
        ev_retrain_r <= 1'b0;
      end
    end
  end

  // helpers for the sequencer; each only schedules register updates

  task automatic take_step();
    if (i_step.cal_req_set) begin
      cal_req_r <= '1;
    end
    if (i_step.cal_req_clear) begin
      cal_req_r <= cal_req_r & ~i_phy_cal_done;
    end
    // a module whose clock calibration found no edge is left out of this attempt
    if (i_step.track_enable) begin
      track_enable_r <= ~i_cal_fail;
      cal_failed_r   <= i_cal_fail;
    end
    if (i_step.tx_mode_set) begin
      tx_mode_r <= i_step.tx_mode;
    end
    if (i_step.tx_map_set) begin
      tx_map_r   <= i_tx_map_next;
      tx_place_r <= i_tx_place_next;
    end
    if (i_step.rx_map_set) begin
      rx_map_r   <= i_rx_map_next;
      rx_place_r <= i_rx_place_next;
    end
    if (i_step.link_reset_set) begin
      link_reset_r <= i_step.link_reset;
    end
    if (i_step.rx_enable) begin
      rx_enable_r <= 1'b1;
    end
    if (i_step.marker_req_set) begin
      marker_req_r <= 1'b1;
    end
    if (i_step.marker_req_clear) begin
      marker_req_r <= 1'b0;
    end
    if (i_step.step_clear != '0) begin
      step_rx_r <= step_rx_r & ~i_step.step_clear;
    end
    if (i_step.agreed) begin
      map_rx_r  <= '0;
      echo_rx_r <= '0;
    end
    if (i_step.send) begin
      send(i_step.send_code, i_step.send_payload);
    end
    if (i_step.enter_active) begin
      fresh_r         <= 1'b0;
      attempts_r      <= '0;
      linkup_cycles_r <= linkup_cnt_r;
    end
    if (i_step.fail) begin
      fail_attempt(i_step.fail_reason);
    end else if (i_step.go) begin
      go(i_step.go_state);
    end else if (i_step.next) begin
      next_phase(i_step.next_phase);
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
      fail_crypt_r  <= CRYPT_FAIL_NONE;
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

  // the partner's restarts are bounded by its own count, so the die keeps its count
  task automatic restart_for_partner();
    clear_attempt();
    tx_idle();
    go(TS_SB_UP);
  endtask

  task automatic fail_attempt(input fail_reason_e reason);
    if (!last_attempt) begin
      fail_pend_r   <= 1'b1;
      fail_reason_r <= reason;
      fail_crypt_r  <= (reason == FAIL_CRYPTO) ? i_crypt_reason : CRYPT_FAIL_NONE;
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
    caps_ok_r <= (state_r == TS_CAPS) && i_rx.caps_seen_now;
  endtask

  task automatic receive();
    if (i_rx.caps) begin
      if (caps_phase) begin
        if (i_rx.caps_new) begin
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
      end else if (partner_restart) begin
        restart_for_partner();
        take_caps();
      end else if (training && !last_attempt) begin
        take_caps();
      end
      peer_epoch_valid_r <= 1'b1;
    end else if (i_rx.fail) begin
      if (i_rx.fail_final) begin
        // a die still waiting for its settings has not trained, so it starts as usual
        if (state_r != TS_FAILED && state_r != TS_RESET) begin
          enter_failed(1'b0);
        end
      end else if (i_rx.current && state_r == TS_ACTIVE) begin
        begin_training(1'b1);
      end else if (i_rx.current && training) begin
        restart_attempt();
      end
    end else if (i_rx.retrain) begin
      if (state_r == TS_ACTIVE) begin
        begin_training(1'b1);
        ev_retrain_r <= 1'b1;
      end
    end else if (i_rx.step) begin
      step_rx_r[i_rx.step_index] <= 1'b1;
    end else if (i_rx.map) begin
      map_rx_r[0] <= 1'b1;
    end else if (i_rx.echo) begin
      echo_rx_r[0] <= 1'b1;
    end else if (i_rx.map1) begin
      map_rx_r[MODULES-1] <= 1'b1;
    end else if (i_rx.echo1) begin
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
  assign o_marker_req = {MODULES{marker_req_r}};
  assign o_state = state_r;
  assign o_ev_retrain = ev_retrain_r;
  assign o_linkup_cycles = linkup_cycles_r;

  // to the message, restart and step units
  assign o_training = training;
  assign o_cfg_load = cfg_load_r;
  assign o_tx_free = tx_free;
  assign o_phase = phase_r;
  assign o_timer = timer_r;
  assign o_epoch = epoch_r;
  assign o_peer_epoch_valid = peer_epoch_valid_r;
  assign o_fresh = fresh_r;
  assign o_link_reset = link_reset_r;
  assign o_step_rx = step_rx_r;
  assign o_map_rx = map_rx_r;
  assign o_echo_rx = echo_rx_r;
  assign o_marker_seen = marker_seen_r;
  assign o_cal_failed = cal_failed_r;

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
`endif

endmodule
