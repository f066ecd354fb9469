module rd2d_train_seq_steps
  import rd2d_pkg::*;
#(
    parameter int unsigned EPOCH_W = TRAIN_EPOCH_W,
    parameter int unsigned STEPS = 5,
    parameter int unsigned MSG_BODY_W = SB_PAYLOAD_W - EPOCH_W,
    parameter int unsigned PHASE_W = 3,
    parameter int unsigned TIMER_W = 22,
    parameter int unsigned LINK_RESET_CYCLES = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_ref_pulse,
    output logic         [      MF_W-1:0] o_mf_cnt,
    input  train_state_e                  i_state,
    input  logic         [   PHASE_W-1:0] i_phase,
    input  logic         [   TIMER_W-1:0] i_timer,
    input  logic                          i_tx_free,
    input  logic         [   EPOCH_W-1:0] i_epoch,
    input  logic                          i_fresh,
    input  logic                          i_fab_restart,
    input  logic                          i_force_x32,
    input  tx_mode_e                      i_tx_mode,
    input  logic         [       STEPS:1] i_step_rx,
    input  logic                          i_map_rx,
    input  logic                          i_echo_rx,
    input  logic         [MSG_BODY_W-1:0] i_map_body,
    input  logic         [MSG_BODY_W-1:0] i_echo_body,
    input  logic                          i_marker_seen,
    input  logic                          i_phy_cal_done,
    input  logic                          i_phy_ready,
    input  logic                          i_cal_done,
    input  logic                          i_cal_fail,
    input  logic                          i_eye_done,
    input  logic         [     LANES-1:0] i_eye_fail,
    input  logic                          i_dsk_done,
    input  logic         [     LANES-1:0] i_dsk_fail,
    input  logic                          i_marker_sent,
    output logic                          o_cal_start,
    output logic                          o_eye_start,
    output logic                          o_dsk_start,
    output logic                          o_credit_load,
    output logic                          o_resume,
    output step_cmd_t                     o_cmd
);

  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned START_HOLDOFF = 4;

  // multiframe counter
  logic deskew_go;
  logic realign;

  // a new link clock is set up in TS_PHY_RATE
  assign realign = (i_state == TS_PHY_RATE);

  rd2d_train_seq_mf u_mf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ref_pulse(i_ref_pulse),
      .i_realign  (realign),
      .o_mf_cnt   (o_mf_cnt),
      .o_deskew_go(deskew_go)
  );

  // held done pulses
  // A done pulse lasts one cycle and can come while the step still waits for
  // i_tx_free or the holdoff, so it is held until the next start or the end of the step.
  logic cal_done_seen_r;
  logic eye_done_seen_r;
  logic dsk_done_seen_r;
  logic cal_done;
  logic eye_done;
  logic dsk_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_done_seen_r <= 1'b0;
      eye_done_seen_r <= 1'b0;
      dsk_done_seen_r <= 1'b0;
    end else begin
      if (i_state != TS_CLK_CAL || o_cal_start) begin
        cal_done_seen_r <= 1'b0;
      end else if (i_cal_done) begin
        cal_done_seen_r <= 1'b1;
      end

      if (i_state != TS_EYE || o_eye_start) begin
        eye_done_seen_r <= 1'b0;
      end else if (i_eye_done) begin
        eye_done_seen_r <= 1'b1;
      end

      if (i_state != TS_DESKEW || o_dsk_start) begin
        dsk_done_seen_r <= 1'b0;
      end else if (i_dsk_done) begin
        dsk_done_seen_r <= 1'b1;
      end
    end
  end

  assign cal_done = cal_done_seen_r || i_cal_done;
  assign eye_done = eye_done_seen_r || i_eye_done;
  assign dsk_done = dsk_done_seen_r || i_dsk_done;

  // lane repair decision and map messages
  logic                       map_load;
  logic                       map_scan;
  logic                       scan_done;
  logic      [     LANES-1:0] lane_failed;
  logic      [MSG_BODY_W-1:0] map_payload;
  logic      [MSG_BODY_W-1:0] map_sent_r;
  lane_map_t                  map_from_partner;
  width_e                     map_width;

  assign map_load = (i_state == TS_DESKEW) && (i_phase != '0)
                 && (i_timer >= TIMER_W'(START_HOLDOFF)) && dsk_done;
  assign map_scan = (i_state == TS_REPAIR) && (i_phase == '0);

  rd2d_train_seq_map u_map (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (map_load),
      .i_failed     (i_eye_fail | i_dsk_fail),
      .i_scan       (map_scan),
      .o_scan_done  (scan_done),
      .o_lane_failed(lane_failed),
      .i_force_x32  (i_force_x32),
      .i_partner_map(i_map_body),
      .o_width      (map_width),
      .o_map_payload(map_payload),
      .o_partner_map(map_from_partner)
  );

  // step decisions
  step_cmd_t cmd;

  function automatic logic [SB_PAYLOAD_W-1:0] step_payload(input logic [STEP_W-1:0] step);
    step_payload = step_payload_t'{epoch: i_epoch, unused: '0, step: step};
  endfunction

  always_comb begin
    cmd = '0;
    cmd.go_state = TS_RESET;
    cmd.tx_mode = TXM_PRBS;
    cmd.rx_map = '0;
    cmd.tx_map = map_from_partner;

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
            if (i_phy_cal_done) begin
              cmd.cal_req_clear = 1'b1;
              cmd.next = 1'b1;
              cmd.next_phase = 3'd2;
            end
          end
          3'd2: begin
            if (!i_phy_cal_done && i_phy_ready && i_tx_free) begin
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
          if (i_cal_fail) begin
            cmd.fail = 1'b1;
            cmd.fail_reason = FAIL_CLK_CAL;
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
            if (map_width == WIDTH_NONE) begin
              cmd.fail = 1'b1;
              cmd.fail_reason = FAIL_LANE_MAP;
            end else if (i_tx_free) begin
              cmd.rx_map_set = 1'b1;
              cmd.rx_map.width = map_width;
              cmd.rx_map.failed = (map_width == WIDTH_X64) ? lane_failed : '0;
              cmd.send = 1'b1;
              cmd.send_code = SBM_STEP;
              cmd.send_payload = step_payload(3'd4);
              cmd.next = 1'b1;
              cmd.next_phase = 3'd2;
            end
          end
          default: begin
            if (i_tx_free) begin
              cmd.send = 1'b1;
              cmd.send_code = SBM_MAP;
              cmd.send_payload = {i_epoch, map_sent_r};
              cmd.go = 1'b1;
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
          3'd0: begin
            if (i_map_rx) begin
              cmd.link_reset_set = 1'b1;
              cmd.link_reset = i_fresh;
              cmd.next = 1'b1;
              cmd.next_phase = 3'd1;
            end
          end
          3'd1: begin
            if (i_timer >= TIMER_W'(LINK_RESET_CYCLES) && i_tx_free) begin
              cmd.link_reset_set = 1'b1;
              cmd.link_reset = 1'b0;
              cmd.tx_map_set = 1'b1;
              cmd.tx_mode_set = 1'b1;
              cmd.tx_mode = TXM_FLIT;
              cmd.send = 1'b1;
              cmd.send_code = SBM_MAP_ECHO;
              cmd.send_payload = {i_epoch, i_map_body};
              cmd.next = 1'b1;
              cmd.next_phase = 3'd2;
            end
          end
          default: begin
            if (i_step_rx[4] && i_echo_rx) begin
              if (i_echo_body != map_sent_r) begin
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
            if (i_marker_sent) begin
              cmd.marker_req_clear = 1'b1;
              cmd.next = 1'b1;
              cmd.next_phase = 3'd2;
            end
          end
          default: begin
            if (i_marker_seen) begin
              cmd.enter_active = 1'b1;
              cmd.go = 1'b1;
              cmd.go_state = TS_ACTIVE;
            end
          end
        endcase
      end

      default: begin
      end
    endcase
  end

  assign o_cmd = cmd;

  // start pulses and the map sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cal_start   <= 1'b0;
      o_eye_start   <= 1'b0;
      o_dsk_start   <= 1'b0;
      o_credit_load <= 1'b0;
      o_resume      <= 1'b0;
    end else begin
      o_cal_start   <= cmd.go && cmd.go_state == TS_CLK_CAL;
      o_eye_start   <= cmd.go && cmd.go_state == TS_EYE;
      o_dsk_start   <= cmd.step_clear[3];
      o_credit_load <= cmd.tx_map_set && i_fresh;
      o_resume      <= cmd.enter_active && !i_fresh && !i_fab_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd.rx_map_set) begin
      map_sent_r <= map_payload;
    end
  end

`ifndef SYNTHESIS
  a_one_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_cmd.go, o_cmd.next, o_cmd.fail}
  ));
`endif

endmodule
