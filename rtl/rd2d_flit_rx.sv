module rd2d_flit_rx
  import rd2d_pkg::*;
#(
    parameter int unsigned STACK  = 0,
    parameter int unsigned CRYPTO = 0
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_rx_enable,
    input  logic                                         i_half_rate,
    /* verilator lint_off UNUSEDSIGNAL */
    // only link_reset concerns the receiver
    input  ll_ctrl_t                                     i_ll_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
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
    /* verilator lint_off UNUSEDSIGNAL */
    // only the slot tags of a plaintext flit are read
    input  flit_hdr_t                                    i_plain_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output logic                                         o_ev_late
);

  localparam int unsigned POS_W = 3;
  localparam int unsigned R_CTX_W = 2 + ID_W;
  localparam int unsigned S_CTX_W = TUSER_W + TDEST_W;
  localparam int unsigned TAIL_SLOTS = BEAT_SLOTS;

  typedef logic [NUM_CH-1:0][RXB_PTR_W-1:0] ptr_vec_t;
  typedef logic [TAIL_SLOTS-1:0][TAG_W-1:0] tail_tags_t;
  typedef logic [TAIL_SLOTS-1:0][SLOT_W-1:0] tail_slots_t;

  // sequence state, one copy per flit boundary
  typedef struct packed {
    logic [POS_W-1:0] pos_w;
    logic [POS_W-1:0] pos_r;
    logic [POS_W-1:0] pos_s;
    logic [SLOTS-1:0] data_w;
    logic [SLOTS-1:0] data_r;
    logic [SLOTS-1:0] data_s;
    logic [R_CTX_W-1:0] r_ctx;
    logic [S_CTX_W-1:0] s_ctx;
    tail_tags_t tail_tags;
  } seq_state_t;

  logic clear;
  logic arrive;
  logic accept;
  logic drop_event;

  assign clear  = i_ll_ctrl.link_reset;
  assign arrive = i_rx_flit_valid && i_rx_enable && !clear;

  // In the crypto path the accept works on the ciphertext as usual, while the unpack and
  // the writes take the plaintext of accepted flits, which is never dropped.
  logic crypt_path;
  logic plain_arrive;

  assign crypt_path   = CRYPTO != 0 && i_crypt_on;
  assign plain_arrive = crypt_path && i_plain_valid && !clear;

  // On a shared module stack 1 launches its MARKER in its first own slot after count 0,
  // one link clock later at x64 and two at x32. Its arrival count is taken back by as
  // much, so that both stacks report the D of the module.
  localparam logic [MF_W-1:0] LAUNCH_X64 = MF_W'(STACK);
  localparam logic [MF_W-1:0] LAUNCH_X32 = MF_W'(2 * STACK);

  logic            flit_valid_r;
  logic            flit_valid_rr;
  logic [MF_W-1:0] launch_mf;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flit_valid_r  <= 1'b0;
      flit_valid_rr <= 1'b0;
    end else begin
      flit_valid_r  <= i_rx_flit_valid;
      flit_valid_rr <= flit_valid_r;
    end
  end

  assign launch_mf = !i_half_rate ? '0 : flit_valid_rr ? LAUNCH_X64 : LAUNCH_X32;

  // pipeline registers
  logic b_valid_r;
  logic b_unpacked_r;
  logic b_drop_r;
  flit_kind_e b_kind_r;
  logic [SEQ_W-1:0] b_seq_r;
  logic [SEQ_W-1:0] b_ack_r;
  logic b_nak_r;
  logic [CHAN_W-1:0] b_credit_ch_r;
  logic [CNT_CREDIT_W-1:0] b_credit_count_r;
  logic [SLOTS-1:0][TAG_W-1:0] b_tags_r;
  flit_body_t b_slots_r;
  logic [CRC_W-1:0] b_crc_r;
  logic [MF_W-1:0] b_mf_r;
  logic [NUM_CH-1:0][SLOT_IDX_W-1:0] b_added_r;
  logic [R_CTX_W-1:0] b_r_ctx_r;
  logic [S_CTX_W-1:0] b_s_ctx_r;
  tail_tags_t b_tail_tags_r;
  tail_slots_t b_tail_slots_r;
  seq_state_t b_end_r;
  logic [SLOTS-1:0] b_end_w_r;
  logic [SLOTS-1:0] b_end_r_r;
  logic [SLOTS-1:0] b_end_s_r;

  logic c_valid_r;
  logic c_unpacked_r;
  logic c_drop_r;
  logic c_gated_r;
  flit_kind_e c_kind_r;
  logic [SEQ_W-1:0] c_seq_r;
  logic [SEQ_W-1:0] c_ack_r;
  logic c_nak_r;
  logic [CHAN_W-1:0] c_credit_ch_r;
  logic [CNT_CREDIT_W-1:0] c_credit_count_r;
  logic [CRC_W-1:0] c_crc_r;
  logic [MF_W-1:0] c_mf_r;
  seq_state_t c_end_r;
  ptr_vec_t c_end_wp_r;
  tail_slots_t c_tail_slots_r;

  // speculative and committed copies
  seq_state_t spec_r;
  ptr_vec_t spec_wp_r;
  tail_slots_t spec_tail_slots_r;
  seq_state_t com_r;
  ptr_vec_t com_wp_r;
  tail_slots_t com_tail_slots_r;

  // prediction
  logic [SEQ_W-1:0] predicted;
  logic is_data;
  logic unpack;

  assign predicted = i_exp_seq + SEQ_W'(b_valid_r && b_unpacked_r) + SEQ_W'(c_valid_r && c_unpacked_r);
  assign is_data = i_rx_flit.hdr.kind == KIND_DATA || i_rx_flit.hdr.kind == KIND_REPLAY;
  assign unpack = arrive && is_data && i_rx_flit.hdr.seq == predicted;

  // unpack source
  logic [SLOTS-1:0][TAG_W-1:0] unpack_tags;
  flit_body_t unpack_slots;
  logic state_load;
  logic state_reload;

  // The MAC slots lead a flit of the crypto build, ahead of the remainder of a straddling beat.
  // They are taken out before the unpack, so the remainder joins the tail of the flit before.
  // The tail of this flit is taken from its own positions, where a straddling beat ends.
  localparam int unsigned MAC_LEAD_MAX = CRYPT_STREAMS;

  logic [SLOTS-1:0][TAG_W-1:0] plain_tags;
  flit_body_t plain_slots;

  always_comb begin
    int unsigned lead;
    lead = 0;
    for (int k = 0; k < MAC_LEAD_MAX; k++) begin
      if (lead == k && i_plain_hdr.tags[k] == TAG_MAC) begin
        lead = k + 1;
      end
    end
    for (int j = 0; j < SLOTS; j++) begin
      plain_tags[j]  = TAG_EMPTY;
      plain_slots[j] = '0;
      for (int n = 0; n <= MAC_LEAD_MAX; n++) begin
        if (lead == n && j + n < SLOTS) begin
          plain_tags[j]  = i_plain_hdr.tags[j+n];
          plain_slots[j] = i_plain_slots[j+n];
        end
      end
    end
  end

  assign unpack_tags  = crypt_path ? plain_tags : i_rx_flit.hdr.tags;
  assign unpack_slots = crypt_path ? plain_slots : i_rx_flit.slots;
  assign state_load   = crypt_path ? plain_arrive : unpack;

  // speculative unpack
  seq_state_t next_state;
  logic [NUM_CH-1:0][SLOT_IDX_W-1:0] added;

  logic [SLOTS-1:0] end_w;
  logic [SLOTS-1:0] end_r;
  logic [SLOTS-1:0] end_s;

  // Each copy holds the beat position before its flit and that flit's data
  // slots, which the next flit counts from registers. This keeps the slot count
  // of an arriving flit off the loop through the speculative copy.
  logic [POS_W-1:0] pos_w;
  logic [POS_W-1:0] pos_r;
  logic [POS_W-1:0] pos_s;

  assign pos_w = spec_r.pos_w + POS_W'($countones(spec_r.data_w));
  assign pos_r = spec_r.pos_r + POS_W'($countones(spec_r.data_r));
  assign pos_s = spec_r.pos_s + POS_W'($countones(spec_r.data_s));
  assign next_state.pos_w = pos_w;
  assign next_state.pos_r = pos_r;
  assign next_state.pos_s = pos_s;

  rd2d_flit_rx_unpack u_unpack (
      .i_tags  (unpack_tags),
      .i_slots (unpack_slots),
      .i_pos_w (pos_w),
      .i_pos_r (pos_r),
      .i_pos_s (pos_s),
      .i_r_ctx (spec_r.r_ctx),
      .i_s_ctx (spec_r.s_ctx),
      .o_end_w (end_w),
      .o_end_r (end_r),
      .o_end_s (end_s),
      .o_added (added),
      .o_data_w(next_state.data_w),
      .o_data_r(next_state.data_r),
      .o_data_s(next_state.data_s),
      .o_r_ctx (next_state.r_ctx),
      .o_s_ctx (next_state.s_ctx)
  );

  always_comb begin
    for (int i = 0; i < TAIL_SLOTS; i++) begin
      next_state.tail_tags[i] = crypt_path ? i_plain_hdr.tags[SLOTS-TAIL_SLOTS+i] :
          unpack_tags[SLOTS-TAIL_SLOTS+i];
    end
  end

  // crc check, two stages
  logic [CRC_W-1:0] crc;
  logic crc_ok;
  logic c_live;

  rd2d_crc32 #(
      .DATA_W(CRC_COVER_W)
  ) u_crc (
      .i_clk (i_clk),
      .i_en  (arrive || b_valid_r),
      .i_data(i_rx_flit[CRC_COVER_W-1:0]),
      .o_crc (crc)
  );

  assign crc_ok = crc == c_crc_r;
  assign c_live = c_valid_r && !clear;

  // check interface to retry
  assign o_chk_valid = c_live;
  assign o_chk_crc_ok = crc_ok;
  assign o_chk_kind = c_kind_r;
  assign o_chk_seq = c_seq_r;
  assign o_chk_ack = c_ack_r;
  assign o_chk_nak = c_nak_r;
  assign o_chk_drop = c_drop_r;

  // lockstep drop
  localparam logic [SEQ_W-1:0] DUP_FIRST = SEQ_W'((2 ** SEQ_W) - REPLAY_DEPTH);

  logic             lock_on;
  logic [SEQ_W-1:0] chk_ahead;
  logic             chk_unexpected;
  logic             chk_in_order;
  logic             own_drop;
  logic             behind_r;
  logic             force_drop;

  assign lock_on = i_lock_en && i_lat_det;
  assign chk_ahead = c_seq_r - i_exp_seq;
  assign chk_unexpected = (c_kind_r == KIND_DATA || c_kind_r == KIND_REPLAY) && chk_ahead != '0 &&
      chk_ahead < DUP_FIRST;
  assign chk_in_order = c_live && crc_ok && !c_drop_r &&
      (c_kind_r == KIND_DATA || c_kind_r == KIND_REPLAY) && chk_ahead == '0;
  assign own_drop = c_live && (c_drop_r || !crc_ok || chk_unexpected);

  // Only a DATA flit that would be accepted is forced. A REPLAY is late in any case, and
  // forcing it would let two stacks whose replays arrive a clock apart drop each other's
  // replays until the replay timer expires.
  assign force_drop = lock_on && i_lock_drop && c_live && crc_ok && c_unpacked_r &&
      c_kind_r == KIND_DATA;

  // A stack that dropped a flit stays behind until it accepts one, even through IDLE flits,
  // because the merge holds every later entry of the other stack until its replay. The
  // in-order term stands in for the accept, which depends on the other stack's lock drop and
  // would close a combinational loop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || !i_rx_enable || !lock_on) begin
      behind_r <= 1'b0;
    end else if (own_drop || force_drop) begin
      behind_r <= 1'b1;
    end else if (accept) begin
      behind_r <= 1'b0;
    end
  end

  assign o_lock_drop = lock_on && (own_drop || (behind_r && !chk_in_order));
  assign o_chk_force = force_drop;

  // The replay unit refuses a forced flit in its own state but leaves the force off its
  // accept, so the forced drop is applied here as well.
  assign accept = c_live && i_chk_accept && !force_drop;
  assign drop_event = c_live && c_unpacked_r && !accept;
  assign state_reload = drop_event && !crypt_path;

  // A dropped unpacked flit kills every flit behind it, unpacked or not,
  // because each one's predicted sequence number counted the dropped flit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      b_valid_r <= 1'b0;
      b_unpacked_r <= 1'b0;
      b_drop_r <= 1'b0;
      c_valid_r <= 1'b0;
      c_unpacked_r <= 1'b0;
      c_drop_r <= 1'b0;
    end else begin
      b_valid_r <= arrive;
      b_unpacked_r <= unpack && !drop_event;
      b_drop_r <= arrive && drop_event;
      c_valid_r <= b_valid_r;
      c_unpacked_r <= b_unpacked_r && !drop_event;
      c_drop_r <= b_valid_r && (b_drop_r || drop_event);
    end
  end

  always_ff @(posedge i_clk) begin
    b_kind_r <= i_rx_flit.hdr.kind;
    b_seq_r <= i_rx_flit.hdr.seq;
    b_ack_r <= i_rx_flit.hdr.ack;
    b_nak_r <= i_rx_flit.hdr.nak;
    b_credit_ch_r <= i_rx_flit.hdr.credit_ch;
    b_credit_count_r <= i_rx_flit.hdr.credit_count;
    b_tags_r <= unpack_tags;
    b_slots_r <= unpack_slots;
    b_crc_r <= i_rx_flit.crc;
    b_mf_r <= i_mf_cnt - launch_mf;
    b_added_r <= added;
    b_r_ctx_r <= spec_r.r_ctx;
    b_s_ctx_r <= spec_r.s_ctx;
    b_tail_tags_r <= spec_r.tail_tags;
    b_tail_slots_r <= spec_tail_slots_r;
    b_end_r <= next_state;
    b_end_w_r <= end_w;
    b_end_r_r <= end_r;
    b_end_s_r <= end_s;
  end

  // Data beats are counted from the beat ends, one entry per end, which keeps
  // the slot counts of stage A off these registers.
  logic [NUM_CH-1:0][SLOT_IDX_W-1:0] b_added;

  always_comb begin
    b_added = b_added_r;
    b_added[CH_W] = SLOT_IDX_W'($countones(b_end_w_r));
    b_added[CH_R] = SLOT_IDX_W'($countones(b_end_r_r));
    b_added[CH_S] = SLOT_IDX_W'($countones(b_end_s_r));
  end

  // plaintext stages
  logic b_plain_r;
  logic c_plain_r;
  logic b_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      b_plain_r <= 1'b0;
      c_plain_r <= 1'b0;
    end else begin
      b_plain_r <= plain_arrive;
      c_plain_r <= b_plain_r;
    end
  end

  assign b_write = crypt_path ? b_plain_r : b_valid_r && b_unpacked_r;

  // receive buffer writes
  logic gated;

  rd2d_flit_rx_write u_write (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (b_write && !clear),
      .i_tags      (b_tags_r),
      .i_slots     (b_slots_r),
      .i_tail_tags (b_tail_tags_r),
      .i_tail_slots(b_tail_slots_r),
      .i_wp        (spec_wp_r),
      .i_r_ctx     (b_r_ctx_r),
      .i_s_ctx     (b_s_ctx_r),
      .i_end_w     (b_end_w_r),
      .i_end_r     (b_end_r_r),
      .i_end_s     (b_end_s_r),
      .i_rdptr     (i_rxb_rdptr),
      .o_aw_we     (o_rxb_aw_we),
      .o_aw_addr   (o_rxb_aw_addr),
      .o_aw_data   (o_rxb_aw_data),
      .o_w_we      (o_rxb_w_we),
      .o_w_addr    (o_rxb_w_addr),
      .o_w_data    (o_rxb_w_data),
      .o_b_we      (o_rxb_b_we),
      .o_b_addr    (o_rxb_b_addr),
      .o_b_data    (o_rxb_b_data),
      .o_ar_we     (o_rxb_ar_we),
      .o_ar_addr   (o_rxb_ar_addr),
      .o_ar_data   (o_rxb_ar_data),
      .o_r_we      (o_rxb_r_we),
      .o_r_addr    (o_rxb_r_addr),
      .o_r_data    (o_rxb_r_data),
      .o_s_we      (o_rxb_s_we),
      .o_s_addr    (o_rxb_s_addr),
      .o_s_data    (o_rxb_s_data),
      .o_gated     (gated)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      c_gated_r <= 1'b0;
    end else begin
      c_gated_r <= gated;
    end
  end

  always_ff @(posedge i_clk) begin
    c_kind_r <= b_kind_r;
    c_seq_r <= b_seq_r;
    c_ack_r <= b_ack_r;
    c_nak_r <= b_nak_r;
    c_credit_ch_r <= b_credit_ch_r;
    c_credit_count_r <= b_credit_count_r;
    c_crc_r <= b_crc_r;
    c_mf_r <= b_mf_r;
    c_end_r <= b_end_r;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      c_end_wp_r[ch] <= spec_wp_r[ch] + RXB_PTR_W'(b_added[ch]);
    end
    for (int i = 0; i < TAIL_SLOTS; i++) begin
      c_tail_slots_r[i] <= b_slots_r[SLOTS-TAIL_SLOTS+i];
    end
  end

  // speculative copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      spec_r <= '0;
    end else if (state_reload) begin
      spec_r <= com_r;
    end else if (state_load) begin
      spec_r <= next_state;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_reload) begin
      spec_tail_slots_r <= com_tail_slots_r;
    end else if (state_load) begin
      for (int i = 0; i < TAIL_SLOTS; i++) begin
        spec_tail_slots_r[i] <= crypt_path ? i_plain_slots[SLOTS-TAIL_SLOTS+i] :
            unpack_slots[SLOTS-TAIL_SLOTS+i];
      end
    end
  end

  // The write positions advance one stage later than the rest, when the
  // flit's writes are issued, which keeps the slot counts off the pointer loop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      spec_wp_r <= '0;
    end else if (state_reload) begin
      spec_wp_r <= com_wp_r;
    end else if (b_write) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        spec_wp_r[ch] <= spec_wp_r[ch] + RXB_PTR_W'(b_added[ch]);
      end
    end
  end

  // committed copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      com_r <= '0;
    end else if (accept) begin
      com_r <= c_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      com_wp_r <= '0;
    end else if (accept) begin
      com_wp_r <= c_end_wp_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      com_tail_slots_r <= c_tail_slots_r;
    end
  end

  // release
  rd2d_flit_rx_release #(
      .CRYPTO(CRYPTO)
  ) u_release (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear),
      .i_rx_enable   (i_rx_enable),
      .i_lat_det     (i_lat_det),
      .i_offset      (i_offset),
      .i_latency     (o_marker_latency),
      .i_marker_seen (o_marker_seen),
      .i_accept      (accept),
      .i_replay      (c_kind_r == KIND_REPLAY),
      .i_end_wp      (c_end_wp_r),
      .i_crypt_on    (crypt_path),
      .i_written     (crypt_path && c_plain_r && !clear),
      .i_checked_seq (i_checked_seq),
      .o_commit      (o_rxb_commit),
      .o_offset_small(o_offset_small),
      .o_ev_late     (o_ev_late)
  );

  // accepted flit to the receive crypto unit
  assign o_acc_valid = crypt_path && accept;

  if (CRYPTO != 0) begin : g_acc
    logic [SLOTS-1:0][TAG_W-1:0] b_acc_tags_r;
    logic [SLOTS-1:0][TAG_W-1:0] c_acc_tags_r;
    crypt_hdr_t b_acc_crypt_r;
    crypt_hdr_t c_acc_crypt_r;
    logic b_acc_rsvd_r;
    logic c_acc_rsvd_r;
    flit_body_t b_acc_slots_r;
    flit_body_t c_acc_slots_r;

    always_ff @(posedge i_clk) begin
      b_acc_tags_r  <= i_rx_flit.hdr.tags;
      b_acc_crypt_r <= i_rx_flit.hdr.crypt;
      b_acc_rsvd_r  <= i_rx_flit.hdr.rsvd;
      b_acc_slots_r <= i_rx_flit.slots;
      c_acc_tags_r  <= b_acc_tags_r;
      c_acc_crypt_r <= b_acc_crypt_r;
      c_acc_rsvd_r  <= b_acc_rsvd_r;
      c_acc_slots_r <= b_acc_slots_r;
    end

    always_comb begin
      o_acc_hdr = '0;
      o_acc_hdr.kind = c_kind_r;
      o_acc_hdr.seq = c_seq_r;
      o_acc_hdr.ack = c_ack_r;
      o_acc_hdr.nak = c_nak_r;
      o_acc_hdr.credit_ch = c_credit_ch_r;
      o_acc_hdr.credit_count = c_credit_count_r;
      o_acc_hdr.tags = c_acc_tags_r;
      o_acc_hdr.crypt = c_acc_crypt_r;
      o_acc_hdr.rsvd = c_acc_rsvd_r;
    end

    assign o_acc_slots = c_acc_slots_r;
  end else begin : g_no_acc
    assign o_acc_hdr   = '0;
    assign o_acc_slots = '0;
  end

  // credit report, marker and crc events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_credit_ret_valid <= 1'b0;
      o_credit_ret_ch <= CH_AW;
      o_credit_ret_count <= '0;
      o_marker_seen <= 1'b0;
      o_marker_latency <= '0;
      o_ev_crc <= 1'b0;
    end else begin
      o_credit_ret_valid <= c_live && crc_ok && c_credit_ch_r < CHAN_W'(NUM_CH);
      o_credit_ret_ch <= chan_e'(c_credit_ch_r);
      o_credit_ret_count <= c_credit_count_r;
      o_marker_seen <= c_live && crc_ok && c_kind_r == KIND_MARKER;
      if (c_live && crc_ok && c_kind_r == KIND_MARKER) begin
        o_marker_latency <= c_mf_r;
      end
      o_ev_crc <= c_live && !crc_ok;
    end
  end

