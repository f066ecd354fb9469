module rd2d_flit_tx
  import rd2d_pkg::*;
#(
    parameter int unsigned CRYPTO = 0
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_flit_en,
    input  logic                                            i_half_rate,
    input  logic         [              7:0]                i_weight_axi,
    input  logic         [              7:0]                i_weight_stream,
    input  logic         [              7:0]                i_b_age,
    input  ll_ctrl_t                                        i_ll_ctrl,
    input  credit_vec_t                                     i_credit_init,
    input  logic                                            i_credit_load,
    input  logic                                            i_credit_ret_valid,
    input  chan_e                                           i_credit_ret_ch,
    input  logic         [ CNT_CREDIT_W-1:0]                i_credit_ret_count,
    input  logic         [       NUM_CH-1:0][RXB_PTR_W-1:0] i_rxb_rdptr,
    input  logic         [ MSG_PER_FLIT-1:0]                i_aw_valid,
    input  ax_req_t      [ MSG_PER_FLIT-1:0]                i_aw,
    output logic         [              1:0]                o_aw_pop,
    input  logic         [ MSG_PER_FLIT-1:0]                i_w_valid,
    input  w_beat_t      [ MSG_PER_FLIT-1:0]                i_w,
    output logic         [              1:0]                o_w_pop,
    input  logic         [ MSG_PER_FLIT-1:0]                i_b_valid,
    input  b_rsp_t       [ MSG_PER_FLIT-1:0]                i_b,
    output logic         [              1:0]                o_b_pop,
    input  logic         [ MSG_PER_FLIT-1:0]                i_ar_valid,
    input  ax_req_t      [ MSG_PER_FLIT-1:0]                i_ar,
    output logic         [              1:0]                o_ar_pop,
    input  logic         [ MSG_PER_FLIT-1:0]                i_r_valid,
    input  r_beat_t      [ MSG_PER_FLIT-1:0]                i_r,
    output logic         [              1:0]                o_r_pop,
    input  logic         [ MSG_PER_FLIT-1:0]                i_s_valid,
    input  s_beat_t      [ MSG_PER_FLIT-1:0]                i_s,
    output logic         [              1:0]                o_s_pop,
    output logic                                            o_pack_valid,
    output logic         [        SLOTS-1:0][    TAG_W-1:0] o_pack_tags,
    output flit_body_t                                      o_pack_slots,
    input  logic                                            i_pack_ready,
    input  flit_kind_e                                      i_body_kind,
    input  logic         [        SEQ_W-1:0]                i_body_seq,
    input  logic         [        SLOTS-1:0][    TAG_W-1:0] i_body_tags,
    input  flit_body_t                                      i_body_slots,
    input  logic         [        SEQ_W-1:0]                i_hdr_ack,
    input  logic                                            i_hdr_nak,
    input  logic         [         MF_W-1:0]                i_mf_cnt,
    input  logic                                            i_marker_req,
    output logic                                            o_marker_sent,
    output flit_t                                           o_tx_flit,
    input  logic                                            i_crypt_bypass,
    input  crypt_cfg_t                                      i_crypt_cfg,
    input  logic                                            i_crypt_drain,
    input  logic                                            i_replay_empty,
    input  logic                                            i_send_empty,
    input  stream_mask_t                                    i_tx_set,
    input  stream_mask_t                                    i_tx_switch_pending,
    output stream_mask_t                                    o_tx_switch,
    input  logic         [CRYPT_STREAMS-1:0][          1:0] i_tx_key_valid,
    output crypt_pack_t                                     o_pack_crypt,
    input  crypt_hdr_t                                      i_body_crypt,
    output crypt_ctr_t   [CRYPT_STREAMS-1:0]                o_tx_ctr,
    output logic         [        SEQ_W-1:0]                o_next_seq,
    output stream_mask_t                                    o_ctr_max,
    output logic                                            o_ev_ctr_max
);

  logic clear;
  logic active;

  // resume only restarts the replay buffer, which sits in the retry unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_resume;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_resume = i_ll_ctrl.resume;
  assign clear = i_ll_ctrl.link_reset;
  assign active = i_ll_ctrl.active && !i_ll_ctrl.failed;

  // credits
  logic [CREDIT_W-1:0]                   b_credit;
  logic [  NUM_CH-1:0][MSG_PER_FLIT-1:0] enough;
  logic [  NUM_CH-1:0][     B_CNT_W-1:0] consume;
  logic [ B_CNT_W-1:0]                   b_count;

  rd2d_flit_tx_credit u_credit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (clear),
      .i_credit_init     (i_credit_init),
      .i_credit_load     (i_credit_load),
      .i_credit_ret_valid(i_credit_ret_valid),
      .i_credit_ret_ch   (i_credit_ret_ch),
      .i_credit_ret_count(i_credit_ret_count),
      .i_consume         (consume),
      .i_b_count         (b_count),
      .o_b_credit        (b_credit),
      .o_enough          (enough)
  );

  // b responses
  logic                    b_take;
  logic                    b_nonempty;
  b_rsp_t [B_PER_SLOT-1:0] b_rsp;
  logic                    b_due;
  rd2d_flit_tx_bacc u_bacc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (clear),
      .i_b_age   (i_b_age),
      .i_credit  (b_credit),
      .i_b_valid (i_b_valid),
      .i_b       (i_b),
      .o_b_pop   (o_b_pop),
      .i_take    (b_take),
      .o_count   (b_count),
      .o_nonempty(b_nonempty),
      .o_rsp     (b_rsp),
      .o_due     (b_due)
  );

  // epochs, counters and the MAC schedule
  logic                                          crypt_on;
  stream_mask_t                                  held;
  stream_mask_t                                  beat_held;
  logic                                          need;
  logic                                          block;
  logic         [               2:0]             mac_len;
  logic         [ CRYPT_STREAMS-1:0][SLOT_W-1:0] mac_slots;
  logic                                          load;
  logic                                          carry;
  logic                                          eligible;
  logic         [CRYPT_STREAM_W-1:0]             sstream;
  logic                                          axi;

  if (CRYPTO != 0) begin : g_epoch
    rd2d_flit_tx_epoch u_epoch (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_clear            (clear),
        .i_active           (active),
        .i_bypass           (i_crypt_bypass),
        .i_cfg              (i_crypt_cfg),
        .i_drain            (i_crypt_drain),
        .i_replay_empty     (i_replay_empty),
        .i_send_empty       (i_send_empty),
        .i_tx_set           (i_tx_set),
        .i_tx_switch_pending(i_tx_switch_pending),
        .o_tx_switch        (o_tx_switch),
        .i_tx_key_valid     (i_tx_key_valid),
        .o_crypt_on         (crypt_on),
        .o_held             (held),
        .o_beat_held        (beat_held),
        .o_need             (need),
        .o_block            (block),
        .o_mac_len          (mac_len),
        .o_mac_slots        (mac_slots),
        .i_pack_valid       (o_pack_valid),
        .i_load             (load),
        .i_carry            (carry),
        .i_eligible         (eligible),
        .i_sstream          (sstream),
        .i_axi              (axi),
        .o_pack_crypt       (o_pack_crypt),
        .o_tx_ctr           (o_tx_ctr),
        .o_next_seq         (o_next_seq),
        .o_ctr_max          (o_ctr_max),
        .o_ev_ctr_max       (o_ev_ctr_max)
    );
  end else begin : g_no_epoch
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_crypt;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_crypt = ^{
        i_crypt_bypass,
        i_crypt_cfg,
        i_crypt_drain,
        i_replay_empty,
        i_send_empty,
        i_tx_set,
        i_tx_switch_pending,
        i_tx_key_valid,
        load,
        carry,
        eligible,
        sstream,
        axi
    };
    assign crypt_on = 1'b0;
    assign held = '0;
    assign beat_held = '0;
    assign need = 1'b0;
    assign block = 1'b0;
    assign mac_len = '0;
    assign mac_slots = '0;
    assign o_tx_switch = '0;
    assign o_pack_crypt = '0;
    assign o_tx_ctr = '0;
    assign o_next_seq = '0;
    assign o_ctr_max = '0;
    assign o_ev_ctr_max = 1'b0;
  end

  // packer
  rd2d_flit_tx_pack #(
      .CRYPTO(CRYPTO)
  ) u_pack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flit_en      (i_flit_en),
      .i_clear        (clear),
      .i_active       (active),
      .i_weight_axi   (i_weight_axi),
      .i_weight_stream(i_weight_stream),
      .i_enough       (enough),
      .o_consume      (consume),
      .i_aw_valid     (i_aw_valid),
      .i_aw           (i_aw),
      .o_aw_pop       (o_aw_pop),
      .i_w_valid      (i_w_valid),
      .i_w            (i_w),
      .o_w_pop        (o_w_pop),
      .i_ar_valid     (i_ar_valid),
      .i_ar           (i_ar),
      .o_ar_pop       (o_ar_pop),
      .i_r_valid      (i_r_valid),
      .i_r            (i_r),
      .o_r_pop        (o_r_pop),
      .i_s_valid      (i_s_valid),
      .i_s            (i_s),
      .o_s_pop        (o_s_pop),
      .i_b_count      (b_count),
      .i_b_nonempty   (b_nonempty),
      .i_b_rsp        (b_rsp),
      .i_b_due        (b_due),
      .o_b_take       (b_take),
      .o_pack_valid   (o_pack_valid),
      .o_pack_tags    (o_pack_tags),
      .o_pack_slots   (o_pack_slots),
      .i_pack_ready   (i_pack_ready),
      .i_crypt_on     (crypt_on),
      .i_held         (held),
      .i_beat_held    (beat_held),
      .i_need         (need),
      .i_block        (block),
      .i_mac_len      (mac_len),
      .i_mac_slots    (mac_slots),
      .o_load         (load),
      .o_carry        (carry),
      .o_eligible     (eligible),
      .o_sstream      (sstream),
      .o_axi          (axi)
  );

  // freed counts of our own receive buffers
  logic  [NUM_CH-1:0][CNT_CREDIT_W-1:0] freed_r;
  logic  [NUM_CH-1:0][   RXB_PTR_W-1:0] rdptr_r;
  chan_e                                report_ch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      freed_r <= '0;
      rdptr_r <= i_rxb_rdptr;
    end else begin
      rdptr_r <= i_rxb_rdptr;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        freed_r[ch] <= freed_r[ch] + CNT_CREDIT_W'(RXB_PTR_W'(i_rxb_rdptr[ch] - rdptr_r[ch]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      report_ch_r <= CH_AW;
    end else if (i_flit_en) begin
      report_ch_r <= report_ch_r == CH_S ? CH_AW : chan_e'(report_ch_r + CHAN_W'(1));
    end
  end

  // marker launch
  localparam logic [MF_W-1:0] MARKER_MF_X64 = MF_W'(-3);
  localparam logic [MF_W-1:0] MARKER_MF_X32 = MF_W'(-4);
  localparam logic [MF_W-1:0] MARKER_MF_HALF_X64 = MF_W'(-5);
  localparam logic [MF_W-1:0] MARKER_MF_HALF_X32 = MF_W'(-8);

  logic marker_req_r;
  logic marker_pending_r;
  logic flit_en_r;
  logic flit_en_rr;
  logic marker_now;
  logic marker_slot;

  // A flit merged here reaches the lanes three link cycles later at x64 and four at x32.
  // On a shared module the pipeline steps only in this stack's own slots, which makes it
  // five and eight. The MARKER then takes the first own slot whose first word falls on
  // count 0 or later: count 0 or 1 at x64, 0 or 2 at x32.
  always_comb begin
    if (!i_half_rate) begin
      marker_slot = i_mf_cnt == (flit_en_r ? MARKER_MF_X64 : MARKER_MF_X32);
    end else if (flit_en_rr) begin
      marker_slot = i_mf_cnt == MARKER_MF_HALF_X64 || i_mf_cnt == MARKER_MF_HALF_X64 + 1'b1;
    end else begin
      marker_slot = i_mf_cnt[MF_W-1:2] == MARKER_MF_HALF_X32[MF_W-1:2];
    end
  end

  assign marker_now = i_flit_en && marker_pending_r && i_body_kind == KIND_IDLE && marker_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_req_r     <= 1'b0;
      marker_pending_r <= 1'b0;
      flit_en_r        <= 1'b0;
      flit_en_rr       <= 1'b0;
    end else begin
      marker_req_r <= i_marker_req;
      flit_en_r    <= i_flit_en;
      flit_en_rr   <= flit_en_r;
      if (marker_now) begin
        marker_pending_r <= 1'b0;
      end else if (i_marker_req && !marker_req_r) begin
        marker_pending_r <= 1'b1;
      end
    end
  end

  assign o_marker_sent = marker_now;

  // header merge
  flit_hdr_t                   hdr;
  logic                        carries_data;
  logic      [CRC_COVER_W-1:0] covered;
  logic      [CRC_COVER_W-1:0] covered_r;
  logic      [CRC_COVER_W-1:0] covered_rr;
  logic      [      CRC_W-1:0] crc;

  assign carries_data = i_body_kind inside {KIND_DATA, KIND_REPLAY};

  always_comb begin
    hdr           = '0;
    hdr.kind      = marker_now ? KIND_MARKER : i_body_kind;
    hdr.seq       = carries_data ? i_body_seq : '0;
    hdr.ack       = i_hdr_ack;
    hdr.nak       = i_hdr_nak;
    hdr.credit_ch = report_ch_r;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (report_ch_r == chan_e'(ch)) begin
        hdr.credit_count = freed_r[ch];
      end
    end
    hdr.tags = carries_data ? i_body_tags : '0;
    if (CRYPTO != 0 && carries_data) begin
      hdr.crypt = i_body_crypt;
    end
  end

  assign covered = {carries_data ? i_body_slots : flit_body_t'('0), hdr};

  // crc, two stages
  rd2d_crc32 #(
      .DATA_W(CRC_COVER_W)
  ) u_crc (
      .i_clk (i_clk),
      .i_en  (i_flit_en),
      .i_data(covered),
      .o_crc (crc)
  );

  always_ff @(posedge i_clk) begin
    if (i_flit_en) begin
      covered_r  <= covered;
      covered_rr <= covered_r;
    end
  end

  assign o_tx_flit = {crc, covered_rr};

`ifndef SYNTHESIS
  a_marker_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marker_now |=> !marker_now);
  a_pack_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear |=> !o_pack_valid);
`endif

endmodule
