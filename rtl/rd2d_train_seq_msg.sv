module rd2d_train_seq_msg
  import rd2d_pkg::*;
#(
    parameter int unsigned EPOCH_W = 3,
    parameter int unsigned STEPS = 5,
    parameter int unsigned MSG_BODY_W = SB_PAYLOAD_W - EPOCH_W
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_sb_msg_valid,
    input  sb_msg_t                         i_sb_msg,
    input  logic                            i_sb_partner_new,
    input  train_state_e                    i_state,
    input  logic                            i_last_attempt,
    input  logic                            i_peer_epoch_valid,
    input  logic         [     EPOCH_W-1:0] i_epoch,
    input  logic                            i_fresh,
    input  rate_e                           i_rate,
    input  logic                            i_force_x32,
    output logic                            o_receive,
    output logic                            o_caps,
    output logic                            o_caps_new,
    output logic                            o_caps_seen_now,
    output logic                            o_fail,
    output logic                            o_fail_final,
    output logic                            o_current,
    output logic                            o_retrain,
    output logic                            o_step,
    output logic         [             2:0] o_step_index,
    output logic                            o_map,
    output logic                            o_echo,
    output logic                            o_caps_seen_next,
    output rate_e                           o_peer_rate,
    output logic                            o_peer_x32,
    output logic                            o_peer_fresh,
    output credit_vec_t                     o_peer_credit,
    output logic         [  MSG_BODY_W-1:0] o_map_payload,
    output logic         [  MSG_BODY_W-1:0] o_echo_payload,
    output logic         [SB_PAYLOAD_W-1:0] o_caps_payload,
    output logic         [SB_PAYLOAD_W-1:0] o_caps_payload_now
);

  localparam int unsigned EPOCH_LSB = SB_PAYLOAD_W - EPOCH_W;
  localparam int unsigned CAPS_CREDIT_LSB = 11;
  localparam int unsigned CAPS_CREDIT_W = 6;

  // receive buffer depths announced in the capabilities
  localparam int unsigned RXB_DEPTHS[NUM_CH] = '{
      RXB_DEPTH_AW,
      RXB_DEPTH_W,
      RXB_DEPTH_B,
      RXB_DEPTH_AR,
      RXB_DEPTH_R,
      RXB_DEPTH_S
  };

  // decode
  logic [SB_CODE_W-1:0] code;
  logic [SB_PAYLOAD_W-1:0] payload;
  logic [EPOCH_W-1:0] caps_epoch;
  logic [EPOCH_W-1:0] caps_seen;
  logic caps_seen_valid;
  logic training;
  logic caps_phase;
  logic other;
  logic take_caps;

  logic [EPOCH_W-1:0] peer_epoch_r;
  logic [EPOCH_W-1:0] caps_seen_r;
  logic caps_seen_valid_r;

  assign code = i_sb_msg.code;
  assign payload = i_sb_msg.payload;
  assign caps_epoch = payload[4+:EPOCH_W];
  assign caps_seen = payload[7+:EPOCH_W];
  assign caps_seen_valid = payload[10];
  assign training = (i_state != TS_RESET) && (i_state != TS_ACTIVE) && (i_state != TS_FAILED);
  assign caps_phase = (i_state == TS_SB_UP) || (i_state == TS_CAPS);

  // a partner that restarted its sideband voids this message
  assign o_receive = i_sb_msg_valid && !i_sb_partner_new;
  assign o_caps = o_receive && (code == SBM_CAPS);
  assign o_caps_new = !i_peer_epoch_valid || (caps_epoch != peer_epoch_r);
  assign o_caps_seen_now = caps_seen_valid && (caps_seen == i_epoch);
  assign o_fail = o_receive && (code == SBM_FAIL);
  assign o_fail_final = payload[3];
  assign o_current = i_peer_epoch_valid && (payload[EPOCH_LSB+:EPOCH_W] == peer_epoch_r);
  assign o_retrain = o_receive && (code == SBM_RETRAIN);

  // step, map and echo count only for the partner's current attempt
  assign other = o_receive && o_current && (i_state != TS_FAILED) && !o_caps && !o_fail && !o_retrain;
  assign o_step = other && (code == SBM_STEP) && (payload[2:0] >= 3'd1) && (payload[2:0] <= 3'(STEPS));
  assign o_step_index = payload[2:0];
  assign o_map = other && (code == SBM_MAP);
  assign o_echo = other && (code == SBM_MAP_ECHO);

  // a restart on the last attempt goes to FAILED and drops the capabilities
  assign take_caps = o_caps && (caps_phase || (i_state == TS_ACTIVE) || (i_state == TS_FAILED)
                                || (o_caps_new && training && !i_last_attempt));

  // partner record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peer_epoch_r      <= '0;
      caps_seen_r       <= '0;
      caps_seen_valid_r <= 1'b0;
      o_peer_rate       <= RATE_4G27;
      o_peer_x32        <= 1'b0;
      o_peer_fresh      <= 1'b0;
      o_peer_credit     <= '0;
    end else begin
      if (o_caps) begin
        peer_epoch_r <= caps_epoch;
      end
      if (take_caps) begin
        caps_seen_r       <= caps_seen;
        caps_seen_valid_r <= caps_seen_valid;
        o_peer_rate       <= rate_e'(payload[1:0]);
        o_peer_x32        <= payload[2];
        o_peer_fresh      <= payload[3];
        for (int ch = 0; ch < NUM_CH; ch++) begin
          o_peer_credit[ch] <= CREDIT_W'(payload[CAPS_CREDIT_LSB+ch*CAPS_CREDIT_W+:CAPS_CREDIT_W]) + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_map) begin
      o_map_payload <= payload[MSG_BODY_W-1:0];
    end
    if (o_echo) begin
      o_echo_payload <= payload[MSG_BODY_W-1:0];
    end
  end

  assign o_caps_seen_next = caps_seen_valid_r && (caps_seen_r == i_epoch + 1'b1);

  // capabilities
  always_comb begin
    o_caps_payload = '0;
    o_caps_payload[1:0] = i_rate;
    o_caps_payload[2] = i_force_x32;
    o_caps_payload[3] = i_fresh;
    o_caps_payload[4+:EPOCH_W] = i_epoch + 1'b1;
    o_caps_payload[7+:EPOCH_W] = peer_epoch_r;
    o_caps_payload[10] = i_peer_epoch_valid;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      o_caps_payload[CAPS_CREDIT_LSB+ch*CAPS_CREDIT_W+:CAPS_CREDIT_W] = CAPS_CREDIT_W'(RXB_DEPTHS[ch] - 1);
    end
  end

  // a resent CAPS repeats the epoch already announced
  always_comb begin
    o_caps_payload_now = o_caps_payload;
    o_caps_payload_now[4+:EPOCH_W] = i_epoch;
  end

`ifndef SYNTHESIS
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_caps, o_fail, o_retrain, o_step, o_map, o_echo}
  ));
`endif

endmodule
