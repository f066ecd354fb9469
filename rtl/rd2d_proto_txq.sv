module rd2d_proto_txq
  import rd2d_pkg::*;
(
    input  logic                       i_fab_clk,
    input  logic                       i_fab_rst_n,
    input  logic                       i_link_clk,
    input  logic                       i_link_rst_n,
    input  logic                       i_link_rst_n_next,
    input  logic                       i_aw_push,
    input  ax_req_t                    i_aw_req,
    output logic                       o_aw_ready,
    input  logic                       i_w_push,
    input  w_beat_t                    i_w_beat,
    output logic                       o_w_ready,
    input  logic                       i_b_push,
    input  b_rsp_t                     i_b_rsp,
    output logic                       o_b_ready,
    input  logic                       i_ar_push,
    input  ax_req_t                    i_ar_req,
    output logic                       o_ar_ready,
    input  logic                       i_r_push,
    input  r_beat_t                    i_r_beat,
    output logic                       o_r_ready,
    input  logic                       i_s_push,
    input  s_beat_t                    i_s_beat,
    output logic                       o_s_ready,
    output logic    [MSG_PER_FLIT-1:0] o_txq_aw_valid,
    output ax_req_t [MSG_PER_FLIT-1:0] o_txq_aw,
    input  logic    [             1:0] i_txq_aw_pop,
    output logic    [MSG_PER_FLIT-1:0] o_txq_w_valid,
    output w_beat_t [MSG_PER_FLIT-1:0] o_txq_w,
    input  logic    [             1:0] i_txq_w_pop,
    output logic    [MSG_PER_FLIT-1:0] o_txq_b_valid,
    output b_rsp_t  [MSG_PER_FLIT-1:0] o_txq_b,
    input  logic    [             1:0] i_txq_b_pop,
    output logic    [MSG_PER_FLIT-1:0] o_txq_ar_valid,
    output ax_req_t [MSG_PER_FLIT-1:0] o_txq_ar,
    input  logic    [             1:0] i_txq_ar_pop,
    output logic    [MSG_PER_FLIT-1:0] o_txq_r_valid,
    output r_beat_t [MSG_PER_FLIT-1:0] o_txq_r,
    input  logic    [             1:0] i_txq_r_pop,
    output logic    [MSG_PER_FLIT-1:0] o_txq_s_valid,
    output s_beat_t [MSG_PER_FLIT-1:0] o_txq_s,
    input  logic    [             1:0] i_txq_s_pop
);

  // aw, ar and b in flops, w, r and stream in two ram banks
  localparam int unsigned TXQ_DEPTH = 16;

  // The fabric pushes one entry per clock, so only the first ready of each queue is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MSG_PER_FLIT-1:0] aw_ready;
  logic [MSG_PER_FLIT-1:0] w_ready;
  logic [MSG_PER_FLIT-1:0] b_ready;
  logic [MSG_PER_FLIT-1:0] ar_ready;
  logic [MSG_PER_FLIT-1:0] r_ready;
  logic [MSG_PER_FLIT-1:0] s_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  rd2d_async_fifo #(
      .WIDTH(AX_REQ_W),
      .DEPTH(TXQ_DEPTH),
      .BANKS(1),
      .PORTS(MSG_PER_FLIT),
      .CHASE(1'b1)
  ) u_txq_aw (
      .i_wr_clk       (i_fab_clk),
      .i_wr_rst_n     (i_fab_rst_n),
      .i_wr_push      ({1'b0, i_aw_push}),
      .i_wr_data      ({i_aw_req, i_aw_req}),
      .o_wr_ready     (aw_ready),
      .i_rd_clk       (i_link_clk),
      .i_rd_rst_n     (i_link_rst_n),
      .i_rd_rst_n_next(i_link_rst_n_next),
      .o_rd_valid     (o_txq_aw_valid),
      .o_rd_data      (o_txq_aw),
      .i_rd_pop       (i_txq_aw_pop)
  );

  rd2d_async_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(TXQ_DEPTH),
      .BANKS(2),
      .PORTS(MSG_PER_FLIT)
  ) u_txq_w (
      .i_wr_clk       (i_fab_clk),
      .i_wr_rst_n     (i_fab_rst_n),
      .i_wr_push      ({1'b0, i_w_push}),
      .i_wr_data      ({i_w_beat, i_w_beat}),
      .o_wr_ready     (w_ready),
      .i_rd_clk       (i_link_clk),
      .i_rd_rst_n     (i_link_rst_n),
      .i_rd_rst_n_next(i_link_rst_n_next),
      .o_rd_valid     (o_txq_w_valid),
      .o_rd_data      (o_txq_w),
      .i_rd_pop       (i_txq_w_pop)
  );

  rd2d_async_fifo #(
      .WIDTH($bits(b_rsp_t)),
      .DEPTH(TXQ_DEPTH),
      .BANKS(1),
      .PORTS(MSG_PER_FLIT),
      .CHASE(1'b1)
  ) u_txq_b (
      .i_wr_clk       (i_fab_clk),
      .i_wr_rst_n     (i_fab_rst_n),
      .i_wr_push      ({1'b0, i_b_push}),
      .i_wr_data      ({i_b_rsp, i_b_rsp}),
      .o_wr_ready     (b_ready),
      .i_rd_clk       (i_link_clk),
      .i_rd_rst_n     (i_link_rst_n),
      .i_rd_rst_n_next(i_link_rst_n_next),
      .o_rd_valid     (o_txq_b_valid),
      .o_rd_data      (o_txq_b),
      .i_rd_pop       (i_txq_b_pop)
  );

  rd2d_async_fifo #(
      .WIDTH(AX_REQ_W),
      .DEPTH(TXQ_DEPTH),
      .BANKS(1),
      .PORTS(MSG_PER_FLIT),
      .CHASE(1'b1)
  ) u_txq_ar (
      .i_wr_clk       (i_fab_clk),
      .i_wr_rst_n     (i_fab_rst_n),
      .i_wr_push      ({1'b0, i_ar_push}),
      .i_wr_data      ({i_ar_req, i_ar_req}),
      .o_wr_ready     (ar_ready),
      .i_rd_clk       (i_link_clk),
      .i_rd_rst_n     (i_link_rst_n),
      .i_rd_rst_n_next(i_link_rst_n_next),
      .o_rd_valid     (o_txq_ar_valid),
      .o_rd_data      (o_txq_ar),
      .i_rd_pop       (i_txq_ar_pop)
  );

  rd2d_async_fifo #(
      .WIDTH($bits(r_beat_t)),
      .DEPTH(TXQ_DEPTH),
      .BANKS(2),
      .PORTS(MSG_PER_FLIT)
  ) u_txq_r (
      .i_wr_clk       (i_fab_clk),
      .i_wr_rst_n     (i_fab_rst_n),
      .i_wr_push      ({1'b0, i_r_push}),
      .i_wr_data      ({i_r_beat, i_r_beat}),
      .o_wr_ready     (r_ready),
      .i_rd_clk       (i_link_clk),
      .i_rd_rst_n     (i_link_rst_n),
      .i_rd_rst_n_next(i_link_rst_n_next),
      .o_rd_valid     (o_txq_r_valid),
      .o_rd_data      (o_txq_r),
      .i_rd_pop       (i_txq_r_pop)
  );

  rd2d_async_fifo #(
      .WIDTH($bits(s_beat_t)),
      .DEPTH(TXQ_DEPTH),
      .BANKS(2),
      .PORTS(MSG_PER_FLIT)
  ) u_txq_s (
      .i_wr_clk       (i_fab_clk),
      .i_wr_rst_n     (i_fab_rst_n),
      .i_wr_push      ({1'b0, i_s_push}),
      .i_wr_data      ({i_s_beat, i_s_beat}),
      .o_wr_ready     (s_ready),
      .i_rd_clk       (i_link_clk),
      .i_rd_rst_n     (i_link_rst_n),
      .i_rd_rst_n_next(i_link_rst_n_next),
      .o_rd_valid     (o_txq_s_valid),
      .o_rd_data      (o_txq_s),
      .i_rd_pop       (i_txq_s_pop)
  );

  assign o_aw_ready = aw_ready[0];
  assign o_w_ready  = w_ready[0];
  assign o_b_ready  = b_ready[0];
  assign o_ar_ready = ar_ready[0];
  assign o_r_ready  = r_ready[0];
  assign o_s_ready  = s_ready[0];

  // assertions
`ifndef SYNTHESIS
  a_txq_pops :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
    i_txq_aw_pop <= 2'd2 && i_txq_w_pop <= 2'd2 && i_txq_b_pop <= 2'd2 &&
      i_txq_ar_pop <= 2'd2 && i_txq_r_pop <= 2'd2 && i_txq_s_pop <= 2'd2);
`endif

endmodule
