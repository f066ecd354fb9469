module rd2d_proto_stack
  import rd2d_pkg::*;
(
    input  logic                                      i_fab_clk,
    input  logic                                      i_fab_rst_n,
    input  logic                                      i_link_clk,
    input  logic                                      i_link_rst_n,
    input  logic                                      i_link_rst_n_next,
    input  logic                                      i_tx_aw_push,
    input  ax_req_t                                   i_tx_aw,
    output logic                                      o_tx_aw_ready,
    input  logic                                      i_tx_w_push,
    input  w_beat_t                                   i_tx_w,
    output logic                                      o_tx_w_ready,
    input  logic                                      i_tx_b_push,
    input  b_rsp_t                                    i_tx_b,
    output logic                                      o_tx_b_ready,
    input  logic                                      i_tx_ar_push,
    input  ax_req_t                                   i_tx_ar,
    output logic                                      o_tx_ar_ready,
    input  logic                                      i_tx_r_push,
    input  r_beat_t                                   i_tx_r,
    output logic                                      o_tx_r_ready,
    input  logic                                      i_tx_s_push,
    input  s_beat_t                                   i_tx_s,
    output logic                                      o_tx_s_ready,
    output logic                                      o_rx_aw_valid,
    output ax_req_t                                   o_rx_aw,
    input  logic                                      i_rx_aw_pop,
    output logic                                      o_rx_w_valid,
    output w_beat_t                                   o_rx_w,
    input  logic                                      i_rx_w_pop,
    output logic                                      o_rx_b_valid,
    output b_rsp_t                                    o_rx_b,
    input  logic                                      i_rx_b_pop,
    output logic                                      o_rx_ar_valid,
    output ax_req_t                                   o_rx_ar,
    input  logic                                      i_rx_ar_pop,
    output logic                                      o_rx_r_valid,
    output r_beat_t                                   o_rx_r,
    input  logic                                      i_rx_r_pop,
    output logic                                      o_rx_s_valid,
    output s_beat_t                                   o_rx_s,
    input  logic                                      i_rx_s_pop,
    output logic    [MSG_PER_FLIT-1:0]                o_txq_aw_valid,
    output ax_req_t [MSG_PER_FLIT-1:0]                o_txq_aw,
    input  logic    [             1:0]                i_txq_aw_pop,
    output logic    [MSG_PER_FLIT-1:0]                o_txq_w_valid,
    output w_beat_t [MSG_PER_FLIT-1:0]                o_txq_w,
    input  logic    [             1:0]                i_txq_w_pop,
    output logic    [MSG_PER_FLIT-1:0]                o_txq_b_valid,
    output b_rsp_t  [MSG_PER_FLIT-1:0]                o_txq_b,
    input  logic    [             1:0]                i_txq_b_pop,
    output logic    [MSG_PER_FLIT-1:0]                o_txq_ar_valid,
    output ax_req_t [MSG_PER_FLIT-1:0]                o_txq_ar,
    input  logic    [             1:0]                i_txq_ar_pop,
    output logic    [MSG_PER_FLIT-1:0]                o_txq_r_valid,
    output r_beat_t [MSG_PER_FLIT-1:0]                o_txq_r,
    input  logic    [             1:0]                i_txq_r_pop,
    output logic    [MSG_PER_FLIT-1:0]                o_txq_s_valid,
    output s_beat_t [MSG_PER_FLIT-1:0]                o_txq_s,
    input  logic    [             1:0]                i_txq_s_pop,
    input  logic    [MSG_PER_FLIT-1:0]                i_rxb_aw_we,
    input  logic    [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_aw_addr,
    input  ax_req_t [MSG_PER_FLIT-1:0]                i_rxb_aw_data,
    input  logic    [MSG_PER_FLIT-1:0]                i_rxb_w_we,
    input  logic    [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_w_addr,
    input  w_beat_t [MSG_PER_FLIT-1:0]                i_rxb_w_data,
    input  logic    [  B_PER_SLOT-1:0]                i_rxb_b_we,
    input  logic    [  B_PER_SLOT-1:0][RXB_PTR_W-2:0] i_rxb_b_addr,
    input  b_rsp_t  [  B_PER_SLOT-1:0]                i_rxb_b_data,
    input  logic    [MSG_PER_FLIT-1:0]                i_rxb_ar_we,
    input  logic    [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_ar_addr,
    input  ax_req_t [MSG_PER_FLIT-1:0]                i_rxb_ar_data,
    input  logic    [MSG_PER_FLIT-1:0]                i_rxb_r_we,
    input  logic    [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_r_addr,
    input  r_beat_t [MSG_PER_FLIT-1:0]                i_rxb_r_data,
    input  logic    [MSG_PER_FLIT-1:0]                i_rxb_s_we,
    input  logic    [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_s_addr,
    input  s_beat_t [MSG_PER_FLIT-1:0]                i_rxb_s_data,
    input  logic    [      NUM_CH-1:0][RXB_PTR_W-1:0] i_rxb_commit,
    output logic    [      NUM_CH-1:0][RXB_PTR_W-1:0] o_rxb_rdptr,
    output logic    [      NUM_CH-1:0]                o_rxb_open
);

  // send queues, fabric to link
  rd2d_proto_txq u_txq (
      .i_fab_clk        (i_fab_clk),
      .i_fab_rst_n      (i_fab_rst_n),
      .i_link_clk       (i_link_clk),
      .i_link_rst_n     (i_link_rst_n),
      .i_link_rst_n_next(i_link_rst_n_next),
      .i_aw_push        (i_tx_aw_push),
      .i_aw_req         (i_tx_aw),
      .o_aw_ready       (o_tx_aw_ready),
      .i_w_push         (i_tx_w_push),
      .i_w_beat         (i_tx_w),
      .o_w_ready        (o_tx_w_ready),
      .i_b_push         (i_tx_b_push),
      .i_b_rsp          (i_tx_b),
      .o_b_ready        (o_tx_b_ready),
      .i_ar_push        (i_tx_ar_push),
      .i_ar_req         (i_tx_ar),
      .o_ar_ready       (o_tx_ar_ready),
      .i_r_push         (i_tx_r_push),
      .i_r_beat         (i_tx_r),
      .o_r_ready        (o_tx_r_ready),
      .i_s_push         (i_tx_s_push),
      .i_s_beat         (i_tx_s),
      .o_s_ready        (o_tx_s_ready),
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
      .i_txq_s_pop      (i_txq_s_pop)
  );

  // receive buffers, link to fabric
  rd2d_proto_rxb #(
      .WIDTH(AX_REQ_W),
      .DEPTH(RXB_DEPTH_AW),
      .BANKS(1),
      .WRITE_PORTS(MSG_PER_FLIT)
  ) u_rxb_aw (
      .i_link_clk  (i_link_clk),
      .i_link_rst_n(i_link_rst_n),
      .i_we        (i_rxb_aw_we),
      .i_addr      (i_rxb_aw_addr),
      .i_data      (i_rxb_aw_data),
      .i_commit    (i_rxb_commit[CH_AW]),
      .o_rdptr     (o_rxb_rdptr[CH_AW]),
      .o_link_open (o_rxb_open[CH_AW]),
      .i_fab_clk   (i_fab_clk),
      .i_fab_rst_n (i_fab_rst_n),
      .o_valid     (o_rx_aw_valid),
      .o_data      (o_rx_aw),
      .i_ready     (i_rx_aw_pop)
  );

  rd2d_proto_rxb #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(RXB_DEPTH_W),
      .BANKS(2),
      .WRITE_PORTS(MSG_PER_FLIT)
  ) u_rxb_w (
      .i_link_clk  (i_link_clk),
      .i_link_rst_n(i_link_rst_n),
      .i_we        (i_rxb_w_we),
      .i_addr      (i_rxb_w_addr),
      .i_data      (i_rxb_w_data),
      .i_commit    (i_rxb_commit[CH_W]),
      .o_rdptr     (o_rxb_rdptr[CH_W]),
      .o_link_open (o_rxb_open[CH_W]),
      .i_fab_clk   (i_fab_clk),
      .i_fab_rst_n (i_fab_rst_n),
      .o_valid     (o_rx_w_valid),
      .o_data      (o_rx_w),
      .i_ready     (i_rx_w_pop)
  );

  rd2d_proto_rxb #(
      .WIDTH($bits(b_rsp_t)),
      .DEPTH(RXB_DEPTH_B),
      .BANKS(1),
      .WRITE_PORTS(B_PER_SLOT)
  ) u_rxb_b (
      .i_link_clk  (i_link_clk),
      .i_link_rst_n(i_link_rst_n),
      .i_we        (i_rxb_b_we),
      .i_addr      (i_rxb_b_addr),
      .i_data      (i_rxb_b_data),
      .i_commit    (i_rxb_commit[CH_B]),
      .o_rdptr     (o_rxb_rdptr[CH_B]),
      .o_link_open (o_rxb_open[CH_B]),
      .i_fab_clk   (i_fab_clk),
      .i_fab_rst_n (i_fab_rst_n),
      .o_valid     (o_rx_b_valid),
      .o_data      (o_rx_b),
      .i_ready     (i_rx_b_pop)
  );

  rd2d_proto_rxb #(
      .WIDTH(AX_REQ_W),
      .DEPTH(RXB_DEPTH_AR),
      .BANKS(1),
      .WRITE_PORTS(MSG_PER_FLIT)
  ) u_rxb_ar (
      .i_link_clk  (i_link_clk),
      .i_link_rst_n(i_link_rst_n),
      .i_we        (i_rxb_ar_we),
      .i_addr      (i_rxb_ar_addr),
      .i_data      (i_rxb_ar_data),
      .i_commit    (i_rxb_commit[CH_AR]),
      .o_rdptr     (o_rxb_rdptr[CH_AR]),
      .o_link_open (o_rxb_open[CH_AR]),
      .i_fab_clk   (i_fab_clk),
      .i_fab_rst_n (i_fab_rst_n),
      .o_valid     (o_rx_ar_valid),
      .o_data      (o_rx_ar),
      .i_ready     (i_rx_ar_pop)
  );

  rd2d_proto_rxb #(
      .WIDTH($bits(r_beat_t)),
      .DEPTH(RXB_DEPTH_R),
      .BANKS(2),
      .WRITE_PORTS(MSG_PER_FLIT)
  ) u_rxb_r (
      .i_link_clk  (i_link_clk),
      .i_link_rst_n(i_link_rst_n),
      .i_we        (i_rxb_r_we),
      .i_addr      (i_rxb_r_addr),
      .i_data      (i_rxb_r_data),
      .i_commit    (i_rxb_commit[CH_R]),
      .o_rdptr     (o_rxb_rdptr[CH_R]),
      .o_link_open (o_rxb_open[CH_R]),
      .i_fab_clk   (i_fab_clk),
      .i_fab_rst_n (i_fab_rst_n),
      .o_valid     (o_rx_r_valid),
      .o_data      (o_rx_r),
      .i_ready     (i_rx_r_pop)
  );

  rd2d_proto_rxb #(
      .WIDTH($bits(s_beat_t)),
      .DEPTH(RXB_DEPTH_S),
      .BANKS(2),
      .WRITE_PORTS(MSG_PER_FLIT)
  ) u_rxb_s (
      .i_link_clk  (i_link_clk),
      .i_link_rst_n(i_link_rst_n),
      .i_we        (i_rxb_s_we),
      .i_addr      (i_rxb_s_addr),
      .i_data      (i_rxb_s_data),
      .i_commit    (i_rxb_commit[CH_S]),
      .o_rdptr     (o_rxb_rdptr[CH_S]),
      .o_link_open (o_rxb_open[CH_S]),
      .i_fab_clk   (i_fab_clk),
      .i_fab_rst_n (i_fab_rst_n),
      .o_valid     (o_rx_s_valid),
      .o_data      (o_rx_s),
      .i_ready     (i_rx_s_pop)
  );

  // assertions
