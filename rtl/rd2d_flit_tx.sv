module rd2d_flit_tx
  import rd2d_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_flit_en,
  input  logic [7:0]                       i_weight_axi,
  input  logic [7:0]                       i_weight_stream,
  input  logic [7:0]                       i_b_age,
  input  ll_ctrl_t                         i_ll_ctrl,
  input  credit_vec_t                      i_credit_init,
  input  logic                             i_credit_load,
  input  logic                             i_credit_ret_valid,
  input  chan_e                            i_credit_ret_ch,
  input  logic [CNT_CREDIT_W-1:0]          i_credit_ret_count,
  input  logic [NUM_CH-1:0][RXB_PTR_W-1:0] i_rxb_rdptr,
  input  logic [MSG_PER_FLIT-1:0]          i_aw_valid,
  input  ax_req_t [MSG_PER_FLIT-1:0]       i_aw,
  output logic [1:0]                       o_aw_pop,
  input  logic [MSG_PER_FLIT-1:0]          i_w_valid,
  input  w_beat_t [MSG_PER_FLIT-1:0]       i_w,
  output logic [1:0]                       o_w_pop,
  input  logic [MSG_PER_FLIT-1:0]          i_b_valid,
  input  b_rsp_t [MSG_PER_FLIT-1:0]        i_b,
  output logic [1:0]                       o_b_pop,
  input  logic [MSG_PER_FLIT-1:0]          i_ar_valid,
  input  ax_req_t [MSG_PER_FLIT-1:0]       i_ar,
  output logic [1:0]                       o_ar_pop,
  input  logic [MSG_PER_FLIT-1:0]          i_r_valid,
  input  r_beat_t [MSG_PER_FLIT-1:0]       i_r,
  output logic [1:0]                       o_r_pop,
  input  logic [MSG_PER_FLIT-1:0]          i_s_valid,
  input  s_beat_t [MSG_PER_FLIT-1:0]       i_s,
  output logic [1:0]                       o_s_pop,
  output logic                             o_pack_valid,
  output logic [SLOTS-1:0][TAG_W-1:0]      o_pack_tags,
  output flit_body_t                       o_pack_slots,
  input  logic                             i_pack_ready,
  input  flit_kind_e                       i_body_kind,
  input  logic [SEQ_W-1:0]                 i_body_seq,
  input  logic [SLOTS-1:0][TAG_W-1:0]      i_body_tags,
  input  flit_body_t                       i_body_slots,
  input  logic [SEQ_W-1:0]                 i_hdr_ack,
  input  logic                             i_hdr_nak,
  input  logic [MF_W-1:0]                  i_mf_cnt,
  input  logic                             i_marker_req,
  output logic                             o_marker_sent,
  output flit_t                            o_tx_flit
);

  assign o_aw_pop = '0;
  assign o_w_pop = '0;
  assign o_b_pop = '0;
  assign o_ar_pop = '0;
  assign o_r_pop = '0;
  assign o_s_pop = '0;
  assign o_pack_valid = '0;
  assign o_pack_tags = '0;
  assign o_pack_slots = '0;
  assign o_marker_sent = '0;
  assign o_tx_flit = '0;

endmodule
