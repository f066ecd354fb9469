module rd2d_train_seq_steps
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned CRYPTO = 0,
    parameter int unsigned EPOCH_W = TRAIN_EPOCH_W,
    parameter int unsigned STEPS = 5,
    parameter int unsigned PHASE_W = 3,
    parameter int unsigned TIMER_W = 22,
    parameter int unsigned LINK_RESET_CYCLES = 16
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_ref_pulse,
    output logic         [   MF_W-1:0]            o_mf_cnt,
    input  train_state_e                          i_state,
    input  logic         [PHASE_W-1:0]            i_phase,
    input  logic         [TIMER_W-1:0]            i_timer,
    input  logic                                  i_tx_free,
    input  logic         [EPOCH_W-1:0]            i_epoch,
    input  logic                                  i_fresh,
    input  logic                                  i_fab_restart,
    input  logic                                  i_force_x32,
    input  tx_mode_e                              i_tx_mode,
    input  logic         [    STEPS:1]            i_step_rx,
    input  logic         [MODULES-1:0]            i_map_rx,
    input  logic         [MODULES-1:0]            i_echo_rx,
    input  map_body_t    [MODULES-1:0]            i_map_body,
    input  map_body_t    [MODULES-1:0]            i_echo_body,
    input  logic         [MODULES-1:0]            i_marker_seen,
    input  logic         [MODULES-1:0][ MF_W-1:0] i_marker_latency,
    input  logic         [MODULES-1:0]            i_cal_req,
    input  logic         [MODULES-1:0]            i_phy_cal_done,
    input  logic         [MODULES-1:0]            i_phy_ready,
    input  logic         [MODULES-1:0]            i_cal_done,
    input  logic         [MODULES-1:0]            i_cal_fail,
    input  logic         [MODULES-1:0]            i_eye_done,
    input  logic         [MODULES-1:0][LANES-1:0] i_dsk_exclude,
    input  logic                                  i_dsk_done,
    input  logic         [MODULES-1:0][LANES-1:0] i_dsk_fail,
    input  logic         [MODULES-1:0]            i_marker_sent,
    input  logic                                  i_crypt_send,
    input  sb_msg_t                               i_crypt_msg,
    input  logic                                  i_crypt_done,
    input  logic                                  i_crypt_fail,
    output logic         [MODULES-1:0]            o_cal_start,
    output logic         [MODULES-1:0]            o_eye_start,
    output logic                                  o_dsk_start,
    output logic                                  o_credit_load,
    output logic                                  o_resume,
    output lane_map_t    [MODULES-1:0]            o_rx_map,
    output place_e                                o_rx_place,
    output lane_map_t    [MODULES-1:0]            o_tx_map,
    output place_e                                o_tx_place,
    output step_cmd_t                             o_cmd
);

  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned START_HOLDOFF = 4;

  // multiframe counter
  logic deskew_go;
  logic realign;

  // a new link clock is set up in TS_PHY_RATE
  assign realign = (i_state == TS_PHY_RATE);

  rd2d_train_seq_mf #(
      .MODULES(MODULES)
  ) u_mf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ref_pulse(i_ref_pulse),
      .i_realign  (realign),
      .o_mf_cnt   (o_mf_cnt),
      .o_deskew_go(deskew_go)
  );

  // held done pulses
  // A done pulse lasts one cycle and can come while the step still waits for
  // i_tx_free, the holdoff or the other module, so it is held until the next start
  // or the end of the step. The marker sent pulses of the stacks are held the same way.
  logic [MODULES-1:0] cal_done_seen_r;
  logic [MODULES-1:0] eye_done_seen_r;
  logic               dsk_done_seen_r;
  logic [MODULES-1:0] marker_sent_seen_r;
  logic               cal_done;
  logic               eye_done;
  logic               dsk_done;
  logic               marker_sent;
  logic               marker_wait;

  assign marker_wait = (i_state == TS_MARKER) && (i_phase == 3'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_done_seen_r    <= '0;
      eye_done_seen_r    <= '0;
      dsk_done_seen_r    <= 1'b0;
      marker_sent_seen_r <= '0;
    end else begin
      if (i_state != TS_CLK_CAL || (|o_cal_start)) begin
        cal_done_seen_r <= '0;
      end else begin
        cal_done_seen_r <= cal_done_seen_r | i_cal_done;
      end

      if (i_state != TS_EYE || (|o_eye_start)) begin
        eye_done_seen_r <= '0;
      end else begin
        eye_done_seen_r <= eye_done_seen_r | i_eye_done;
      end

      if (i_state != TS_DESKEW || o_dsk_start) begin
        dsk_done_seen_r <= 1'b0;
      end else if (i_dsk_done) begin
        dsk_done_seen_r <= 1'b1;
      end

      if (!marker_wait) begin
        marker_sent_seen_r <= '0;
      end else begin
        marker_sent_seen_r <= marker_sent_seen_r | i_marker_sent;
      end
    end
  end

  assign cal_done = &(cal_done_seen_r | i_cal_done);
  assign eye_done = &(eye_done_seen_r | i_eye_done);
  assign dsk_done = dsk_done_seen_r || i_dsk_done;
  assign marker_sent = &(marker_sent_seen_r | i_marker_sent);

  // The bonded build sends its two maps, and later its two echoes, one after the
  // other within one phase, so that an attempt keeps the waits of the x64 build.
  logic second_r;
  logic second_due;

  assign second_due = (MODULES > 1) && second_r;

  // lane repair decision and map messages
  // A module left out of the deskew has every lane failed, so its map has no width.
  logic                    map_load;
  logic                    map_scan;
  logic                    scan_done;
  logic                    trains;
  map_body_t [MODULES-1:0] map_sent;
  logic                    partner_ok;
  logic                    echo_ok;

  assign map_load = (i_state == TS_DESKEW) && (i_phase != '0)
                 && (i_timer >= TIMER_W'(START_HOLDOFF)) && dsk_done;
  assign map_scan = (i_state == TS_REPAIR) && (i_phase == '0);

  rd2d_train_seq_maps #(
      .MODULES(MODULES),
      .CRYPTO (CRYPTO)
  ) u_maps (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (map_load),
      .i_failed     (i_dsk_exclude | i_dsk_fail),
      .i_scan       (map_scan),
      .o_scan_done  (scan_done),
      .i_force_x32  (i_force_x32),
      .o_trains     (trains),
      .i_rx_set     (o_cmd.rx_map_set),
      .o_rx_map     (o_rx_map),
      .o_rx_place   (o_rx_place),
      .o_map_sent   (map_sent),
      .i_partner_map(i_map_body),
      .o_tx_map     (o_tx_map),
      .o_tx_place   (o_tx_place),
      .o_partner_ok (partner_ok),
      .i_echo       (i_echo_body),
      .o_echo_ok    (echo_ok)
  );

  // step decisions
  step_cmd_t cmd;

  // Clock calibration that finds no edge fails the x64 attempt with its own reason. In
  // the bonded build it fails only with both modules, and then no module can train.
  localparam fail_reason_e CAL_FAIL_REASON = (MODULES > 1) ? FAIL_LANE_MAP : FAIL_CLK_CAL;

  logic marker_equal;

  function automatic logic [SB_PAYLOAD_W-1:0] step_payload(input logic [STEP_W-1:0] step);
    step_payload = step_payload_t'{epoch: i_epoch, unused: '0, step: step};
  endfunction

  function automatic logic [SB_PAYLOAD_W-1:0] map_message(input map_body_t body);
    map_message = {i_epoch, body};
  endfunction

  // An x32 flit reaches the check pipeline with its second half, a clock after an x64 flit
  // launched beside it. With one stack on each module, the D of a stack on an x32 module is
  // therefore taken one lower before the stacks are compared. Stacks that share a module run
  // at one width and are compared as measured.
  logic [MODULES-1:0][MF_W-1:0] module_latency;

  always_comb begin
    for (int s = 0; s < MODULES; s++) begin
      module_latency[s] = i_marker_latency[s];
      if (o_rx_place == PLACE_SPLIT && o_rx_map[s].width inside {WIDTH_X32_LO, WIDTH_X32_HI}) begin
        module_latency[s] = i_marker_latency[s] - 1'b1;
      end
    end
  end

  always_comb begin
    marker_equal = 1'b1;
    for (int s = 1; s < MODULES; s++) begin
      if (module_latency[s] != module_latency[0]) begin
        marker_equal = 1'b0;
      end
    end
  end

  always_comb begin
    cmd = '0;
    cmd.go_state = TS_RESET;
    cmd.tx_mode = TXM_PRBS;

    unique case (i_state)
      TS_PHY_RATE: begin
        unique case (i_phase)
          3'd0: begin
            if (i_timer == TIMER_W'(SETTLE_CYCLES)) begin
              cmd.cal_req_set = 1'b1;
              cmd.next = 1'b1;
              cmd.next_phase = 3'd1;
            end
          end
          3'd1: begin
            // each request falls with its own done
            if (|(i_cal_req & i_phy_cal_done)) begin
              cmd.cal_req_clear = 1'b1;
            end
            if ((i_cal_req & ~i_phy_cal_done) == '0) begin
              cmd.next = 1'b1;
              cmd.next_phase = 3'd2;
            end
          end
          3'd2: begin
            if (i_phy_cal_done == '0 && (&i_phy_ready) && i_tx_free) begin
              cmd.send = 1'b1;
              cmd.send_code = SBM_STEP;
              cmd.send_payload = step_payload(3'd1);
              cmd.next = 1'b1;
              cmd.next_phase = 3'd3;
            end
          end
          default: begin
            if (i_step_rx[1]) begin
              cmd.step_clear[1] = 1'b1;
              cmd.go = 1'b1;
              cmd.go_state = TS_CLK_CAL;
            end
          end
        endcase
      end

      TS_CLK_CAL: begin
        if (i_timer >= TIMER_W'(START_HOLDOFF)) begin
          if (&i_cal_fail) begin
            cmd.fail = 1'b1;
            cmd.fail_reason = CAL_FAIL_REASON;
          end else if (cal_done) begin
            cmd.track_enable = 1'b1;
            cmd.go = 1'b1;
            cmd.go_state = TS_EYE;
          end
        end
      end

      TS_EYE: begin
        unique case (i_phase)
          3'd0: begin
            if (i_timer >= TIMER_W'(START_HOLDOFF) && eye_done && i_tx_free) begin
              cmd.send = 1'b1;
              cmd.send_code = SBM_STEP;
              cmd.send_payload = step_payload(3'd2);
              cmd.next = 1'b1;
              cmd.next_phase = 3'd1;
            end
          end
          default: begin
            // the partner's receiver is ready, so switch our pattern and confirm
            if (i_step_rx[2] && i_tx_free && deskew_go) begin
              cmd.step_clear[2] = 1'b1;
              cmd.tx_mode_set = 1'b1;
              cmd.tx_mode = TXM_DESKEW;
              cmd.send = 1'b1;
              cmd.send_code = SBM_STEP;
              cmd.send_payload = step_payload(3'd3);
              cmd.go = 1'b1;
              cmd.go_state = TS_DESKEW;
            end
          end
        endcase
      end

      TS_DESKEW: begin
        unique case (i_phase)
          3'd0: begin
            if (i_step_rx[3]) begin
              cmd.step_clear[3] = 1'b1;
              cmd.next = 1'b1;
              cmd.next_phase = 3'd1;
            end
          end
          default: begin
            if (map_load) begin
              cmd.go = 1'b1;
              cmd.go_state = TS_REPAIR;
            end
          end
        endcase
      end

      TS_REPAIR: begin
        unique case (i_phase)
          3'd0: begin
            if (scan_done) begin
              cmd.next = 1'b1;
              cmd.next_phase = 3'd1;
            end
          end
          3'd1: begin
            if (!trains) begin
              cmd.fail = 1'b1;
              cmd.fail_reason = FAIL_LANE_MAP;
            end else if (i_tx_free) begin
              cmd.rx_map_set = 1'b1;
              cmd.send = 1'b1;
              cmd.send_code = SBM_STEP;
              cmd.send_payload = step_payload(3'd4);
              cmd.next = 1'b1;
              cmd.next_phase = 3'd2;
            end
          end
          default: begin
            if (i_tx_free && second_due) begin
              cmd.send = 1'b1;
              cmd.send_code = SBM_MAP1;
              cmd.send_payload = map_message(map_sent[MODULES-1]);
              cmd.go = 1'b1;
              cmd.go_state = TS_AGREE;
            end else if (i_tx_free) begin
              cmd.send = 1'b1;
              cmd.send_code = SBM_MAP;
              cmd.send_payload = map_message(map_sent[0]);
              cmd.go = (MODULES == 1);
              cmd.go_state = TS_AGREE;
            end
          end
        endcase
      end

      // a fresh link layer is reset before our flits start, that is before the echo
      TS_AGREE: begin
        if (i_step_rx[4] && i_tx_mode == TXM_DESKEW) begin
          cmd.tx_mode_set = 1'b1;
          cmd.tx_mode = TXM_PRBS;
        end
        unique case (i_phase)
          // the crypto messages go out and come in within the wait for the map
          3'd0: begin
            if (&i_map_rx) begin
              if (!partner_ok) begin
                cmd.fail = 1'b1;
                cmd.fail_reason = FAIL_LANE_MAP;
              end else if (i_crypt_fail) begin
                cmd.fail = 1'b1;
                cmd.fail_reason = FAIL_CRYPTO;
              end else if (i_crypt_send) begin
                if (i_tx_free) begin
                  cmd.send = 1'b1;
                  cmd.send_code = i_crypt_msg.code;
                  cmd.send_payload = i_crypt_msg.payload;
                end
              end else if (i_crypt_done) begin
                cmd.link_reset_set = 1'b1;
                cmd.link_reset = i_fresh;
                cmd.next = 1'b1;
                cmd.next_phase = 3'd1;
              end
            end
          end
          3'd1: begin
            if (i_tx_free && second_due) begin
              cmd.send = 1'b1;
              cmd.send_code = SBM_MAP1_ECHO;
              cmd.send_payload = map_message(i_map_body[MODULES-1]);
              cmd.next = 1'b1;
              cmd.next_phase = 3'd2;
            end else if (i_timer >= TIMER_W'(LINK_RESET_CYCLES) && i_tx_free) begin
              cmd.link_reset_set = 1'b1;
              cmd.link_reset = 1'b0;
              cmd.tx_map_set = 1'b1;
              cmd.tx_mode_set = 1'b1;
              cmd.tx_mode = TXM_FLIT;
              cmd.send = 1'b1;
              cmd.send_code = SBM_MAP_ECHO;
              cmd.send_payload = map_message(i_map_body[0]);
              cmd.next = (MODULES == 1);
              cmd.next_phase = 3'd2;
            end
          end
          default: begin
            if (i_step_rx[4] && (&i_echo_rx)) begin
              if (!echo_ok) begin
                cmd.fail = 1'b1;
                cmd.fail_reason = FAIL_ECHO;
              end else begin
                cmd.step_clear[4] = 1'b1;
                cmd.agreed = 1'b1;
                cmd.go = 1'b1;
                cmd.go_state = TS_LL_INIT;
              end
            end
          end
        endcase
      end

      // the partner's echo means its link layer is ready and its flits are running
      TS_LL_INIT: begin
        if (i_tx_free) begin
          cmd.rx_enable = 1'b1;
          cmd.send = 1'b1;
          cmd.send_code = SBM_STEP;
          cmd.send_payload = step_payload(3'd5);
          cmd.go = 1'b1;
          cmd.go_state = TS_MARKER;
        end
      end

      // every stack launches its own MARKER, and the stacks must measure one D
      TS_MARKER: begin
        unique case (i_phase)
          3'd0: begin
            if (i_step_rx[5]) begin
              cmd.step_clear[5] = 1'b1;
              cmd.marker_req_set = 1'b1;
              cmd.next = 1'b1;
              cmd.next_phase = 3'd1;
            end
          end
          3'd1: begin
            if (marker_sent) begin
              cmd.marker_req_clear = 1'b1;
              cmd.next = 1'b1;
              cmd.next_phase = 3'd2;
            end
          end
          default: begin
            if (&i_marker_seen) begin
              if (!marker_equal) begin
                cmd.fail = 1'b1;
                cmd.fail_reason = FAIL_D_UNEQUAL;
              end else begin
                cmd.enter_active = 1'b1;
                cmd.go = 1'b1;
                cmd.go_state = TS_ACTIVE;
              end
            end
          end
        endcase
      end

      default: begin
      end
    endcase
  end

  assign o_cmd = cmd;

  // the first message of a pair has gone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
    end else if (cmd.go || cmd.next || cmd.fail
                 || (i_state != TS_REPAIR && i_state != TS_AGREE)) begin
      second_r <= 1'b0;
    end else if (cmd.send && (cmd.send_code == SBM_MAP || cmd.send_code == SBM_MAP_ECHO)) begin
      second_r <= 1'b1;
    end
  end

  // start pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cal_start   <= '0;
      o_eye_start   <= '0;
      o_dsk_start   <= 1'b0;
      o_credit_load <= 1'b0;
      o_resume      <= 1'b0;
    end else begin
      o_cal_start   <= {MODULES{cmd.go && cmd.go_state == TS_CLK_CAL}};
      o_eye_start   <= {MODULES{cmd.go && cmd.go_state == TS_EYE}};
      o_dsk_start   <= cmd.step_clear[3];
      o_credit_load <= cmd.tx_map_set && i_fresh;
      o_resume      <= cmd.enter_active && !i_fresh && !i_fab_restart;
    end
  end

`ifndef SYNTHESIS
  a_one_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_cmd.go, o_cmd.next, o_cmd.fail}
  ));
  a_pair_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd.send && (o_cmd.send_code == SBM_MAP1 || o_cmd.send_code == SBM_MAP1_ECHO) |-> second_r);
`endif

endmodule
