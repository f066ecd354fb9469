module rd2d_proto
  import rd2d_pkg::*;
#(
    parameter int unsigned STACKS = 1,
    parameter int unsigned CRYPTO = 0
) (
    input  logic                                                        i_fab_clk,
    input  logic                                                        i_fab_rst_n,
    input  logic                                                        i_link_clk,
    input  logic                                                        i_link_rst_n,
    input  ll_ctrl_t                                                    i_ll_ctrl,
    input  crypt_match_t                                                i_crypt_match,
    input  logic                                                        i_s_axi_awvalid,
    output logic                                                        o_s_axi_awready,
    input  logic         [   ID_W-1:0]                                  i_s_axi_awid,
    input  logic         [ ADDR_W-1:0]                                  i_s_axi_awaddr,
    input  logic         [  LEN_W-1:0]                                  i_s_axi_awlen,
    input  logic         [        2:0]                                  i_s_axi_awsize,
    input  logic         [        1:0]                                  i_s_axi_awburst,
    input  logic                                                        i_s_axi_awlock,
    input  logic         [        3:0]                                  i_s_axi_awcache,
    input  logic         [        2:0]                                  i_s_axi_awprot,
    input  logic         [        3:0]                                  i_s_axi_awqos,
    input  logic         [        3:0]                                  i_s_axi_awregion,
    input  logic                                                        i_s_axi_wvalid,
    output logic                                                        o_s_axi_wready,
    input  logic         [ DATA_W-1:0]                                  i_s_axi_wdata,
    input  logic         [ STRB_W-1:0]                                  i_s_axi_wstrb,
    input  logic                                                        i_s_axi_wlast,
    output logic                                                        o_s_axi_bvalid,
    input  logic                                                        i_s_axi_bready,
    output logic         [   ID_W-1:0]                                  o_s_axi_bid,
    output logic         [        1:0]                                  o_s_axi_bresp,
    input  logic                                                        i_s_axi_arvalid,
    output logic                                                        o_s_axi_arready,
    input  logic         [   ID_W-1:0]                                  i_s_axi_arid,
    input  logic         [ ADDR_W-1:0]                                  i_s_axi_araddr,
    input  logic         [  LEN_W-1:0]                                  i_s_axi_arlen,
    input  logic         [        2:0]                                  i_s_axi_arsize,
    input  logic         [        1:0]                                  i_s_axi_arburst,
    input  logic                                                        i_s_axi_arlock,
    input  logic         [        3:0]                                  i_s_axi_arcache,
    input  logic         [        2:0]                                  i_s_axi_arprot,
    input  logic         [        3:0]                                  i_s_axi_arqos,
    input  logic         [        3:0]                                  i_s_axi_arregion,
    output logic                                                        o_s_axi_rvalid,
    input  logic                                                        i_s_axi_rready,
    output logic         [   ID_W-1:0]                                  o_s_axi_rid,
    output logic         [ DATA_W-1:0]                                  o_s_axi_rdata,
    output logic         [        1:0]                                  o_s_axi_rresp,
    output logic                                                        o_s_axi_rlast,
    output logic                                                        o_m_axi_awvalid,
    input  logic                                                        i_m_axi_awready,
    output logic         [   ID_W-1:0]                                  o_m_axi_awid,
    output logic         [ ADDR_W-1:0]                                  o_m_axi_awaddr,
    output logic         [  LEN_W-1:0]                                  o_m_axi_awlen,
    output logic         [        2:0]                                  o_m_axi_awsize,
    output logic         [        1:0]                                  o_m_axi_awburst,
    output logic                                                        o_m_axi_awlock,
    output logic         [        3:0]                                  o_m_axi_awcache,
    output logic         [        2:0]                                  o_m_axi_awprot,
    output logic         [        3:0]                                  o_m_axi_awqos,
    output logic         [        3:0]                                  o_m_axi_awregion,
    output logic                                                        o_m_axi_wvalid,
    input  logic                                                        i_m_axi_wready,
    output logic         [ DATA_W-1:0]                                  o_m_axi_wdata,
    output logic         [ STRB_W-1:0]                                  o_m_axi_wstrb,
    output logic                                                        o_m_axi_wlast,
    input  logic                                                        i_m_axi_bvalid,
    output logic                                                        o_m_axi_bready,
    input  logic         [   ID_W-1:0]                                  i_m_axi_bid,
    input  logic         [        1:0]                                  i_m_axi_bresp,
    output logic                                                        o_m_axi_arvalid,
    input  logic                                                        i_m_axi_arready,
    output logic         [   ID_W-1:0]                                  o_m_axi_arid,
    output logic         [ ADDR_W-1:0]                                  o_m_axi_araddr,
    output logic         [  LEN_W-1:0]                                  o_m_axi_arlen,
    output logic         [        2:0]                                  o_m_axi_arsize,
    output logic         [        1:0]                                  o_m_axi_arburst,
    output logic                                                        o_m_axi_arlock,
    output logic         [        3:0]                                  o_m_axi_arcache,
    output logic         [        2:0]                                  o_m_axi_arprot,
    output logic         [        3:0]                                  o_m_axi_arqos,
    output logic         [        3:0]                                  o_m_axi_arregion,
    input  logic                                                        i_m_axi_rvalid,
    output logic                                                        o_m_axi_rready,
    input  logic         [   ID_W-1:0]                                  i_m_axi_rid,
    input  logic         [ DATA_W-1:0]                                  i_m_axi_rdata,
    input  logic         [        1:0]                                  i_m_axi_rresp,
    input  logic                                                        i_m_axi_rlast,
    input  logic                                                        i_s_axis_tvalid,
    output logic                                                        o_s_axis_tready,
    input  logic         [ DATA_W-1:0]                                  i_s_axis_tdata,
    input  logic                                                        i_s_axis_tlast,
    input  logic         [TDEST_W-1:0]                                  i_s_axis_tdest,
    input  logic         [TUSER_W-1:0]                                  i_s_axis_tuser,
    output logic                                                        o_m_axis_tvalid,
    input  logic                                                        i_m_axis_tready,
    output logic         [ DATA_W-1:0]                                  o_m_axis_tdata,
    output logic                                                        o_m_axis_tlast,
    output logic         [TDEST_W-1:0]                                  o_m_axis_tdest,
    output logic         [TUSER_W-1:0]                                  o_m_axis_tuser,
    output logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_aw_valid,
    output ax_req_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_aw,
    input  logic         [ STACKS-1:0][             1:0]                i_txq_aw_pop,
    output logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_w_valid,
    output w_beat_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_w,
    input  logic         [ STACKS-1:0][             1:0]                i_txq_w_pop,
    output logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_b_valid,
    output b_rsp_t       [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_b,
    input  logic         [ STACKS-1:0][             1:0]                i_txq_b_pop,
    output logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_ar_valid,
    output ax_req_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_ar,
    input  logic         [ STACKS-1:0][             1:0]                i_txq_ar_pop,
    output logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_r_valid,
    output r_beat_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_r,
    input  logic         [ STACKS-1:0][             1:0]                i_txq_r_pop,
    output logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_s_valid,
    output s_beat_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_s,
    input  logic         [ STACKS-1:0][             1:0]                i_txq_s_pop,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_aw_we,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_aw_addr,
    input  ax_req_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_aw_data,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_w_we,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_w_addr,
    input  w_beat_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_w_data,
    input  logic         [ STACKS-1:0][  B_PER_SLOT-1:0]                i_rxb_b_we,
    input  logic         [ STACKS-1:0][  B_PER_SLOT-1:0][RXB_PTR_W-2:0] i_rxb_b_addr,
    input  b_rsp_t       [ STACKS-1:0][  B_PER_SLOT-1:0]                i_rxb_b_data,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_ar_we,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_ar_addr,
    input  ax_req_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_ar_data,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_r_we,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_r_addr,
    input  r_beat_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_r_data,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_s_we,
    input  logic         [ STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_s_addr,
    input  s_beat_t      [ STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_s_data,
    input  logic         [ STACKS-1:0][      NUM_CH-1:0][RXB_PTR_W-1:0] i_rxb_commit,
    output logic         [ STACKS-1:0][      NUM_CH-1:0][RXB_PTR_W-1:0] o_rxb_rdptr,
    output logic         [ STACKS-1:0][      NUM_CH-1:0]                o_rxb_open,
    output logic         [ STACKS-1:0][      HELD_W-1:0]                o_ev_held,
    output logic         [       31:0]                                  o_cnt_stream_drop,
    output logic                                                        o_fab_down
);

  localparam int unsigned DROP_W = 8;

  // A fabric reset alone raises o_fab_down and keeps the link halves held until the
  // link layer has been reset as well, because the receive commit pointers would
  // otherwise resume from stale positions.
  logic fab_mon_up;
  logic fab_mon_up_r;
  logic fab_lost;
  logic fab_lost_r;
  logic link_run_next;
  logic link_run_r;
  logic failed_r;
  logic active_r;
  logic link_side_rst_n;

  /* verilator lint_off PINCONNECTEMPTY */
  rd2d_async_fifo_rst u_fab_mon (
      .i_a_clk    (i_fab_clk),
      .i_a_rst_n  (i_fab_rst_n),
      .o_a_up     (),
      .o_a_clear  (),
      .i_b_clk    (i_link_clk),
      .i_b_rst_n  (i_link_rst_n),
      .o_b_up     (fab_mon_up),
      .o_b_up_next(),
      .o_b_clear  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fab_lost = fab_lost_r || (fab_mon_up_r && !fab_mon_up);

  // The send queues register their valids from the next value of the link-side reset,
  // so link_run_r takes the same signal, port reset included.
  assign link_run_next = i_link_rst_n && !i_ll_ctrl.link_reset && !i_ll_ctrl.failed && !fab_lost;

  always_ff @(posedge i_link_clk) begin
    link_run_r <= link_run_next;
  end

  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n) begin
      fab_mon_up_r <= 1'b0;
      fab_lost_r   <= 1'b0;
      failed_r     <= 1'b0;
      active_r     <= 1'b0;
    end else begin
      fab_mon_up_r <= fab_mon_up;
      fab_lost_r   <= fab_lost && !i_ll_ctrl.link_reset;
      failed_r     <= i_ll_ctrl.failed;
      active_r     <= i_ll_ctrl.active && !i_ll_ctrl.link_reset && !i_ll_ctrl.failed && !fab_lost;
    end
  end

  // The link side of the FIFOs follows the reset through link_run_r, a cycle after the
  // port, so the reset port stays off the packer's arbitration. The packer and the b
  // accumulator gate their pops with the port's reset and take nothing in that cycle.
  assign link_side_rst_n = link_run_r;
  assign o_fab_down = fab_lost_r;

  // resume belongs to the replay logic
  /* verilator lint_off UNUSEDSIGNAL */
  ll_ctrl_t ll_ctrl_unused;
  assign ll_ctrl_unused = i_ll_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  // fabric view of the link
  logic fab_up_raw;
  logic fab_up;
  logic fab_failed;
  logic fab_active;

  // fabric side of this handshake only
  /* verilator lint_off PINCONNECTEMPTY */
  rd2d_async_fifo_rst u_status (
      .i_a_clk    (i_fab_clk),
      .i_a_rst_n  (i_fab_rst_n),
      .o_a_up     (fab_up_raw),
      .o_a_clear  (),
      .i_b_clk    (i_link_clk),
      .i_b_rst_n  (link_side_rst_n),
      .o_b_up     (),
      .o_b_up_next(),
      .o_b_clear  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fab_up = fab_up_raw && i_fab_rst_n;

  rd2d_sync #(
      .WIDTH(1)
  ) u_failed_sync (
      .i_clk   (i_fab_clk),
      .i_rst_n (i_fab_rst_n),
      .i_d     (failed_r),
      .o_q     (fab_failed),
      .o_q_next()
  );

  rd2d_sync #(
      .WIDTH(1)
  ) u_active_sync (
      .i_clk   (i_fab_clk),
      .i_rst_n (i_fab_rst_n),
      .i_d     (active_r),
      .o_q     (fab_active),
      .o_q_next()
  );

  // subordinate port
  ax_req_t s_aw_req;
  ax_req_t s_ar_req;
  logic s_aw_push;
  logic s_aw_ready;
  logic s_w_push;
  w_beat_t s_w_beat;
  logic s_w_ready;
  logic s_ar_push;
  logic s_ar_ready;
  logic s_b_valid;
  b_rsp_t s_b_rsp;
  logic s_b_pop;
  logic s_r_valid;
  r_beat_t s_r_beat;
  logic s_r_pop;

  assign s_aw_req = '{
          region: i_s_axi_awregion,
          qos: i_s_axi_awqos,
          prot: i_s_axi_awprot,
          cache: i_s_axi_awcache,
          lock: i_s_axi_awlock,
          burst: i_s_axi_awburst,
          size: i_s_axi_awsize,
          len: i_s_axi_awlen,
          id: i_s_axi_awid,
          addr: i_s_axi_awaddr
      };

  assign s_ar_req = '{
          region: i_s_axi_arregion,
          qos: i_s_axi_arqos,
          prot: i_s_axi_arprot,
          cache: i_s_axi_arcache,
          lock: i_s_axi_arlock,
          burst: i_s_axi_arburst,
          size: i_s_axi_arsize,
          len: i_s_axi_arlen,
          id: i_s_axi_arid,
          addr: i_s_axi_araddr
      };

  rd2d_proto_sub u_sub (
      .i_clk          (i_fab_clk),
      .i_rst_n        (i_fab_rst_n),
      .i_up           (fab_up),
      .i_failed       (fab_failed),
      .i_active       (fab_active),
      .i_s_axi_awvalid(i_s_axi_awvalid),
      .o_s_axi_awready(o_s_axi_awready),
      .i_s_axi_awid   (i_s_axi_awid),
      .i_s_axi_awlen  (i_s_axi_awlen),
      .i_s_axi_wvalid (i_s_axi_wvalid),
      .o_s_axi_wready (o_s_axi_wready),
      .i_s_axi_wdata  (i_s_axi_wdata),
      .i_s_axi_wstrb  (i_s_axi_wstrb),
      .i_s_axi_wlast  (i_s_axi_wlast),
      .o_s_axi_bvalid (o_s_axi_bvalid),
      .i_s_axi_bready (i_s_axi_bready),
      .o_s_axi_bid    (o_s_axi_bid),
      .o_s_axi_bresp  (o_s_axi_bresp),
      .i_s_axi_arvalid(i_s_axi_arvalid),
      .o_s_axi_arready(o_s_axi_arready),
      .i_s_axi_arid   (i_s_axi_arid),
      .i_s_axi_arlen  (i_s_axi_arlen),
      .o_s_axi_rvalid (o_s_axi_rvalid),
      .i_s_axi_rready (i_s_axi_rready),
      .o_s_axi_rid    (o_s_axi_rid),
      .o_s_axi_rdata  (o_s_axi_rdata),
      .o_s_axi_rresp  (o_s_axi_rresp),
      .o_s_axi_rlast  (o_s_axi_rlast),
      .o_aw_push      (s_aw_push),
      .i_aw_ready     (s_aw_ready),
      .o_w_push       (s_w_push),
      .o_w_beat       (s_w_beat),
      .i_w_ready      (s_w_ready),
      .o_ar_push      (s_ar_push),
      .i_ar_ready     (s_ar_ready),
      .i_b_valid      (s_b_valid),
      .i_b_rsp        (s_b_rsp),
      .o_b_pop        (s_b_pop),
      .i_r_valid      (s_r_valid),
      .i_r_beat       (s_r_beat),
      .o_r_pop        (s_r_pop)
  );

  // manager port
  logic m_aw_valid;
  ax_req_t m_aw_req;
  logic m_aw_pop;
  logic m_w_valid;
  w_beat_t m_w_beat;
  logic m_w_pop;
  logic m_ar_valid;
  ax_req_t m_ar_req;
  logic m_ar_pop;
  logic m_b_push;
  b_rsp_t m_b_rsp;
  logic m_b_ready;
  logic m_r_push;
  r_beat_t m_r_beat;
  logic m_r_ready;
  ax_req_t m_axi_aw;
  ax_req_t m_axi_ar;

  rd2d_proto_mgr u_mgr (
      .i_clk          (i_fab_clk),
      .i_rst_n        (i_fab_rst_n),
      .i_up           (fab_up),
      .i_aw_valid     (m_aw_valid),
      .i_aw_req       (m_aw_req),
      .o_aw_pop       (m_aw_pop),
      .i_w_valid      (m_w_valid),
      .i_w_beat       (m_w_beat),
      .o_w_pop        (m_w_pop),
      .i_ar_valid     (m_ar_valid),
      .i_ar_req       (m_ar_req),
      .o_ar_pop       (m_ar_pop),
      .o_b_push       (m_b_push),
      .o_b_rsp        (m_b_rsp),
      .i_b_ready      (m_b_ready),
      .o_r_push       (m_r_push),
      .o_r_beat       (m_r_beat),
      .i_r_ready      (m_r_ready),
      .o_m_axi_awvalid(o_m_axi_awvalid),
      .i_m_axi_awready(i_m_axi_awready),
      .o_m_axi_aw     (m_axi_aw),
      .o_m_axi_wvalid (o_m_axi_wvalid),
      .i_m_axi_wready (i_m_axi_wready),
      .o_m_axi_wdata  (o_m_axi_wdata),
      .o_m_axi_wstrb  (o_m_axi_wstrb),
      .o_m_axi_wlast  (o_m_axi_wlast),
      .i_m_axi_bvalid (i_m_axi_bvalid),
      .o_m_axi_bready (o_m_axi_bready),
      .i_m_axi_bid    (i_m_axi_bid),
      .i_m_axi_bresp  (i_m_axi_bresp),
      .o_m_axi_arvalid(o_m_axi_arvalid),
      .i_m_axi_arready(i_m_axi_arready),
      .o_m_axi_ar     (m_axi_ar),
      .i_m_axi_rvalid (i_m_axi_rvalid),
      .o_m_axi_rready (o_m_axi_rready),
      .i_m_axi_rid    (i_m_axi_rid),
      .i_m_axi_rdata  (i_m_axi_rdata),
      .i_m_axi_rresp  (i_m_axi_rresp),
      .i_m_axi_rlast  (i_m_axi_rlast)
  );

  assign o_m_axi_awid = m_axi_aw.id;
  assign o_m_axi_awaddr = m_axi_aw.addr;
  assign o_m_axi_awlen = m_axi_aw.len;
  assign o_m_axi_awsize = m_axi_aw.size;
  assign o_m_axi_awburst = m_axi_aw.burst;
  assign o_m_axi_awlock = m_axi_aw.lock;
  assign o_m_axi_awcache = m_axi_aw.cache;
  assign o_m_axi_awprot = m_axi_aw.prot;
  assign o_m_axi_awqos = m_axi_aw.qos;
  assign o_m_axi_awregion = m_axi_aw.region;
  assign o_m_axi_arid = m_axi_ar.id;
  assign o_m_axi_araddr = m_axi_ar.addr;
  assign o_m_axi_arlen = m_axi_ar.len;
  assign o_m_axi_arsize = m_axi_ar.size;
  assign o_m_axi_arburst = m_axi_ar.burst;
  assign o_m_axi_arlock = m_axi_ar.lock;
  assign o_m_axi_arcache = m_axi_ar.cache;
  assign o_m_axi_arprot = m_axi_ar.prot;
  assign o_m_axi_arqos = m_axi_ar.qos;
  assign o_m_axi_arregion = m_axi_ar.region;

  // The stream matchers change only while the link is not active, so they cross as one word
  // through a bundle that the link side offers without pause.
  crypt_match_t fab_match;
  logic fab_match_valid;

  if (CRYPTO != 0) begin : g_match
    logic match_arrived;
    logic match_valid_r;

    /* verilator lint_off PINCONNECTEMPTY */
    rd2d_cdc_bundle #(
        .WIDTH($bits(crypt_match_t))
    ) u_match_bundle (
        .i_src_clk  (i_link_clk),
        .i_src_rst_n(i_link_rst_n),
        .i_src_valid(i_link_rst_n),
        .o_src_ready(),
        .i_src_data (i_crypt_match),
        .i_dst_clk  (i_fab_clk),
        .i_dst_rst_n(i_fab_rst_n),
        .o_dst_valid(match_arrived),
        .o_dst_data (fab_match)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge i_fab_clk) begin
      if (!i_fab_rst_n) begin
        match_valid_r <= 1'b0;
      end else if (match_arrived) begin
        match_valid_r <= 1'b1;
      end
    end

    assign fab_match_valid = match_valid_r;
  end else begin : g_no_match
    /* verilator lint_off UNUSEDSIGNAL */
    crypt_match_t match_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign match_unused = i_crypt_match;
    assign fab_match = CRYPT_MATCH_DEFAULT;
    assign fab_match_valid = 1'b1;
  end

  // stream ports
  logic st_tx_push;
  s_beat_t st_tx_beat;
  logic st_tx_ready;
  logic st_rx_valid;
  s_beat_t st_rx_beat;
  logic st_rx_pop;
  logic [1:0] st_drops;

  rd2d_proto_stream #(
      .CRYPTO(CRYPTO)
  ) u_stream (
      .i_clk          (i_fab_clk),
      .i_rst_n        (i_fab_rst_n),
      .i_up           (fab_up),
      .i_failed       (fab_failed),
      .i_active       (fab_active),
      .i_match        (fab_match),
      .i_match_valid  (fab_match_valid),
      .i_s_axis_tvalid(i_s_axis_tvalid),
      .o_s_axis_tready(o_s_axis_tready),
      .i_s_axis_tdata (i_s_axis_tdata),
      .i_s_axis_tlast (i_s_axis_tlast),
      .i_s_axis_tdest (i_s_axis_tdest),
      .i_s_axis_tuser (i_s_axis_tuser),
      .o_m_axis_tvalid(o_m_axis_tvalid),
      .i_m_axis_tready(i_m_axis_tready),
      .o_m_axis_tdata (o_m_axis_tdata),
      .o_m_axis_tlast (o_m_axis_tlast),
      .o_m_axis_tdest (o_m_axis_tdest),
      .o_m_axis_tuser (o_m_axis_tuser),
      .o_tx_push      (st_tx_push),
      .o_tx_beat      (st_tx_beat),
      .i_tx_ready     (st_tx_ready),
      .i_rx_valid     (st_rx_valid),
      .i_rx_beat      (st_rx_beat),
      .o_rx_pop       (st_rx_pop),
      .o_drops        (st_drops)
  );

  // The turns of every channel are held at stack 0 while the fabric side of the
  // link-reset handshake runs. The send queues and receive buffers of every stack are
  // emptied in this handshake, and no entry is pushed or popped until it ends.
  logic turn_restart;

  assign turn_restart = !fab_up;

  // send queues and receive buffers of the stacks, with the deal and merge turns
  rd2d_proto_bond #(
      .STACKS(STACKS)
  ) u_bond (
      .i_fab_clk        (i_fab_clk),
      .i_fab_rst_n      (i_fab_rst_n),
      .i_link_clk       (i_link_clk),
      .i_link_rst_n     (link_side_rst_n),
      .i_link_rst_n_next(link_run_next),
      .i_restart        (turn_restart),
      .i_tx_aw_push     (s_aw_push),
      .i_tx_aw          (s_aw_req),
      .o_tx_aw_ready    (s_aw_ready),
      .i_tx_w_push      (s_w_push),
      .i_tx_w           (s_w_beat),
      .o_tx_w_ready     (s_w_ready),
      .i_tx_b_push      (m_b_push),
      .i_tx_b           (m_b_rsp),
      .o_tx_b_ready     (m_b_ready),
      .i_tx_ar_push     (s_ar_push),
      .i_tx_ar          (s_ar_req),
      .o_tx_ar_ready    (s_ar_ready),
      .i_tx_r_push      (m_r_push),
      .i_tx_r           (m_r_beat),
      .o_tx_r_ready     (m_r_ready),
      .i_tx_s_push      (st_tx_push),
      .i_tx_s           (st_tx_beat),
      .o_tx_s_ready     (st_tx_ready),
      .o_rx_aw_valid    (m_aw_valid),
      .o_rx_aw          (m_aw_req),
      .i_rx_aw_pop      (m_aw_pop),
      .o_rx_w_valid     (m_w_valid),
      .o_rx_w           (m_w_beat),
      .i_rx_w_pop       (m_w_pop),
      .o_rx_b_valid     (s_b_valid),
      .o_rx_b           (s_b_rsp),
      .i_rx_b_pop       (s_b_pop),
      .o_rx_ar_valid    (m_ar_valid),
      .o_rx_ar          (m_ar_req),
      .i_rx_ar_pop      (m_ar_pop),
      .o_rx_r_valid     (s_r_valid),
      .o_rx_r           (s_r_beat),
      .i_rx_r_pop       (s_r_pop),
      .o_rx_s_valid     (st_rx_valid),
      .o_rx_s           (st_rx_beat),
      .i_rx_s_pop       (st_rx_pop),
      .o_txq_aw_valid   (o_txq_aw_valid),
      .o_txq_aw         (o_txq_aw),
      .i_txq_aw_pop     (i_txq_aw_pop),
      .o_txq_w_valid    (o_txq_w_valid),
      .o_txq_w          (o_txq_w),
      .i_txq_w_pop      (i_txq_w_pop),
      .o_txq_b_valid    (o_txq_b_valid),
      .o_txq_b          (o_txq_b),
      .i_txq_b_pop      (i_txq_b_pop),
      .o_txq_ar_valid   (o_txq_ar_valid),
      .o_txq_ar         (o_txq_ar),
      .i_txq_ar_pop     (i_txq_ar_pop),
      .o_txq_r_valid    (o_txq_r_valid),
      .o_txq_r          (o_txq_r),
      .i_txq_r_pop      (i_txq_r_pop),
      .o_txq_s_valid    (o_txq_s_valid),
      .o_txq_s          (o_txq_s),
      .i_txq_s_pop      (i_txq_s_pop),
      .i_rxb_aw_we      (i_rxb_aw_we),
      .i_rxb_aw_addr    (i_rxb_aw_addr),
      .i_rxb_aw_data    (i_rxb_aw_data),
      .i_rxb_w_we       (i_rxb_w_we),
      .i_rxb_w_addr     (i_rxb_w_addr),
      .i_rxb_w_data     (i_rxb_w_data),
      .i_rxb_b_we       (i_rxb_b_we),
      .i_rxb_b_addr     (i_rxb_b_addr),
      .i_rxb_b_data     (i_rxb_b_data),
      .i_rxb_ar_we      (i_rxb_ar_we),
      .i_rxb_ar_addr    (i_rxb_ar_addr),
      .i_rxb_ar_data    (i_rxb_ar_data),
      .i_rxb_r_we       (i_rxb_r_we),
      .i_rxb_r_addr     (i_rxb_r_addr),
      .i_rxb_r_data     (i_rxb_r_data),
      .i_rxb_s_we       (i_rxb_s_we),
      .i_rxb_s_addr     (i_rxb_s_addr),
      .i_rxb_s_data     (i_rxb_s_data),
      .i_rxb_commit     (i_rxb_commit),
      .o_rxb_rdptr      (o_rxb_rdptr),
      .o_rxb_open       (o_rxb_open),
      .o_ev_held        (o_ev_held)
  );

  // stream drop count, carried to the link clock as increments
  logic [DROP_W-1:0] drop_pend_r;
  logic drop_send_ready;
  logic drop_sent;
  logic drop_arrived;
  logic [DROP_W-1:0] drop_inc;
  logic [31:0] drop_count_r;
  logic [1:0] drops_r;

  assign drop_sent = (drop_pend_r != '0) && drop_send_ready;

  // The drop flags are registered before the count, because they come late from the
  // stream buffer's valid, behind the merge select in the bonded build.
  always_ff @(posedge i_fab_clk) begin
    if (!i_fab_rst_n) begin
      drops_r <= '0;
    end else begin
      drops_r <= st_drops;
    end
  end

  always_ff @(posedge i_fab_clk) begin
    if (!i_fab_rst_n) begin
      drop_pend_r <= '0;
    end else begin
      drop_pend_r <= (drop_sent ? '0 : drop_pend_r) + DROP_W'(drops_r[0]) + DROP_W'(drops_r[1]);
    end
  end

  rd2d_cdc_bundle #(
      .WIDTH(DROP_W)
  ) u_drop_bundle (
      .i_src_clk  (i_fab_clk),
      .i_src_rst_n(i_fab_rst_n),
      .i_src_valid(drop_pend_r != '0),
      .o_src_ready(drop_send_ready),
      .i_src_data (drop_pend_r),
      .i_dst_clk  (i_link_clk),
      .i_dst_rst_n(i_link_rst_n),
      .o_dst_valid(drop_arrived),
      .o_dst_data (drop_inc)
  );

  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n) begin
      drop_count_r <= '0;
    end else if (drop_arrived) begin
      drop_count_r <= drop_count_r + 32'(drop_inc);
    end
  end

  assign o_cnt_stream_drop = drop_count_r;

  // assertions
`ifndef SYNTHESIS
  a_s_aw_hold :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
    i_s_axi_awvalid && !o_s_axi_awready |=> i_s_axi_awvalid && $stable(
      s_aw_req
  ));
  a_s_w_hold :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
    i_s_axi_wvalid && !o_s_axi_wready |=> i_s_axi_wvalid && $stable(
      s_w_beat
  ));
  a_s_ar_hold :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
    i_s_axi_arvalid && !o_s_axi_arready |=> i_s_axi_arvalid && $stable(
      s_ar_req
  ));
  a_m_b_hold :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
    i_m_axi_bvalid && !o_m_axi_bready |=> i_m_axi_bvalid && $stable(
      m_b_rsp
  ));
  a_m_r_hold :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
    i_m_axi_rvalid && !o_m_axi_rready |=> i_m_axi_rvalid && $stable(
      m_r_beat
  ));
  // the stream of a waiting first beat may follow a matcher change, so only the port is checked
  a_s_axis_hold :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
    i_s_axis_tvalid && !o_s_axis_tready |=> i_s_axis_tvalid && $stable(
      {i_s_axis_tdata, i_s_axis_tlast, i_s_axis_tdest, i_s_axis_tuser}
  ));
  a_m_axis_hold :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
    o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid && $stable(
      o_m_axis_tdata
  ));
  a_txq_no_pop_in_reset :
  assert property (@(posedge i_link_clk) !i_link_rst_n |-> i_txq_aw_pop == '0 &&
    i_txq_w_pop == '0 && i_txq_b_pop == '0 && i_txq_ar_pop == '0 &&
    i_txq_r_pop == '0 && i_txq_s_pop == '0);
  a_drop_pend_bound :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) drop_pend_r != '1);
`endif

endmodule