`ifndef SYNTHESIS
  // The link-side reset comes from a register, so the pointer checks wait until
  // it has been low at a clock edge.
  logic link_reset_seen;

  rd2d_reset_seen u_link_seen (
      .i_clk  (i_link_clk),
      .i_rst_n(i_link_rst_n),
      .o_seen (link_reset_seen)
  );

  // At 4.27 GT/s the fabric clock runs four times the link clock, so the
  // synchronized read pointer can advance by up to five entries per link clock.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_rdptr_checks
    a_rdptr_step :
    assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n || !link_reset_seen) $past(
        i_link_rst_n
    ) |-> RXB_PTR_W'(o_rxb_rdptr[ch] - $past(
        o_rxb_rdptr[ch]
    )) <= RXB_PTR_W'(5));
  end

  // The queue valids come from registers, which hold nothing before the first clock edge.
  bit link_clocked;

  initial link_clocked = 1'b0;

  always @(posedge i_link_clk) begin
    link_clocked <= 1'b1;
  end

  a_txq_valid_in_reset :
  assert property (@(posedge i_link_clk) link_clocked && !i_link_rst_n |-> o_txq_aw_valid == '0 &&
    o_txq_w_valid == '0 && o_txq_b_valid == '0 && o_txq_ar_valid == '0 &&
    o_txq_r_valid == '0 && o_txq_s_valid == '0);
`endif

endmodule
