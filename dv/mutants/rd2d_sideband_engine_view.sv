module rd2d_sideband_engine_view
  import rd2d_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic      [               15:0] i_timeout,
    output logic      [$bits(sb_frame_t):0] o_tx,
    input  logic                            i_tx_ready,
    output logic                            o_tx_abort,
    input  logic                            i_rx_valid,
    input  sb_frame_t                       i_rx_frame,
    input  logic                            i_lmsg_valid,
    input  sb_msg_t                         i_lmsg,
    output logic                            o_lmsg_full,
    input  logic                            i_void,
    output logic      [$bits(sb_msg_t)+1:0] o_rmsg,
    input  logic                            i_rmsg_ready,
    input  logic                            i_rra_valid,
    input  rra_req_t                        i_rra_req,
    output logic                            o_rra_ready,
    output logic      [ $bits(rra_rsp_t):0] o_rra_rsp,
    output logic      [ $bits(rra_req_t):0] o_rri_req,
    input  logic                            i_rri_rsp_valid,
    input  logic      [               31:0] i_rri_rdata,
    output logic                            o_sb_up,
    output logic      [               31:0] o_cnt_retx
);

  // The first cycle is a reset, and nothing is compared before it. Registers that no
  // reset sets start from any value, in each copy on its own.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  logic             tx_valid;
  sb_frame_t        tx_frame;
  logic             tx_abort;
  logic             lmsg_full;
  logic             rmsg_valid;
  logic             rmsg_new;
  sb_msg_t          rmsg;
  logic             rra_ready;
  logic             rra_rsp_valid;
  rra_rsp_t         rra_rsp;
  logic             rri_valid;
  rra_req_t         rri_req;
  logic             sb_up;
  logic      [31:0] cnt_retx;

  rd2d_sideband_engine u_engine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n && started_r),
      .i_timeout      (i_timeout),
      .o_tx_valid     (tx_valid),
      .o_tx_frame     (tx_frame),
      .i_tx_ready     (i_tx_ready),
      .o_tx_abort     (tx_abort),
      .i_rx_valid     (i_rx_valid),
      .i_rx_frame     (i_rx_frame),
      .i_lmsg_valid   (i_lmsg_valid),
      .i_lmsg         (i_lmsg),
      .o_lmsg_full    (lmsg_full),
      .i_void         (i_void),
      .o_rmsg_valid   (rmsg_valid),
      .o_rmsg_new     (rmsg_new),
      .o_rmsg         (rmsg),
      .i_rmsg_ready   (i_rmsg_ready),
      .i_rra_valid    (i_rra_valid),
      .i_rra_req      (i_rra_req),
      .o_rra_ready    (rra_ready),
      .o_rra_rsp_valid(rra_rsp_valid),
      .o_rra_rsp      (rra_rsp),
      .o_rri_valid    (rri_valid),
      .o_rri_req      (rri_req),
      .i_rri_rsp_valid(i_rri_rsp_valid),
      .i_rri_rdata    (i_rri_rdata),
      .o_sb_up        (sb_up),
      .o_cnt_retx     (cnt_retx)
  );

  // Each valid goes out with its word, which is compared only while the valid is high.
  // One port carries both, so that the proof never takes a valid apart from the state
  // behind it. A partner_new event carries no message, and the sideband block reads the
  // message only when it is not one.
  assign o_tx = started_r ? {tx_valid, tx_valid ? tx_frame : '0} : '0;
  assign o_tx_abort = started_r && tx_abort;
  assign o_lmsg_full = started_r && lmsg_full;
  assign o_rmsg = started_r ? {rmsg_valid, rmsg_new, rmsg_valid && !rmsg_new ? rmsg : '0} : '0;
  assign o_rra_ready = started_r && rra_ready;
  assign o_rra_rsp = started_r ? {rra_rsp_valid, rra_rsp_valid ? rra_rsp : '0} : '0;
  assign o_rri_req = started_r ? {rri_valid, rri_valid ? rri_req : '0} : '0;
  assign o_sb_up = started_r && sb_up;
  assign o_cnt_retx = started_r ? cnt_retx : '0;

endmodule
