module rd2d_proto_bond
  import rd2d_pkg::*;
#(
    parameter int unsigned STACKS = 1
) (
    input  logic                                                  i_fab_clk,
    input  logic                                                  i_fab_rst_n,
    input  logic                                                  i_link_clk,
    input  logic                                                  i_link_rst_n,
    input  logic                                                  i_link_rst_n_next,
    input  logic                                                  i_restart,
    input  logic                                                  i_tx_aw_push,
    input  ax_req_t                                               i_tx_aw,
    output logic                                                  o_tx_aw_ready,
    input  logic                                                  i_tx_w_push,
    input  w_beat_t                                               i_tx_w,
    output logic                                                  o_tx_w_ready,
    input  logic                                                  i_tx_b_push,
    input  b_rsp_t                                                i_tx_b,
    output logic                                                  o_tx_b_ready,
    input  logic                                                  i_tx_ar_push,
    input  ax_req_t                                               i_tx_ar,
    output logic                                                  o_tx_ar_ready,
    input  logic                                                  i_tx_r_push,
    input  r_beat_t                                               i_tx_r,
    output logic                                                  o_tx_r_ready,
    input  logic                                                  i_tx_s_push,
    input  s_beat_t                                               i_tx_s,
    output logic                                                  o_tx_s_ready,
    output logic                                                  o_rx_aw_valid,
    output ax_req_t                                               o_rx_aw,
    input  logic                                                  i_rx_aw_pop,
    output logic                                                  o_rx_w_valid,
    output w_beat_t                                               o_rx_w,
    input  logic                                                  i_rx_w_pop,
    output logic                                                  o_rx_b_valid,
    output b_rsp_t                                                o_rx_b,
    input  logic                                                  i_rx_b_pop,
    output logic                                                  o_rx_ar_valid,
    output ax_req_t                                               o_rx_ar,
    input  logic                                                  i_rx_ar_pop,
    output logic                                                  o_rx_r_valid,
    output r_beat_t                                               o_rx_r,
    input  logic                                                  i_rx_r_pop,
    output logic                                                  o_rx_s_valid,
    output s_beat_t                                               o_rx_s,
    input  logic                                                  i_rx_s_pop,
    output logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_aw_valid,
    output ax_req_t [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_aw,
    input  logic    [STACKS-1:0][             1:0]                i_txq_aw_pop,
    output logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_w_valid,
    output w_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_w,
    input  logic    [STACKS-1:0][             1:0]                i_txq_w_pop,
    output logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_b_valid,
    output b_rsp_t  [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_b,
    input  logic    [STACKS-1:0][             1:0]                i_txq_b_pop,
    output logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_ar_valid,
    output ax_req_t [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_ar,
    input  logic    [STACKS-1:0][             1:0]                i_txq_ar_pop,
    output logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_r_valid,
    output r_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_r,
    input  logic    [STACKS-1:0][             1:0]                i_txq_r_pop,
    output logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_s_valid,
    output s_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0]                o_txq_s,
    input  logic    [STACKS-1:0][             1:0]                i_txq_s_pop,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_aw_we,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_aw_addr,
    input  ax_req_t [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_aw_data,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_w_we,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_w_addr,
    input  w_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_w_data,
    input  logic    [STACKS-1:0][  B_PER_SLOT-1:0]                i_rxb_b_we,
    input  logic    [STACKS-1:0][  B_PER_SLOT-1:0][RXB_PTR_W-2:0] i_rxb_b_addr,
    input  b_rsp_t  [STACKS-1:0][  B_PER_SLOT-1:0]                i_rxb_b_data,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_ar_we,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_ar_addr,
    input  ax_req_t [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_ar_data,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_r_we,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_r_addr,
    input  r_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_r_data,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_s_we,
    input  logic    [STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] i_rxb_s_addr,
    input  s_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0]                i_rxb_s_data,
    input  logic    [STACKS-1:0][      NUM_CH-1:0][RXB_PTR_W-1:0] i_rxb_commit,
    output logic    [STACKS-1:0][      NUM_CH-1:0][RXB_PTR_W-1:0] o_rxb_rdptr,
    output logic    [STACKS-1:0][      NUM_CH-1:0]                o_rxb_open,
    output logic    [STACKS-1:0][      HELD_W-1:0]                o_ev_held
);

  // deal turns, fabric to the send queues
  logic [STACKS-1:0] stack_tx_aw_push;
  logic [STACKS-1:0] stack_tx_aw_ready;
  logic [STACKS-1:0] stack_tx_w_push;
  logic [STACKS-1:0] stack_tx_w_ready;
  logic [STACKS-1:0] stack_tx_b_push;
  logic [STACKS-1:0] stack_tx_b_ready;
  logic [STACKS-1:0] stack_tx_ar_push;
  logic [STACKS-1:0] stack_tx_ar_ready;
  logic [STACKS-1:0] stack_tx_r_push;
  logic [STACKS-1:0] stack_tx_r_ready;
  logic [STACKS-1:0] stack_tx_s_push;
  logic [STACKS-1:0] stack_tx_s_ready;

  rd2d_proto_deal #(
      .STACKS(STACKS),
      .BEATS (1'b0)
  ) u_deal_aw (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_push       (i_tx_aw_push),
      .i_last       (1'b1),
      .o_ready      (o_tx_aw_ready),
      .i_stack_ready(stack_tx_aw_ready),
      .o_stack_push (stack_tx_aw_push)
  );

  rd2d_proto_deal #(
      .STACKS(STACKS),
      .BEATS (1'b1)
  ) u_deal_w (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_push       (i_tx_w_push),
      .i_last       (i_tx_w.last),
      .o_ready      (o_tx_w_ready),
      .i_stack_ready(stack_tx_w_ready),
      .o_stack_push (stack_tx_w_push)
  );

  rd2d_proto_deal #(
      .STACKS(STACKS),
      .BEATS (1'b0)
  ) u_deal_b (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_push       (i_tx_b_push),
      .i_last       (1'b1),
      .o_ready      (o_tx_b_ready),
      .i_stack_ready(stack_tx_b_ready),
      .o_stack_push (stack_tx_b_push)
  );

  rd2d_proto_deal #(
      .STACKS(STACKS),
      .BEATS (1'b0)
  ) u_deal_ar (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_push       (i_tx_ar_push),
      .i_last       (1'b1),
      .o_ready      (o_tx_ar_ready),
      .i_stack_ready(stack_tx_ar_ready),
      .o_stack_push (stack_tx_ar_push)
  );

  rd2d_proto_deal #(
      .STACKS(STACKS),
      .BEATS (1'b1)
  ) u_deal_r (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_push       (i_tx_r_push),
      .i_last       (i_tx_r.last),
      .o_ready      (o_tx_r_ready),
      .i_stack_ready(stack_tx_r_ready),
      .o_stack_push (stack_tx_r_push)
  );

  rd2d_proto_deal #(
      .STACKS(STACKS),
      .BEATS (1'b1)
  ) u_deal_s (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_push       (i_tx_s_push),
      .i_last       (i_tx_s.last),
      .o_ready      (o_tx_s_ready),
      .i_stack_ready(stack_tx_s_ready),
      .o_stack_push (stack_tx_s_push)
  );

  // merge turns, receive buffers to the fabric
  logic [STACKS-1:0] stack_rx_aw_valid;
  ax_req_t [STACKS-1:0] stack_rx_aw;
  logic [STACKS-1:0] stack_rx_aw_pop;
  logic [STACKS-1:0] stack_rx_w_valid;
  w_beat_t [STACKS-1:0] stack_rx_w;
  logic [STACKS-1:0] stack_rx_w_pop;
  logic [STACKS-1:0] stack_rx_b_valid;
  b_rsp_t [STACKS-1:0] stack_rx_b;
  logic [STACKS-1:0] stack_rx_b_pop;
  logic [STACKS-1:0] stack_rx_ar_valid;
  ax_req_t [STACKS-1:0] stack_rx_ar;
  logic [STACKS-1:0] stack_rx_ar_pop;
  logic [STACKS-1:0] stack_rx_r_valid;
  r_beat_t [STACKS-1:0] stack_rx_r;
  logic [STACKS-1:0] stack_rx_r_pop;
  logic [STACKS-1:0] stack_rx_s_valid;
  s_beat_t [STACKS-1:0] stack_rx_s;
  logic [STACKS-1:0] stack_rx_s_pop;

  rd2d_proto_merge #(
      .STACKS(STACKS),
      .BEATS (1'b0),
      .WIDTH (AX_REQ_W)
  ) u_merge_aw (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_stack_valid(stack_rx_aw_valid),
      .i_stack_data (stack_rx_aw),
      .o_stack_pop  (stack_rx_aw_pop),
      .o_valid      (o_rx_aw_valid),
      .o_data       (o_rx_aw),
      .i_pop        (i_rx_aw_pop),
      .i_last       (1'b1)
  );

  rd2d_proto_merge #(
      .STACKS(STACKS),
      .BEATS (1'b1),
      .WIDTH ($bits(w_beat_t))
  ) u_merge_w (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_stack_valid(stack_rx_w_valid),
      .i_stack_data (stack_rx_w),
      .o_stack_pop  (stack_rx_w_pop),
      .o_valid      (o_rx_w_valid),
      .o_data       (o_rx_w),
      .i_pop        (i_rx_w_pop),
      .i_last       (o_rx_w.last)
  );

  rd2d_proto_merge #(
      .STACKS(STACKS),
      .BEATS (1'b0),
      .WIDTH ($bits(b_rsp_t))
  ) u_merge_b (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_stack_valid(stack_rx_b_valid),
      .i_stack_data (stack_rx_b),
      .o_stack_pop  (stack_rx_b_pop),
      .o_valid      (o_rx_b_valid),
      .o_data       (o_rx_b),
      .i_pop        (i_rx_b_pop),
      .i_last       (1'b1)
  );

  rd2d_proto_merge #(
      .STACKS(STACKS),
      .BEATS (1'b0),
      .WIDTH (AX_REQ_W)
  ) u_merge_ar (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_stack_valid(stack_rx_ar_valid),
      .i_stack_data (stack_rx_ar),
      .o_stack_pop  (stack_rx_ar_pop),
      .o_valid      (o_rx_ar_valid),
      .o_data       (o_rx_ar),
      .i_pop        (i_rx_ar_pop),
      .i_last       (1'b1)
  );

  rd2d_proto_merge #(
      .STACKS(STACKS),
      .BEATS (1'b1),
      .WIDTH ($bits(r_beat_t))
  ) u_merge_r (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_stack_valid(stack_rx_r_valid),
      .i_stack_data (stack_rx_r),
      .o_stack_pop  (stack_rx_r_pop),
      .o_valid      (o_rx_r_valid),
      .o_data       (o_rx_r),
      .i_pop        (i_rx_r_pop),
      .i_last       (o_rx_r.last)
  );

  rd2d_proto_merge #(
      .STACKS(STACKS),
      .BEATS (1'b1),
      .WIDTH ($bits(s_beat_t))
  ) u_merge_s (
      .i_clk        (i_fab_clk),
      .i_rst_n      (i_fab_rst_n),
      .i_restart    (i_restart),
      .i_stack_valid(stack_rx_s_valid),
      .i_stack_data (stack_rx_s),
      .o_stack_pop  (stack_rx_s_pop),
      .o_valid      (o_rx_s_valid),
      .o_data       (o_rx_s),
      .i_pop        (i_rx_s_pop),
      .i_last       (o_rx_s.last)
  );

  // send queues and receive buffers of each stack
  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    rd2d_proto_stack u_stack (
        .i_fab_clk        (i_fab_clk),
        .i_fab_rst_n      (i_fab_rst_n),
        .i_link_clk       (i_link_clk),
        .i_link_rst_n     (i_link_rst_n),
        .i_link_rst_n_next(i_link_rst_n_next),
        .i_tx_aw_push     (stack_tx_aw_push[s]),
        .i_tx_aw          (i_tx_aw),
        .o_tx_aw_ready    (stack_tx_aw_ready[s]),
        .i_tx_w_push      (stack_tx_w_push[s]),
        .i_tx_w           (i_tx_w),
        .o_tx_w_ready     (stack_tx_w_ready[s]),
        .i_tx_b_push      (stack_tx_b_push[s]),
        .i_tx_b           (i_tx_b),
        .o_tx_b_ready     (stack_tx_b_ready[s]),
        .i_tx_ar_push     (stack_tx_ar_push[s]),
        .i_tx_ar          (i_tx_ar),
        .o_tx_ar_ready    (stack_tx_ar_ready[s]),
        .i_tx_r_push      (stack_tx_r_push[s]),
        .i_tx_r           (i_tx_r),
        .o_tx_r_ready     (stack_tx_r_ready[s]),
        .i_tx_s_push      (stack_tx_s_push[s]),
        .i_tx_s           (i_tx_s),
        .o_tx_s_ready     (stack_tx_s_ready[s]),
        .o_rx_aw_valid    (stack_rx_aw_valid[s]),
        .o_rx_aw          (stack_rx_aw[s]),
        .i_rx_aw_pop      (stack_rx_aw_pop[s]),
        .o_rx_w_valid     (stack_rx_w_valid[s]),
        .o_rx_w           (stack_rx_w[s]),
        .i_rx_w_pop       (stack_rx_w_pop[s]),
        .o_rx_b_valid     (stack_rx_b_valid[s]),
        .o_rx_b           (stack_rx_b[s]),
        .i_rx_b_pop       (stack_rx_b_pop[s]),
        .o_rx_ar_valid    (stack_rx_ar_valid[s]),
        .o_rx_ar          (stack_rx_ar[s]),
        .i_rx_ar_pop      (stack_rx_ar_pop[s]),
        .o_rx_r_valid     (stack_rx_r_valid[s]),
        .o_rx_r           (stack_rx_r[s]),
        .i_rx_r_pop       (stack_rx_r_pop[s]),
        .o_rx_s_valid     (stack_rx_s_valid[s]),
        .o_rx_s           (stack_rx_s[s]),
        .i_rx_s_pop       (stack_rx_s_pop[s]),
        .o_txq_aw_valid   (o_txq_aw_valid[s]),
        .o_txq_aw         (o_txq_aw[s]),
        .i_txq_aw_pop     (i_txq_aw_pop[s]),
        .o_txq_w_valid    (o_txq_w_valid[s]),
        .o_txq_w          (o_txq_w[s]),
        .i_txq_w_pop      (i_txq_w_pop[s]),
        .o_txq_b_valid    (o_txq_b_valid[s]),
        .o_txq_b          (o_txq_b[s]),
        .i_txq_b_pop      (i_txq_b_pop[s]),
        .o_txq_ar_valid   (o_txq_ar_valid[s]),
        .o_txq_ar         (o_txq_ar[s]),
        .i_txq_ar_pop     (i_txq_ar_pop[s]),
        .o_txq_r_valid    (o_txq_r_valid[s]),
        .o_txq_r          (o_txq_r[s]),
        .i_txq_r_pop      (i_txq_r_pop[s]),
        .o_txq_s_valid    (o_txq_s_valid[s]),
        .o_txq_s          (o_txq_s[s]),
        .i_txq_s_pop      (i_txq_s_pop[s]),
        .i_rxb_aw_we      (i_rxb_aw_we[s]),
        .i_rxb_aw_addr    (i_rxb_aw_addr[s]),
        .i_rxb_aw_data    (i_rxb_aw_data[s]),
        .i_rxb_w_we       (i_rxb_w_we[s]),
        .i_rxb_w_addr     (i_rxb_w_addr[s]),
        .i_rxb_w_data     (i_rxb_w_data[s]),
        .i_rxb_b_we       (i_rxb_b_we[s]),
        .i_rxb_b_addr     (i_rxb_b_addr[s]),
        .i_rxb_b_data     (i_rxb_b_data[s]),
        .i_rxb_ar_we      (i_rxb_ar_we[s]),
        .i_rxb_ar_addr    (i_rxb_ar_addr[s]),
        .i_rxb_ar_data    (i_rxb_ar_data[s]),
        .i_rxb_r_we       (i_rxb_r_we[s]),
        .i_rxb_r_addr     (i_rxb_r_addr[s]),
        .i_rxb_r_data     (i_rxb_r_data[s]),
        .i_rxb_s_we       (i_rxb_s_we[s]),
        .i_rxb_s_addr     (i_rxb_s_addr[s]),
        .i_rxb_s_data     (i_rxb_s_data[s]),
        .i_rxb_commit     (i_rxb_commit[s]),
        .o_rxb_rdptr      (o_rxb_rdptr[s]),
        .o_rxb_open       (o_rxb_open[s])
    );
  end

  // Entries that the merge holds behind the other stack, decided in the link domain from the
  // publish cycles of both stacks (see the interface document, Merge holds). The sum of the
  // six channels is registered, so the counter sees no adder of this unit.
  if (STACKS > 1) begin : g_held
    logic [NUM_CH-1:0][1:0][1:0] ch_held;
    logic [1:0][MSG_PER_FLIT-1:0] w_last;
    logic [1:0][MSG_PER_FLIT-1:0] r_last;
    logic [1:0][MSG_PER_FLIT-1:0] s_last;
    logic [1:0][HELD_W-1:0] held_sum;
    logic [1:0][HELD_W-1:0] held_r;

    for (genvar s = 0; s < 2; s++) begin : g_last
      for (genvar k = 0; k < MSG_PER_FLIT; k++) begin : g_port
        assign w_last[s][k] = i_rxb_w_data[s][k].last;
        assign r_last[s][k] = i_rxb_r_data[s][k].last;
        assign s_last[s][k] = i_rxb_s_data[s][k].last;
      end
    end

    rd2d_proto_held #(
        .BEATS      (1'b0),
        .DEPTH      (RXB_DEPTH_AW),
        .WRITE_PORTS(MSG_PER_FLIT)
    ) u_held_aw (
        .i_clk   (i_link_clk),
        .i_rst_n (i_link_rst_n),
        .i_open  ({o_rxb_open[1][CH_AW], o_rxb_open[0][CH_AW]}),
        .i_we    (i_rxb_aw_we),
        .i_addr  (i_rxb_aw_addr),
        .i_last  ('1),
        .i_commit({i_rxb_commit[1][CH_AW], i_rxb_commit[0][CH_AW]}),
        .o_held  (ch_held[CH_AW])
    );

    rd2d_proto_held #(
        .BEATS      (1'b1),
        .DEPTH      (RXB_DEPTH_W),
        .WRITE_PORTS(MSG_PER_FLIT)
    ) u_held_w (
        .i_clk   (i_link_clk),
        .i_rst_n (i_link_rst_n),
        .i_open  ({o_rxb_open[1][CH_W], o_rxb_open[0][CH_W]}),
        .i_we    (i_rxb_w_we),
        .i_addr  (i_rxb_w_addr),
        .i_last  (w_last),
        .i_commit({i_rxb_commit[1][CH_W], i_rxb_commit[0][CH_W]}),
        .o_held  (ch_held[CH_W])
    );

    rd2d_proto_held #(
        .BEATS      (1'b0),
        .DEPTH      (RXB_DEPTH_B),
        .WRITE_PORTS(B_PER_SLOT)
    ) u_held_b (
        .i_clk   (i_link_clk),
        .i_rst_n (i_link_rst_n),
        .i_open  ({o_rxb_open[1][CH_B], o_rxb_open[0][CH_B]}),
        .i_we    (i_rxb_b_we),
        .i_addr  (i_rxb_b_addr),
        .i_last  ('1),
        .i_commit({i_rxb_commit[1][CH_B], i_rxb_commit[0][CH_B]}),
        .o_held  (ch_held[CH_B])
    );

    rd2d_proto_held #(
        .BEATS      (1'b0),
        .DEPTH      (RXB_DEPTH_AR),
        .WRITE_PORTS(MSG_PER_FLIT)
    ) u_held_ar (
        .i_clk   (i_link_clk),
        .i_rst_n (i_link_rst_n),
        .i_open  ({o_rxb_open[1][CH_AR], o_rxb_open[0][CH_AR]}),
        .i_we    (i_rxb_ar_we),
        .i_addr  (i_rxb_ar_addr),
        .i_last  ('1),
        .i_commit({i_rxb_commit[1][CH_AR], i_rxb_commit[0][CH_AR]}),
        .o_held  (ch_held[CH_AR])
    );

    rd2d_proto_held #(
        .BEATS      (1'b1),
        .DEPTH      (RXB_DEPTH_R),
        .WRITE_PORTS(MSG_PER_FLIT)
    ) u_held_r (
        .i_clk   (i_link_clk),
        .i_rst_n (i_link_rst_n),
        .i_open  ({o_rxb_open[1][CH_R], o_rxb_open[0][CH_R]}),
        .i_we    (i_rxb_r_we),
        .i_addr  (i_rxb_r_addr),
        .i_last  (r_last),
        .i_commit({i_rxb_commit[1][CH_R], i_rxb_commit[0][CH_R]}),
        .o_held  (ch_held[CH_R])
    );

    rd2d_proto_held #(
        .BEATS      (1'b1),
        .DEPTH      (RXB_DEPTH_S),
        .WRITE_PORTS(MSG_PER_FLIT)
    ) u_held_s (
        .i_clk   (i_link_clk),
        .i_rst_n (i_link_rst_n),
        .i_open  ({o_rxb_open[1][CH_S], o_rxb_open[0][CH_S]}),
        .i_we    (i_rxb_s_we),
        .i_addr  (i_rxb_s_addr),
        .i_last  (s_last),
        .i_commit({i_rxb_commit[1][CH_S], i_rxb_commit[0][CH_S]}),
        .o_held  (ch_held[CH_S])
    );

    always_comb begin
      for (int s = 0; s < 2; s++) begin
        held_sum[s] = '0;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          held_sum[s] = held_sum[s] + HELD_W'(ch_held[ch][s]);
        end
      end
    end

    always_ff @(posedge i_link_clk) begin
      if (!i_link_rst_n) begin
        held_r <= '0;
      end else begin
        held_r <= held_sum;
      end
    end

    assign o_ev_held = held_r;
  end else begin : g_no_held
    assign o_ev_held = '0;
  end

  // assertions
`ifndef SYNTHESIS
  // No entry may enter a send queue or leave a receive buffer while the turns are held,
  // or it would be dealt or merged against a turn that is about to restart.
  logic turn_moves;

  assign turn_moves = i_tx_aw_push || i_tx_w_push || i_tx_b_push || i_tx_ar_push ||
      i_tx_r_push || i_tx_s_push || i_rx_aw_pop || i_rx_w_pop || i_rx_b_pop || i_rx_ar_pop ||
      i_rx_r_pop || i_rx_s_pop;

  logic restart_r;

  always_ff @(posedge i_fab_clk) begin
    restart_r <= i_restart;
  end

  a_no_move_in_restart :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
    restart_r && i_restart |-> !turn_moves);

  initial begin
    assert (STACKS == 1 || STACKS == 2)
    else $fatal(1, "rd2d_proto_bond: STACKS must be 1 or 2");
  end
`endif

endmodule
