module rd2d_flit_rx_view
  import rd2d_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_rx_enable,
    input  logic                                         i_half_rate,
    input  ll_ctrl_t                                     i_ll_ctrl,
    input  logic                                         i_lat_det,
    input  logic       [    OFFSET_W-1:0]                i_offset,
    input  logic       [        MF_W-1:0]                i_mf_cnt,
    input  logic                                         i_rx_flit_valid,
    input  flit_t                                        i_rx_flit,
    output logic                                         o_chk_valid,
    output logic                                         o_chk_crc_ok,
    output flit_kind_e                                   o_chk_kind,
    output logic       [       SEQ_W-1:0]                o_chk_seq,
    output logic       [       SEQ_W-1:0]                o_chk_ack,
    output logic                                         o_chk_nak,
    output logic                                         o_chk_drop,
    output logic                                         o_chk_force,
    input  logic                                         i_chk_accept,
    input  logic       [       SEQ_W-1:0]                i_exp_seq,
    input  logic                                         i_lock_en,
    input  logic                                         i_lock_drop,
    output logic                                         o_lock_drop,
    input  logic                                         i_crypt_on,
    output logic                                         o_acc_valid,
    output flit_hdr_t                                    o_acc_hdr,
    output flit_body_t                                   o_acc_slots,
    input  logic                                         i_plain_valid,
    input  flit_hdr_t                                    i_plain_hdr,
    input  flit_body_t                                   i_plain_slots,
    input  logic       [       SEQ_W-1:0]                i_checked_seq,
    output logic                                         o_credit_ret_valid,
    output chan_e                                        o_credit_ret_ch,
    output logic       [CNT_CREDIT_W-1:0]                o_credit_ret_count,
    output logic                                         o_marker_seen,
    output logic       [        MF_W-1:0]                o_marker_latency,
    output logic                                         o_offset_small,
    output logic       [MSG_PER_FLIT-1:0]                o_rxb_aw_we,
    output logic       [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_aw_addr,
    output ax_req_t    [MSG_PER_FLIT-1:0]                o_rxb_aw_data,
    output logic       [MSG_PER_FLIT-1:0]                o_rxb_w_we,
    output logic       [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_w_addr,
    output w_beat_t    [MSG_PER_FLIT-1:0]                o_rxb_w_data,
    output logic       [  B_PER_SLOT-1:0]                o_rxb_b_we,
    output logic       [  B_PER_SLOT-1:0][RXB_PTR_W-2:0] o_rxb_b_addr,
    output b_rsp_t     [  B_PER_SLOT-1:0]                o_rxb_b_data,
    output logic       [MSG_PER_FLIT-1:0]                o_rxb_ar_we,
    output logic       [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_ar_addr,
    output ax_req_t    [MSG_PER_FLIT-1:0]                o_rxb_ar_data,
    output logic       [MSG_PER_FLIT-1:0]                o_rxb_r_we,
    output logic       [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_r_addr,
    output r_beat_t    [MSG_PER_FLIT-1:0]                o_rxb_r_data,
    output logic       [MSG_PER_FLIT-1:0]                o_rxb_s_we,
    output logic       [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] o_rxb_s_addr,
    output s_beat_t    [MSG_PER_FLIT-1:0]                o_rxb_s_data,
    output logic       [      NUM_CH-1:0][RXB_PTR_W-1:0] o_rxb_commit,
    input  logic       [      NUM_CH-1:0][RXB_PTR_W-1:0] i_rxb_rdptr,
    input  logic       [      NUM_CH-1:0]                i_rxb_open,
    output logic                                         o_ev_crc,
    output logic                                         o_ev_late,
    output logic                                         o_window_empty,
    output logic       [    OFFSET_W-1:0]                o_tap
);

  // The first cycle is a reset, and nothing is compared before it.
  logic started_r = 1'b0;
  logic rst_n;

  assign rst_n = i_rst_n && started_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // The empty-window flag of the release queue is compared from the second clock after
  // a reset or a link reset, and the tap it loads from the third.
  logic first_r;
  logic second_r;

  always_ff @(posedge i_clk) begin
    first_r  <= !rst_n || i_ll_ctrl.link_reset;
    second_r <= first_r;
  end

  assign o_window_empty = first_r ? 1'b0 : u_rx.u_release.g_crypt.window_empty_r;
  assign o_tap = second_r ? '0 : u_rx.u_release.g_crypt.tap_r;

  rd2d_flit_rx #(
      .CRYPTO(1)
  ) u_rx (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_rx_enable       (i_rx_enable),
      .i_half_rate       (i_half_rate),
      .i_ll_ctrl         (i_ll_ctrl),
      .i_lat_det         (i_lat_det),
      .i_offset          (i_offset),
      .i_mf_cnt          (i_mf_cnt),
      .i_rx_flit_valid   (i_rx_flit_valid),
      .i_rx_flit         (i_rx_flit),
      .o_chk_valid       (o_chk_valid),
      .o_chk_crc_ok      (o_chk_crc_ok),
      .o_chk_kind        (o_chk_kind),
      .o_chk_seq         (o_chk_seq),
      .o_chk_ack         (o_chk_ack),
      .o_chk_nak         (o_chk_nak),
      .o_chk_drop        (o_chk_drop),
      .o_chk_force       (o_chk_force),
      .i_chk_accept      (i_chk_accept),
      .i_exp_seq         (i_exp_seq),
      .i_lock_en         (i_lock_en),
      .i_lock_drop       (i_lock_drop),
      .o_lock_drop       (o_lock_drop),
      .i_crypt_on        (i_crypt_on),
      .o_acc_valid       (o_acc_valid),
      .o_acc_hdr         (o_acc_hdr),
      .o_acc_slots       (o_acc_slots),
      .i_plain_valid     (i_plain_valid),
      .i_plain_hdr       (i_plain_hdr),
      .i_plain_slots     (i_plain_slots),
      .i_checked_seq     (i_checked_seq),
      .o_credit_ret_valid(o_credit_ret_valid),
      .o_credit_ret_ch   (o_credit_ret_ch),
      .o_credit_ret_count(o_credit_ret_count),
      .o_marker_seen     (o_marker_seen),
      .o_marker_latency  (o_marker_latency),
      .o_offset_small    (o_offset_small),
      .o_rxb_aw_we       (o_rxb_aw_we),
      .o_rxb_aw_addr     (o_rxb_aw_addr),
      .o_rxb_aw_data     (o_rxb_aw_data),
      .o_rxb_w_we        (o_rxb_w_we),
      .o_rxb_w_addr      (o_rxb_w_addr),
      .o_rxb_w_data      (o_rxb_w_data),
      .o_rxb_b_we        (o_rxb_b_we),
      .o_rxb_b_addr      (o_rxb_b_addr),
      .o_rxb_b_data      (o_rxb_b_data),
      .o_rxb_ar_we       (o_rxb_ar_we),
      .o_rxb_ar_addr     (o_rxb_ar_addr),
      .o_rxb_ar_data     (o_rxb_ar_data),
      .o_rxb_r_we        (o_rxb_r_we),
      .o_rxb_r_addr      (o_rxb_r_addr),
      .o_rxb_r_data      (o_rxb_r_data),
      .o_rxb_s_we        (o_rxb_s_we),
      .o_rxb_s_addr      (o_rxb_s_addr),
      .o_rxb_s_data      (o_rxb_s_data),
      .o_rxb_commit      (o_rxb_commit),
      .i_rxb_rdptr       (i_rxb_rdptr),
      .i_rxb_open        (i_rxb_open),
      .o_ev_crc          (o_ev_crc),
      .o_ev_late         (o_ev_late)
  );

endmodule
