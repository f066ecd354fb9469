module tb_flit_tx_crypt;
  import rd2d_pkg::*;

  localparam int unsigned QUEUE_CAP = 6;
  localparam int unsigned NO_LIMIT = 0;

  logic i_clk;
  logic i_rst_n;

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  // dut ports
  logic                                          flit_en;
  logic        [             7:0]                weight_axi;
  logic        [             7:0]                weight_stream;
  logic        [             7:0]                b_age;
  ll_ctrl_t                                      ll_ctrl;
  credit_vec_t                                   credit_init;
  logic                                          credit_load;
  logic                                          credit_ret_valid;
  chan_e                                         credit_ret_ch;
  logic        [CNT_CREDIT_W-1:0]                credit_ret_count;
  logic        [      NUM_CH-1:0][RXB_PTR_W-1:0] rxb_rdptr;
  logic        [MSG_PER_FLIT-1:0]                aw_valid;
  ax_req_t     [MSG_PER_FLIT-1:0]                aw;
  logic        [             1:0]                aw_pop;
  logic        [MSG_PER_FLIT-1:0]                w_valid;
  w_beat_t     [MSG_PER_FLIT-1:0]                w;
  logic        [             1:0]                w_pop;
  logic        [MSG_PER_FLIT-1:0]                b_valid;
  b_rsp_t      [MSG_PER_FLIT-1:0]                b;
  logic        [             1:0]                b_pop;
  logic        [MSG_PER_FLIT-1:0]                ar_valid;
  ax_req_t     [MSG_PER_FLIT-1:0]                ar;
  logic        [             1:0]                ar_pop;
  logic        [MSG_PER_FLIT-1:0]                r_valid;
  r_beat_t     [MSG_PER_FLIT-1:0]                r;
  logic        [             1:0]                r_pop;
  logic        [MSG_PER_FLIT-1:0]                s_valid;
  s_beat_t     [MSG_PER_FLIT-1:0]                s;
  logic        [             1:0]                s_pop;
  logic                                          pack_valid;
  logic        [       SLOTS-1:0][    TAG_W-1:0] pack_tags;
  flit_body_t                                    pack_slots;
  logic                                          pack_ready;
  flit_kind_e                                    body_kind;
  logic        [       SEQ_W-1:0]                body_seq;
  logic        [       SLOTS-1:0][    TAG_W-1:0] body_tags;
  flit_body_t                                    body_slots;
  logic        [       SEQ_W-1:0]                hdr_ack;
  logic                                          hdr_nak;
  logic        [        MF_W-1:0]                mf_cnt;
  logic                                          marker_sent;
  flit_t                                         tx_flit;
  logic                                          crypt_bypass;
  crypt_cfg_t                                    crypt_cfg;
  logic                                          crypt_drain;
  logic                                          replay_empty;
  logic                                          send_empty;
  stream_mask_t                                  tx_set;
  stream_mask_t                                  tx_switch_pending;
  stream_mask_t                                  tx_switch;
  logic        [CRYPT_STREAMS-1:0][         1:0] tx_key_valid;
  crypt_pack_t                                   pack_crypt;
  crypt_hdr_t                                    body_crypt;
  crypt_ctr_t  [CRYPT_STREAMS-1:0]               tx_ctr;
  logic        [       SEQ_W-1:0]                next_seq;
  stream_mask_t                                  ctr_max;
  logic                                          ev_ctr_max;

  rd2d_flit_tx #(
      .CRYPTO(1)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flit_en          (flit_en),
      .i_half_rate        (1'b0),
      .i_weight_axi       (weight_axi),
      .i_weight_stream    (weight_stream),
      .i_b_age            (b_age),
      .i_ll_ctrl          (ll_ctrl),
      .i_credit_init      (credit_init),
      .i_credit_load      (credit_load),
      .i_credit_ret_valid (credit_ret_valid),
      .i_credit_ret_ch    (credit_ret_ch),
      .i_credit_ret_count (credit_ret_count),
      .i_rxb_rdptr        (rxb_rdptr),
      .i_aw_valid         (aw_valid),
      .i_aw               (aw),
      .o_aw_pop           (aw_pop),
      .i_w_valid          (w_valid),
      .i_w                (w),
      .o_w_pop            (w_pop),
      .i_b_valid          (b_valid),
      .i_b                (b),
      .o_b_pop            (b_pop),
      .i_ar_valid         (ar_valid),
      .i_ar               (ar),
      .o_ar_pop           (ar_pop),
      .i_r_valid          (r_valid),
      .i_r                (r),
      .o_r_pop            (r_pop),
      .i_s_valid          (s_valid),
      .i_s                (s),
      .o_s_pop            (s_pop),
      .o_pack_valid       (pack_valid),
      .o_pack_tags        (pack_tags),
      .o_pack_slots       (pack_slots),
      .i_pack_ready       (pack_ready),
      .i_body_kind        (body_kind),
      .i_body_seq         (body_seq),
      .i_body_tags        (body_tags),
      .i_body_slots       (body_slots),
      .i_hdr_ack          (hdr_ack),
      .i_hdr_nak          (hdr_nak),
      .i_mf_cnt           (mf_cnt),
      .i_marker_req       (1'b0),
      .o_marker_sent      (marker_sent),
      .o_tx_flit          (tx_flit),
      .i_crypt_bypass     (crypt_bypass),
      .i_crypt_cfg        (crypt_cfg),
      .i_crypt_drain      (crypt_drain),
      .i_replay_empty     (replay_empty),
      .i_send_empty       (send_empty),
      .i_tx_set           (tx_set),
      .i_tx_switch_pending(tx_switch_pending),
      .o_tx_switch        (tx_switch),
      .i_tx_key_valid     (tx_key_valid),
      .o_pack_crypt       (pack_crypt),
      .i_body_crypt       (body_crypt),
      .o_tx_ctr           (tx_ctr),
      .o_next_seq         (next_seq),
      .o_ctr_max          (ctr_max),
      .o_ev_ctr_max       (ev_ctr_max)
  );

  // phase settings
  bit          x32;
  bit          produce;
  int          ready_pct;
  int          produce_pct;
  int          return_pct;
  int          stream_stay_pct;
  int          key_drop_pct;
  int          switch_pct;

  int unsigned cycle;
  int unsigned errors;

  task automatic fail(input string what);
    errors++;
    if (errors < 40) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] d;
    for (int k = 0; k < DATA_W / 32; k++) d[32*k+:32] = $urandom();
    return d;
  endfunction

  function automatic ax_req_t random_ax();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic w_beat_t random_w();
    w_beat_t beat;
    beat.data = random_data();
    beat.strb = $urandom_range(3) == 0 ? {$urandom(), $urandom()} : '1;
    beat.last = $urandom_range(3) == 0;
    return beat;
  endfunction

  function automatic r_beat_t random_r();
    r_beat_t beat;
    beat.data = random_data();
    beat.id   = ID_W'($urandom_range(1));
    beat.resp = 2'b00;
    beat.last = $urandom_range(3) == 0;
    return beat;
  endfunction

  logic [1:0] s_stream_now;

  function automatic s_beat_t random_s();
    s_beat_t beat;
    if ($urandom_range(99) >= stream_stay_pct) s_stream_now = 2'($urandom_range(3, 1));
    beat.data   = random_data();
    beat.dest   = TDEST_W'($urandom_range(1));
    beat.user   = '0;
    beat.last   = $urandom_range(3) == 0;
    beat.stream = s_stream_now;
    return beat;
  endfunction

  // send queues and the s beats popped but not yet parsed
  ax_req_t     aw_q      [$];
  ax_req_t     ar_q      [$];
  w_beat_t     w_q       [$];
  r_beat_t     r_q       [$];
  s_beat_t     s_q       [$];
  b_rsp_t      b_q       [$];
  s_beat_t     s_fly     [$];

  // partner credit: everything consumed is returned, some clocks later
  int unsigned consumed  [NUM_CH];
  logic        [CNT_CREDIT_W-1:0] returned[NUM_CH];
  chan_e       return_ch;

  // flit model, advanced in packing order
  typedef enum {
    PART_NONE,
    PART_AXI,
    PART_S
  } part_e;

  typedef struct {
    bit                                 valid;
    stream_mask_t                       streams;
    logic [CRYPT_STREAMS-1:0][MAC_CTR_W-1:0] ctr;
  } mac_due_t;

  part_e        part;
  int unsigned  part_left;
  logic [1:0]   part_stream;
  logic [DATA_W-1:0] part_data;
  bit           part_secure;
  bit           part_keyed;
  bit           epoch_open;
  int unsigned  epoch_index;
  int unsigned  epoch_length;
  stream_mask_t epoch_carried;
  crypt_ctr_t   ctr_model   [CRYPT_STREAMS];
  int unsigned  flit_count;
  logic [SEQ_W-1:0] seq_model;
  mac_due_t     mac_due     [int unsigned];
  stream_mask_t rx_secure;
  bit           rx_pending;
  stream_mask_t rx_change_secure;
  logic [SEQ_W-1:0] rx_change_seq;
  stream_mask_t keyless;

  // what the design saw at the edge of each load
  typedef struct {
    bit           bypass;
    crypt_cfg_t   cfg;
    stream_mask_t held;
    stream_mask_t key_ok;
    stream_mask_t set;
    bit           lone;
  } load_view_t;

  load_view_t   load_view;
  bit           loaded_q;
  bit           expect_load_q;
  stream_mask_t key_ok_q;
  stream_mask_t secure_q;
  logic [EPOCH_LEN_W-1:0] epoch_q;
  bit           drain_wait;
  stream_mask_t max_q;
  stream_mask_t max_qq;
  int unsigned  hdr_warm;

  // coverage of the rules
  int unsigned  flits_member;
  int unsigned  flits_empty_end;
  int unsigned  flits_filler;
  int unsigned  flits_mac;
  int unsigned  mac_slots_seen;
  int unsigned  mac_with_remainder;
  int unsigned  long_leads;
  int unsigned  epochs_by_count;
  int unsigned  epochs_by_idle;
  int unsigned  switches;
  int unsigned  held_flits;
  int unsigned  stream_flits   [CRYPT_STREAMS];
  int unsigned  drains;
  int unsigned  max_events;
  int unsigned  max_held_flits;
  int unsigned  hdr_checks;
  int unsigned  lone_flits;
  int unsigned  straddled_changes;
  int unsigned  straddle_cases [4];
  int unsigned  straddle_replays;
  int unsigned  straddle_switches;

  function automatic int unsigned clamp_length(input logic [EPOCH_LEN_W-1:0] value);
    if (value == 0) return 1;
    if (value > EPOCH_MAX) return EPOCH_MAX;
    return value;
  endfunction

  function automatic bit is_axi_tag(input slot_tag_e tag);
    return tag inside {[TAG_AW : TAG_R_DATA_LAST]};
  endfunction

  function automatic bit is_s_tag(input slot_tag_e tag);
    return tag inside {TAG_S_HDR, TAG_S_DATA, TAG_S_DATA_LAST};
  endfunction

  task automatic clear_model();
    for (int n = 0; n < CRYPT_STREAMS; n++) ctr_model[n] += crypt_ctr_t'(epoch_carried[n]);
    epoch_open    = 0;
    epoch_index   = 0;
    epoch_carried = '0;
    part          = PART_NONE;
    part_left     = 0;
    flit_count    = 0;
    seq_model     = '0;
    mac_due.delete();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    r_q.delete();
    s_q.delete();
    b_q.delete();
    s_fly.delete();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      consumed[ch] = 0;
      returned[ch] = '0;
    end
  endtask

  // one newly packed flit against the rules
  task automatic check_flit(input logic [SLOTS-1:0][TAG_W-1:0] tags, input flit_body_t slots,
                            input crypt_pack_t c, input load_view_t view);
    int unsigned  mac_count;
    bit           has_msg;
    bit           remainder;
    bit           started;
    bit           new_axi;
    bit           new_s_held;
    bit           eend;
    bit           by_count;
    stream_mask_t s_streams;
    stream_mask_t carried;
    logic [1:0]   sstream;
    mac_due_t     due;

    if (c.seq !== seq_model) fail($sformatf("record seq %0d, expected %0d", c.seq, seq_model));
    if (c.secure !== view.cfg.secure) fail("record secure differs from the setting in use");

    // the receiver takes a changed setting from the announced flit on
    if (!view.bypass) begin
      if (rx_pending && c.seq == rx_change_seq) begin
        rx_secure  = rx_change_secure;
        rx_pending = 0;
      end
      if (c.secure !== rx_secure)
        fail($sformatf("flit %0d packed under SECURE %b, which the receiver takes under %b", c.seq,
                       c.secure, rx_secure));
    end

    // MAC slots, exactly those due, first in the flit
    due = '{valid: 0, streams: '0, ctr: '0};
    if (mac_due.exists(flit_count)) due = mac_due[flit_count];
    mac_count = 0;
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      if (due.streams[n]) begin
        mac_slot_t expect_slot;
        expect_slot = '{ctr: due.ctr[n], rsvd: '0, stream: 2'(n), mac: '0};
        if (tags[mac_count] != TAG_MAC || slots[mac_count] !== SLOT_W'(expect_slot))
          fail($sformatf("flit %0d slot %0d: MAC of stream %0d missing or wrong (tag %0d)",
                         flit_count, mac_count, n, tags[mac_count]));
        mac_count++;
      end
    end
    for (int j = mac_count; j < SLOTS; j++) begin
      if (tags[j] == TAG_MAC) fail($sformatf("flit %0d: MAC slot %0d not due", flit_count, j));
    end
    if (mac_count != 0) begin
      flits_mac++;
      mac_slots_seen += mac_count;
      if (part != PART_NONE) mac_with_remainder++;
      if (mac_count + part_left >= 11) long_leads++;
    end
    mac_due.delete(flit_count);

    // a remainder goes under the setting of its beat's first part
    remainder = part_left != 0;
    if (remainder && !view.bypass) begin
      logic [1:0] rest_stream;
      rest_stream = part == PART_S ? part_stream : 2'd0;
      if (c.secure[rest_stream] !== part_secure)
        fail($sformatf("flit %0d: remainder of a stream %0d beat packed %s, its first part %s",
                       flit_count, rest_stream, c.secure[rest_stream] ? "secure" : "clear",
                       part_secure ? "secure" : "clear"));
      if (c.secure[rest_stream] && !view.key_ok[rest_stream] && !part_keyed)
        fail($sformatf("flit %0d: remainder of stream %0d packed secure under an invalid transmit set",
                       flit_count, rest_stream));
    end

    // walk the messages
    has_msg    = 0;
    started    = 0;
    new_axi    = 0;
    new_s_held = 0;
    s_streams  = '0;
    carried    = '0;
    for (int j = mac_count; j < SLOTS; j++) begin
      slot_tag_e tag;
      tag = slot_tag_e'(tags[j]);
      if (tag == TAG_EMPTY) begin
        if (slots[j] !== '0) fail("empty slot is not zero");
        continue;
      end
      has_msg = 1;
      if (part_left != 0) begin
        if (part == PART_S) begin
          if (!is_s_tag(tag) || tag == TAG_S_HDR) fail($sformatf("slot %0d breaks an s beat", j));
          if (slots[j] !== part_data[SLOT_W*(BEAT_SLOTS-part_left)+:SLOT_W])
            fail($sformatf("s beat data differs in slot %0d", j));
          s_streams[part_stream] = 1'b1;
        end else if (!is_axi_tag(tag)) begin
          fail($sformatf("slot %0d breaks a w or r beat", j));
        end else begin
          carried[0] = 1'b1;
        end
        part_left--;
        if (part_left == 0) part = PART_NONE;
        continue;
      end
      started = 1;
      if (is_s_tag(tag)) begin
        s_beat_t beat;
        if (s_fly.size() == 0) begin
          fail("s slot without a popped beat");
          continue;
        end
        beat = s_fly.pop_front();
        part = PART_S;
        part_stream = beat.stream;
        part_data = beat.data;
        part_left = BEAT_SLOTS;
        part_secure = c.secure[beat.stream];
        part_keyed = part_secure && view.key_ok[beat.stream];
        s_streams[beat.stream] = 1'b1;
        if (view.held[beat.stream]) new_s_held = 1;
        if (tag != TAG_S_HDR) begin
          if (slots[j] !== part_data[SLOT_W-1:0]) fail("s beat data differs in its first slot");
          part_left--;
        end
      end else if (is_axi_tag(tag)) begin
        new_axi = 1;
        carried[0] = 1'b1;
        if (tag == TAG_B) begin
          b_slot_t b_slot;
          b_slot = b_slot_t'(slots[j]);
          consumed[CH_B] += b_slot.count;
        end
        if (tag inside {TAG_W_STRB, TAG_R_HDR}) begin
          part = PART_AXI;
          part_left = BEAT_SLOTS;
        end else if (tag inside {[TAG_W_DATA : TAG_W_DATA_LAST], [TAG_R_DATA : TAG_R_DATA_LAST]}) begin
          part = PART_AXI;
          part_left = BEAT_SLOTS - 1;
        end
        part_secure = c.secure[0];
        part_keyed = part_secure && view.key_ok[0];
      end else begin
        fail($sformatf("slot %0d has tag %0d", j, tag));
      end
      if (part_left == 0) part = PART_NONE;
    end

    // during a drain or a setting change only a remainder goes, after its MAC slots
    if (view.lone) begin
      if (!remainder || started)
        fail($sformatf("flit %0d packed during a drain or a setting change holds %s", flit_count,
                       remainder ? "a new message" : "no remainder"));
      lone_flits++;
    end

    if (view.bypass) begin
      if (c.member || c.hdr !== '0) fail("flit packed in bypass belongs to an epoch");
      flit_count++;
      seq_model++;
      return;
    end

    // one named stream, and no new message of a held stream
    if (s_streams[0]) fail("s beat of stream 0");
    sstream = '0;
    for (int n = 1; n < CRYPT_STREAMS; n++) begin
      if (s_streams[n]) begin
        if (sstream != 0) fail($sformatf("flit %0d holds streams %0d and %0d", flit_count, sstream, n));
        sstream = 2'(n);
      end
    end
    if (new_axi && view.held[0]) fail("stream 0 held, yet an AXI message was packed");
    if (new_s_held) fail("s beat of a held stream packed");
    if (view.held != '0) held_flits++;
    stream_flits[sstream]++;

    // epoch rules
    if (!epoch_open && !has_msg) begin
      if (c.member || c.hdr !== '0) fail("flit without a message belongs to an epoch");
      if (mac_count == 0 && mac_due.size() == 0) fail("filler flit with no MAC waiting");
      if (mac_count == 0) flits_filler++;
    end else begin
      if (!c.member) fail($sformatf("flit %0d not marked as a member", flit_count));
      if (!epoch_open) begin
        epoch_length = clamp_length(view.cfg.epoch);
        epoch_index = 0;
        epoch_carried = '0;
        if (!c.first) fail("first flit of an epoch not marked first");
      end else if (c.first) begin
        fail("flit inside an epoch marked first");
      end
      if (c.index != EPOCH_INDEX_W'(epoch_index))
        fail($sformatf("record index %0d, expected %0d", c.index, epoch_index));
      by_count = epoch_index == epoch_length - 1;
      eend = by_count || !has_msg;
      if (c.hdr.eend !== eend)
        fail($sformatf("flit %0d: eend %0d, expected %0d (index %0d of %0d, message %0d)",
                       flit_count, c.hdr.eend, eend, epoch_index, epoch_length, has_msg));
      if (c.hdr.sstream !== sstream) fail($sformatf("sstream %0d, expected %0d", c.hdr.sstream, sstream));
      if (c.hdr.kset0 !== (view.cfg.secure[0] && view.set[0])) fail("kset0 differs");
      if (c.hdr.ksetn !== (sstream != 0 && view.cfg.secure[sstream] && view.set[sstream]))
        fail("ksetn differs");
      for (int n = 0; n < CRYPT_STREAMS; n++) begin
        if (c.ctr[n] !== ctr_model[n])
          fail($sformatf("record counter of stream %0d is %0d, expected %0d", n, c.ctr[n], ctr_model[n]));
      end
      if (sstream != 0) carried[sstream] = 1'b1;
      for (int n = 0; n < CRYPT_STREAMS; n++) begin
        if (carried[n] && view.cfg.secure[n] && ctr_model[n] == '1)
          fail($sformatf("stream %0d packed a secure slot at its counter maximum", n));
      end
      epoch_carried |= carried & view.cfg.secure;
      flits_member++;
      if (eend) begin
        if (!has_msg) epochs_by_idle++;
        else epochs_by_count++;
        if (!has_msg) flits_empty_end++;
        if (epoch_carried != '0) begin
          mac_due_t entry;
          entry.valid = 1;
          entry.streams = epoch_carried;
          for (int n = 0; n < CRYPT_STREAMS; n++) begin
            entry.ctr[n] = ctr_model[n][MAC_CTR_W-1:0];
            if (epoch_carried[n]) ctr_model[n]++;
          end
          mac_due[flit_count+MAC_DISTANCE] = entry;
        end
        epoch_open = 0;
        epoch_carried = '0;
      end else begin
        epoch_open = 1;
        epoch_index++;
      end
    end
    flit_count++;
    seq_model++;
  endtask

  // the key engine and the retry and send units around the packer
  int unsigned outstanding;
  int unsigned send_hold;

  function automatic bit need_flit();
    return epoch_open || mac_due.size() != 0;
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      loaded_q      <= 0;
      expect_load_q <= 0;
      key_ok_q      <= '0;
      secure_q      <= '0;
      epoch_q       <= EPOCH_LEN_W'(EPOCH_DEFAULT);
      drain_wait    <= 0;
      max_q         <= '0;
      max_qq        <= '0;
    end else begin
      bit           advance;
      bit           link_up;
      stream_mask_t key_ok;
      stream_mask_t held;
      stream_mask_t at_max;

      // the flit loaded at the last edge
      if (loaded_q && pack_valid) begin
        check_flit(pack_tags, pack_slots, pack_crypt, load_view);
      end else if (expect_load_q) begin
        fail("no flit packed at an advance while an epoch was open or waited for its MAC");
      end

      // state the design shows for what it has packed
      // the announcement names the first flit after a pending remainder
      if (next_seq !== seq_model + SEQ_W'(part != PART_NONE))
        fail($sformatf("next seq %0d, expected %0d", next_seq, seq_model + SEQ_W'(part != PART_NONE)));
      for (int n = 0; n < CRYPT_STREAMS; n++) begin
        if (tx_ctr[n] !== ctr_model[n] + crypt_ctr_t'(epoch_carried[n]))
          fail($sformatf("exchange counter of stream %0d is %0d, expected %0d", n, tx_ctr[n],
                         ctr_model[n] + crypt_ctr_t'(epoch_carried[n])));
      end
      for (int n = 0; n < CRYPT_STREAMS; n++) at_max[n] = ctr_model[n] == '1;
      if (ctr_max !== max_q) fail($sformatf("counter maximum %b, expected %b", ctr_max, max_q));
      if (ev_ctr_max !== ((max_q & ~max_qq) != '0)) fail("counter maximum event differs");
      if (ev_ctr_max) max_events++;
      max_q  <= at_max;
      max_qq <= max_q;

      // switches come only between epochs, and restart the counter
      if (tx_switch != '0) begin
        if (epoch_open) fail("key switch inside an epoch");
        if ((tx_switch & ~tx_switch_pending) != '0) fail("key switch without a pending request");
        for (int n = 0; n < CRYPT_STREAMS; n++) begin
          if (tx_switch[n]) begin
            ctr_model[n] = '0;
            switches++;
          end
        end
      end

      // view of this edge's load
      for (int n = 0; n < CRYPT_STREAMS; n++) key_ok[n] = tx_key_valid[n][tx_set[n]];
      held = crypt_bypass ? '0 : secure_q & (~key_ok_q | at_max);
      if ((secure_q & at_max) != '0 && !crypt_bypass) max_held_flits++;
      load_view.bypass = crypt_bypass;
      load_view.cfg  = crypt_cfg;
      load_view.cfg.secure = secure_q;
      load_view.cfg.epoch = epoch_q;
      load_view.held = held;
      load_view.key_ok = key_ok_q;
      load_view.set  = tx_set ^ tx_switch;
      load_view.lone = !crypt_bypass && (drain_wait || secure_q != crypt_cfg.secure);
      key_ok_q <= key_ok;

      // a new setting waits for a pending remainder
      if (part == PART_NONE) begin
        secure_q <= crypt_cfg.secure;
        epoch_q  <= crypt_cfg.epoch;
      end

      link_up = ll_ctrl.active && !ll_ctrl.link_reset;
      advance = flit_en && (!pack_valid || pack_ready);
      loaded_q      <= advance && link_up;
      expect_load_q <= advance && link_up &&
          (part != PART_NONE || (!crypt_bypass && !load_view.lone && need_flit()));

      // drain: no load but a remainder from the pulse until the remainder is out and the
      // pipeline is empty
      if (ll_ctrl.link_reset) begin
        drain_wait <= 0;
      end else if (crypt_drain && !crypt_bypass) begin
        drain_wait <= 1;
        drains++;
      end else if (!pack_valid && replay_empty && send_empty && part == PART_NONE) begin
        drain_wait <= 0;
      end

      // key engine
      for (int n = 0; n < CRYPT_STREAMS; n++) begin
        if (tx_switch[n]) begin
          tx_key_valid[n][tx_set[n]] <= 1'b0;
          tx_set[n] <= !tx_set[n];
          tx_switch_pending[n] <= 1'b0;
        end else if (!tx_switch_pending[n] && $urandom_range(999) < switch_pct &&
                     tx_key_valid[n][!tx_set[n]]) begin
          tx_switch_pending[n] <= 1'b1;
        end else if (!keyless[n] && !tx_key_valid[n][!tx_set[n]] && $urandom_range(99) < 5) begin
          tx_key_valid[n][!tx_set[n]] <= 1'b1;
        end else if ($urandom_range(9999) < key_drop_pct && !tx_switch_pending[n] && !keyless[n]) begin
          tx_key_valid[n][tx_set[n]] <= !tx_key_valid[n][tx_set[n]];
        end
      end

      // retry and send units
      if (pack_valid && pack_ready && flit_en) outstanding++;
      if (outstanding != 0 && $urandom_range(99) < 20) outstanding--;
      if (send_hold != 0) send_hold--;
      if (pack_valid && pack_ready && flit_en) send_hold = $urandom_range(6);
      replay_empty <= outstanding == 0;
      send_empty   <= send_hold == 0;
      pack_ready   <= $urandom_range(99) < ready_pct;
      flit_en      <= x32 ? !flit_en : 1'b1;
      crypt_drain  <= 1'b0;

      // pops and queue heads
      repeat (aw_pop) void'(aw_q.pop_front());
      repeat (ar_pop) void'(ar_q.pop_front());
      repeat (w_pop) void'(w_q.pop_front());
      repeat (r_pop) void'(r_q.pop_front());
      repeat (s_pop) s_fly.push_back(s_q.pop_front());
      repeat (b_pop) void'(b_q.pop_front());
      consumed[CH_AW] += aw_pop;
      consumed[CH_AR] += ar_pop;
      consumed[CH_W] += w_pop;
      consumed[CH_R] += r_pop;
      consumed[CH_S] += s_pop;

      if (produce && link_up) begin
        if (aw_q.size() < QUEUE_CAP && $urandom_range(99) < produce_pct) aw_q.push_back(random_ax());
        if (ar_q.size() < QUEUE_CAP && $urandom_range(99) < produce_pct) ar_q.push_back(random_ax());
        if (b_q.size() < QUEUE_CAP && $urandom_range(99) < produce_pct) b_q.push_back('0);
        repeat (2) begin
          if (w_q.size() < QUEUE_CAP && $urandom_range(99) < produce_pct) w_q.push_back(random_w());
          if (r_q.size() < QUEUE_CAP && $urandom_range(99) < produce_pct) r_q.push_back(random_r());
          if (s_q.size() < QUEUE_CAP && $urandom_range(99) < produce_pct + 10)
            s_q.push_back(random_s());
        end
      end
      aw_valid <= {aw_q.size() > 1, aw_q.size() > 0};
      ar_valid <= {ar_q.size() > 1, ar_q.size() > 0};
      w_valid  <= {w_q.size() > 1, w_q.size() > 0};
      r_valid  <= {r_q.size() > 1, r_q.size() > 0};
      s_valid  <= {s_q.size() > 1, s_q.size() > 0};
      b_valid  <= {b_q.size() > 1, b_q.size() > 0};
      for (int k = 0; k < MSG_PER_FLIT; k++) begin
        aw[k] <= aw_q.size() > k ? aw_q[k] : '0;
        ar[k] <= ar_q.size() > k ? ar_q[k] : '0;
        w[k]  <= w_q.size() > k ? w_q[k] : '0;
        r[k]  <= r_q.size() > k ? r_q[k] : '0;
        s[k]  <= s_q.size() > k ? s_q[k] : '0;
        b[k]  <= b_q.size() > k ? b_q[k] : '0;
      end

      // credit returns of the partner
      credit_ret_valid <= 1'b0;
      if ($urandom_range(99) < return_pct) begin
        credit_ret_valid <= 1'b1;
        credit_ret_ch <= return_ch;
        credit_ret_count <= CNT_CREDIT_W'(consumed[return_ch]);
        return_ch = return_ch == CH_S ? CH_AW : chan_e'(return_ch + 1);
      end
    end
  end

  // header merge: the crypt bits of a DATA or REPLAY body reach header bits 94:90
  flit_kind_e kind_q[2];
  crypt_hdr_t crypt_q[2];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      body_kind  <= KIND_IDLE;
      body_crypt <= '0;
      kind_q     <= '{KIND_IDLE, KIND_IDLE};
      hdr_warm   <= 0;
    end else if (flit_en) begin
      crypt_hdr_t expect_crypt;
      expect_crypt = kind_q[1] inside {KIND_DATA, KIND_REPLAY} ? crypt_q[1] : '0;
      if (hdr_warm < 3) begin
        hdr_warm <= hdr_warm + 1;
      end else begin
        if (tx_flit.hdr.crypt !== expect_crypt || tx_flit.hdr.rsvd !== 1'b0)
          fail($sformatf("header crypt bits %h, expected %h", tx_flit.hdr.crypt, expect_crypt));
        hdr_checks++;
      end
      kind_q[1]  <= kind_q[0];
      crypt_q[1] <= crypt_q[0];
      kind_q[0]  <= body_kind;
      crypt_q[0] <= body_crypt;
      body_kind  <= flit_kind_e'($urandom_range(2) == 0 ? KIND_IDLE : $urandom_range(1) ? KIND_DATA : KIND_REPLAY);
      body_crypt <= 5'($urandom());
    end
  end

  // phases
  task automatic link_reset(input int unsigned cycles);
    @(negedge i_clk);
    produce            = 0;
    ll_ctrl.link_reset = 1'b1;
    ll_ctrl.active     = 1'b0;
    @(negedge i_clk);
    clear_model();
    repeat (cycles) @(negedge i_clk);
    ll_ctrl.link_reset = 1'b0;
    @(negedge i_clk);
  endtask

  task automatic bring_up();
    for (int ch = 0; ch < NUM_CH; ch++) credit_init[ch] = CREDIT_W'(64);
    credit_load = 1'b1;
    rx_secure   = crypt_cfg.secure;
    rx_pending  = 0;
    repeat (3) @(negedge i_clk);
    ll_ctrl.active = 1'b1;
    produce        = 1;
    @(negedge i_clk);
    credit_load = 1'b0;
  endtask

  // A change of SECURE is announced with the number that the design gives
  // while the link is down, and replaces a change still pending.
  task automatic retrain_to(input stream_mask_t secure, input bit drain);
    ll_ctrl.active = 1'b0;
    repeat ($urandom_range(30, 5)) @(negedge i_clk);
    if (secure != crypt_cfg.secure) begin
      rx_pending       = 1;
      rx_change_secure = secure;
      rx_change_seq    = next_seq;
      if (part != PART_NONE) begin
        logic [1:0] rest_stream;
        rest_stream = part == PART_S ? part_stream : 2'd0;
        if (secure[rest_stream] && !secure_q[rest_stream]) begin
          if (tx_key_valid[rest_stream][tx_set[rest_stream]]) straddle_cases[1]++;
          else straddle_cases[0]++;
        end else if (!secure[rest_stream] && secure_q[rest_stream]) begin
          straddle_cases[2]++;
        end else begin
          straddle_cases[3]++;
        end
        straddled_changes++;
        if (outstanding != 0) straddle_replays++;
        if (tx_switch_pending != '0) straddle_switches++;
      end
    end
    crypt_cfg.secure = secure;
    crypt_drain = drain;
    @(negedge i_clk);
    ll_ctrl.active = 1'b1;
    ll_ctrl.resume = 1'b1;
    @(negedge i_clk);
    ll_ctrl.resume = 1'b0;
  endtask

  task automatic retrain(input bit drain);
    stream_mask_t secure;
    secure = 4'($urandom());
    if (drain) secure = 4'($urandom());
    retrain_to(secure, drain);
  endtask

  task automatic run(input int unsigned cycles);
    for (int unsigned t = 0; t < cycles; t++) begin
      @(negedge i_clk);
      if ($urandom_range(999) < 3) crypt_cfg.epoch = EPOCH_LEN_W'($urandom_range(40));
    end
  endtask

  // Saturated beats leave a remainder at most retrains. Each retrain changes
  // SECURE at random, and a stream made secure is given a valid transmit set
  // or none at all, as software may load its key later.
  task automatic straddle_phases(input int unsigned rounds);
    produce_pct     = 100;
    ready_pct       = 100;
    return_pct      = 100;
    stream_stay_pct = 90;
    switch_pct      = 8;
    key_drop_pct    = 0;
    crypt_cfg       = '{epoch: EPOCH_LEN_W'($urandom_range(8, 1)), secure: 4'b0001};
    tx_key_valid    = {CRYPT_STREAMS{2'b01}};
    bring_up();
    for (int unsigned k = 0; k < rounds; k++) begin
      stream_mask_t secure;
      run($urandom_range(200, 20));
      secure = 4'($urandom());
      for (int n = 0; n < CRYPT_STREAMS; n++) begin
        if (secure[n] && !crypt_cfg.secure[n]) begin
          keyless[n] = 1'($urandom_range(1));
          if (keyless[n]) begin
            tx_key_valid[n]      = 2'b00;
            tx_switch_pending[n] = 1'b0;
          end else begin
            tx_key_valid[n][tx_set[n]] = 1'b1;
          end
        end
      end
      crypt_cfg.epoch = EPOCH_LEN_W'($urandom_range(8, 1));
      retrain_to(secure, 1'b1);
    end
    run(200);
    produce = 0;
    run(400);
  endtask

  initial begin
    int unsigned phase_cycles;
    if (!$value$plusargs("cycles=%d", phase_cycles)) phase_cycles = 4000;
    x32               = $test$plusargs("x32");
    errors            = 0;
    cycle             = 0;
    i_rst_n           = 1'b0;
    produce           = 0;
    ready_pct         = 80;
    produce_pct       = 30;
    return_pct        = 60;
    stream_stay_pct   = 70;
    key_drop_pct      = 0;
    switch_pct        = 0;
    weight_axi        = 8'($urandom_range(8, 1));
    weight_stream     = 8'($urandom_range(8, 1));
    b_age             = 8'($urandom_range(30, 4));
    ll_ctrl           = '{link_reset: 1'b1, failed: 1'b0, active: 1'b0, resume: 1'b0};
    credit_init       = '0;
    credit_load       = 1'b0;
    credit_ret_valid  = 1'b0;
    credit_ret_ch     = CH_AW;
    credit_ret_count  = '0;
    return_ch         = CH_AW;
    rxb_rdptr         = '0;
    aw_valid          = '0;
    ar_valid          = '0;
    w_valid           = '0;
    r_valid           = '0;
    s_valid           = '0;
    b_valid           = '0;
    aw                = '0;
    ar                = '0;
    w                 = '0;
    r                 = '0;
    s                 = '0;
    b                 = '0;
    pack_ready        = 1'b0;
    body_seq          = '0;
    body_tags         = '0;
    body_slots        = '0;
    hdr_ack           = '0;
    hdr_nak           = 1'b0;
    mf_cnt            = '0;
    flit_en           = 1'b1;
    s_stream_now      = 2'd1;
    crypt_bypass      = 1'b0;
    crypt_cfg         = '{epoch: EPOCH_LEN_W'(EPOCH_DEFAULT), secure: 4'b1111};
    crypt_drain       = 1'b0;
    replay_empty      = 1'b1;
    send_empty        = 1'b1;
    outstanding       = 0;
    send_hold         = 0;
    tx_set            = '0;
    tx_switch_pending = '0;
    tx_key_valid      = {CRYPT_STREAMS{2'b01}};
    keyless           = '0;
    rx_secure         = '0;
    rx_pending        = 0;
    for (int n = 0; n < CRYPT_STREAMS; n++) ctr_model[n] = '0;
    epoch_carried = '0;
    clear_model();
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (10) @(negedge i_clk);
    ll_ctrl.link_reset = 1'b0;

    if ($test$plusargs("straddle")) begin
      straddle_phases(phase_cycles / 40);
      if (straddle_cases[0] == 0 || straddle_cases[1] == 0 || straddle_cases[2] == 0 ||
          straddle_replays == 0 || straddle_switches == 0 || lone_flits == 0)
        fail($sformatf("a straddling case was not reached: %0d %0d %0d %0d %0d %0d",
                       straddle_cases[0], straddle_cases[1], straddle_cases[2], straddle_replays,
                       straddle_switches, lone_flits));
      if (errors != 0) $fatal(1, "tb_flit_tx_crypt failed: %0d errors", errors);
      $display(
          "tb_flit_tx_crypt passed (straddle): %0d retrains that changed SECURE with a remainder pending (%0d made its stream secure without a key, %0d with a key, %0d clear, %0d changed other streams; %0d with a replay pending, %0d with a key switch pending), %0d flits of a remainder alone, %0d drains, %0d member flits",
          straddled_changes, straddle_cases[0], straddle_cases[1], straddle_cases[2],
          straddle_cases[3], straddle_replays, straddle_switches, lone_flits, drains, flits_member);
      $finish;
    end

    // every stream secure, default epoch
    bring_up();
    run(phase_cycles);

    // light traffic, so that epochs end on an idle flit and fillers carry the MAC slots
    produce_pct = 4;
    run(phase_cycles);

    // saturation with short epochs, MAC slots ahead of a straddling beat
    produce_pct = 100;
    ready_pct   = 100;
    return_pct  = 100;
    crypt_cfg.epoch = EPOCH_LEN_W'(1);
    run(phase_cycles / 2);
    crypt_cfg.epoch = EPOCH_LEN_W'(2);
    run(phase_cycles / 2);

    // streams that change at every beat fill a flit with the MAC slots of up to four streams
    stream_stay_pct = 0;
    crypt_cfg.epoch = EPOCH_LEN_W'(3);
    run(phase_cycles);
    b_age = 8'd2;
    for (int epoch = 1; epoch <= 4; epoch++) begin
      crypt_cfg.epoch = EPOCH_LEN_W'(epoch);
      run(phase_cycles / 2);
    end
    b_age = 8'($urandom_range(30, 4));
    stream_stay_pct = 70;

    // key switches, dropped keys and mixed settings, with retrains that change them
    produce_pct  = 35;
    ready_pct    = 75;
    return_pct   = 50;
    switch_pct   = 8;
    key_drop_pct = 20;
    for (int k = 0; k < 6; k++) begin
      run(phase_cycles / 2);
      retrain(k % 2 == 1);
    end
    switch_pct   = 0;
    key_drop_pct = 0;
    tx_key_valid = {CRYPT_STREAMS{2'b11}};

    // counters brought near their maximum are held there until a switch restarts them
    link_reset(4);
    tx_switch_pending = '0;
    crypt_cfg.secure  = 4'b1111;
    crypt_cfg.epoch   = EPOCH_LEN_W'(1);
    begin
      crypt_ctr_t [CRYPT_STREAMS-1:0] near;
      for (int n = 0; n < CRYPT_STREAMS; n++) begin
        near[n] = '1 - crypt_ctr_t'($urandom_range(60, 2));
        ctr_model[n] = near[n];
      end
      force u_dut.g_epoch.u_epoch.ctr_r = near;
      repeat (2) @(negedge i_clk);
      release u_dut.g_epoch.u_epoch.ctr_r;
    end
    bring_up();
    produce_pct = 60;
    run(phase_cycles / 2);
    switch_pct = 30;
    run(phase_cycles / 2);
    switch_pct = 0;
    tx_key_valid = {CRYPT_STREAMS{2'b11}};
    produce_pct = 35;

    // a link reset in mid-traffic advances the counters past the open epoch
    run(37);
    link_reset(4);
    bring_up();
    run(phase_cycles);

    // streams that change at every beat, and tight credit
    stream_stay_pct = 0;
    return_pct      = 10;
    produce_pct     = 50;
    run(phase_cycles);

    // bypass packs as the build without crypto
    link_reset(3);
    crypt_bypass = 1'b1;
    bring_up();
    run(phase_cycles / 2);
    link_reset(3);
    crypt_bypass = 1'b0;
    bring_up();
    run(phase_cycles / 2);

    produce = 0;
    run(200);

    if (flits_empty_end == 0 || flits_filler == 0 || flits_mac == 0 || mac_with_remainder == 0 || long_leads == 0 ||
        switches == 0 || held_flits == 0 || max_events == 0 || max_held_flits == 0 || drains == 0 || epochs_by_count == 0 ||
        stream_flits[1] == 0 || stream_flits[2] == 0 || stream_flits[3] == 0)
      fail($sformatf("a crypto packing case was not reached: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                     flits_empty_end, flits_filler, flits_mac, mac_with_remainder, long_leads, switches,
                     held_flits, max_events, max_held_flits, drains, epochs_by_count, stream_flits[1],
                     stream_flits[2], stream_flits[3]));
    if (errors != 0) $fatal(1, "tb_flit_tx_crypt failed: %0d errors", errors);
    $display(
        "tb_flit_tx_crypt passed (%s): %0d member flits, %0d epochs by count, %0d by an idle flit, %0d fillers, %0d flits with %0d MAC slots (%0d before a remainder, %0d leads of 11 or 12 slots), %0d switches, %0d flits under a hold (%0d clocks with a stream at its counter maximum, %0d maximum events), %0d drains, flits per sstream %0d/%0d/%0d/%0d, %0d header checks",
        x32 ? "x32" : "x64", flits_member, epochs_by_count, epochs_by_idle, flits_filler,
        flits_mac, mac_slots_seen, mac_with_remainder, long_leads, switches, held_flits, max_held_flits, max_events, drains,
        stream_flits[0], stream_flits[1], stream_flits[2], stream_flits[3], hdr_checks);
    $finish;
  end

endmodule
