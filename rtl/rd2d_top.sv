module rd2d_top
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::SIDES;
  import rd2d_crypt_pkg::SIDE_TX;
  import rd2d_crypt_pkg::SIDE_RX;
  import rd2d_crypt_pkg::STREAMS;
  import rd2d_crypt_pkg::SETS;
  import rd2d_crypt_pkg::HASH_POWERS;
  import rd2d_crypt_pkg::block_t;
  import rd2d_crypt_pkg::key_t;
  import rd2d_crypt_pkg::fixed_t;
  import rd2d_crypt_pkg::schedule_t;
  import rd2d_crypt_pkg::stream_t;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned CRYPTO  = 0
) (
    // clocks and resets
    input logic i_link_clk,
    input logic i_link_rst_n,
    input logic i_fab_clk,
    input logic i_fab_rst_n,
    input logic i_sb_clk,
    input logic i_sb_rst_n,
    input logic i_ref_pulse,

    // phy transmit, per module
    output logic [MODULES-1:0][ LANES-1:0][WORD_W-1:0] o_phy_tx_data,
    output logic [MODULES-1:0][WORD_W-1:0]             o_phy_tx_track,

    // phy receive, per module
    input  logic [MODULES-1:0][  LANES-1:0][ WORD_W-1:0] i_phy_rx_data,
    input  logic [MODULES-1:0][ WORD_W-1:0]              i_phy_rx_track,
    input  logic [MODULES-1:0][ WORD_W-1:0]              i_phy_rx_track_edge,
    output logic [MODULES-1:0][  LANES-1:0][DCODE_W-1:0] o_phy_rx_dcode,
    output logic [MODULES-1:0][CCODE_W-1:0]              o_phy_rx_ccode,

    // phy control, the rate shared by every module
    output logic [        1:0] o_phy_rate,
    output logic [MODULES-1:0] o_phy_cal_req,
    input  logic [MODULES-1:0] i_phy_cal_done,
    input  logic [MODULES-1:0] i_phy_ready,

    // sideband serial
    output logic o_sb_tx_clk,
    output logic o_sb_tx_data,
    input  logic i_sb_rx_clk,
    input  logic i_sb_rx_data,

    // apb4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [          31:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [          31:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,

    // axi4 subordinate port, write address
    input  logic              i_s_axi_awvalid,
    output logic              o_s_axi_awready,
    input  logic [  ID_W-1:0] i_s_axi_awid,
    input  logic [ADDR_W-1:0] i_s_axi_awaddr,
    input  logic [ LEN_W-1:0] i_s_axi_awlen,
    input  logic [       2:0] i_s_axi_awsize,
    input  logic [       1:0] i_s_axi_awburst,
    input  logic              i_s_axi_awlock,
    input  logic [       3:0] i_s_axi_awcache,
    input  logic [       2:0] i_s_axi_awprot,
    input  logic [       3:0] i_s_axi_awqos,
    input  logic [       3:0] i_s_axi_awregion,

    // axi4 subordinate port, write data
    input  logic              i_s_axi_wvalid,
    output logic              o_s_axi_wready,
    input  logic [DATA_W-1:0] i_s_axi_wdata,
    input  logic [STRB_W-1:0] i_s_axi_wstrb,
    input  logic              i_s_axi_wlast,

    // axi4 subordinate port, write response
    output logic            o_s_axi_bvalid,
    input  logic            i_s_axi_bready,
    output logic [ID_W-1:0] o_s_axi_bid,
    output logic [     1:0] o_s_axi_bresp,

    // axi4 subordinate port, read address
    input  logic              i_s_axi_arvalid,
    output logic              o_s_axi_arready,
    input  logic [  ID_W-1:0] i_s_axi_arid,
    input  logic [ADDR_W-1:0] i_s_axi_araddr,
    input  logic [ LEN_W-1:0] i_s_axi_arlen,
    input  logic [       2:0] i_s_axi_arsize,
    input  logic [       1:0] i_s_axi_arburst,
    input  logic              i_s_axi_arlock,
    input  logic [       3:0] i_s_axi_arcache,
    input  logic [       2:0] i_s_axi_arprot,
    input  logic [       3:0] i_s_axi_arqos,
    input  logic [       3:0] i_s_axi_arregion,

    // axi4 subordinate port, read data
    output logic              o_s_axi_rvalid,
    input  logic              i_s_axi_rready,
    output logic [  ID_W-1:0] o_s_axi_rid,
    output logic [DATA_W-1:0] o_s_axi_rdata,
    output logic [       1:0] o_s_axi_rresp,
    output logic              o_s_axi_rlast,

    // axi4 manager port, write address
    output logic              o_m_axi_awvalid,
    input  logic              i_m_axi_awready,
    output logic [  ID_W-1:0] o_m_axi_awid,
    output logic [ADDR_W-1:0] o_m_axi_awaddr,
    output logic [ LEN_W-1:0] o_m_axi_awlen,
    output logic [       2:0] o_m_axi_awsize,
    output logic [       1:0] o_m_axi_awburst,
    output logic              o_m_axi_awlock,
    output logic [       3:0] o_m_axi_awcache,
    output logic [       2:0] o_m_axi_awprot,
    output logic [       3:0] o_m_axi_awqos,
    output logic [       3:0] o_m_axi_awregion,

    // axi4 manager port, write data
    output logic              o_m_axi_wvalid,
    input  logic              i_m_axi_wready,
    output logic [DATA_W-1:0] o_m_axi_wdata,
    output logic [STRB_W-1:0] o_m_axi_wstrb,
    output logic              o_m_axi_wlast,

    // axi4 manager port, write response
    input  logic            i_m_axi_bvalid,
    output logic            o_m_axi_bready,
    input  logic [ID_W-1:0] i_m_axi_bid,
    input  logic [     1:0] i_m_axi_bresp,

    // axi4 manager port, read address
    output logic              o_m_axi_arvalid,
    input  logic              i_m_axi_arready,
    output logic [  ID_W-1:0] o_m_axi_arid,
    output logic [ADDR_W-1:0] o_m_axi_araddr,
    output logic [ LEN_W-1:0] o_m_axi_arlen,
    output logic [       2:0] o_m_axi_arsize,
    output logic [       1:0] o_m_axi_arburst,
    output logic              o_m_axi_arlock,
    output logic [       3:0] o_m_axi_arcache,
    output logic [       2:0] o_m_axi_arprot,
    output logic [       3:0] o_m_axi_arqos,
    output logic [       3:0] o_m_axi_arregion,

    // axi4 manager port, read data
    input  logic              i_m_axi_rvalid,
    output logic              o_m_axi_rready,
    input  logic [  ID_W-1:0] i_m_axi_rid,
    input  logic [DATA_W-1:0] i_m_axi_rdata,
    input  logic [       1:0] i_m_axi_rresp,
    input  logic              i_m_axi_rlast,

    // axi4-stream input
    input  logic               i_s_axis_tvalid,
    output logic               o_s_axis_tready,
    input  logic [ DATA_W-1:0] i_s_axis_tdata,
    input  logic               i_s_axis_tlast,
    input  logic [TDEST_W-1:0] i_s_axis_tdest,
    input  logic [TUSER_W-1:0] i_s_axis_tuser,

    // axi4-stream output
    output logic               o_m_axis_tvalid,
    input  logic               i_m_axis_tready,
    output logic [ DATA_W-1:0] o_m_axis_tdata,
    output logic               o_m_axis_tlast,
    output logic [TDEST_W-1:0] o_m_axis_tdest,
    output logic [TUSER_W-1:0] o_m_axis_tuser
);

  localparam int unsigned STACKS = MODULES;
  localparam bit BONDED = MODULES > 1;

  // link-domain control
  link_cfg_t                                                    cfg_pending;
  logic                                                         cfg_seen;
  link_cfg_t                                                    cfg;
  logic                                                         sw_retrain;
  logic         [          MF_W-1:0]                            mf_cnt;
  ll_ctrl_t                                                     ll_ctrl;
  logic                                                         rx_enable;
  logic                                                         fab_down;

  // sequencer status
  train_state_e                                                 train_state;
  logic                                                         link_active;
  logic                                                         link_failed;
  rate_e                                                        link_rate;
  logic                                                         ev_retrain;
  logic         [              31:0]                            linkup_cycles;

  // sideband mailbox, link side
  logic                                                         sbm_tx_valid;
  sb_msg_t                                                      sbm_tx;
  logic                                                         sbm_tx_ready;
  logic                                                         sbm_rx_valid;
  sb_msg_t                                                      sbm_rx;
  logic                                                         sbm_rx_ready;
  logic                                                         sb_link_up;
  logic                                                         sb_partner_new;

  // sideband domain
  logic         [              15:0]                            sb_timeout;
  logic         [              31:0]                            cnt_sb_retx;
  logic                                                         sb_up;
  logic                                                         rra_valid;
  rra_req_t                                                     rra_req;
  logic                                                         rra_ready;
  logic                                                         rra_rsp_valid;
  rra_rsp_t                                                     rra_rsp;
  logic                                                         rri_valid;
  rra_req_t                                                     rri_req;
  logic                                                         rri_rsp_valid;
  logic         [              31:0]                            rri_rdata;

  // training units, per module
  logic         [       MODULES-1:0]                            cal_start;
  logic         [       MODULES-1:0]                            cal_done;
  logic         [       MODULES-1:0]                            cal_fail;
  logic         [       MODULES-1:0]                            track_enable;
  logic         [       MODULES-1:0]                            drift_step;
  logic         [       MODULES-1:0]                            drift_dir;
  logic         [       MODULES-1:0]                            drift_retrain;
  logic         [       MODULES-1:0]                            eye_start;
  logic         [       MODULES-1:0]                            eye_done;
  logic         [       MODULES-1:0][ LANES-1:0]                eye_fail;
  logic         [       MODULES-1:0][ LANES-1:0][    EYE_W-1:0] eye_window;
  logic                                                         dsk_start;
  logic                                                         dsk_done;
  logic         [       MODULES-1:0][ LANES-1:0]                dsk_exclude;
  logic         [       MODULES-1:0][ LANES-1:0]                dsk_fail;
  logic         [       MODULES-1:0][ LANES-1:0][   WORD_W-1:0] dsk_word;
  logic         [        SLIP_W-1:0]                            dsk_phase;

  // lane maps and placement
  tx_mode_e                                                     tx_mode;
  lane_map_t    [       MODULES-1:0]                            tx_map;
  lane_map_t    [       MODULES-1:0]                            rx_map;
  place_e                                                       tx_place;
  place_e                                                       rx_place;
  logic         [       MODULES-1:0]                            mod_flit_en;
  logic         [       MODULES-1:0]                            mod_tx_slot;
  flit_t        [       MODULES-1:0]                            mod_tx_flit;
  logic         [       MODULES-1:0]                            mod_rx_valid;
  logic         [       MODULES-1:0]                            mod_rx_slot;
  flit_t        [       MODULES-1:0]                            mod_rx_flit;

  // link stacks
  logic         [        STACKS-1:0]                            flit_en;
  flit_t        [        STACKS-1:0]                            tx_flit;
  logic         [        STACKS-1:0]                            rx_flit_valid;
  flit_t        [        STACKS-1:0]                            rx_flit;
  logic                                                         tx_half_rate;
  logic                                                         rx_half_rate;
  logic         [        STACKS-1:0]                            lock_drop;

  // credits and markers
  credit_vec_t                                                  credit_init;
  logic                                                         credit_load;
  logic         [        STACKS-1:0]                            credit_ret_valid;
  chan_e        [        STACKS-1:0]                            credit_ret_ch;
  logic         [        STACKS-1:0][CNT_CREDIT_W-1:0]          credit_ret_count;
  logic         [        STACKS-1:0]                            marker_req;
  logic         [        STACKS-1:0]                            marker_sent;
  logic         [        STACKS-1:0]                            marker_seen;
  logic         [        STACKS-1:0][     MF_W-1:0]             marker_latency;
  logic         [        STACKS-1:0]                            offset_small;

  // link-layer events
  logic         [        STACKS-1:0]                            ev_crc;
  logic         [        STACKS-1:0]                            ev_replay;
  logic         [        STACKS-1:0]                            ev_timer;
  logic         [        STACKS-1:0]                            ev_late;
  logic         [        STACKS-1:0][   HELD_W-1:0]             ev_held;
  logic         [        STACKS-1:0][   HELD_W-1:0]             ev_held_det;
  logic         [        STACKS-1:0]                            retry_retrain_req;
  logic         [              31:0]                            cnt_stream_drop;

  // send queues, per stack
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_aw_valid;
  ax_req_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_aw;
  logic         [        STACKS-1:0][         1:0]              txq_aw_pop;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_w_valid;
  w_beat_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_w;
  logic         [        STACKS-1:0][         1:0]              txq_w_pop;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_b_valid;
  b_rsp_t       [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_b;
  logic         [        STACKS-1:0][         1:0]              txq_b_pop;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_ar_valid;
  ax_req_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_ar;
  logic         [        STACKS-1:0][         1:0]              txq_ar_pop;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_r_valid;
  r_beat_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_r;
  logic         [        STACKS-1:0][         1:0]              txq_r_pop;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_s_valid;
  s_beat_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          txq_s;
  logic         [        STACKS-1:0][         1:0]              txq_s_pop;

  // receive buffer writes, per stack
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_aw_we;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] rxb_aw_addr;
  ax_req_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_aw_data;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_w_we;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] rxb_w_addr;
  w_beat_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_w_data;
  logic         [        STACKS-1:0][  B_PER_SLOT-1:0]          rxb_b_we;
  logic         [        STACKS-1:0][  B_PER_SLOT-1:0][RXB_PTR_W-2:0] rxb_b_addr;
  b_rsp_t       [        STACKS-1:0][  B_PER_SLOT-1:0]          rxb_b_data;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_ar_we;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] rxb_ar_addr;
  ax_req_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_ar_data;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_r_we;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] rxb_r_addr;
  r_beat_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_r_data;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_s_we;
  logic         [        STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] rxb_s_addr;
  s_beat_t      [        STACKS-1:0][MSG_PER_FLIT-1:0]          rxb_s_data;
  logic         [        STACKS-1:0][      NUM_CH-1:0][RXB_PTR_W-1:0] rxb_commit;
  logic         [        STACKS-1:0][      NUM_CH-1:0][RXB_PTR_W-1:0] rxb_rdptr;
  logic         [        STACKS-1:0][      NUM_CH-1:0]          rxb_open;

  // lane status for the register file
  lane_stat_t   [       MODULES-1:0][ LANES-1:0]                lane_stat;

  // crypto settings, keys and status
  crypt_cfg_t                                                   crypt_cfg_pending;
  crypt_match_t                                                 crypt_match_pending;
  crypt_cfg_t                                                   crypt_cfg;
  crypt_match_t                                                 crypt_match;
  logic                                                         crypt_bypass;
  logic                                                         crypt_set_held;
  logic                                                         crypt_ev_set_held;
  logic                                                         crypt_drain;
  logic         [        STACKS-1:0]                            crypt_change_valid;
  stream_mask_t                                                 crypt_change_secure;
  logic         [        STACKS-1:0][SEQ_W-1:0]                 crypt_change_seq;
  crypt_exchange_t [     STACKS-1:0]                            crypt_exchange;
  stream_mask_t                                                 crypt_switch_req;
  crypt_status_t                                                crypt_status;
  crypt_event_t                                                 crypt_event;
  logic                                                         key_wr_valid;
  logic                                                         key_wr_ready;
  logic                                                         key_wr_side;
  stream_t                                                      key_wr_stream;
  logic                                                         key_wr_set;
  key_t                                                         key_wr_key;
  fixed_t                                                       key_wr_fixed;
  // read by the crypto units only
  /* verilator lint_off UNUSEDSIGNAL */
  schedule_t    [         SIDES-1:0][STREAMS-1:0][SETS-1:0]     key_schedule;
  block_t       [         SIDES-1:0][STREAMS-1:0][SETS-1:0][HASH_POWERS-1:0] key_powers;
  fixed_t       [         SIDES-1:0][STREAMS-1:0][SETS-1:0]     key_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [         SIDES-1:0][STREAMS-1:0][SETS-1:0]     key_valid;
  stream_mask_t                                                 key_switch_pending;
  logic                                                         key_refused;
  stream_mask_t [        STACKS-1:0]                            tx_switch_pending;
  stream_mask_t [        STACKS-1:0]                            tx_set;
  stream_mask_t [        STACKS-1:0]                            tx_switch;
  stream_mask_t [        STACKS-1:0]                            rx_set;
  stream_mask_t [        STACKS-1:0]                            rx_switch;
  stream_mask_t [        STACKS-1:0]                            rx_retire;
  crypt_ctr_t   [        STACKS-1:0][STREAMS-1:0]               tx_ctr;
  logic         [        STACKS-1:0][SEQ_W-1:0]                 next_seq;
  stream_mask_t [        STACKS-1:0]                            ctr_max;
  logic         [        STACKS-1:0]                            ev_ctr_max;
  logic         [        STACKS-1:0]                            integrity;
  stream_mask_t [        STACKS-1:0]                            integrity_stream;
  logic         [        STACKS-1:0]                            epoch_checked;
  stream_mask_t                                                 integrity_any;
  stream_mask_t                                                 invalidate;
  logic         [        STACKS-1:0][STREAMS-1:0]               rx_exchange;
  logic         [        STACKS-1:0][STREAMS-1:0]               rx_exchange_set;
  logic         [        STACKS-1:0][STREAMS-1:0]               rx_exchange_valid;
  stream_mask_t                                                 integrity_seen_r;
  logic                                                         link_active_r;

  always_comb begin
    for (int module_index = 0; module_index < MODULES; module_index++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_stat[module_index][lane].code = o_phy_rx_dcode[module_index][lane];
        lane_stat[module_index][lane].window = eye_window[module_index][lane];
        lane_stat[module_index][lane].fail_sweep = eye_fail[module_index][lane];
        lane_stat[module_index][lane].fail_corr = dsk_fail[module_index][lane];
      end
    end
  end

  // Entries held by the merge count in deterministic mode only. The x64 build has no merge, and
  // its count stays zero.
  assign ev_held_det = cfg.lat_det ? ev_held : '0;

  rd2d_regs #(
      .MODULES(MODULES),
      .CRYPTO (CRYPTO)
  ) u_regs (
      .i_sb_clk          (i_sb_clk),
      .i_sb_rst_n        (i_sb_rst_n),
      .i_link_clk        (i_link_clk),
      .i_link_rst_n      (i_link_rst_n),
      .i_apb_psel        (i_apb_psel),
      .i_apb_penable     (i_apb_penable),
      .i_apb_pwrite      (i_apb_pwrite),
      .i_apb_paddr       (i_apb_paddr),
      .i_apb_pwdata      (i_apb_pwdata),
      .i_apb_pstrb       (i_apb_pstrb),
      .i_apb_pprot       (i_apb_pprot),
      .o_apb_prdata      (o_apb_prdata),
      .o_apb_pready      (o_apb_pready),
      .o_apb_pslverr     (o_apb_pslverr),
      .o_irq             (o_irq),
      .o_sb_timeout      (sb_timeout),
      .i_sb_up           (sb_up),
      .i_cnt_sb_retx     (cnt_sb_retx),
      .o_rra_valid       (rra_valid),
      .o_rra_req         (rra_req),
      .i_rra_ready       (rra_ready),
      .i_rra_rsp_valid   (rra_rsp_valid),
      .i_rra_rsp         (rra_rsp),
      .i_rri_valid       (rri_valid),
      .i_rri_req         (rri_req),
      .o_rri_rsp_valid   (rri_rsp_valid),
      .o_rri_rdata       (rri_rdata),
      .o_cfg_pending     (cfg_pending),
      .o_cfg_seen        (cfg_seen),
      .o_sw_retrain      (sw_retrain),
      .i_state           (train_state),
      .i_active          (link_active),
      .i_failed          (link_failed),
      .i_rate            (link_rate),
      .i_tx_map          (tx_map),
      .i_rx_map          (rx_map),
      .i_tx_place        (tx_place),
      .i_rx_place        (rx_place),
      .i_latency         (marker_latency[0]),
      .i_offset_small    (|offset_small),
      .i_lane_stat       (lane_stat),
      .i_ev_crc          (ev_crc),
      .i_ev_replay       (ev_replay),
      .i_ev_timer        (ev_timer),
      .i_ev_late         (ev_late),
      .i_ev_held         (ev_held_det),
      .i_ev_retrain      (ev_retrain),
      .i_linkup_cycles   (linkup_cycles),
      .i_cnt_stream_drop (cnt_stream_drop),
      .o_crypt_cfg       (crypt_cfg_pending),
      .o_crypt_match     (crypt_match_pending),
      .o_crypt_switch_req(crypt_switch_req),
      .i_crypt_status    (crypt_status),
      .i_crypt_event     (crypt_event),
      .o_key_wr_valid    (key_wr_valid),
      .i_key_wr_ready    (key_wr_ready),
      .o_key_wr_side     (key_wr_side),
      .o_key_wr_stream   (key_wr_stream),
      .o_key_wr_set      (key_wr_set),
      .o_key_wr_key      (key_wr_key),
      .o_key_wr_fixed    (key_wr_fixed)
  );

  rd2d_sideband #(
      .CRYPTO(CRYPTO)
  ) u_sideband (
      .i_sb_clk       (i_sb_clk),
      .i_sb_rst_n     (i_sb_rst_n),
      .i_link_clk     (i_link_clk),
      .i_link_rst_n   (i_link_rst_n),
      .o_sb_tx_clk    (o_sb_tx_clk),
      .o_sb_tx_data   (o_sb_tx_data),
      .i_sb_rx_clk    (i_sb_rx_clk),
      .i_sb_rx_data   (i_sb_rx_data),
      .i_timeout      (sb_timeout),
      .o_sb_up        (sb_up),
      .o_cnt_retx     (cnt_sb_retx),
      .i_rra_valid    (rra_valid),
      .i_rra_req      (rra_req),
      .o_rra_ready    (rra_ready),
      .o_rra_rsp_valid(rra_rsp_valid),
      .o_rra_rsp      (rra_rsp),
      .o_rri_valid    (rri_valid),
      .o_rri_req      (rri_req),
      .i_rri_rsp_valid(rri_rsp_valid),
      .i_rri_rdata    (rri_rdata),
      .i_msg_valid    (sbm_tx_valid),
      .i_msg          (sbm_tx),
      .o_msg_ready    (sbm_tx_ready),
      .o_msg_valid    (sbm_rx_valid),
      .o_msg          (sbm_rx),
      .i_msg_ready    (sbm_rx_ready),
      .o_link_up      (sb_link_up),
      .o_partner_new  (sb_partner_new)
  );

  // The training epoch restarts with the sideband session, not with the link domain. The
  // reset is registered in its own domain first, so that the crossing starts at a register
  // and not at the port. Neither stage has a reset of its own, because the sideband reset
  // fills them.
  logic sb_rst_r;
  logic epoch_rst_n;

  always_ff @(posedge i_sb_clk) begin
    sb_rst_r <= i_sb_rst_n;
  end

  rd2d_sync #(
      .WIDTH(1)
  ) u_epoch_rst_sync (
      .i_clk   (i_link_clk),
      .i_rst_n (1'b1),
      .i_d     (sb_rst_r),
      .o_q     (epoch_rst_n),
      .o_q_next()
  );

  rd2d_train_seq #(
      .MODULES(MODULES),
      .CRYPTO (CRYPTO)
  ) u_train_seq (
      .i_clk           (i_link_clk),
      .i_rst_n         (i_link_rst_n),
      .i_epoch_rst_n   (epoch_rst_n),
      .i_ref_pulse     (i_ref_pulse),
      .i_cfg_pending   (cfg_pending),
      .i_cfg_seen      (cfg_seen),
      .i_sw_retrain    (sw_retrain),
      .i_fab_down      (fab_down),
      .o_cfg           (cfg),
      .o_mf_cnt        (mf_cnt),
      .o_sb_msg_valid  (sbm_tx_valid),
      .o_sb_msg        (sbm_tx),
      .i_sb_msg_ready  (sbm_tx_ready),
      .i_sb_msg_valid  (sbm_rx_valid),
      .i_sb_msg        (sbm_rx),
      .o_sb_msg_ready  (sbm_rx_ready),
      .i_sb_up         (sb_link_up),
      .i_sb_partner_new(sb_partner_new),
      .o_phy_rate      (o_phy_rate),
      .o_phy_cal_req   (o_phy_cal_req),
      .i_phy_cal_done  (i_phy_cal_done),
      .i_phy_ready     (i_phy_ready),
      .o_cal_start     (cal_start),
      .i_cal_done      (cal_done),
      .i_cal_fail      (cal_fail),
      .o_track_enable  (track_enable),
      .o_eye_start     (eye_start),
      .i_eye_done      (eye_done),
      .i_eye_fail      (eye_fail),
      .o_dsk_start     (dsk_start),
      .i_dsk_done      (dsk_done),
      .o_dsk_exclude   (dsk_exclude),
      .i_dsk_fail      (dsk_fail),
      .i_drift_retrain (drift_retrain),
      .o_tx_mode       (tx_mode),
      .o_tx_map        (tx_map),
      .o_rx_map        (rx_map),
      .o_tx_place      (tx_place),
      .o_rx_place      (rx_place),
      .o_ll_ctrl       (ll_ctrl),
      .o_rx_enable     (rx_enable),
      .o_credit_init   (credit_init),
      .o_credit_load   (credit_load),
      .o_marker_req    (marker_req),
      .i_marker_sent   (marker_sent),
      .i_marker_seen   (marker_seen),
      .i_marker_latency(marker_latency),
      .i_retry_retrain (retry_retrain_req),
      .o_state         (train_state),
      .o_active        (link_active),
      .o_failed        (link_failed),
      .o_rate          (link_rate),
      .o_ev_retrain    (ev_retrain),
      .o_linkup_cycles (linkup_cycles),
      .i_crypt_cfg_pending  (crypt_cfg_pending),
      .i_crypt_match_pending(crypt_match_pending),
      .i_tx_ctr             (tx_ctr),
      .i_tx_set             (tx_set),
      .i_tx_key_valid       (key_valid[SIDE_TX]),
      .i_rx_key_valid       (key_valid[SIDE_RX]),
      .i_next_seq           (next_seq),
      .i_integrity          (|integrity),
      .i_integrity_stream   (integrity_any),
      .o_crypt_cfg          (crypt_cfg),
      .o_crypt_match        (crypt_match),
      .o_crypt_bypass       (crypt_bypass),
      .o_crypt_set_held     (crypt_set_held),
      .o_crypt_ev_set_held  (crypt_ev_set_held),
      .o_crypt_change_valid (crypt_change_valid),
      .o_crypt_change_secure(crypt_change_secure),
      .o_crypt_change_seq   (crypt_change_seq),
      .o_crypt_drain        (crypt_drain),
      .o_exchange           (crypt_exchange)
  );

  // key sets of both sides, shared by the stacks
  always_comb begin
    integrity_any = '0;
    invalidate = '0;
    rx_exchange = '0;
    rx_exchange_set = '0;
    rx_exchange_valid = '0;
    for (int stack = 0; stack < STACKS; stack++) begin
      if (integrity[stack]) begin
        integrity_any = integrity_any | integrity_stream[stack];
      end
      if (crypt_exchange[stack].valid) begin
        rx_exchange[stack][crypt_exchange[stack].stream] = 1'b1;
        rx_exchange_set[stack][crypt_exchange[stack].stream] = crypt_exchange[stack].set;
        rx_exchange_valid[stack][crypt_exchange[stack].stream] = crypt_exchange[stack].key_valid;
        if (crypt_exchange[stack].failure) begin
          invalidate[crypt_exchange[stack].stream] = 1'b1;
        end
      end
    end
    invalidate = invalidate | integrity_any;
  end

  if (CRYPTO != 0) begin : g_crypt_key
    rd2d_crypt_key #(
        .STACKS(STACKS)
    ) u_crypt_key (
        .i_clk              (i_link_clk),
        .i_rst_n            (i_link_rst_n),
        .i_wr_valid         (key_wr_valid),
        .o_wr_ready         (key_wr_ready),
        .i_wr_side          (key_wr_side),
        .i_wr_stream        (key_wr_stream),
        .i_wr_set           (key_wr_set),
        .i_wr_key           (key_wr_key),
        .i_wr_fixed         (key_wr_fixed),
        .i_switch_req       (crypt_switch_req),
        .i_invalidate       (invalidate),
        .i_tx_switch        (tx_switch),
        .o_tx_switch_pending(tx_switch_pending),
        .o_tx_set           (tx_set),
        .i_rx_switch        (rx_switch),
        .i_rx_retire        (rx_retire),
        .i_rx_exchange      (rx_exchange),
        .i_rx_exchange_set  (rx_exchange_set),
        .i_rx_exchange_valid(rx_exchange_valid),
        .o_rx_set           (rx_set),
        .o_rx_keep          (),
        .o_schedule         (key_schedule),
        .o_powers           (key_powers),
        .o_fixed            (key_fixed),
        .o_key_valid        (key_valid),
        .o_switch_pending   (key_switch_pending),
        .o_key_refused      (key_refused)
    );
  end else begin : g_no_crypt_key
    // the other builds leave the crypto requests unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_crypt;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_crypt = ^{
        key_wr_valid,
        key_wr_side,
        key_wr_stream,
        key_wr_set,
        key_wr_key,
        key_wr_fixed,
        crypt_switch_req,
        tx_switch,
        rx_switch,
        rx_retire,
        rx_exchange,
        rx_exchange_set,
        rx_exchange_valid,
        crypt_change_valid,
        crypt_change_secure,
        crypt_change_seq
    };

    assign key_wr_ready       = 1'b0;
    assign tx_switch_pending  = '0;
    assign tx_set             = '0;
    assign rx_set             = '0;
    /* verilator lint_off WIDTHCONCAT */
    assign key_schedule       = '0;
    assign key_powers         = '0;
    /* verilator lint_on WIDTHCONCAT */
    assign key_fixed          = '0;
    assign key_valid          = '0;
    assign key_switch_pending = '0;
    assign key_refused        = 1'b0;
  end

  // A stream's integrity bit stays set until the link is next active.
  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n) begin
      integrity_seen_r <= '0;
      link_active_r    <= 1'b0;
    end else begin
      link_active_r <= link_active;
      if (link_active && !link_active_r) begin
        integrity_seen_r <= integrity_any;
      end else begin
        integrity_seen_r <= integrity_seen_r | integrity_any;
      end
    end
  end

  // status reports stack 0 only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_stack_status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_stack_status = ^{rx_set, epoch_checked};

  always_comb begin
    crypt_status                = '0;
    crypt_status.key_valid      = key_valid;
    crypt_status.integrity      = integrity_seen_r;
    crypt_status.switch_pending = key_switch_pending;
    crypt_status.rx_set         = rx_set[0];
    crypt_status.tx_set         = tx_set[0];
    crypt_status.set_held       = crypt_set_held;
    crypt_status.bypass         = crypt_bypass;
    crypt_status.secure         = crypt_cfg.secure;
    for (int stack = 0; stack < STACKS; stack++) begin
      crypt_status.ctr_max = crypt_status.ctr_max | ctr_max[stack];
    end
    crypt_event.key_refused   = key_refused;
    crypt_event.ctr_max       = |ev_ctr_max;
    crypt_event.set_held      = crypt_ev_set_held;
    crypt_event.integrity     = |integrity;
    crypt_event.epoch_checked = epoch_checked[0];
  end

  // clock calibration, eye sweep and lane map of each physical module
  for (genvar m = 0; m < MODULES; m++) begin : g_module
    rd2d_clk_cal u_clk_cal (
        .i_clk          (i_link_clk),
        .i_rst_n        (i_link_rst_n),
        .i_hyst         (cfg.hyst),
        .i_start        (cal_start[m]),
        .o_done         (cal_done[m]),
        .o_fail         (cal_fail[m]),
        .i_track_enable (track_enable[m]),
        .i_track_data   (i_phy_rx_track[m]),
        .i_track_edge   (i_phy_rx_track_edge[m]),
        .o_ccode        (o_phy_rx_ccode[m]),
        .i_step_allow   (mod_flit_en[m]),
        .o_drift_step   (drift_step[m]),
        .o_drift_dir    (drift_dir[m]),
        .o_drift_retrain(drift_retrain[m])
    );

    rd2d_eye_sweep u_eye_sweep (
        .i_clk       (i_link_clk),
        .i_rst_n     (i_link_rst_n),
        .i_dwell     (cfg.dwell),
        .i_settle    (cfg.settle),
        .i_min_eye   (cfg.min_eye),
        .i_start     (eye_start[m]),
        .o_done      (eye_done[m]),
        .i_rx_data   (i_phy_rx_data[m]),
        .i_drift_step(drift_step[m]),
        .i_drift_dir (drift_dir[m]),
        .o_dcode     (o_phy_rx_dcode[m]),
        .o_lane_fail (eye_fail[m]),
        .o_window    (eye_window[m])
    );

    rd2d_lane_map u_lane_map (
        .i_clk          (i_link_clk),
        .i_rst_n        (i_link_rst_n),
        .i_tx_mode      (tx_mode),
        .i_tx_map       (tx_map[m]),
        .i_tx_flit      (mod_tx_flit[m]),
        .o_tx_flit_en   (mod_flit_en[m]),
        .o_tx_slot      (mod_tx_slot[m]),
        .o_phy_tx_data  (o_phy_tx_data[m]),
        .o_phy_tx_track (o_phy_tx_track[m]),
        .i_rx_map       (rx_map[m]),
        .i_rx_word      (dsk_word[m]),
        .i_rx_phase     (dsk_phase),
        .o_rx_flit_valid(mod_rx_valid[m]),
        .o_rx_slot      (mod_rx_slot[m]),
        .o_rx_flit      (mod_rx_flit[m])
    );
  end

  // one deskew over the lanes of every module, so that all lanes meet on one common word
  rd2d_deskew #(
      .NUM_LANES(MODULES * LANES)
  ) u_deskew (
      .i_clk         (i_link_clk),
      .i_rst_n       (i_link_rst_n),
      .i_start       (dsk_start),
      .o_done        (dsk_done),
      .i_lane_exclude(dsk_exclude),
      .o_lane_fail   (dsk_fail),
      .i_rx_data     (i_phy_rx_data),
      .o_word        (dsk_word),
      .o_phase       (dsk_phase)
  );

  // stacks on modules
  if (BONDED) begin : g_bond
    rd2d_bond_xbar u_bond_xbar (
        .i_clk              (i_link_clk),
        .i_rst_n            (i_link_rst_n),
        .i_tx_place         (tx_place),
        .i_rx_place         (rx_place),
        .i_mod_tx_flit_en   (mod_flit_en),
        .i_mod_tx_slot      (mod_tx_slot),
        .o_mod_tx_flit      (mod_tx_flit),
        .i_mod_rx_flit_valid(mod_rx_valid),
        .i_mod_rx_slot      (mod_rx_slot),
        .i_mod_rx_flit      (mod_rx_flit),
        .o_stk_flit_en      (flit_en),
        .i_stk_tx_flit      (tx_flit),
        .o_stk_rx_flit_valid(rx_flit_valid),
        .o_stk_rx_flit      (rx_flit)
    );

    assign tx_half_rate = tx_place != PLACE_SPLIT;
    assign rx_half_rate = rx_place != PLACE_SPLIT;
  end else begin : g_single
    // the x64 build has no slots, so its slot outputs stay unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_slots;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_slots = ^{mod_tx_slot, mod_rx_slot};
    assign flit_en = mod_flit_en;
    assign mod_tx_flit = tx_flit;
    assign rx_flit_valid = mod_rx_valid;
    assign rx_flit = mod_rx_flit;
    assign tx_half_rate = 1'b0;
    assign rx_half_rate = 1'b0;
  end

  // link layer of each stack
  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    // packer to replay buffer to header merge
    logic                                   pack_valid;
    logic       [SLOTS-1:0][   TAG_W-1:0]   pack_tags;
    flit_body_t                             pack_slots;
    logic                                   pack_ready;
    flit_kind_e                             body_kind;
    logic       [SEQ_W-1:0]                 body_seq;
    logic       [SLOTS-1:0][   TAG_W-1:0]   body_tags;
    flit_body_t                             body_slots;
    logic       [SEQ_W-1:0]                 hdr_ack;
    logic                                   hdr_nak;

    // receive check
    logic                                   chk_valid;
    logic                                   chk_crc_ok;
    flit_kind_e                             chk_kind;
    logic       [SEQ_W-1:0]                 chk_seq;
    logic       [SEQ_W-1:0]                 chk_ack;
    logic                                   chk_nak;
    logic                                   chk_drop;
    logic                                   chk_accept;
    logic       [SEQ_W-1:0]                 exp_seq;
    logic                                   chk_force;
    logic                                   lock_in;
    crypt_hdr_t                             body_crypt;
    crypt_pack_t                            pack_crypt;
    logic                                   send_valid;
    logic       [SLOTS-1:0][   TAG_W-1:0]   send_tags;
    flit_body_t                             send_slots;
    crypt_hdr_t                             send_crypt;
    logic                                   send_ready;
    logic                                   send_empty;
    logic                                   replay_empty;
    logic                                   acc_valid;
    flit_hdr_t                              acc_hdr;
    flit_body_t                             acc_slots;
    logic                                   plain_valid;
    flit_hdr_t                              plain_hdr;
    flit_body_t                             plain_slots;
    logic       [SEQ_W-1:0]                 checked_seq;

    // the partner stack's drops, in deterministic mode of the bonded build
    assign lock_in = BONDED ? lock_drop[STACKS-1-s] : 1'b0;

    rd2d_flit_tx #(
        .CRYPTO(CRYPTO)
    ) u_flit_tx (
        .i_clk             (i_link_clk),
        .i_rst_n           (i_link_rst_n),
        .i_flit_en         (flit_en[s]),
        .i_half_rate       (tx_half_rate),
        .i_weight_axi      (cfg.weight_axi),
        .i_weight_stream   (cfg.weight_stream),
        .i_b_age           (cfg.b_age),
        .i_ll_ctrl         (ll_ctrl),
        .i_credit_init     (credit_init),
        .i_credit_load     (credit_load),
        .i_credit_ret_valid(credit_ret_valid[s]),
        .i_credit_ret_ch   (credit_ret_ch[s]),
        .i_credit_ret_count(credit_ret_count[s]),
        .i_rxb_rdptr       (rxb_rdptr[s]),
        .i_aw_valid        (txq_aw_valid[s]),
        .i_aw              (txq_aw[s]),
        .o_aw_pop          (txq_aw_pop[s]),
        .i_w_valid         (txq_w_valid[s]),
        .i_w               (txq_w[s]),
        .o_w_pop           (txq_w_pop[s]),
        .i_b_valid         (txq_b_valid[s]),
        .i_b               (txq_b[s]),
        .o_b_pop           (txq_b_pop[s]),
        .i_ar_valid        (txq_ar_valid[s]),
        .i_ar              (txq_ar[s]),
        .o_ar_pop          (txq_ar_pop[s]),
        .i_r_valid         (txq_r_valid[s]),
        .i_r               (txq_r[s]),
        .o_r_pop           (txq_r_pop[s]),
        .i_s_valid         (txq_s_valid[s]),
        .i_s               (txq_s[s]),
        .o_s_pop           (txq_s_pop[s]),
        .o_pack_valid      (pack_valid),
        .o_pack_tags       (pack_tags),
        .o_pack_slots      (pack_slots),
        .i_pack_ready      (pack_ready),
        .i_body_kind       (body_kind),
        .i_body_seq        (body_seq),
        .i_body_tags       (body_tags),
        .i_body_slots      (body_slots),
        .i_hdr_ack         (hdr_ack),
        .i_hdr_nak         (hdr_nak),
        .i_mf_cnt          (mf_cnt),
        .i_marker_req      (marker_req[s]),
        .o_marker_sent     (marker_sent[s]),
        .o_tx_flit         (tx_flit[s]),
        .i_crypt_bypass    (crypt_bypass),
        .i_crypt_cfg       (crypt_cfg),
        .i_crypt_drain     (crypt_drain),
        .i_replay_empty    (replay_empty),
        .i_send_empty      (send_empty),
        .i_tx_set          (tx_set[s]),
        .i_tx_switch_pending(tx_switch_pending[s]),
        .o_tx_switch       (tx_switch[s]),
        .i_tx_key_valid    (key_valid[SIDE_TX]),
        .o_pack_crypt      (pack_crypt),
        .i_body_crypt      (body_crypt),
        .o_tx_ctr          (tx_ctr[s]),
        .o_next_seq        (next_seq[s]),
        .o_ctr_max         (ctr_max[s]),
        .o_ev_ctr_max      (ev_ctr_max[s])
    );

    // send unit between the packer and the replay buffer
    if (CRYPTO != 0) begin : g_crypt_tx
      rd2d_crypt_tx #(
          .STACK(s)
      ) u_crypt_tx (
          .i_clk     (i_link_clk),
          .i_rst_n   (i_link_rst_n),
          .i_flit_en (flit_en[s]),
          .i_clear   (ll_ctrl.link_reset),
          .i_bypass  (crypt_bypass),
          .i_valid   (pack_valid),
          .i_tags    (pack_tags),
          .i_slots   (pack_slots),
          .i_crypt   (pack_crypt),
          .o_ready   (pack_ready),
          .o_valid   (send_valid),
          .o_tags    (send_tags),
          .o_slots   (send_slots),
          .o_crypt   (send_crypt),
          .i_ready   (send_ready),
          .i_schedule(key_schedule[SIDE_TX]),
          .i_powers  (key_powers[SIDE_TX]),
          .i_fixed   (key_fixed[SIDE_TX]),
          .o_empty   (send_empty)
      );
    end else begin : g_no_crypt_tx
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_pack_crypt;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_pack_crypt = ^pack_crypt;
      assign send_valid = pack_valid;
      assign send_tags  = pack_tags;
      assign send_slots = pack_slots;
      assign send_crypt = '0;
      assign pack_ready = send_ready;
      assign send_empty = 1'b1;
    end

    rd2d_retry #(
        .CRYPTO(CRYPTO)
    ) u_retry (
        .i_clk          (i_link_clk),
        .i_rst_n        (i_link_rst_n),
        .i_flit_en      (flit_en[s]),
        .i_replay_timer (cfg.replay_timer),
        .i_timer_retrain(cfg.timer_retrain),
        .i_ll_ctrl      (ll_ctrl),
        .i_pack_valid   (send_valid),
        .i_pack_tags    (send_tags),
        .i_pack_slots   (send_slots),
        .o_pack_ready   (send_ready),
        .o_body_kind    (body_kind),
        .o_body_seq     (body_seq),
        .o_body_tags    (body_tags),
        .o_body_slots   (body_slots),
        .o_hdr_ack      (hdr_ack),
        .o_hdr_nak      (hdr_nak),
        .i_chk_valid    (chk_valid),
        .i_chk_crc_ok   (chk_crc_ok),
        .i_chk_kind     (chk_kind),
        .i_chk_seq      (chk_seq),
        .i_chk_ack      (chk_ack),
        .i_chk_nak      (chk_nak),
        .i_chk_drop     (chk_drop),
        .i_chk_force    (chk_force),
        .o_chk_accept   (chk_accept),
        .o_exp_seq      (exp_seq),
        .o_retrain_req  (retry_retrain_req[s]),
        .o_empty        (replay_empty),
        .o_ev_replay    (ev_replay[s]),
        .o_ev_timer     (ev_timer[s]),
        .i_pack_crypt   (send_crypt),
        .o_body_crypt   (body_crypt)
    );

    rd2d_flit_rx #(
        .STACK (s),
        .CRYPTO(CRYPTO)
    ) u_flit_rx (
        .i_clk             (i_link_clk),
        .i_rst_n           (i_link_rst_n),
        .i_rx_enable       (rx_enable),
        .i_ll_ctrl         (ll_ctrl),
        .i_lat_det         (cfg.lat_det),
        .i_offset          (cfg.offset),
        .i_mf_cnt          (mf_cnt),
        .i_half_rate       (rx_half_rate),
        .i_lock_en         (1'(BONDED)),
        .i_lock_drop       (lock_in),
        .o_lock_drop       (lock_drop[s]),
        .i_rx_flit_valid   (rx_flit_valid[s]),
        .i_rx_flit         (rx_flit[s]),
        .o_chk_valid       (chk_valid),
        .o_chk_crc_ok      (chk_crc_ok),
        .o_chk_kind        (chk_kind),
        .o_chk_seq         (chk_seq),
        .o_chk_ack         (chk_ack),
        .o_chk_nak         (chk_nak),
        .o_chk_drop        (chk_drop),
        .o_chk_force       (chk_force),
        .i_chk_accept      (chk_accept),
        .i_exp_seq         (exp_seq),
        .o_credit_ret_valid(credit_ret_valid[s]),
        .o_credit_ret_ch   (credit_ret_ch[s]),
        .o_credit_ret_count(credit_ret_count[s]),
        .o_marker_seen     (marker_seen[s]),
        .o_marker_latency  (marker_latency[s]),
        .o_offset_small    (offset_small[s]),
        .o_rxb_aw_we       (rxb_aw_we[s]),
        .o_rxb_aw_addr     (rxb_aw_addr[s]),
        .o_rxb_aw_data     (rxb_aw_data[s]),
        .o_rxb_w_we        (rxb_w_we[s]),
        .o_rxb_w_addr      (rxb_w_addr[s]),
        .o_rxb_w_data      (rxb_w_data[s]),
        .o_rxb_b_we        (rxb_b_we[s]),
        .o_rxb_b_addr      (rxb_b_addr[s]),
        .o_rxb_b_data      (rxb_b_data[s]),
        .o_rxb_ar_we       (rxb_ar_we[s]),
        .o_rxb_ar_addr     (rxb_ar_addr[s]),
        .o_rxb_ar_data     (rxb_ar_data[s]),
        .o_rxb_r_we        (rxb_r_we[s]),
        .o_rxb_r_addr      (rxb_r_addr[s]),
        .o_rxb_r_data      (rxb_r_data[s]),
        .o_rxb_s_we        (rxb_s_we[s]),
        .o_rxb_s_addr      (rxb_s_addr[s]),
        .o_rxb_s_data      (rxb_s_data[s]),
        .o_rxb_commit      (rxb_commit[s]),
        .i_rxb_rdptr       (rxb_rdptr[s]),
        .i_rxb_open        (rxb_open[s]),
        .o_ev_crc          (ev_crc[s]),
        .o_ev_late         (ev_late[s]),
        .i_crypt_on        (CRYPTO != 0 && !crypt_bypass),
        .o_acc_valid       (acc_valid),
        .o_acc_hdr         (acc_hdr),
        .o_acc_slots       (acc_slots),
        .i_plain_valid     (plain_valid),
        .i_plain_hdr       (plain_hdr),
        .i_plain_slots     (plain_slots),
        .i_checked_seq     (checked_seq)
    );

    // receive unit between the check and the unpack
    if (CRYPTO != 0) begin : g_crypt_rx
      rd2d_crypt_rx #(
          .STACK(s)
      ) u_crypt_rx (
          .i_clk             (i_link_clk),
          .i_rst_n           (i_link_rst_n),
          .i_clear           (ll_ctrl.link_reset),
          .i_bypass          (crypt_bypass),
          .i_valid           (acc_valid),
          .i_hdr             (acc_hdr),
          .i_slots           (acc_slots),
          .i_secure          (crypt_cfg.secure),
          .i_change_valid    (crypt_change_valid[s]),
          .i_change_secure   (crypt_change_secure),
          .i_change_seq      (crypt_change_seq[s]),
          .o_valid           (plain_valid),
          .o_hdr             (plain_hdr),
          .o_slots           (plain_slots),
          .o_checked_seq     (checked_seq),
          .i_schedule        (key_schedule[SIDE_RX]),
          .i_powers          (key_powers[SIDE_RX]),
          .i_fixed           (key_fixed[SIDE_RX]),
          .i_key_valid       (key_valid[SIDE_RX]),
          .i_rx_set          (rx_set[s]),
          .o_rx_switch       (rx_switch[s]),
          .o_rx_retire       (rx_retire[s]),
          .i_exchange        (crypt_exchange[s]),
          .o_integrity       (integrity[s]),
          .o_integrity_stream(integrity_stream[s]),
          .o_epoch_checked   (epoch_checked[s]),
          .o_rx_ctr          ()
      );
    end else begin : g_no_crypt_rx
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_accepted;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_accepted     = ^{acc_valid, acc_hdr, acc_slots};
      assign plain_valid         = 1'b0;
      assign plain_hdr           = '0;
      assign plain_slots         = '0;
      assign checked_seq         = '0;
      assign rx_switch[s]        = '0;
      assign rx_retire[s]        = '0;
      assign integrity[s]        = 1'b0;
      assign integrity_stream[s] = '0;
      assign epoch_checked[s]    = 1'b0;
    end
  end

  rd2d_proto #(
      .STACKS(STACKS),
      .CRYPTO(CRYPTO)
  ) u_proto (
      .i_fab_clk        (i_fab_clk),
      .i_fab_rst_n      (i_fab_rst_n),
      .i_link_clk       (i_link_clk),
      .i_link_rst_n     (i_link_rst_n),
      .i_ll_ctrl        (ll_ctrl),
      .i_crypt_match    (crypt_match),
      .i_s_axi_awvalid  (i_s_axi_awvalid),
      .o_s_axi_awready  (o_s_axi_awready),
      .i_s_axi_awid     (i_s_axi_awid),
      .i_s_axi_awaddr   (i_s_axi_awaddr),
      .i_s_axi_awlen    (i_s_axi_awlen),
      .i_s_axi_awsize   (i_s_axi_awsize),
      .i_s_axi_awburst  (i_s_axi_awburst),
      .i_s_axi_awlock   (i_s_axi_awlock),
      .i_s_axi_awcache  (i_s_axi_awcache),
      .i_s_axi_awprot   (i_s_axi_awprot),
      .i_s_axi_awqos    (i_s_axi_awqos),
      .i_s_axi_awregion (i_s_axi_awregion),
      .i_s_axi_wvalid   (i_s_axi_wvalid),
      .o_s_axi_wready   (o_s_axi_wready),
      .i_s_axi_wdata    (i_s_axi_wdata),
      .i_s_axi_wstrb    (i_s_axi_wstrb),
      .i_s_axi_wlast    (i_s_axi_wlast),
      .o_s_axi_bvalid   (o_s_axi_bvalid),
      .i_s_axi_bready   (i_s_axi_bready),
      .o_s_axi_bid      (o_s_axi_bid),
      .o_s_axi_bresp    (o_s_axi_bresp),
      .i_s_axi_arvalid  (i_s_axi_arvalid),
      .o_s_axi_arready  (o_s_axi_arready),
      .i_s_axi_arid     (i_s_axi_arid),
      .i_s_axi_araddr   (i_s_axi_araddr),
      .i_s_axi_arlen    (i_s_axi_arlen),
      .i_s_axi_arsize   (i_s_axi_arsize),
      .i_s_axi_arburst  (i_s_axi_arburst),
      .i_s_axi_arlock   (i_s_axi_arlock),
      .i_s_axi_arcache  (i_s_axi_arcache),
      .i_s_axi_arprot   (i_s_axi_arprot),
      .i_s_axi_arqos    (i_s_axi_arqos),
      .i_s_axi_arregion (i_s_axi_arregion),
      .o_s_axi_rvalid   (o_s_axi_rvalid),
      .i_s_axi_rready   (i_s_axi_rready),
      .o_s_axi_rid      (o_s_axi_rid),
      .o_s_axi_rdata    (o_s_axi_rdata),
      .o_s_axi_rresp    (o_s_axi_rresp),
      .o_s_axi_rlast    (o_s_axi_rlast),
      .o_m_axi_awvalid  (o_m_axi_awvalid),
      .i_m_axi_awready  (i_m_axi_awready),
      .o_m_axi_awid     (o_m_axi_awid),
      .o_m_axi_awaddr   (o_m_axi_awaddr),
      .o_m_axi_awlen    (o_m_axi_awlen),
      .o_m_axi_awsize   (o_m_axi_awsize),
      .o_m_axi_awburst  (o_m_axi_awburst),
      .o_m_axi_awlock   (o_m_axi_awlock),
      .o_m_axi_awcache  (o_m_axi_awcache),
      .o_m_axi_awprot   (o_m_axi_awprot),
      .o_m_axi_awqos    (o_m_axi_awqos),
      .o_m_axi_awregion (o_m_axi_awregion),
      .o_m_axi_wvalid   (o_m_axi_wvalid),
      .i_m_axi_wready   (i_m_axi_wready),
      .o_m_axi_wdata    (o_m_axi_wdata),
      .o_m_axi_wstrb    (o_m_axi_wstrb),
      .o_m_axi_wlast    (o_m_axi_wlast),
      .i_m_axi_bvalid   (i_m_axi_bvalid),
      .o_m_axi_bready   (o_m_axi_bready),
      .i_m_axi_bid      (i_m_axi_bid),
      .i_m_axi_bresp    (i_m_axi_bresp),
      .o_m_axi_arvalid  (o_m_axi_arvalid),
      .i_m_axi_arready  (i_m_axi_arready),
      .o_m_axi_arid     (o_m_axi_arid),
      .o_m_axi_araddr   (o_m_axi_araddr),
      .o_m_axi_arlen    (o_m_axi_arlen),
      .o_m_axi_arsize   (o_m_axi_arsize),
      .o_m_axi_arburst  (o_m_axi_arburst),
      .o_m_axi_arlock   (o_m_axi_arlock),
      .o_m_axi_arcache  (o_m_axi_arcache),
      .o_m_axi_arprot   (o_m_axi_arprot),
      .o_m_axi_arqos    (o_m_axi_arqos),
      .o_m_axi_arregion (o_m_axi_arregion),
      .i_m_axi_rvalid   (i_m_axi_rvalid),
      .o_m_axi_rready   (o_m_axi_rready),
      .i_m_axi_rid      (i_m_axi_rid),
      .i_m_axi_rdata    (i_m_axi_rdata),
      .i_m_axi_rresp    (i_m_axi_rresp),
      .i_m_axi_rlast    (i_m_axi_rlast),
      .i_s_axis_tvalid  (i_s_axis_tvalid),
      .o_s_axis_tready  (o_s_axis_tready),
      .i_s_axis_tdata   (i_s_axis_tdata),
      .i_s_axis_tlast   (i_s_axis_tlast),
      .i_s_axis_tdest   (i_s_axis_tdest),
      .i_s_axis_tuser   (i_s_axis_tuser),
      .o_m_axis_tvalid  (o_m_axis_tvalid),
      .i_m_axis_tready  (i_m_axis_tready),
      .o_m_axis_tdata   (o_m_axis_tdata),
      .o_m_axis_tlast   (o_m_axis_tlast),
      .o_m_axis_tdest   (o_m_axis_tdest),
      .o_m_axis_tuser   (o_m_axis_tuser),
      .o_txq_aw_valid   (txq_aw_valid),
      .o_txq_aw         (txq_aw),
      .i_txq_aw_pop     (txq_aw_pop),
      .o_txq_w_valid    (txq_w_valid),
      .o_txq_w          (txq_w),
      .i_txq_w_pop      (txq_w_pop),
      .o_txq_b_valid    (txq_b_valid),
      .o_txq_b          (txq_b),
      .i_txq_b_pop      (txq_b_pop),
      .o_txq_ar_valid   (txq_ar_valid),
      .o_txq_ar         (txq_ar),
      .i_txq_ar_pop     (txq_ar_pop),
      .o_txq_r_valid    (txq_r_valid),
      .o_txq_r          (txq_r),
      .i_txq_r_pop      (txq_r_pop),
      .o_txq_s_valid    (txq_s_valid),
      .o_txq_s          (txq_s),
      .i_txq_s_pop      (txq_s_pop),
      .i_rxb_aw_we      (rxb_aw_we),
      .i_rxb_aw_addr    (rxb_aw_addr),
      .i_rxb_aw_data    (rxb_aw_data),
      .i_rxb_w_we       (rxb_w_we),
      .i_rxb_w_addr     (rxb_w_addr),
      .i_rxb_w_data     (rxb_w_data),
      .i_rxb_b_we       (rxb_b_we),
      .i_rxb_b_addr     (rxb_b_addr),
      .i_rxb_b_data     (rxb_b_data),
      .i_rxb_ar_we      (rxb_ar_we),
      .i_rxb_ar_addr    (rxb_ar_addr),
      .i_rxb_ar_data    (rxb_ar_data),
      .i_rxb_r_we       (rxb_r_we),
      .i_rxb_r_addr     (rxb_r_addr),
      .i_rxb_r_data     (rxb_r_data),
      .i_rxb_s_we       (rxb_s_we),
      .i_rxb_s_addr     (rxb_s_addr),
      .i_rxb_s_data     (rxb_s_data),
      .i_rxb_commit     (rxb_commit),
      .o_rxb_rdptr      (rxb_rdptr),
      .o_rxb_open       (rxb_open),
      .o_ev_held        (ev_held),
      .o_cnt_stream_drop(cnt_stream_drop),
      .o_fab_down       (fab_down)
  );

  if (CRYPTO > 1) begin : g_crypto_check
    $error("rd2d_top: CRYPTO %0d must be 0 or 1", CRYPTO);
  end

endmodule
