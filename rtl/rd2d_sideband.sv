module rd2d_sideband
  import rd2d_pkg::*;
(
  input  logic        i_sb_clk,
  input  logic        i_sb_rst_n,
  input  logic        i_link_clk,
  input  logic        i_link_rst_n,
  output logic        o_sb_tx_clk,
  output logic        o_sb_tx_data,
  input  logic        i_sb_rx_clk,
  input  logic        i_sb_rx_data,
  input  logic [15:0] i_timeout,
  output logic        o_sb_up,
  output logic [31:0] o_cnt_retx,
  input  logic        i_rra_valid,
  input  rra_req_t    i_rra_req,
  output logic        o_rra_ready,
  output logic        o_rra_rsp_valid,
  output rra_rsp_t    o_rra_rsp,
  output logic        o_rri_valid,
  output rra_req_t    o_rri_req,
  input  logic        i_rri_rsp_valid,
  input  logic [31:0] i_rri_rdata,
  input  logic        i_msg_valid,
  input  sb_msg_t     i_msg,
  output logic        o_msg_ready,
  output logic        o_msg_valid,
  output sb_msg_t     o_msg,
  input  logic        i_msg_ready,
  output logic        o_link_up,
  output logic        o_partner_new
);

  assign o_sb_tx_clk = '0;
  assign o_sb_tx_data = '0;
  assign o_sb_up = '0;
  assign o_cnt_retx = '0;
  assign o_rra_ready = '0;
  assign o_rra_rsp_valid = '0;
  assign o_rra_rsp = '0;
  assign o_rri_valid = '0;
  assign o_rri_req = '0;
  assign o_msg_ready = '0;
  assign o_msg_valid = '0;
  assign o_msg = '0;
  assign o_link_up = '0;
  assign o_partner_new = '0;

endmodule
