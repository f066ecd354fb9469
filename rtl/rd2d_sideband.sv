module rd2d_sideband
  import rd2d_pkg::*;
#(
    parameter int unsigned CRYPTO = 0
) (
    input  logic            i_sb_clk,
    input  logic            i_sb_rst_n,
    input  logic            i_link_clk,
    input  logic            i_link_rst_n,
    output logic            o_sb_tx_clk,
    output logic            o_sb_tx_data,
    input  logic            i_sb_rx_clk,
    input  logic            i_sb_rx_data,
    input  logic     [15:0] i_timeout,
    output logic            o_sb_up,
    output logic     [31:0] o_cnt_retx,
    input  logic            i_rra_valid,
    input  rra_req_t        i_rra_req,
    output logic            o_rra_ready,
    output logic            o_rra_rsp_valid,
    output rra_rsp_t        o_rra_rsp,
    output logic            o_rri_valid,
    output rra_req_t        o_rri_req,
    input  logic            i_rri_rsp_valid,
    input  logic     [31:0] i_rri_rdata,
    input  logic            i_msg_valid,
    input  sb_msg_t         i_msg,
    output logic            o_msg_ready,
    output logic            o_msg_valid,
    output sb_msg_t         o_msg,
    input  logic            i_msg_ready,
    output logic            o_link_up,
    output logic            o_partner_new
);

  localparam int unsigned MSG_W = $bits(sb_msg_t);

  // serial link
  logic      tx_valid;
  sb_frame_t tx_frame;
  logic      tx_abort;
  logic      tx_ready;
  logic      rx_valid;
  sb_frame_t rx_frame;

  rd2d_sideband_phy u_phy (
      .i_clk       (i_sb_clk),
      .i_rst_n     (i_sb_rst_n),
      .o_sb_tx_clk (o_sb_tx_clk),
      .o_sb_tx_data(o_sb_tx_data),
      .i_sb_rx_clk (i_sb_rx_clk),
      .i_sb_rx_data(i_sb_rx_data),
      .i_tx_valid  (tx_valid),
      .i_tx_frame  (tx_frame),
      .i_tx_abort  (tx_abort),
      .o_tx_ready  (tx_ready),
      .o_rx_valid  (rx_valid),
      .o_rx_frame  (rx_frame)
  );

  // message engine
  logic    lmsg_valid;
  sb_msg_t lmsg;
  logic    lmsg_full;
  logic    void_req_sync;
  logic    rmsg_valid;
  logic    rmsg_new;
  sb_msg_t rmsg;
  logic    rmsg_ready;
  logic    sb_up;

  rd2d_sideband_engine #(
      .CRYPTO(CRYPTO)
  ) u_engine (
      .i_clk          (i_sb_clk),
      .i_rst_n        (i_sb_rst_n),
      .i_timeout      (i_timeout),
      .o_tx_valid     (tx_valid),
      .o_tx_frame     (tx_frame),
      .i_tx_ready     (tx_ready),
      .o_tx_abort     (tx_abort),
      .i_rx_valid     (rx_valid),
      .i_rx_frame     (rx_frame),
      .i_lmsg_valid   (lmsg_valid),
      .i_lmsg         (lmsg),
      .o_lmsg_full    (lmsg_full),
      .i_void         (void_req_sync),
      .o_rmsg_valid   (rmsg_valid),
      .o_rmsg_new     (rmsg_new),
      .o_rmsg         (rmsg),
      .i_rmsg_ready   (rmsg_ready),
      .i_rra_valid    (i_rra_valid),
      .i_rra_req      (i_rra_req),
      .o_rra_ready    (o_rra_ready),
      .o_rra_rsp_valid(o_rra_rsp_valid),
      .o_rra_rsp      (o_rra_rsp),
      .o_rri_valid    (o_rri_valid),
      .o_rri_req      (o_rri_req),
      .i_rri_rsp_valid(i_rri_rsp_valid),
      .i_rri_rdata    (i_rri_rdata),
      .o_sb_up        (sb_up),
      .o_cnt_retx     (o_cnt_retx)
  );

  assign o_sb_up = sb_up;

  // The up flag is decoded from the engine's phase, so it is registered before it crosses.
  // A phase step such as QUERY to HELLO could otherwise pass a decode glitch to the link.
  logic sb_up_r;

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      sb_up_r <= 1'b0;
    end else begin
      sb_up_r <= sb_up;
    end
  end

  // void request, raised from a link-domain reset on, four-phase with the sideband domain
  logic void_req_r;
  logic void_ack_sync;

  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n) begin
      void_req_r <= 1'b1;
    end else if (void_ack_sync) begin
      void_req_r <= 1'b0;
    end
  end

  // The reset clears the mailbox's request in the link clock that raises this one, and a message
  // still crossing reaches the engine a register stage behind the void. The engine therefore sees
  // the void no later than the message, even when one synchronizer resolves a clock late.
  rd2d_sync #(
      .WIDTH(1)
  ) u_void_req_sync (
      .i_clk   (i_sb_clk),
      .i_rst_n (i_sb_rst_n),
      .i_d     (void_req_r),
      .o_q     (void_req_sync),
      .o_q_next()
  );

  rd2d_sync #(
      .WIDTH(1)
  ) u_void_ack_sync (
      .i_clk   (i_link_clk),
      .i_rst_n (i_link_rst_n),
      .i_d     (void_req_sync),
      .o_q     (void_ack_sync),
      .o_q_next()
  );

  // link to sideband mailbox; full levels in both directions give one message in flight
  logic link_up_sync;
  logic lmsg_full_sync;
  logic tx_src_ready;

  rd2d_sync #(
      .WIDTH(2)
  ) u_link_status_sync (
      .i_clk   (i_link_clk),
      .i_rst_n (i_link_rst_n),
      .i_d     ({sb_up_r, lmsg_full}),
      .o_q     ({link_up_sync, lmsg_full_sync}),
      .o_q_next()
  );

  rd2d_cdc_bundle #(
      .WIDTH(MSG_W)
  ) u_tx_mailbox (
      .i_src_clk  (i_link_clk),
      .i_src_rst_n(i_link_rst_n),
      .i_src_valid(i_msg_valid && o_msg_ready),
      .o_src_ready(tx_src_ready),
      .i_src_data (i_msg),
      .i_dst_clk  (i_sb_clk),
      .i_dst_rst_n(i_sb_rst_n),
      .o_dst_valid(lmsg_valid),
      .o_dst_data (lmsg)
  );

  assign o_msg_ready = tx_src_ready && link_up_sync && !lmsg_full_sync && !void_req_r
                    && !void_ack_sync;
  assign o_link_up   = link_up_sync;

  // sideband to link mailbox
  logic              rx_dst_valid;
  logic    [MSG_W:0] rx_dst_data;
  logic              rx_src_ready;
  logic              box_full_r;
  logic              box_full_sync;
  sb_msg_t           box_r;
  logic              partner_new_r;

  rd2d_cdc_bundle #(
      .WIDTH(MSG_W + 1)
  ) u_rx_mailbox (
      .i_src_clk  (i_sb_clk),
      .i_src_rst_n(i_sb_rst_n),
      .i_src_valid(rmsg_valid && rmsg_ready),
      .o_src_ready(rx_src_ready),
      .i_src_data ({rmsg_new, rmsg}),
      .i_dst_clk  (i_link_clk),
      .i_dst_rst_n(i_link_rst_n),
      .o_dst_valid(rx_dst_valid),
      .o_dst_data (rx_dst_data)
  );

  rd2d_sync #(
      .WIDTH(1)
  ) u_box_full_sync (
      .i_clk   (i_sb_clk),
      .i_rst_n (i_sb_rst_n),
      .i_d     (box_full_r),
      .o_q     (box_full_sync),
      .o_q_next()
  );

  assign rmsg_ready = rx_src_ready && !box_full_sync;

  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n) begin
      box_full_r    <= 1'b0;
      partner_new_r <= 1'b0;
    end else begin
      partner_new_r <= rx_dst_valid && rx_dst_data[MSG_W];
      if (rx_dst_valid && !rx_dst_data[MSG_W]) begin
        box_full_r <= 1'b1;
      end else if (i_msg_ready) begin
        box_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_link_clk) begin
    if (rx_dst_valid && !rx_dst_data[MSG_W]) begin
      box_r <= rx_dst_data[MSG_W-1:0];
    end
  end

  assign o_msg_valid = box_full_r;
  assign o_msg = box_r;
  assign o_partner_new = partner_new_r;

  // assertions
`ifndef SYNTHESIS
  a_box_no_overrun :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
    rx_dst_valid && !rx_dst_data[MSG_W] |-> !box_full_r || i_msg_ready);
  a_void_seen_empty :
  assert property (@(posedge i_sb_clk) disable iff (!i_sb_rst_n)
    $fell(void_req_sync) |-> !lmsg_valid && !lmsg_full);
  a_msg_stable :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
    o_msg_valid && !i_msg_ready |=> o_msg_valid && $stable(
      o_msg
  ));
`endif

endmodule
