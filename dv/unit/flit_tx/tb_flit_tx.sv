module tb_flit_tx;
  import rd2d_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned QUEUE_CAP = 6;
  localparam int unsigned MARKER_WAIT = 2 * (1 << MF_W) + 16;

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
  logic                                          marker_req;
  logic                                          marker_sent;
  flit_t                                         tx_flit;

  rd2d_flit_tx u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flit_en         (flit_en),
      .i_half_rate       (half),
      .i_weight_axi      (weight_axi),
      .i_weight_stream   (weight_stream),
      .i_b_age           (b_age),
      .i_ll_ctrl         (ll_ctrl),
      .i_credit_init     (credit_init),
      .i_credit_load     (credit_load),
      .i_credit_ret_valid(credit_ret_valid),
      .i_credit_ret_ch   (credit_ret_ch),
      .i_credit_ret_count(credit_ret_count),
      .i_rxb_rdptr       (rxb_rdptr),
      .i_aw_valid        (aw_valid),
      .i_aw              (aw),
      .o_aw_pop          (aw_pop),
      .i_w_valid         (w_valid),
      .i_w               (w),
      .o_w_pop           (w_pop),
      .i_b_valid         (b_valid),
      .i_b               (b),
      .o_b_pop           (b_pop),
      .i_ar_valid        (ar_valid),
      .i_ar              (ar),
      .o_ar_pop          (ar_pop),
      .i_r_valid         (r_valid),
      .i_r               (r),
      .o_r_pop           (r_pop),
      .i_s_valid         (s_valid),
      .i_s               (s),
      .o_s_pop           (s_pop),
      .o_pack_valid      (pack_valid),
      .o_pack_tags       (pack_tags),
      .o_pack_slots      (pack_slots),
      .i_pack_ready      (pack_ready),
      .i_body_kind       (body_kind),
      .i_body_seq        (body_seq),
      .i_body_tags       (body_tags),
      .i_body_slots      (body_slots),
      .i_hdr_ack         (hdr_ack),
      .i_hdr_nak         (hdr_nak),
      .i_mf_cnt          (mf_cnt),
      .i_marker_req      (marker_req),
      .o_marker_sent     (marker_sent),
      .o_tx_flit         (tx_flit)
  );

  // phase settings, written by the sequence at the bottom
  bit    x32;
  bit    half;
  int    slot;
  bit    saturate;
  bit    produce;
  bit    allow_replay;
  int    ready_pct;
  int    produce_pct;
  int    return_pct;

  int unsigned cycle;
  int unsigned errors;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // crc-32 as zlib computes it, table driven
  logic [31:0] crc_table[256];

  initial begin
    for (int n = 0; n < 256; n++) begin
      logic [31:0] c;
      c = 32'(n);
      for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
      crc_table[n] = c;
    end
  end

  function automatic logic [31:0] zlib_crc(input logic [CRC_COVER_W-1:0] data);
    logic [31:0] c;
    c = '1;
    for (int n = 0; n < CRC_COVER_W / 8; n++) c = crc_table[8'(c)^data[8*n+:8]] ^ (c >> 8);
    return ~c;
  endfunction

  // random messages
  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] d;
    for (int k = 0; k < DATA_W / 32; k++) d[32*k+:32] = $urandom();
    return d;
  endfunction

  function automatic ax_req_t random_ax();
    ax_req_t a;
    a = {$urandom(), $urandom(), $urandom(), $urandom()};
    return a;
  endfunction

  function automatic w_beat_t random_w();
    w_beat_t beat;
    beat.data = random_data();
    beat.strb = '1;
    if ($urandom_range(99) < 30) begin
      for (int k = 0; k < STRB_W / 32; k++)
      beat.strb[32*k+:32] = $urandom_range(3) == 0 ? $urandom() : '1;
      beat.strb[$urandom_range(STRB_W-1)] = 1'b0;
    end
    beat.last = $urandom_range(3) == 0;
    return beat;
  endfunction

  logic [   ID_W-1:0] r_id_now;
  logic [        1:0] r_resp_now;
  logic [TDEST_W-1:0] s_dest_now;
  logic [TUSER_W-1:0] s_user_now;

  function automatic r_beat_t random_r();
    r_beat_t beat;
    if ($urandom_range(99) < 25) begin
      r_id_now   = ID_W'($urandom_range(3));
      r_resp_now = $urandom_range(9) == 0 ? 2'($urandom()) : 2'b00;
    end
    beat.data = random_data();
    beat.id   = r_id_now;
    beat.resp = r_resp_now;
    beat.last = $urandom_range(3) == 0;
    return beat;
  endfunction

  function automatic s_beat_t random_s();
    s_beat_t beat;
    if ($urandom_range(99) < 20) begin
      s_dest_now = TDEST_W'($urandom_range(2));
      s_user_now = $urandom_range(1) == 0 ? '0 : $urandom();
    end
    beat.data = random_data();
    beat.dest = s_dest_now;
    beat.user = s_user_now;
    beat.last = $urandom_range(3) == 0;
    return beat;
  endfunction

  function automatic b_rsp_t random_b();
    b_rsp_t rsp;
    rsp.id   = ID_W'($urandom());
    rsp.resp = 2'($urandom());
    return rsp;
  endfunction

  // send queues
  ax_req_t aw_q[$];
  ax_req_t ar_q[$];
  w_beat_t w_q[$];
  r_beat_t r_q[$];
  s_beat_t s_q[$];
  b_rsp_t b_q[$];

  // popped and not yet seen in a packed flit
  ax_req_t aw_fly[$];
  ax_req_t ar_fly[$];
  w_beat_t w_fly[$];
  r_beat_t r_fly[$];
  s_beat_t s_fly[$];
  b_rsp_t b_wait[$];
  int unsigned b_wait_cycle[$];

  // credit model
  int unsigned init_credit[NUM_CH];
  int unsigned consumed[NUM_CH];
  int unsigned partner_freed[NUM_CH];
  int unsigned returned[NUM_CH];
  int unsigned returned_lag1[NUM_CH];
  int unsigned returned_lag2[NUM_CH];

  function automatic int credit_left(input int ch, input bit lagged);
    return int'(init_credit[ch]) + int'(lagged ? returned_lag2[ch] : returned[ch]) - int'(consumed[ch]);
  endfunction

  // receiver model
  typedef enum {
    NONE,
    IN_W,
    IN_R,
    IN_S
  } progress_e;

  progress_e                 progress;
  int unsigned               progress_slot;
  logic        [ DATA_W-1:0] progress_data;
  logic                      progress_last;
  logic        [   ID_W-1:0] rx_r_id;
  logic        [        1:0] rx_r_resp;
  logic        [TDEST_W-1:0] rx_s_dest;
  logic        [TUSER_W-1:0] rx_s_user;

  int unsigned               flits_packed;
  int unsigned               flits_full;
  int unsigned               flits_saturated;
  int unsigned               flits_saturated_full;
  int unsigned               slots_axi;
  int unsigned               slots_stream;
  int unsigned               tag_seen             [    16];
  int unsigned               straddles;
  int unsigned               b_slots;
  int unsigned               b_early_slots;
  int unsigned               msgs_done;

  // facts about the flit loaded at the last advance
  bit                        load_expected;
  bit                        load_pending;
  int unsigned               load_cycle;
  int                        left_valid           [NUM_CH];
  int unsigned               popped               [NUM_CH];
  int                        credit_lag           [NUM_CH];
  int                        credit_now           [NUM_CH];
  bit                        progress_at_load;

  task automatic data_slot(input slot_tag_e tag, input logic [SLOT_W-1:0] slot,
                           input slot_tag_e data_tag, input slot_tag_e last_tag);
    bit want_last;
    want_last = progress_slot == BEAT_SLOTS - 1 && progress_last;
    if (tag != (want_last ? last_tag : data_tag))
      fail($sformatf("beat slot %0d has tag %0d", progress_slot, tag));
    if (slot !== progress_data[SLOT_W*progress_slot+:SLOT_W])
      fail($sformatf("beat slot %0d data differs", progress_slot));
    progress_slot++;
    if (progress_slot == BEAT_SLOTS) begin
      progress = NONE;
      msgs_done++;
    end
  endtask

  task automatic unpack(input logic [SLOTS-1:0][TAG_W-1:0] tags, input flit_body_t slots);
    int unsigned starts      [NUM_CH];
    bit          empty_seen;
    int          b_pos;
    int unsigned b_count;
    int unsigned last_used;
    int unsigned b_due_cycle;
    for (int ch = 0; ch < NUM_CH; ch++) starts[ch] = 0;
    empty_seen = 0;
    b_pos      = -1;
    last_used  = 0;
    flits_packed++;
    if (progress != NONE) straddles++;

    for (int j = 0; j < SLOTS; j++) begin
      slot_tag_e tag;
      tag = slot_tag_e'(tags[j]);
      tag_seen[tags[j]]++;
      if (tag inside {TAG_S_HDR, TAG_S_DATA, TAG_S_DATA_LAST}) slots_stream++;
      else if (tag != TAG_EMPTY) slots_axi++;
      if (tag != TAG_EMPTY) last_used = j;

      if (empty_seen && tag != TAG_EMPTY) fail($sformatf("slot %0d used after an empty slot", j));

      unique case (progress)
        IN_W: data_slot(tag, slots[j], TAG_W_DATA, TAG_W_DATA_LAST);
        IN_R: data_slot(tag, slots[j], TAG_R_DATA, TAG_R_DATA_LAST);
        IN_S: data_slot(tag, slots[j], TAG_S_DATA, TAG_S_DATA_LAST);
        default: begin
          unique case (tag)
            TAG_EMPTY: begin
              empty_seen = 1;
              if (slots[j] !== '0) fail("empty slot is not zero");
            end
            TAG_AW, TAG_AR: begin
              ax_req_t expect_req;
              if (tag == TAG_AW ? aw_fly.size() == 0 : ar_fly.size() == 0) begin
                fail("request slot without a popped request");
              end else begin
                expect_req = tag == TAG_AW ? aw_fly.pop_front() : ar_fly.pop_front();
                if (slots[j] !== SLOT_W'(expect_req)) fail("request slot differs");
              end
              starts[tag==TAG_AW?CH_AW : CH_AR]++;
              msgs_done++;
            end
            TAG_B: begin
              b_slot_t bs;
              bs = b_slot_t'(slots[j]);
              b_pos = j;
              b_count = 0;
              for (int k = 0; k < b_wait.size(); k++) if (b_wait_cycle[k] < load_cycle) b_count++;
              if (bs.count != B_CNT_W'(b_count) || b_count == 0)
                fail($sformatf("b slot holds %0d, %0d were waiting", bs.count, b_count));
              for (int k = 0; k < B_PER_SLOT; k++) begin
                if (k < b_count) begin
                  if (bs.rsp[k] !== b_wait[0]) fail($sformatf("b response %0d differs", k));
                  void'(b_wait.pop_front());
                  void'(b_wait_cycle.pop_front());
                end else if (bs.rsp[k] !== '0) begin
                  fail("unused b entry is not zero");
                end
              end
              if (bs.rsvd !== '0) fail("b slot reserved bits set");
              consumed[CH_B] += b_count;
              starts[CH_B]++;
              b_slots++;
              msgs_done += b_count;
            end
            TAG_W_STRB, TAG_W_DATA, TAG_W_DATA_LAST: begin
              w_beat_t beat;
              if (w_fly.size() == 0) begin
                fail("w slot without a popped beat");
              end else begin
                beat = w_fly.pop_front();
                if ((tag == TAG_W_STRB) == (&beat.strb)) fail("w strobe slot rule broken");
                if (tag == TAG_W_STRB && slots[j] !== beat.strb) fail("w strobe slot differs");
                progress      = IN_W;
                progress_slot = 0;
                progress_data = beat.data;
                progress_last = beat.last;
                if (tag != TAG_W_STRB) data_slot(tag, slots[j], TAG_W_DATA, TAG_W_DATA_LAST);
              end
              starts[CH_W]++;
            end
            TAG_R_HDR, TAG_R_DATA, TAG_R_DATA_LAST: begin
              r_beat_t beat;
              if (r_fly.size() == 0) begin
                fail("r slot without a popped beat");
              end else begin
                beat = r_fly.pop_front();
                if ((tag == TAG_R_HDR) == ({beat.id, beat.resp} == {rx_r_id, rx_r_resp}))
                  fail($sformatf(
                       "r header rule broken: tag %0d beat %0h/%0d context %0h/%0d slot %0d tags %h",
                       tag,
                       beat.id,
                       beat.resp,
                       rx_r_id,
                       rx_r_resp,
                       j,
                       tags
                       ));
                if (tag == TAG_R_HDR && slots[j] !== SLOT_W'(r_hdr_slot_t
'{rsvd: '0, resp: beat.resp, id: beat.id}
                    ))
                  fail("r header differs");
                rx_r_id       = beat.id;
                rx_r_resp     = beat.resp;
                progress      = IN_R;
                progress_slot = 0;
                progress_data = beat.data;
                progress_last = beat.last;
                if (tag != TAG_R_HDR) data_slot(tag, slots[j], TAG_R_DATA, TAG_R_DATA_LAST);
              end
              starts[CH_R]++;
            end
            TAG_S_HDR, TAG_S_DATA, TAG_S_DATA_LAST: begin
              s_beat_t beat;
              if (s_fly.size() == 0) begin
                fail("s slot without a popped beat");
              end else begin
                beat = s_fly.pop_front();
                if ((tag == TAG_S_HDR) == ({beat.dest, beat.user} == {rx_s_dest, rx_s_user}))
                  fail("s header rule broken");
                if (tag == TAG_S_HDR && slots[j] !== SLOT_W'(s_hdr_slot_t
'{rsvd: '0, user: beat.user, dest: beat.dest}
                    ))
                  fail("s header differs");
                rx_s_dest     = beat.dest;
                rx_s_user     = beat.user;
                progress      = IN_S;
                progress_slot = 0;
                progress_data = beat.data;
                progress_last = beat.last;
                if (tag != TAG_S_HDR) data_slot(tag, slots[j], TAG_S_DATA, TAG_S_DATA_LAST);
              end
              starts[CH_S]++;
            end
            default: fail($sformatf("slot %0d has undefined tag %0d", j, tags[j]));
          endcase
        end
      endcase
    end

    // per-flit limits and pop agreement
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch != CH_B && starts[ch] != popped[ch])
        fail($sformatf("channel %0d: %0d starts but %0d pops", ch, starts[ch], popped[ch]));
      if (starts[ch] > (ch == CH_B ? B_SLOTS_PER_FLIT : MSG_PER_FLIT))
        fail($sformatf("channel %0d starts %0d messages", ch, starts[ch]));
      if (credit_left(ch, 0) < 0 && ch == CH_B) fail("b credit overdrawn");
    end
    if (tags == '0) fail("packed flit with no message");

    // no slot is left empty while something eligible waits
    b_count = 0;
    b_due_cycle = 0;
    for (int k = 0; k < b_wait.size(); k++) begin
      if (b_wait_cycle[k] < load_cycle) begin
        if (b_count == 0) b_due_cycle = b_wait_cycle[k] + 1 + b_age + 1;
        b_count++;
      end
    end
    if (empty_seen) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (ch != CH_B && left_valid[ch] > 0 && popped[ch] < MSG_PER_FLIT && credit_lag[ch] - int'(popped[ch]) >= 1) begin
          fail($sformatf("empty slot while channel %0d had an eligible message", ch));
        end
      end
      if (b_count > 0 && credit_lag[CH_B] >= int'(b_count))
        fail("empty slot while b responses waited");
    end else begin
      flits_full++;
    end
    if (saturate) begin
      flits_saturated++;
      if (!empty_seen) flits_saturated_full++;
    end

    // b slots early only when due, and due ones go out
    if (b_pos >= 0 && b_pos < int'(last_used)) begin
      b_early_slots++;
    end
    if (b_pos < 0 && b_count > 0 && credit_lag[CH_B] >= int'(b_count)) begin
      if (b_count == B_PER_SLOT) fail("twelve b responses waited but no b slot was packed");
      if (load_cycle > b_due_cycle + flit_gap()) fail("aged b responses were not packed");
    end
  endtask

  // retry and header model
  typedef struct {
    flit_kind_e                  kind;
    logic [SEQ_W-1:0]            seq;
    logic [SLOTS-1:0][TAG_W-1:0] tags;
    flit_body_t                  slots;
    logic [SEQ_W-1:0]            ack;
    logic                        nak;
    chan_e                       credit_ch;
    logic [CNT_CREDIT_W-1:0]     freed_lo;
    logic [CNT_CREDIT_W-1:0]     freed_hi;
  } merge_t;

  typedef struct {
    logic [SEQ_W-1:0]            seq;
    logic [SLOTS-1:0][TAG_W-1:0] tags;
    flit_body_t                  slots;
  } sent_t;

  merge_t                                     merge_q        [$];
  sent_t                                      history        [$];
  logic        [ SEQ_W-1:0]                   next_seq;
  int unsigned                                report_rot;
  logic        [NUM_CH-1:0][CNT_CREDIT_W-1:0] freed;
  logic        [NUM_CH-1:0][CNT_CREDIT_W-1:0] freed_lag1;
  logic        [NUM_CH-1:0][CNT_CREDIT_W-1:0] freed_lag2;
  int unsigned                                flits_out;
  int unsigned                                markers_seen;
  int unsigned                                markers_sent;
  int unsigned                                replays_out;
  bit                                         marker_pending;
  int unsigned                                marker_since;
  logic                                       marker_req_q;

  // link clocks from one flit enable to the next, and where the marker's first word goes
  function automatic int unsigned flit_period();
    return (x32 ? 2 : 1) * (half ? 2 : 1);
  endfunction

  function automatic int unsigned flit_gap();
    return flit_period() > 2 ? flit_period() - 1 : 1;
  endfunction

  function automatic int unsigned marker_launch();
    return half ? slot * (x32 ? 2 : 1) : 0;
  endfunction

  // Flit enable from the counter of the clock before. On a shared module stack s takes
  // the flits whose first word falls on a count with (count / k) mod 2 equal to s.
  function automatic logic flit_en_after(input logic [MF_W-1:0] count);
    if (half && x32) return count[1:0] == (slot != 0 ? 2'd1 : 2'd3);
    if (half) return count[0] == 1'(slot);
    return x32 ? count[0] : 1'b1;
  endfunction

  function automatic bit in_window(input logic [7:0] value, input logic [7:0] lo,
                                   input logic [7:0] hi);
    return 8'(value - lo) <= 8'(hi - lo);
  endfunction

  task automatic check_output(input merge_t m);
    flit_kind_e kind;
    bit carries;
    kind = tx_flit.hdr.kind;
    flits_out++;
    if (kind == KIND_MARKER) begin
      markers_seen++;
      if (m.kind != KIND_IDLE) fail("marker replaced a flit that was not idle");
      if (!marker_pending) fail("marker without a request");
      // The first word is on the lanes in the clock after the flit is first shown, at x32 in
      // that clock. A stack that shares its module starts in its own first slot from count 0.
      if (mf_cnt != MF_W'(marker_launch() - (x32 ? 0 : 1)))
        fail($sformatf("marker launched with mf counter off (%0d)", mf_cnt));
      marker_pending = 0;
    end else if (kind != m.kind) begin
      fail($sformatf("flit kind %0d, expected %0d", kind, m.kind));
    end
    if (kind == KIND_REPLAY) replays_out++;
    carries = kind inside {KIND_DATA, KIND_REPLAY};
    if (tx_flit.hdr.seq !== (carries ? m.seq : '0)) fail("sequence number differs");
    if (tx_flit.hdr.ack !== m.ack || tx_flit.hdr.nak !== m.nak) fail("ack or nak differs");
    if (tx_flit.hdr.credit_ch !== m.credit_ch)
      fail($sformatf("credit report channel %0d, expected %0d", tx_flit.hdr.credit_ch, m.credit_ch
           ));
    if (!in_window(tx_flit.hdr.credit_count, m.freed_lo, m.freed_hi)) begin
      fail($sformatf(
           "credit count %0d outside %0d..%0d", tx_flit.hdr.credit_count, m.freed_lo, m.freed_hi));
    end
    if (tx_flit.hdr.tags !== (carries ? m.tags : '0)) fail("slot tags differ");
    if (tx_flit.slots !== (carries ? m.slots : '0)) fail("slots differ");
    if (tx_flit.hdr.rsvd !== '0 || tx_flit.hdr.crypt !== '0) fail("reserved header bits set");
    if (tx_flit.crc !== zlib_crc(tx_flit[CRC_COVER_W-1:0]))
      fail("flit crc differs from zlib crc32");
  endtask

  // the clocked model
  bit                               advance_q;
  logic [ SEQ_W-1:0]                rdptr_step;
  logic [NUM_CH-1:0][RXB_PTR_W-1:0] rdptr_seen;
  bit                               in_reset;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      // nothing is taken while in reset, and the model restarts with the design
      cycle <= cycle + 1;
      if ((aw_pop | ar_pop | w_pop | r_pop | s_pop | b_pop) != '0) fail("pop during reset");
      if (pack_valid === 1'b1 && in_reset) fail("packed flit presented during reset");
      in_reset <= 1'b1;
      credit_ret_valid <= 1'b0;
      merge_q.delete();
      history.delete();
      load_pending  <= 0;
      load_expected <= 0;
      report_rot = 0;
      freed      = '0;
      freed_lag1 = '0;
      freed_lag2 = '0;
      rdptr_seen = rxb_rdptr;
      next_seq   = '0;
      body_kind <= KIND_IDLE;
      aw_valid <= '0;
      ar_valid <= '0;
      w_valid <= '0;
      r_valid <= '0;
      s_valid <= '0;
      b_valid <= '0;
      marker_req_q <= 1'b0;
      mf_cnt <= mf_cnt + MF_W'(1);
      flit_en <= flit_en_after(mf_cnt);
    end else begin
      bit advance;
      bit eligible;
      in_reset <= 1'b0;
      cycle <= cycle + 1;

      // unpack the flit loaded at the previous advance
      if (load_pending) begin
        if (pack_valid) unpack(pack_tags, pack_slots);
        else if (load_expected) fail("nothing packed while a message was eligible");
      end

      // pops
      if (ll_ctrl.link_reset && (aw_pop | ar_pop | w_pop | r_pop | s_pop | b_pop) != '0)
        fail("pop during link reset");
      if (!ll_ctrl.active && (aw_pop | ar_pop | w_pop | r_pop | s_pop) != '0)
        fail("pop while the link is not active");
      if (aw_pop > 2'(aw_valid[0]) + 2'(aw_valid[1]) || ar_pop > 2'(ar_valid[0]) + 2'(ar_valid[1]) ||
          w_pop > 2'(w_valid[0]) + 2'(w_valid[1]) || r_pop > 2'(r_valid[0]) + 2'(r_valid[1]) ||
          s_pop > 2'(s_valid[0]) + 2'(s_valid[1]) || b_pop > 2'(b_valid[0]) + 2'(b_valid[1])) begin
        fail("pop of an entry that was not presented");
      end
      if ((aw_pop | ar_pop | w_pop | r_pop | s_pop) != '0 && !(flit_en && (!pack_valid || pack_ready)))
        fail("pop without a flit advance");

      advance = flit_en && (!pack_valid || pack_ready) && ll_ctrl.active && !ll_ctrl.link_reset;
      popped[CH_AW] = aw_pop;
      popped[CH_AR] = ar_pop;
      popped[CH_W] = w_pop;
      popped[CH_R] = r_pop;
      popped[CH_S] = s_pop;
      popped[CH_B] = 0;
      left_valid[CH_AW] = int'(aw_valid[0]) + int'(aw_valid[1]) - int'(aw_pop);
      left_valid[CH_AR] = int'(ar_valid[0]) + int'(ar_valid[1]) - int'(ar_pop);
      left_valid[CH_W] = int'(w_valid[0]) + int'(w_valid[1]) - int'(w_pop);
      left_valid[CH_R] = int'(r_valid[0]) + int'(r_valid[1]) - int'(r_pop);
      left_valid[CH_S] = int'(s_valid[0]) + int'(s_valid[1]) - int'(s_pop);
      left_valid[CH_B] = 0;
      eligible = progress != NONE;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        credit_lag[ch] = credit_left(ch, 1);
        credit_now[ch] = credit_left(ch, 0);
        if (ch != CH_B && int'(popped[ch]) > credit_now[ch])
          fail($sformatf("channel %0d popped beyond its credit", ch));
        if (ch != CH_B && left_valid[ch] + int'(popped[ch]) > 0 && credit_lag[ch] >= 1)
          eligible = 1;
      end
      begin
        int unsigned waiting;
        waiting = b_wait.size();
        if (waiting > 0 && credit_lag[CH_B] >= int'(waiting)) eligible = 1;
      end
      load_pending  <= advance;
      load_expected <= advance && eligible;
      load_cycle    <= cycle;
      consumed[CH_AW] += aw_pop;
      consumed[CH_AR] += ar_pop;
      consumed[CH_W] += w_pop;
      consumed[CH_R] += r_pop;
      consumed[CH_S] += s_pop;
      repeat (aw_pop) aw_fly.push_back(aw_q.pop_front());
      repeat (ar_pop) ar_fly.push_back(ar_q.pop_front());
      repeat (w_pop) w_fly.push_back(w_q.pop_front());
      repeat (r_pop) r_fly.push_back(r_q.pop_front());
      repeat (s_pop) s_fly.push_back(s_q.pop_front());
      if (int'(b_wait.size()) + int'(b_pop) > credit_now[CH_B])
        fail("b responses taken beyond the b credit");
      repeat (b_pop) begin
        b_wait.push_back(b_q.pop_front());
        b_wait_cycle.push_back(cycle);
      end

      // new messages
      if (produce) begin
        if (aw_q.size() < QUEUE_CAP && (saturate || $urandom_range(99) < produce_pct))
          aw_q.push_back(random_ax());
        if (ar_q.size() < QUEUE_CAP && (saturate || $urandom_range(99) < produce_pct))
          ar_q.push_back(random_ax());
        if (b_q.size() < QUEUE_CAP && (saturate || $urandom_range(99) < produce_pct))
          b_q.push_back(random_b());
        repeat (2) begin
          if (w_q.size() < QUEUE_CAP && (saturate || $urandom_range(99) < produce_pct))
            w_q.push_back(random_w());
          if (r_q.size() < QUEUE_CAP && (saturate || $urandom_range(99) < produce_pct))
            r_q.push_back(random_r());
          if (s_q.size() < QUEUE_CAP && (saturate || $urandom_range(99) < produce_pct))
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
        aw[k] <= aw_q.size() > k ? aw_q[k] : random_ax();
        ar[k] <= ar_q.size() > k ? ar_q[k] : random_ax();
        w[k]  <= w_q.size() > k ? w_q[k] : '0;
        r[k]  <= r_q.size() > k ? r_q[k] : '0;
        s[k]  <= s_q.size() > k ? s_q[k] : '0;
        b[k]  <= b_q.size() > k ? b_q[k] : random_b();
      end

      // partner returns credit for what it received
      returned_lag2 = returned_lag1;
      returned_lag1 = returned;
      if (credit_ret_valid)
        returned[credit_ret_ch] += 8'(credit_ret_count - 8'(returned[credit_ret_ch]));
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (partner_freed[ch] < consumed[ch] && $urandom_range(99) < return_pct) begin
          partner_freed[ch] += $urandom_range(consumed[ch] - partner_freed[ch], 1);
        end
      end
      begin
        int ch;
        ch = $urandom_range(NUM_CH - 1);
        credit_ret_valid <= !ll_ctrl.link_reset && ll_ctrl.active && $urandom_range(99) < 60;
        credit_ret_ch    <= chan_e'(ch);
        credit_ret_count <= 8'(partner_freed[ch]);
      end

      // our own receive buffers drain, counted from the pointer seen in each cycle
      freed_lag2 = freed_lag1;
      freed_lag1 = freed;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        freed[ch] = ll_ctrl.link_reset ? '0 : freed[ch] + CNT_CREDIT_W'(RXB_PTR_W'(rxb_rdptr[ch] - rdptr_seen[ch]));
        rdptr_seen[ch] = rxb_rdptr[ch];
        rdptr_step = SEQ_W'($urandom_range(3) == 0 ? $urandom_range(3) : 0);
        rxb_rdptr[ch] <= rxb_rdptr[ch] + RXB_PTR_W'(rdptr_step);
      end

      // retry model and the header merge check
      if (flit_en) begin
        merge_t m;
        if (merge_q.size() == 2) check_output(merge_q.pop_front());
        m.kind      = body_kind;
        m.seq       = body_seq;
        m.tags      = body_tags;
        m.slots     = body_slots;
        m.ack       = hdr_ack;
        m.nak       = hdr_nak;
        m.credit_ch = chan_e'(report_rot);
        m.freed_lo  = freed_lag2[report_rot];
        m.freed_hi  = freed[report_rot];
        merge_q.push_back(m);
        report_rot = ll_ctrl.link_reset ? 0 : (report_rot + 1) % NUM_CH;

        if (ll_ctrl.link_reset) begin
          body_kind <= KIND_IDLE;
          next_seq = '0;
          history.delete();
        end else if (pack_valid && pack_ready && ll_ctrl.active) begin
          sent_t sent;
          sent.seq   = next_seq;
          sent.tags  = pack_tags;
          sent.slots = pack_slots;
          history.push_back(sent);
          if (history.size() > REPLAY_DEPTH) void'(history.pop_front());
          body_kind  <= KIND_DATA;
          body_seq   <= next_seq;
          body_tags  <= pack_tags;
          body_slots <= pack_slots;
          next_seq++;
        end else if (allow_replay && ll_ctrl.active && history.size() > 0 && $urandom_range(
                3
            ) == 0) begin
          sent_t sent;
          sent = history[$urandom_range(history.size()-1)];
          body_kind  <= KIND_REPLAY;
          body_seq   <= sent.seq;
          body_tags  <= sent.tags;
          body_slots <= sent.slots;
        end else begin
          body_kind  <= KIND_IDLE;
          body_seq   <= SEQ_W'($urandom());
          body_tags  <= {$urandom(), $urandom()};
          body_slots <= {BEAT_SLOTS * 2{$urandom()}};
        end
        hdr_ack <= SEQ_W'($urandom());
        hdr_nak <= $urandom_range(9) == 0;
      end else if (ll_ctrl.link_reset) begin
        report_rot = 0;
      end
      pack_ready <= $urandom_range(99) < ready_pct;

      // marker bookkeeping
      if (marker_req && !marker_req_q) begin
        marker_pending = 1;
        marker_since   = 0;
      end else if (marker_pending) begin
        marker_since++;
        if (marker_since > MARKER_WAIT) fail("marker request not served");
      end
      marker_req_q <= marker_req;
      if (marker_sent) markers_sent++;

      mf_cnt  <= mf_cnt + MF_W'(1);
      flit_en <= flit_en_after(mf_cnt);
    end
  end

  initial begin
    int unsigned n;
    n = 0;
    while (n < WATCHDOG_CYCLES) begin
      @(posedge i_clk);
      n++;
    end
    $fatal(1, "watchdog expired");
  end

  // sequence
  task automatic clear_model();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    r_q.delete();
    s_q.delete();
    b_q.delete();
    aw_fly.delete();
    ar_fly.delete();
    w_fly.delete();
    r_fly.delete();
    s_fly.delete();
    b_wait.delete();
    b_wait_cycle.delete();
    progress  = NONE;
    rx_r_id   = '0;
    rx_r_resp = '0;
    rx_s_dest = '0;
    rx_s_user = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      init_credit[ch]   = 0;
      consumed[ch]      = 0;
      partner_freed[ch] = 0;
      returned[ch]      = 0;
      returned_lag1[ch] = 0;
      returned_lag2[ch] = 0;
    end
  endtask

  task automatic link_reset(input int unsigned cycles);
    @(negedge i_clk);
    produce            = 0;
    ll_ctrl.link_reset = 1'b1;
    ll_ctrl.active     = 1'b0;
    repeat (2) @(negedge i_clk);
    clear_model();
    repeat (cycles) @(negedge i_clk);
    ll_ctrl.link_reset = 1'b0;
    @(negedge i_clk);
  endtask

  // a reset of the whole unit in mid-traffic, with credits and traffic from the first cycle after it
  task automatic hard_reset();
    @(negedge i_clk);
    i_rst_n            = 1'b0;
    produce            = 0;
    ll_ctrl.link_reset = 1'b1;
    ll_ctrl.active     = 1'b0;
    marker_pending     = 0;
    repeat (3) @(negedge i_clk);
    clear_model();
    i_rst_n            = 1'b1;
    ll_ctrl.link_reset = 1'b0;
    bring_up(4, 64, 1);
  endtask

  task automatic bring_up(input int unsigned lo, input int unsigned hi, input bit quick = 0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      init_credit[ch] = $urandom_range(hi, lo);
      credit_init[ch] = CREDIT_W'(init_credit[ch]);
    end
    credit_load = 1'b1;
    if (!quick) repeat (3) @(negedge i_clk);
    ll_ctrl.active = 1'b1;
    produce        = 1;
    @(negedge i_clk);
    credit_load = 1'b0;
  endtask

  task automatic request_marker();
    @(negedge i_clk);
    marker_req = 1'b1;
    repeat ($urandom_range(1) == 0 ? 1 : $urandom_range(40, 2)) @(negedge i_clk);
    marker_req = 1'b0;
    while (marker_pending) @(negedge i_clk);
  endtask

  task automatic drain();
    int unsigned n;
    produce = 0;
    ready_pct = 100;
    return_pct = 100;
    n = 0;
    while ((aw_q.size() + ar_q.size() + w_q.size() + r_q.size() + s_q.size() + b_q.size() + b_wait.size() != 0 ||
            progress != NONE) && n < 5000) begin
      @(negedge i_clk);
      n++;
    end
    repeat (8) @(negedge i_clk);
    if (n >= 5000) fail("queues did not drain");
  endtask

  initial begin
    int unsigned phase_cycles;
    if (!$value$plusargs("cycles=%d", phase_cycles)) phase_cycles = 3000;
    x32              = $test$plusargs("x32");
    half             = $test$plusargs("half");
    errors           = 0;
    i_rst_n          = 1'b0;
    saturate         = 0;
    produce          = 0;
    allow_replay     = 0;
    ready_pct        = 100;
    produce_pct      = 30;
    return_pct       = 30;
    weight_axi       = 8'($urandom_range(8, 1));
    weight_stream    = 8'($urandom_range(8, 1));
    b_age            = 8'($urandom_range(40, 4));
    ll_ctrl          = '{link_reset: 1'b1, failed: 1'b0, active: 1'b0, resume: 1'b0};
    credit_init      = '0;
    credit_load      = 1'b0;
    marker_req       = 1'b0;
    marker_req_q     = 1'b0;
    marker_pending   = 0;
    rxb_rdptr        = '0;
    rdptr_seen       = '0;
    r_id_now         = '0;
    r_resp_now       = '0;
    s_dest_now       = '0;
    s_user_now       = '0;
    freed            = '0;
    freed_lag1       = '0;
    freed_lag2       = '0;
    mf_cnt           = MF_W'($urandom());
    flit_en          = 1'b1;
    report_rot       = 0;
    body_kind        = KIND_IDLE;
    body_seq         = '0;
    body_tags        = '0;
    body_slots       = '0;
    hdr_ack          = '0;
    hdr_nak          = 1'b0;
    pack_ready       = 1'b0;
    credit_ret_valid = 1'b0;
    aw_valid         = '0;
    ar_valid         = '0;
    w_valid          = '0;
    r_valid          = '0;
    s_valid          = '0;
    b_valid          = '0;
    load_pending     = 0;
    load_expected    = 0;
    if (!$value$plusargs("slot=%d", slot)) slot = 0;
    clear_model();
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // training: idle flits and markers
    repeat (20) @(negedge i_clk);
    ll_ctrl.link_reset = 1'b0;
    repeat (3) request_marker();

    // random traffic with backpressure and replays
    bring_up(1, 64);
    ready_pct    = 70;
    allow_replay = 1;
    produce_pct  = 35;
    repeat (phase_cycles) @(negedge i_clk);

    // a retrain keeps every piece of sequence state
    ll_ctrl.active = 1'b0;
    repeat (30) @(negedge i_clk);
    request_marker();
    ll_ctrl.active = 1'b1;
    ll_ctrl.resume = 1'b1;
    @(negedge i_clk);
    ll_ctrl.resume = 1'b0;
    repeat (phase_cycles / 2) @(negedge i_clk);

    // tight credits
    link_reset(5);
    bring_up(1, 3);
    return_pct  = 10;
    produce_pct = 60;
    repeat (phase_cycles) @(negedge i_clk);
    drain();

    // saturation, every slot must be used
    link_reset(3);
    weight_axi    = 8'd4;
    weight_stream = 8'd4;
    bring_up(64, 64);
    return_pct   = 100;
    ready_pct    = 100;
    allow_replay = 0;
    repeat (20) @(negedge i_clk);
    saturate = 1;
    slots_axi    = 0;
    slots_stream = 0;
    repeat (phase_cycles) @(negedge i_clk);
    saturate = 0;
    begin
      real share;
      share = real'(slots_stream) / real'(slots_axi + slots_stream);
      if (share < 0.40 || share > 0.60)
        fail($sformatf("stream share %0.3f with equal weights", share));
      $display("saturation, weights 4:4: stream share of slots %0.3f", share);
    end

    // uneven weights
    weight_axi    = 8'd2;
    weight_stream = 8'd6;
    repeat (50) @(negedge i_clk);
    saturate = 1;
    slots_axi    = 0;
    slots_stream = 0;
    repeat (phase_cycles) @(negedge i_clk);
    saturate = 0;
    begin
      real share;
      share = real'(slots_stream) / real'(slots_axi + slots_stream);
      if (share < 0.65 || share > 0.85)
        fail($sformatf("stream share %0.3f with weights 2:6", share));
      $display("saturation, weights 2:6: stream share of slots %0.3f", share);
    end

    // unit reset in the middle of traffic
    ready_pct = 70;
    produce_pct = 50;
    allow_replay = 1;
    repeat (41) @(negedge i_clk);
    hard_reset();
    repeat (phase_cycles / 2) @(negedge i_clk);

    // link reset in the middle of traffic
    ready_pct   = 60;
    produce_pct = 40;
    repeat (37) @(negedge i_clk);
    link_reset(4);
    bring_up(8, 64);
    ready_pct    = 80;
    return_pct   = 40;
    allow_replay = 1;
    repeat (phase_cycles) @(negedge i_clk);
    drain();

    for (int t = 0; t < 16; t++) begin
      if (!(t inside {[TAG_EMPTY : TAG_S_DATA_LAST]})) continue;
      if (tag_seen[t] == 0) fail($sformatf("tag %0d never packed", t));
    end
    if (markers_seen != markers_sent || markers_seen < 4)
      fail($sformatf("%0d markers seen, %0d reported sent", markers_seen, markers_sent));
    if (flits_saturated_full != flits_saturated || flits_saturated == 0)
      fail("slots wasted at saturation");
    if (straddles == 0 || b_early_slots == 0 || replays_out == 0)
      fail("a packing case was not reached");
    if (errors != 0) $fatal(1, "tb_flit_tx failed: %0d errors", errors);
    $display(
        "tb_flit_tx passed (%s%s): %0d flits packed, %0d full, %0d of %0d full at saturation, %0d straddles, %0d b slots (%0d early), %0d flits out, %0d markers, %0d messages",
        x32 ? "x32" : "x64", half ? $sformatf(", shared, slot %0d", slot) : "", flits_packed,
        flits_full, flits_saturated_full, flits_saturated, straddles, b_slots, b_early_slots,
        flits_out, markers_seen, msgs_done);
    $finish;
  end

endmodule
