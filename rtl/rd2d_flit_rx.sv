module rd2d_flit_rx
  import rd2d_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_rx_enable,
  input  ll_ctrl_t                               i_ll_ctrl,
  input  logic                                   i_lat_det,
  input  logic [OFFSET_W-1:0]                    i_offset,
  input  logic [MF_W-1:0]                        i_mf_cnt,
  input  logic                                   i_rx_flit_valid,
  input  flit_t                                  i_rx_flit,
  output logic                                   o_chk_valid,
  output logic                                   o_chk_crc_ok,
  output flit_kind_e                             o_chk_kind,
  output logic [SEQ_W-1:0]                       o_chk_seq,
  output logic [SEQ_W-1:0]                       o_chk_ack,
  output logic                                   o_chk_nak,
  output logic                                   o_chk_drop,
  input  logic                                   i_chk_accept,
  input  logic [SEQ_W-1:0]                       i_exp_seq,
  output logic                                   o_credit_ret_valid,
  output chan_e                                  o_credit_ret_ch,
  output logic [CNT_CREDIT_W-1:0]                o_credit_ret_count,
  output logic                                   o_marker_seen,
  output logic [MF_W-1:0]                        o_marker_latency,
  output logic                                   o_offset_small,
  output logic [MSG_PER_FLIT-1:0]                o_rxb_aw_we,
  output logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_aw_addr,
  output ax_req_t [MSG_PER_FLIT-1:0]             o_rxb_aw_data,
  output logic [MSG_PER_FLIT-1:0]                o_rxb_w_we,
  output logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_w_addr,
  output w_beat_t [MSG_PER_FLIT-1:0]             o_rxb_w_data,
  output logic [B_PER_SLOT-1:0]                  o_rxb_b_we,
  output logic [B_PER_SLOT-1:0][RXB_PTR_W-2:0]   o_rxb_b_addr,
  output b_rsp_t [B_PER_SLOT-1:0]                o_rxb_b_data,
  output logic [MSG_PER_FLIT-1:0]                o_rxb_ar_we,
  output logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_ar_addr,
  output ax_req_t [MSG_PER_FLIT-1:0]             o_rxb_ar_data,
  output logic [MSG_PER_FLIT-1:0]                o_rxb_r_we,
  output logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_r_addr,
  output r_beat_t [MSG_PER_FLIT-1:0]             o_rxb_r_data,
  output logic [MSG_PER_FLIT-1:0]                o_rxb_s_we,
  output logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_s_addr,
  output s_beat_t [MSG_PER_FLIT-1:0]             o_rxb_s_data,
  output logic [NUM_CH-1:0][RXB_PTR_W-1:0]       o_rxb_commit,
  input  logic [NUM_CH-1:0][RXB_PTR_W-1:0]       i_rxb_rdptr,
  output logic                                   o_ev_crc,
  output logic                                   o_ev_late
);

  assign o_chk_valid = '0;
  assign o_chk_crc_ok = '0;
  assign o_chk_kind = KIND_IDLE;
  assign o_chk_seq = '0;
  assign o_chk_ack = '0;
  assign o_chk_nak = '0;
  assign o_chk_drop = '0;
  assign o_credit_ret_valid = '0;
  assign o_credit_ret_ch = CH_AW;
  assign o_credit_ret_count = '0;
  assign o_marker_seen = '0;
  assign o_marker_latency = '0;
  assign o_offset_small = '0;
  assign o_rxb_aw_we = '0;
  assign o_rxb_aw_addr = '0;
  assign o_rxb_aw_data = '0;
  assign o_rxb_w_we = '0;
  assign o_rxb_w_addr = '0;
  assign o_rxb_w_data = '0;
  assign o_rxb_b_we = '0;
  assign o_rxb_b_addr = '0;
  assign o_rxb_b_data = '0;
  assign o_rxb_ar_we = '0;
  assign o_rxb_ar_addr = '0;
  assign o_rxb_ar_data = '0;
  assign o_rxb_r_we = '0;
  assign o_rxb_r_addr = '0;
  assign o_rxb_r_data = '0;
  assign o_rxb_s_we = '0;
  assign o_rxb_s_addr = '0;
  assign o_rxb_s_data = '0;
  assign o_rxb_commit = '0;
  assign o_ev_crc = '0;
  assign o_ev_late = '0;

endmodule
