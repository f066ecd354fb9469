module rd2d_train_seq_msg
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned EPOCH_W = TRAIN_EPOCH_W,
    parameter int unsigned STEPS   = 5
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_sb_msg_valid,
    input  sb_msg_t                         i_sb_msg,
    input  train_state_e                    i_state,
    input  logic                            i_peer_epoch_valid,
    input  logic         [     EPOCH_W-1:0] i_epoch,
    input  logic                            i_fresh,
    input  rate_e                           i_rate,
    input  logic                            i_force_x32,
    output train_msg_t                      o_rx,
    output logic                            o_caps_seen_next,
    output peer_caps_t                      o_peer,
    output map_body_t    [     MODULES-1:0] o_map_payload,
    output map_body_t    [     MODULES-1:0] o_echo_payload,
    output logic         [SB_PAYLOAD_W-1:0] o_caps_payload,
    output logic         [SB_PAYLOAD_W-1:0] o_caps_payload_now
);

  // receive buffer depths announced in the capabilities
  localparam int unsigned RXB_DEPTHS[NUM_CH] = '{
      RXB_DEPTH_AW,
      RXB_DEPTH_W,
      RXB_DEPTH_B,
      RXB_DEPTH_AR,
      RXB_DEPTH_R,
      RXB_DEPTH_S
  };

  // depth fields in units of four entries
  localparam int unsigned DEPTH_SHIFT = 2;
  localparam int unsigned FIELD_CREDIT_W = CAPS_DEPTH_W + 3;

  // a field beyond the credit counter loads its largest value
  function automatic logic [CREDIT_W-1:0] field_credit(input logic [CAPS_DEPTH_W-1:0] field);
    logic [FIELD_CREDIT_W-1:0] credit;
    credit = (FIELD_CREDIT_W'(field) + 1'b1) << DEPTH_SHIFT;
    return (credit > FIELD_CREDIT_W'({CREDIT_W{1'b1}})) ? {CREDIT_W{1'b1}} : CREDIT_W'(credit);
  endfunction

  // decode
  logic rx_receive;
  logic rx_caps;
  logic rx_caps_new;
  logic rx_caps_seen_now;
  logic rx_fail;
  logic rx_fail_final;
  logic rx_current;
  logic rx_retrain;
  logic rx_step;
  logic [2:0] rx_step_index;
  logic rx_map;
  logic rx_echo;
  logic rx_map1;
  logic rx_echo1;
  rate_e peer_rate_r;
  logic peer_x32_r;
  logic peer_fresh_r;
  logic peer_bonded_r;
  credit_vec_t peer_credit_r;
  logic [SB_CODE_W-1:0] code;
  train_payload_t payload;
  logic [EPOCH_W-1:0] caps_epoch;
  logic [EPOCH_W-1:0] caps_seen;
  logic caps_seen_valid;
  logic other;
  logic take_caps;

  logic [EPOCH_W-1:0] peer_epoch_r;
  logic [EPOCH_W-1:0] caps_seen_r;
  logic caps_seen_valid_r;

  assign code = i_sb_msg.code;
  assign payload = i_sb_msg.payload;
  assign caps_epoch = payload.caps.epoch;
  assign caps_seen = payload.caps.seen_epoch;
  assign caps_seen_valid = payload.caps.seen_valid;

  // The mailbox never delivers a partner restart and a message in one clock, so the
  // restart is kept out of this decode, which drives the sequencer's widest enables.
  assign rx_receive = i_sb_msg_valid;
  assign rx_caps = rx_receive && (code == SBM_CAPS);
  assign rx_caps_new = !i_peer_epoch_valid || (caps_epoch != peer_epoch_r);
  assign rx_caps_seen_now = caps_seen_valid && (caps_seen == i_epoch);
  assign rx_fail = rx_receive && (code == SBM_FAIL);
  assign rx_fail_final = payload.fail.last;
  // training messages other than CAPS carry the epoch in the same place
  assign rx_current = i_peer_epoch_valid && (payload.step.epoch == peer_epoch_r);
  assign rx_retrain = rx_receive && (code == SBM_RETRAIN);

  // step, map and echo count only for the partner's current attempt
  assign other = rx_receive && rx_current && (i_state != TS_FAILED) && !rx_caps && !rx_fail && !rx_retrain;
  assign rx_step = other && (code == SBM_STEP) && (payload.step.step >= STEP_W'(1))
                && (payload.step.step <= STEP_W'(STEPS));
  assign rx_step_index = payload.step.step;
  assign rx_map = other && (code == SBM_MAP);
  assign rx_echo = other && (code == SBM_MAP_ECHO);

  // module 1's map and its echo exist in the bonded build only
  assign rx_map1 = (MODULES > 1) && other && (code == SBM_MAP1);
  assign rx_echo1 = (MODULES > 1) && other && (code == SBM_MAP1_ECHO);

  // Once this die has left TS_CAPS the partner sends no CAPS until it restarts, so from
  // TS_PHY_RATE on every CAPS is a restart, whatever its epoch, and its capabilities are used.
  assign take_caps = rx_caps && (i_state != TS_RESET);

  // partner record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peer_epoch_r      <= '0;
      caps_seen_r       <= '0;
      caps_seen_valid_r <= 1'b0;
      peer_rate_r       <= RATE_4G27;
      peer_x32_r        <= 1'b0;
      peer_fresh_r      <= 1'b0;
      peer_bonded_r     <= 1'b0;
      peer_credit_r     <= '0;
    end else begin
      if (rx_caps) begin
        peer_epoch_r <= caps_epoch;
      end
      if (take_caps) begin
        caps_seen_r       <= caps_seen;
        caps_seen_valid_r <= caps_seen_valid;
        peer_rate_r       <= payload.caps.rate;
        peer_x32_r        <= payload.caps.force_x32;
        peer_fresh_r      <= payload.caps.fresh;
        peer_bonded_r     <= payload.caps.bonded;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          peer_credit_r[ch] <= field_credit(payload.caps.depth[ch]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int module_index = 0; module_index < MODULES; module_index++) begin
      if (module_index == 0 ? rx_map : rx_map1) begin
        o_map_payload[module_index] <= payload.map.body;
      end
      if (module_index == 0 ? rx_echo : rx_echo1) begin
        o_echo_payload[module_index] <= payload.map.body;
      end
    end
  end

  assign o_rx = '{
          receive: rx_receive,
          caps: rx_caps,
          caps_new: rx_caps_new,
          caps_seen_now: rx_caps_seen_now,
          fail: rx_fail,
          fail_final: rx_fail_final,
          current: rx_current,
          retrain: rx_retrain,
          step: rx_step,
          step_index: rx_step_index,
          map: rx_map,
          echo: rx_echo,
          map1: rx_map1,
          echo1: rx_echo1
      };
  assign o_peer = '{
          rate: peer_rate_r,
          x32: peer_x32_r,
          fresh: peer_fresh_r,
          bonded: peer_bonded_r,
          credit: peer_credit_r
      };
  assign o_caps_seen_next = caps_seen_valid_r && (caps_seen_r == i_epoch + 1'b1);

  // capabilities
  caps_payload_t caps_tx;
  caps_payload_t caps_tx_now;

  always_comb begin
    caps_tx = '0;
    caps_tx.rate = i_rate;
    caps_tx.force_x32 = i_force_x32;
    caps_tx.fresh = i_fresh;
    caps_tx.bonded = (MODULES > 1);
    caps_tx.epoch = i_epoch + 1'b1;
    caps_tx.seen_epoch = peer_epoch_r;
    caps_tx.seen_valid = i_peer_epoch_valid;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      caps_tx.depth[ch] = CAPS_DEPTH_W'((RXB_DEPTHS[ch] >> DEPTH_SHIFT) - 1);
    end
  end

  // a resent CAPS repeats the epoch already announced
  always_comb begin
    caps_tx_now = caps_tx;
    caps_tx_now.epoch = i_epoch;
  end

  assign o_caps_payload = caps_tx;
  assign o_caps_payload_now = caps_tx_now;

`ifndef SYNTHESIS
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {rx_caps, rx_fail, rx_retrain, rx_step, rx_map, rx_echo, rx_map1, rx_echo1}
  ));
`endif

endmodule
