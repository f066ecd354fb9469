module rd2d_retry
  import rd2d_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_flit_en,
  input  logic [15:0]                 i_replay_timer,
  input  logic [3:0]                  i_timer_retrain,
  input  ll_ctrl_t                    i_ll_ctrl,
  input  logic                        i_pack_valid,
  input  logic [SLOTS-1:0][TAG_W-1:0] i_pack_tags,
  input  flit_body_t                  i_pack_slots,
  output logic                        o_pack_ready,
  output flit_kind_e                  o_body_kind,
  output logic [SEQ_W-1:0]            o_body_seq,
  output logic [SLOTS-1:0][TAG_W-1:0] o_body_tags,
  output flit_body_t                  o_body_slots,
  output logic [SEQ_W-1:0]            o_hdr_ack,
  output logic                        o_hdr_nak,
  input  logic                        i_chk_valid,
  input  logic                        i_chk_crc_ok,
  input  flit_kind_e                  i_chk_kind,
  input  logic [SEQ_W-1:0]            i_chk_seq,
  input  logic [SEQ_W-1:0]            i_chk_ack,
  input  logic                        i_chk_nak,
  input  logic                        i_chk_drop,
  output logic                        o_chk_accept,
  output logic [SEQ_W-1:0]            o_exp_seq,
  output logic                        o_retrain_req,
  output logic                        o_empty,
  output logic                        o_ev_replay,
  output logic                        o_ev_timer
);

  assign o_pack_ready = '0;
  assign o_body_kind = KIND_IDLE;
  assign o_body_seq = '0;
  assign o_body_tags = '0;
  assign o_body_slots = '0;
  assign o_hdr_ack = '0;
  assign o_hdr_nak = '0;
  assign o_chk_accept = '0;
  assign o_exp_seq = '0;
  assign o_retrain_req = '0;
  assign o_empty = '0;
  assign o_ev_replay = '0;
  assign o_ev_timer = '0;

endmodule
