module rd2d_proto
  import rd2d_pkg::*;
(
  input  logic                                   i_fab_clk,
  input  logic                                   i_fab_rst_n,
  input  logic                                   i_link_clk,
  input  logic                                   i_link_rst_n,
  input  ll_ctrl_t                               i_ll_ctrl,
  input  logic                                   i_s_axi_awvalid,
  output logic                                   o_s_axi_awready,
  input  logic [ID_W-1:0]                        i_s_axi_awid,
  input  logic [ADDR_W-1:0]                      i_s_axi_awaddr,
  input  logic [LEN_W-1:0]                       i_s_axi_awlen,
  input  logic [2:0]                             i_s_axi_awsize,
  input  logic [1:0]                             i_s_axi_awburst,
  input  logic                                   i_s_axi_awlock,
  input  logic [3:0]                             i_s_axi_awcache,
  input  logic [2:0]                             i_s_axi_awprot,
  input  logic [3:0]                             i_s_axi_awqos,
  input  logic [3:0]                             i_s_axi_awregion,
  input  logic                                   i_s_axi_wvalid,
  output logic                                   o_s_axi_wready,
  input  logic [DATA_W-1:0]                      i_s_axi_wdata,
  input  logic [STRB_W-1:0]                      i_s_axi_wstrb,
  input  logic                                   i_s_axi_wlast,
  output logic                                   o_s_axi_bvalid,
  input  logic                                   i_s_axi_bready,
  output logic [ID_W-1:0]                        o_s_axi_bid,
  output logic [1:0]                             o_s_axi_bresp,
  input  logic                                   i_s_axi_arvalid,
  output logic                                   o_s_axi_arready,
  input  logic [ID_W-1:0]                        i_s_axi_arid,
  input  logic [ADDR_W-1:0]                      i_s_axi_araddr,
  input  logic [LEN_W-1:0]                       i_s_axi_arlen,
  input  logic [2:0]                             i_s_axi_arsize,
  input  logic [1:0]                             i_s_axi_arburst,
  input  logic                                   i_s_axi_arlock,
  input  logic [3:0]                             i_s_axi_arcache,
  input  logic [2:0]                             i_s_axi_arprot,
  input  logic [3:0]                             i_s_axi_arqos,
  input  logic [3:0]                             i_s_axi_arregion,
  output logic                                   o_s_axi_rvalid,
  input  logic                                   i_s_axi_rready,
  output logic [ID_W-1:0]                        o_s_axi_rid,
  output logic [DATA_W-1:0]                      o_s_axi_rdata,
  output logic [1:0]                             o_s_axi_rresp,
  output logic                                   o_s_axi_rlast,
  output logic                                   o_m_axi_awvalid,
  input  logic                                   i_m_axi_awready,
  output logic [ID_W-1:0]                        o_m_axi_awid,
  output logic [ADDR_W-1:0]                      o_m_axi_awaddr,
  output logic [LEN_W-1:0]                       o_m_axi_awlen,
  output logic [2:0]                             o_m_axi_awsize,
  output logic [1:0]                             o_m_axi_awburst,
  output logic                                   o_m_axi_awlock,
  output logic [3:0]                             o_m_axi_awcache,
  output logic [2:0]                             o_m_axi_awprot,
  output logic [3:0]                             o_m_axi_awqos,
  output logic [3:0]                             o_m_axi_awregion,
  output logic                                   o_m_axi_wvalid,
  input  logic                                   i_m_axi_wready,
  output logic [DATA_W-1:0]                      o_m_axi_wdata,
  output logic [STRB_W-1:0]                      o_m_axi_wstrb,
  output logic                                   o_m_axi_wlast,
  input  logic                                   i_m_axi_bvalid,
  output logic                                   o_m_axi_bready,
  input  logic [ID_W-1:0]                        i_m_axi_bid,
  input  logic [1:0]                             i_m_axi_bresp,
  output logic                                   o_m_axi_arvalid,
  input  logic                                   i_m_axi_arready,
  output logic [ID_W-1:0]                        o_m_axi_arid,
  output logic [ADDR_W-1:0]                      o_m_axi_araddr,
  output logic [LEN_W-1:0]                       o_m_axi_arlen,
  output logic [2:0]                             o_m_axi_arsize,
  output logic [1:0]                             o_m_axi_arburst,
  output logic                                   o_m_axi_arlock,
  output logic [3:0]                             o_m_axi_arcache,
  output logic [2:0]                             o_m_axi_arprot,
  output logic [3:0]                             o_m_axi_arqos,
  output logic [3:0]                             o_m_axi_arregion,
  input  logic                                   i_m_axi_rvalid,
  output logic                                   o_m_axi_rready,
  input  logic [ID_W-1:0]                        i_m_axi_rid,
  input  logic [DATA_W-1:0]                      i_m_axi_rdata,
  input  logic [1:0]                             i_m_axi_rresp,
  input  logic                                   i_m_axi_rlast,
  input  logic                                   i_s_axis_tvalid,
  output logic                                   o_s_axis_tready,
  input  logic [DATA_W-1:0]                      i_s_axis_tdata,
  input  logic                                   i_s_axis_tlast,
  input  logic [TDEST_W-1:0]                     i_s_axis_tdest,
  input  logic [TUSER_W-1:0]                     i_s_axis_tuser,
  output logic                                   o_m_axis_tvalid,
  input  logic                                   i_m_axis_tready,
  output logic [DATA_W-1:0]                      o_m_axis_tdata,
  output logic                                   o_m_axis_tlast,
  output logic [TDEST_W-1:0]                     o_m_axis_tdest,
  output logic [TUSER_W-1:0]                     o_m_axis_tuser,
  output logic [MSG_PER_FLIT-1:0]                o_txq_aw_valid,
  output ax_req_t [MSG_PER_FLIT-1:0]             o_txq_aw,
  input  logic [1:0]                             i_txq_aw_pop,
  output logic [MSG_PER_FLIT-1:0]                o_txq_w_valid,
  output w_beat_t [MSG_PER_FLIT-1:0]             o_txq_w,
  input  logic [1:0]                             i_txq_w_pop,
  output logic [MSG_PER_FLIT-1:0]                o_txq_b_valid,
  output b_rsp_t [MSG_PER_FLIT-1:0]              o_txq_b,
  input  logic [1:0]                             i_txq_b_pop,
  output logic [MSG_PER_FLIT-1:0]                o_txq_ar_valid,
  output ax_req_t [MSG_PER_FLIT-1:0]             o_txq_ar,
  input  logic [1:0]                             i_txq_ar_pop,
  output logic [MSG_PER_FLIT-1:0]                o_txq_r_valid,
  output r_beat_t [MSG_PER_FLIT-1:0]             o_txq_r,
  input  logic [1:0]                             i_txq_r_pop,
  output logic [MSG_PER_FLIT-1:0]                o_txq_s_valid,
  output s_beat_t [MSG_PER_FLIT-1:0]             o_txq_s,
  input  logic [1:0]                             i_txq_s_pop,
  input  logic [MSG_PER_FLIT-1:0]                i_rxb_aw_we,
  input  logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_aw_addr,
  input  ax_req_t [MSG_PER_FLIT-1:0]             i_rxb_aw_data,
  input  logic [MSG_PER_FLIT-1:0]                i_rxb_w_we,
  input  logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_w_addr,
  input  w_beat_t [MSG_PER_FLIT-1:0]             i_rxb_w_data,
  input  logic [B_PER_SLOT-1:0]                  i_rxb_b_we,
  input  logic [B_PER_SLOT-1:0][RXB_PTR_W-2:0]   i_rxb_b_addr,
  input  b_rsp_t [B_PER_SLOT-1:0]                i_rxb_b_data,
  input  logic [MSG_PER_FLIT-1:0]                i_rxb_ar_we,
  input  logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_ar_addr,
  input  ax_req_t [MSG_PER_FLIT-1:0]             i_rxb_ar_data,
  input  logic [MSG_PER_FLIT-1:0]                i_rxb_r_we,
  input  logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_r_addr,
  input  r_beat_t [MSG_PER_FLIT-1:0]             i_rxb_r_data,
  input  logic [MSG_PER_FLIT-1:0]                i_rxb_s_we,
  input  logic [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_s_addr,
  input  s_beat_t [MSG_PER_FLIT-1:0]             i_rxb_s_data,
  input  logic [NUM_CH-1:0][RXB_PTR_W-1:0]       i_rxb_commit,
  output logic [NUM_CH-1:0][RXB_PTR_W-1:0]       o_rxb_rdptr,
  output logic [31:0]                            o_cnt_stream_drop
);

  assign o_s_axi_awready = '0;
  assign o_s_axi_wready = '0;
  assign o_s_axi_bvalid = '0;
  assign o_s_axi_bid = '0;
  assign o_s_axi_bresp = '0;
  assign o_s_axi_arready = '0;
  assign o_s_axi_rvalid = '0;
  assign o_s_axi_rid = '0;
  assign o_s_axi_rdata = '0;
  assign o_s_axi_rresp = '0;
  assign o_s_axi_rlast = '0;
  assign o_m_axi_awvalid = '0;
  assign o_m_axi_awid = '0;
  assign o_m_axi_awaddr = '0;
  assign o_m_axi_awlen = '0;
  assign o_m_axi_awsize = '0;
  assign o_m_axi_awburst = '0;
  assign o_m_axi_awlock = '0;
  assign o_m_axi_awcache = '0;
  assign o_m_axi_awprot = '0;
  assign o_m_axi_awqos = '0;
  assign o_m_axi_awregion = '0;
  assign o_m_axi_wvalid = '0;
  assign o_m_axi_wdata = '0;
  assign o_m_axi_wstrb = '0;
  assign o_m_axi_wlast = '0;
  assign o_m_axi_bready = '0;
  assign o_m_axi_arvalid = '0;
  assign o_m_axi_arid = '0;
  assign o_m_axi_araddr = '0;
  assign o_m_axi_arlen = '0;
  assign o_m_axi_arsize = '0;
  assign o_m_axi_arburst = '0;
  assign o_m_axi_arlock = '0;
  assign o_m_axi_arcache = '0;
  assign o_m_axi_arprot = '0;
  assign o_m_axi_arqos = '0;
  assign o_m_axi_arregion = '0;
  assign o_m_axi_rready = '0;
  assign o_s_axis_tready = '0;
  assign o_m_axis_tvalid = '0;
  assign o_m_axis_tdata = '0;
  assign o_m_axis_tlast = '0;
  assign o_m_axis_tdest = '0;
  assign o_m_axis_tuser = '0;
  assign o_txq_aw_valid = '0;
  assign o_txq_aw = '0;
  assign o_txq_w_valid = '0;
  assign o_txq_w = '0;
  assign o_txq_b_valid = '0;
  assign o_txq_b = '0;
  assign o_txq_ar_valid = '0;
  assign o_txq_ar = '0;
  assign o_txq_r_valid = '0;
  assign o_txq_r = '0;
  assign o_txq_s_valid = '0;
  assign o_txq_s = '0;
  assign o_rxb_rdptr = '0;
  assign o_cnt_stream_drop = '0;

endmodule
