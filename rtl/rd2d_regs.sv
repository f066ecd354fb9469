module rd2d_regs
  import rd2d_pkg::*;
(
  input  logic                   i_sb_clk,
  input  logic                   i_sb_rst_n,
  input  logic                   i_link_clk,
  input  logic                   i_link_rst_n,
  input  logic                   i_apb_psel,
  input  logic                   i_apb_penable,
  input  logic                   i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]  i_apb_paddr,
  input  logic [31:0]            i_apb_pwdata,
  input  logic [3:0]             i_apb_pstrb,
  input  logic [2:0]             i_apb_pprot,
  output logic [31:0]            o_apb_prdata,
  output logic                   o_apb_pready,
  output logic                   o_apb_pslverr,
  output logic                   o_irq,
  output logic [15:0]            o_sb_timeout,
  input  logic                   i_sb_up,
  input  logic [31:0]            i_cnt_sb_retx,
  output logic                   o_rra_valid,
  output rra_req_t               o_rra_req,
  input  logic                   i_rra_ready,
  input  logic                   i_rra_rsp_valid,
  input  rra_rsp_t               i_rra_rsp,
  input  logic                   i_rri_valid,
  input  rra_req_t               i_rri_req,
  output logic                   o_rri_rsp_valid,
  output logic [31:0]            o_rri_rdata,
  output link_cfg_t              o_cfg_pending,
  output logic                   o_sw_retrain,
  input  train_state_e           i_state,
  input  logic                   i_active,
  input  logic                   i_failed,
  input  rate_e                  i_rate,
  input  lane_map_t              i_tx_map,
  input  lane_map_t              i_rx_map,
  input  logic [MF_W-1:0]        i_latency,
  input  logic                   i_offset_small,
  input  lane_stat_t [LANES-1:0] i_lane_stat,
  input  logic                   i_ev_crc,
  input  logic                   i_ev_replay,
  input  logic                   i_ev_timer,
  input  logic                   i_ev_late,
  input  logic                   i_ev_retrain,
  input  logic [31:0]            i_linkup_cycles,
  input  logic [31:0]            i_cnt_stream_drop
);

  assign o_apb_prdata = '0;
  assign o_apb_pready = '0;
  assign o_apb_pslverr = '0;
  assign o_irq = '0;
  assign o_sb_timeout = '0;
  assign o_rra_valid = '0;
  assign o_rra_req = '0;
  assign o_rri_rsp_valid = '0;
  assign o_rri_rdata = '0;
  assign o_cfg_pending = '0;
  assign o_sw_retrain = '0;

endmodule