`ifndef SYNTHESIS
  // an accepted flit was unpacked and never met the free-space gate
  a_accept_unpacked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> c_valid_r && c_unpacked_r);

  a_accept_not_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && !crypt_path |-> !c_gated_r);

  // every plaintext flit holds credit for its entries
  a_plain_not_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crypt_path && c_plain_r |-> !c_gated_r);

  a_accept_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> o_chk_valid && o_chk_crc_ok && !o_chk_drop && !o_chk_force && (o_chk_kind == KIND_DATA || o_chk_kind == KIND_REPLAY) && o_chk_seq == i_exp_seq);

  // a forced flit is one that would have been accepted, and it forces nothing back
  a_force_acceptable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chk_force |-> o_chk_valid && o_chk_crc_ok && !o_chk_drop && o_chk_kind == KIND_DATA && o_chk_seq == i_exp_seq && !o_lock_drop);

  a_force_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chk_force |-> !accept);

  // the two stacks of a shared module take alternate flits
  a_half_rate_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rx_enable)
    i_half_rate && i_rx_flit_valid |=> !i_rx_flit_valid);

  // no DATA flit is taken on time while the other stack is behind
  a_lock_holds_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_on && i_lock_drop && accept |-> c_kind_r == KIND_REPLAY);

  a_behind_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear || !i_rx_enable)
    lock_on && (own_drop || force_drop) |=> behind_r || !lock_on);

  a_dropped_not_unpacked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r && c_drop_r |-> !c_unpacked_r);

  // Committed entries never exceed an open buffer. A buffer closes a link clock before
  // its read pointer returns to zero, which can be a clock ahead of the link reset here,
  // and opens only after that reset, so nothing committed while it is closed is read.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_commit
    localparam int unsigned DEPTH = ch == CH_AW ? RXB_DEPTH_AW : ch == CH_W ? RXB_DEPTH_W :
                                    ch == CH_B ? RXB_DEPTH_B : ch == CH_AR ? RXB_DEPTH_AR :
                                    ch == CH_R ? RXB_DEPTH_R : RXB_DEPTH_S;
    a_commit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || clear || !i_rxb_open[ch])
      RXB_PTR_W'(o_rxb_commit[ch] - i_rxb_rdptr[ch]) <= RXB_PTR_W'(DEPTH));
  end

  // a flit ends no more beats of a channel than it has write ports
  localparam logic [SLOT_IDX_W-1:0] BEATS = SLOT_IDX_W'(MSG_PER_FLIT);

  a_beat_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (crypt_path ? b_plain_r : b_valid_r) |-> b_added[CH_W] <= BEATS && b_added[CH_R] <= BEATS && b_added[CH_S] <= BEATS);

  // plaintext flits come in sequence order, after their accept
  logic [SEQ_W-1:0] plain_seq_r;
  logic [SEQ_W-1:0] acc_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      plain_seq_r <= '0;
      acc_seq_r   <= '0;
    end else begin
      plain_seq_r <= plain_seq_r + SEQ_W'(plain_arrive);
      acc_seq_r   <= acc_seq_r + SEQ_W'(o_acc_valid);
    end
  end

  a_plain_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    plain_arrive |-> i_plain_hdr.seq == plain_seq_r && plain_seq_r != acc_seq_r);

  a_acc_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) o_acc_valid |-> o_acc_hdr.seq == acc_seq_r);

  // two ports of a channel write different entries
  a_w_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &o_rxb_w_we |-> o_rxb_w_addr[0] != o_rxb_w_addr[1]);

  a_r_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &o_rxb_r_we |-> o_rxb_r_addr[0] != o_rxb_r_addr[1]);

  a_s_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &o_rxb_s_we |-> o_rxb_s_addr[0] != o_rxb_s_addr[1]);
`endif

endmodule
