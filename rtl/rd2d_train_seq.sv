module rd2d_train_seq
  import rd2d_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_ref_pulse,
  input  link_cfg_t        i_cfg_pending,
  input  logic             i_sw_retrain,
  output link_cfg_t        o_cfg,
  output logic [MF_W-1:0]  o_mf_cnt,
  output logic             o_sb_msg_valid,
  output sb_msg_t          o_sb_msg,
  input  logic             i_sb_msg_ready,
  input  logic             i_sb_msg_valid,
  input  sb_msg_t          i_sb_msg,
  output logic             o_sb_msg_ready,
  input  logic             i_sb_up,
  input  logic             i_sb_partner_new,
  output logic [1:0]       o_phy_rate,
  output logic             o_phy_cal_req,
  input  logic             i_phy_cal_done,
  input  logic             i_phy_ready,
  output logic             o_cal_start,
  input  logic             i_cal_done,
  input  logic             i_cal_fail,
  output logic             o_track_enable,
  output logic             o_eye_start,
  input  logic             i_eye_done,
  input  logic [LANES-1:0] i_eye_fail,
  output logic             o_dsk_start,
  input  logic             i_dsk_done,
  input  logic [LANES-1:0] i_dsk_fail,
  input  logic             i_dsk_headroom_low,
  output tx_mode_e         o_tx_mode,
  output lane_map_t        o_tx_map,
  output lane_map_t        o_rx_map,
  output ll_ctrl_t         o_ll_ctrl,
  output logic             o_rx_enable,
  output credit_vec_t      o_credit_init,
  output logic             o_credit_load,
  output logic             o_marker_req,
  input  logic             i_marker_sent,
  input  logic             i_marker_seen,
  input  logic [MF_W-1:0]  i_marker_latency,
  input  logic             i_retry_retrain,
  input  logic             i_retry_empty,
  output train_state_e     o_state,
  output logic             o_active,
  output logic             o_failed,
  output rate_e            o_rate,
  output logic             o_ev_retrain,
  output logic [31:0]      o_linkup_cycles
);

  assign o_cfg = '0;
  assign o_mf_cnt = '0;
  assign o_sb_msg_valid = '0;
  assign o_sb_msg = '0;
  assign o_sb_msg_ready = '0;
  assign o_phy_rate = '0;
  assign o_phy_cal_req = '0;
  assign o_cal_start = '0;
  assign o_track_enable = '0;
  assign o_eye_start = '0;
  assign o_dsk_start = '0;
  assign o_tx_mode = TXM_PRBS;
  assign o_tx_map = '0;
  assign o_rx_map = '0;
  assign o_ll_ctrl = '0;
  assign o_rx_enable = '0;
  assign o_credit_init = '0;
  assign o_credit_load = '0;
  assign o_marker_req = '0;
  assign o_state = TS_RESET;
  assign o_active = '0;
  assign o_failed = '0;
  assign o_rate = RATE_17G07;
  assign o_ev_retrain = '0;
  assign o_linkup_cycles = '0;

endmodule
