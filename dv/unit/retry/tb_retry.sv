module tb_retry_env
  import rd2d_pkg::*;
#(
    parameter int unsigned DEPTH = REPLAY_DEPTH,
    parameter int unsigned SEQ_BITS = SEQ_W
) (
    input bit i_run
);

  localparam int unsigned SEQ_N = 2 ** SEQ_BITS;
  localparam longint WATCHDOG_CYCLES = 400000;

  typedef logic [SLOTS-1:0][TAG_W-1:0] tags_t;

  typedef struct {
    longint due;
    flit_kind_e kind;
    int unsigned seq;
    tags_t tags;
    flit_body_t slots;
    int unsigned ack;
    bit nak;
    bit bad;
    bit lost;
  } fwd_flit_t;

  typedef struct {
    longint due;
    flit_kind_e kind;
    int unsigned seq;
    int unsigned ack;
    int unsigned ack_count;
    bit nak;
    bit bad;
    bit drop;
    bit lost;
  } rev_flit_t;

  typedef struct {
    flit_kind_e kind;
    int unsigned seq;
    longint cycle;
  } sent_t;

  logic i_clk;
  logic i_rst_n;

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  logic                   flit_en;
  logic       [     15:0] replay_timer;
  logic       [      3:0] timer_retrain;
  ll_ctrl_t               ll_ctrl;
  logic                   pack_valid;
  tags_t                  pack_tags;
  flit_body_t             pack_slots;
  logic                   pack_ready;
  flit_kind_e             body_kind;
  logic       [SEQ_W-1:0] body_seq;
  tags_t                  body_tags;
  flit_body_t             body_slots;
  logic       [SEQ_W-1:0] hdr_ack;
  logic                   hdr_nak;
  logic                   chk_valid;
  logic                   chk_crc_ok;
  flit_kind_e             chk_kind;
  logic       [SEQ_W-1:0] chk_seq;
  logic       [SEQ_W-1:0] chk_ack;
  logic                   chk_nak;
  logic                   chk_drop;
  logic                   chk_accept;
  logic       [SEQ_W-1:0] exp_seq;
  logic                   retrain_req;
  logic                   empty;
  logic                   ev_replay;
  logic                   ev_timer;
  crypt_hdr_t             pack_crypt;
  crypt_hdr_t             body_crypt;
  crypt_hdr_t             plain_crypt;

  // the crypto build beside it, on the same inputs
  logic                   crypt_pack_ready;
  flit_kind_e             crypt_body_kind;
  logic       [SEQ_W-1:0] crypt_body_seq;
  tags_t                  crypt_body_tags;
  flit_body_t             crypt_body_slots;
  logic       [SEQ_W-1:0] crypt_hdr_ack;
  logic                   crypt_hdr_nak;
  logic                   crypt_chk_accept;
  logic       [SEQ_W-1:0] crypt_exp_seq;
  logic                   crypt_retrain_req;
  logic                   crypt_empty;
  logic                   crypt_ev_replay;
  logic                   crypt_ev_timer;

  rd2d_retry #(
      .DEPTH   (DEPTH),
      .SEQ_BITS(SEQ_BITS),
      .CRYPTO  (1)
  ) u_crypt (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flit_en      (flit_en),
      .i_replay_timer (replay_timer),
      .i_timer_retrain(timer_retrain),
      .i_ll_ctrl      (ll_ctrl),
      .i_pack_valid   (pack_valid),
      .i_pack_tags    (pack_tags),
      .i_pack_slots   (pack_slots),
      .o_pack_ready   (crypt_pack_ready),
      .o_body_kind    (crypt_body_kind),
      .o_body_seq     (crypt_body_seq),
      .o_body_tags    (crypt_body_tags),
      .o_body_slots   (crypt_body_slots),
      .o_hdr_ack      (crypt_hdr_ack),
      .o_hdr_nak      (crypt_hdr_nak),
      .i_chk_valid    (chk_valid),
      .i_chk_crc_ok   (chk_crc_ok),
      .i_chk_kind     (chk_kind),
      .i_chk_seq      (chk_seq),
      .i_chk_ack      (chk_ack),
      .i_chk_nak      (chk_nak),
      .i_chk_drop     (chk_drop),
      .i_chk_force    (1'b0),
      .o_chk_accept   (crypt_chk_accept),
      .o_exp_seq      (crypt_exp_seq),
      .o_retrain_req  (crypt_retrain_req),
      .o_empty        (crypt_empty),
      .o_ev_replay    (crypt_ev_replay),
      .o_ev_timer     (crypt_ev_timer),
      .i_pack_crypt   (pack_crypt),
      .o_body_crypt   (body_crypt)
  );

  rd2d_retry #(
      .DEPTH   (DEPTH),
      .SEQ_BITS(SEQ_BITS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flit_en      (flit_en),
      .i_replay_timer (replay_timer),
      .i_timer_retrain(timer_retrain),
      .i_ll_ctrl      (ll_ctrl),
      .i_pack_valid   (pack_valid),
      .i_pack_tags    (pack_tags),
      .i_pack_slots   (pack_slots),
      .o_pack_ready   (pack_ready),
      .o_body_kind    (body_kind),
      .o_body_seq     (body_seq),
      .o_body_tags    (body_tags),
      .o_body_slots   (body_slots),
      .o_hdr_ack      (hdr_ack),
      .o_hdr_nak      (hdr_nak),
      .i_chk_valid    (chk_valid),
      .i_chk_crc_ok   (chk_crc_ok),
      .i_chk_kind     (chk_kind),
      .i_chk_seq      (chk_seq),
      .i_chk_ack      (chk_ack),
      .i_chk_nak      (chk_nak),
      .i_chk_drop     (chk_drop),
      .i_chk_force    (1'b0),
      .o_chk_accept   (chk_accept),
      .o_exp_seq      (exp_seq),
      .o_retrain_req  (retrain_req),
      .o_empty        (empty),
      .o_ev_replay    (ev_replay),
      .o_ev_timer     (ev_timer),
      .i_pack_crypt   (pack_crypt),
      .o_body_crypt   (plain_crypt)
  );

  // knobs
  bit running;
  bit x32;
  bit auto_partner;
  bit pack_on;
  int unsigned pack_pct;
  int unsigned partner_data_pct;
  int unsigned fwd_bad_pm;
  int unsigned fwd_lost_pm;
  int unsigned rev_bad_pm;
  int unsigned rev_lost_pm;
  int unsigned latency;
  bit hold_acks;
  bit retrain_on_req;
  int corrupt_data_of;
  int corrupt_replay_of;
  int unsigned req_retrain;
  int unsigned req_link_reset;
  rev_flit_t manual_q[$];

  // link control
  int unsigned down_left;
  bit down_is_reset;
  bit resume_due;

  // sender scoreboard
  longint cycle;
  longint prev_fe_cycle;
  int unsigned packed_count;
  int unsigned acked_count;
  longint ack_cycle[int unsigned];
  int pending_data;
  bit pack_hold;
  int unsigned data_flits;
  int unsigned replay_flits;
  int unsigned ev_replay_count;
  int unsigned ev_timer_count;
  int unsigned retrains;
  int unsigned link_resets;
  sent_t sent_log[$];

  // partner, the far side of the link
  fwd_flit_t fwd_q[$];
  rev_flit_t rev_q[$];
  int unsigned p_exp;
  bit p_nak_sent;
  bit p_nak_pending;
  int unsigned p_next;
  int unsigned p_acked;
  bit p_replay;
  int unsigned p_ptr;
  int unsigned p_timer;
  int unsigned p_ack_report;
  int unsigned p_naks;

  // receive side reference
  int unsigned d_exp;
  bit d_nak_sent;
  bit d_nak_due;
  int unsigned d_accepts;
  int unsigned d_naks;
  int unsigned d_dups;
  int unsigned dut_naks;

  logic [31:0] salt;
  int unsigned errors;

  function automatic int unsigned seq_of(int unsigned count);
    return count % SEQ_N;
  endfunction

  function automatic int unsigned ahead_of(int unsigned seq, int unsigned base);
    return (seq + SEQ_N - (base % SEQ_N)) % SEQ_N;
  endfunction

  function automatic flit_body_t body_of(int unsigned idx);
    flit_body_t body;
    for (int s = 0; s < SLOTS; s++) begin
      body[s] = {salt, idx, 32'(s), idx ^ 32'hA5A5_0000 ^ (salt << s)};
    end
    return body;
  endfunction

  function automatic crypt_hdr_t crypt_of(int unsigned idx);
    return crypt_hdr_t'(idx * 5 + salt[4:0] + (idx >> 3));
  endfunction

  // the crypto build must match in every other output, and return the stored header bits
  int unsigned crypt_checks;

  function automatic void watch_crypt();
    if (!i_rst_n) return;
    if ({crypt_pack_ready, crypt_body_kind, crypt_hdr_ack, crypt_hdr_nak, crypt_chk_accept,
         crypt_exp_seq, crypt_retrain_req, crypt_empty, crypt_ev_replay, crypt_ev_timer} !==
        {pack_ready, body_kind, hdr_ack, hdr_nak, chk_accept, exp_seq, retrain_req, empty,
         ev_replay, ev_timer})
      fail("the crypto build differs in its outputs");
    if (body_kind != KIND_IDLE &&
        {crypt_body_seq, crypt_body_tags, crypt_body_slots} !== {body_seq, body_tags, body_slots})
      fail("the crypto build differs in its body");
    if (plain_crypt !== '0) fail("crypt bits returned without the crypto build");
  endfunction

  function automatic tags_t tags_of(int unsigned idx);
    tags_t tags;
    for (int s = 0; s < SLOTS; s++) begin
      tags[s] = TAG_W'(idx * 7 + 32'(s) * 3 + salt);
    end
    return tags;
  endfunction

  function automatic bit chance_pm(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("tb_retry[%0d/%0d] cycle %0d: %s", DEPTH, SEQ_BITS, cycle, what);
  endfunction

  // scoreboards back to a fresh link
  function automatic void clear_link_state();
    packed_count = 0;
    acked_count  = 0;
    ack_cycle.delete();
    pending_data = -1;
    pack_hold = 0;
    fwd_q.delete();
    rev_q.delete();
    manual_q.delete();
    p_exp = 0;
    p_nak_sent = 0;
    p_nak_pending = 0;
    p_next = 0;
    p_acked = 0;
    p_replay = 0;
    p_timer = 0;
    p_ack_report = 0;
    d_exp = 0;
    d_nak_sent = 0;
    d_nak_due = 0;
  endfunction

  // flit leaving the replay stage
  function automatic void watch_body();
    int unsigned idx;
    fwd_flit_t   flit;

    if (pending_data >= 0 && body_kind != KIND_DATA) begin
      fail($sformatf("accepted flit %0d did not follow as DATA", pending_data));
    end

    case (body_kind)
      KIND_DATA: begin
        if (pending_data < 0) begin
          fail("DATA flit without a pack handshake");
        end else begin
          idx = int'(pending_data);
          if (body_seq != SEQ_W'(seq_of(idx)))
            fail($sformatf("DATA seq %0d, expected %0d", body_seq, seq_of(idx)));
          if (body_slots != body_of(idx) || body_tags != tags_of(idx))
            fail($sformatf("DATA %0d body differs", idx));
          if (body_crypt !== crypt_of(idx)) fail($sformatf("DATA %0d crypt bits differ", idx));
          crypt_checks++;
        end
        data_flits++;
      end
      KIND_REPLAY: begin
        if (packed_count == 0) begin
          fail("REPLAY with nothing packed");
        end else begin
          idx = (packed_count - 1) - ((packed_count - 1 + SEQ_N - 32'(body_seq)) % SEQ_N);
          if (idx + DEPTH < packed_count)
            fail($sformatf("REPLAY seq %0d outside the window", body_seq));
          if (body_slots != body_of(idx) || body_tags != tags_of(idx))
            fail($sformatf("REPLAY %0d body differs", idx));
          if (body_crypt !== crypt_of(idx)) fail($sformatf("REPLAY %0d crypt bits differ", idx));
          crypt_checks++;
          if (ack_cycle.exists(idx) && ack_cycle[idx] + 2 <= prev_fe_cycle) begin
            fail($sformatf("REPLAY %0d read after its ack freed it", idx));
          end
        end
        replay_flits++;
      end
      KIND_IDLE: if (body_crypt !== '0) fail("IDLE with crypt bits");
      default:   fail("MARKER from the replay stage");
    endcase
    pending_data = -1;

    if (body_kind != KIND_IDLE) sent_log.push_back('{body_kind, 32'(body_seq), cycle});

    if (down_left == 0) begin
      flit.due   = cycle + latency;
      flit.kind  = body_kind;
      flit.seq   = body_seq;
      flit.tags  = body_tags;
      flit.slots = body_slots;
      flit.ack   = hdr_ack;
      flit.nak   = hdr_nak;
      flit.lost  = chance_pm(fwd_lost_pm);
      flit.bad   = chance_pm(fwd_bad_pm);
      if (body_kind == KIND_DATA && int'(idx) == corrupt_data_of) begin
        flit.bad = 1;
        corrupt_data_of = -1;
      end
      if (body_kind == KIND_REPLAY && int'(idx) == corrupt_replay_of) begin
        flit.bad = 1;
        corrupt_replay_of = -1;
      end
      fwd_q.push_back(flit);
    end
  endfunction

  function automatic void partner_nak_event();
    if (!p_nak_sent) begin
      p_nak_sent = 1;
      p_nak_pending = 1;
      p_naks++;
    end
  endfunction

  // far receiver and the acks it takes
  function automatic void partner_receive(fwd_flit_t flit);
    int unsigned ahead;
    int unsigned count;

    if (flit.lost) return;
    if (flit.bad) begin
      partner_nak_event();
      return;
    end

    // in manual tests the partner is not the source of the design's receive data
    count = p_acked + ((flit.ack + 1 + SEQ_N - (p_acked % SEQ_N)) % SEQ_N);
    if (!auto_partner) begin
      count = p_acked;
    end else if (count > p_next) begin
      fail($sformatf("ack %0d beyond the partner's window", flit.ack));
    end else begin
      if (count > p_acked) p_timer = 0;
      p_acked = count;
      if (p_replay && p_ptr < p_acked) p_ptr = p_acked;
      if (flit.nak) begin
        p_replay = p_acked < p_next;
        p_ptr = p_acked;
        p_timer = 0;
      end else if (p_replay && p_ptr >= p_next) begin
        p_replay = 0;
      end
    end

    if (flit.kind inside {KIND_DATA, KIND_REPLAY}) begin
      ahead = ahead_of(flit.seq, p_exp);
      if (ahead == 0) begin
        if (flit.slots != body_of(p_exp) || flit.tags != tags_of(p_exp))
          fail($sformatf("partner got a wrong body for %0d", p_exp));
        p_exp++;
        p_nak_sent = 0;
      end else if (ahead >= SEQ_N - DEPTH) begin
        if (flit.slots != body_of(p_exp + ahead - SEQ_N)) fail("duplicate body differs");
      end else if (ahead < DEPTH) begin
        partner_nak_event();
      end else begin
        fail($sformatf("flit seq %0d outside both windows of %0d", flit.seq, p_exp));
      end
    end
  endfunction

  // far sender, one flit per flit_en
  function automatic void partner_send();
    rev_flit_t flit;

    if (!hold_acks) p_ack_report = p_exp;
    flit.due  = cycle + latency;
    flit.kind = KIND_IDLE;
    flit.seq  = 0;
    if (p_replay) begin
      flit.kind = KIND_REPLAY;
      flit.seq  = seq_of(p_ptr);
      p_ptr++;
      if (p_ptr >= p_next) p_replay = 0;
    end else if (p_next - p_acked < DEPTH && $urandom_range(99) < partner_data_pct) begin
      flit.kind = KIND_DATA;
      flit.seq  = seq_of(p_next);
      p_next++;
    end
    flit.ack_count = p_ack_report;
    flit.ack = (p_ack_report + SEQ_N - 1) % SEQ_N;
    flit.nak = p_nak_pending;
    p_nak_pending = 0;
    flit.lost = chance_pm(rev_lost_pm);
    flit.bad = chance_pm(rev_bad_pm);
    flit.drop = 0;
    rev_q.push_back(flit);
  endfunction

  // drive the receive check inputs for this cycle
  function automatic void drive_chk();
    rev_flit_t flit;
    bit have;

    chk_valid = 0;
    chk_crc_ok = 0;
    chk_kind = KIND_IDLE;
    chk_seq = '0;
    chk_ack = '0;
    chk_nak = 0;
    chk_drop = 0;
    have = 0;

    if (auto_partner) begin
      if (rev_q.size() != 0 && rev_q[0].due <= cycle) begin
        flit = rev_q.pop_front();
        have = !flit.lost;
      end
    end else if (manual_q.size() != 0) begin
      flit = manual_q.pop_front();
      have = 1;
    end
    if (!have) return;

    chk_valid  = 1;
    chk_crc_ok = !flit.bad;
    chk_drop   = flit.drop;
    if (flit.bad) begin
      chk_kind = flit_kind_e'($urandom_range(3));
      chk_seq  = SEQ_W'($urandom_range(SEQ_N - 1));
      chk_ack  = SEQ_W'($urandom_range(SEQ_N - 1));
      chk_nak  = 1'($urandom_range(1));
      // the flits behind a bad one may be forced out by the unpacker
      if (auto_partner && rev_q.size() != 0 && $urandom_range(2) == 0) rev_q[0].drop = 1;
    end else begin
      chk_kind = flit.kind;
      chk_seq  = SEQ_W'(flit.seq);
      chk_ack  = SEQ_W'(flit.ack);
      chk_nak  = flit.nak;
      if (flit.ack_count > acked_count) begin
        for (int unsigned i = acked_count; i < flit.ack_count; i++) ack_cycle[i] = cycle;
        acked_count = flit.ack_count;
      end
    end
  endfunction

  // receive side against the contract
  function automatic void check_accept();
    bit is_flit;
    int unsigned ahead;
    bit expect_accept;
    bit cause;

    is_flit = chk_kind inside {KIND_DATA, KIND_REPLAY};
    ahead = ahead_of(32'(chk_seq) % SEQ_N, d_exp);
    expect_accept = chk_valid && chk_crc_ok && !chk_drop && is_flit && ahead == 0 && !ll_ctrl.link_reset;
    if (chk_accept !== expect_accept)
      fail($sformatf("accept %b, expected %b", chk_accept, expect_accept));
    cause = chk_valid && !chk_drop && (!chk_crc_ok || (is_flit && ahead != 0 && ahead < SEQ_N - DEPTH));
    if (chk_valid && chk_crc_ok && !chk_drop && is_flit && ahead >= SEQ_N - DEPTH) d_dups++;

    if (ll_ctrl.link_reset) return;
    if (expect_accept) begin
      d_exp++;
      d_nak_sent = 0;
      d_accepts++;
    end else if (cause && !d_nak_sent) begin
      d_nak_sent = 1;
      d_nak_due  = 1;
      d_naks++;
    end
    if (ll_ctrl.resume) begin
      d_nak_sent = 0;
      d_nak_due  = 0;
    end
  endfunction

  // link control, owned here so that tests only post requests
  function automatic void drive_link();
    ll_ctrl.resume = 0;
    if (down_left == 0 && req_link_reset != 0) begin
      down_left = req_link_reset;
      down_is_reset = 1;
      req_link_reset = 0;
      link_resets++;
    end else if (down_left == 0 && (req_retrain != 0 || (retrain_on_req && retrain_req))) begin
      down_left = (req_retrain != 0) ? req_retrain : 20;
      down_is_reset = 0;
      req_retrain = 0;
      retrains++;
    end

    if (down_left != 0) begin
      down_left--;
      ll_ctrl.active = 0;
      ll_ctrl.link_reset = down_is_reset;
      fwd_q.delete();
      rev_q.delete();
      p_replay = 0;
      if (down_is_reset) clear_link_state();
      resume_due = !down_is_reset;
    end else begin
      ll_ctrl.active = 1;
      ll_ctrl.link_reset = 0;
      if (resume_due) begin
        ll_ctrl.resume = 1;
        resume_due = 0;
        p_nak_sent = 0;
        p_nak_pending = 0;
        p_replay = p_acked < p_next;
        p_ptr = p_acked;
      end
    end
  endfunction

  function automatic void drive_pack();
    if (!pack_hold) begin
      pack_hold = pack_on && $urandom_range(99) < pack_pct;
    end
    pack_valid = pack_hold && ll_ctrl.active && !ll_ctrl.link_reset;
    pack_tags  = tags_of(packed_count);
    pack_slots = body_of(packed_count);
    pack_crypt = crypt_of(packed_count);
  endfunction

  // one link clock
  always @(negedge i_clk) begin
    if (running) begin
      cycle++;
      flit_en = x32 ? cycle[0] : 1'b1;

      if (exp_seq != SEQ_W'(seq_of(d_exp)))
        fail($sformatf("exp seq %0d, expected %0d", exp_seq, seq_of(d_exp)));
      if (hdr_ack != SEQ_W'((d_exp + SEQ_N - 1) % SEQ_N))
        fail($sformatf("hdr ack %0d, expected %0d", hdr_ack, (d_exp + SEQ_N - 1) % SEQ_N));
      if (hdr_nak !== d_nak_due) fail($sformatf("hdr nak %b, expected %b", hdr_nak, d_nak_due));
      if (ev_replay) ev_replay_count++;
      if (ev_timer) ev_timer_count++;
      if (empty && acked_count < packed_count) fail("empty with unacked flits");
      if (flit_en && hdr_nak) dut_naks++;

      watch_crypt();
      if (flit_en) begin
        watch_body();
        prev_fe_cycle = cycle;
        d_nak_due = 0;
      end

      drive_link();

      while (fwd_q.size() != 0 && fwd_q[0].due <= cycle) partner_receive(fwd_q.pop_front());
      if (down_left == 0 && p_acked < p_next && !p_replay) begin
        p_timer++;
        if (p_timer >= 32'(replay_timer)) begin
          p_replay = 1;
          p_ptr = p_acked;
          p_timer = 0;
        end
      end
      if (auto_partner && flit_en && down_left == 0) partner_send();

      drive_chk();
      drive_pack();

      #1;
      check_accept();
      if (flit_en && pack_valid && pack_ready) begin
        if (packed_count - acked_count >= DEPTH) fail("packed past the window");
        if (down_left != 0) fail("packed while the link was down");
        pending_data = int'(packed_count);
        packed_count++;
        pack_hold = 0;
      end
    end
  end

  a_ready_low_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ll_ctrl.active |=> !pack_ready);

  // test helpers

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge i_clk);
  endtask

  task automatic wait_quiet(int unsigned limit);
    longint start;
    start = cycle;
    partner_data_pct = 0;
    while (!(empty && p_exp == packed_count && p_acked == p_next && d_exp == p_next &&
             !p_replay && pending_data < 0 && down_left == 0)) begin
      @(posedge i_clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "link did not drain: packed %0d delivered %0d empty %b partner %0d/%0d dut exp %0d",
             packed_count,
             p_exp,
             empty,
             p_acked,
             p_next,
             d_exp
             ));
        return;
      end
    end
  endtask

  task automatic calm();
    fwd_bad_pm  = 0;
    fwd_lost_pm = 0;
    rev_bad_pm  = 0;
    rev_lost_pm = 0;
  endtask

  task automatic fresh_link();
    pack_on = 0;
    auto_partner = 1;
    calm();
    req_link_reset = 3;
    wait_cycles(8);
    sent_log.delete();
  endtask

  task automatic push_ack(int unsigned count, bit nak, bit bad = 0);
    rev_flit_t flit;
    flit.kind = KIND_IDLE;
    flit.seq = 0;
    flit.ack_count = count;
    flit.ack = (count + SEQ_N - 1) % SEQ_N;
    flit.nak = nak;
    flit.bad = bad;
    flit.drop = 0;
    flit.lost = 0;
    manual_q.push_back(flit);
  endtask

  task automatic push_flit(flit_kind_e kind, int unsigned seq, bit bad = 0, bit drop = 0);
    rev_flit_t flit;
    flit.kind = kind;
    flit.seq = seq % SEQ_N;
    flit.ack_count = acked_count;
    flit.ack = (acked_count + SEQ_N - 1) % SEQ_N;
    flit.nak = 0;
    flit.bad = bad;
    flit.drop = drop;
    flit.lost = 0;
    manual_q.push_back(flit);
  endtask

  // packs n flits with the partner silent, then waits until they left
  task automatic manual_fill(int unsigned n);
    auto_partner = 0;
    pack_on = 1;
    pack_pct = 100;
    while (packed_count < n) @(posedge i_clk);
    pack_on = 0;
    wait_cycles(4);
    sent_log.delete();
  endtask

  // replay flits seen since the log was cleared, in order
  function automatic string replays_seen();
    string text;
    text = "";
    foreach (sent_log[i])
    text = {text, $sformatf(" %s%0d", sent_log[i].kind == KIND_DATA ? "D" : "R", sent_log[i].seq)};
    return text;
  endfunction

  function automatic void expect_replay_run(int unsigned first, int unsigned last, string name);
    int unsigned at;
    at = 0;
    while (at < sent_log.size() && sent_log[at].kind != KIND_REPLAY) at++;
    for (int unsigned count = first; count <= last; count++) begin
      if (at >= sent_log.size() || sent_log[at].kind != KIND_REPLAY || sent_log[at].seq != seq_of(
              count
          )) begin
        fail(
            $sformatf(
            "%s: expected REPLAY %0d..%0d, saw%s", name, seq_of(first), seq_of(last), replays_seen()
            ));
        return;
      end
      at++;
    end
  endfunction

  // directed cases

  task automatic test_window_wrap();
    fresh_link();
    hold_acks = 1;
    pack_on = 1;
    pack_pct = 100;
    partner_data_pct = 50;
    wait_cycles(DEPTH * 4 + 4 * latency + 40);
    if (packed_count != DEPTH)
      fail($sformatf("window full at %0d flits, expected %0d", packed_count, DEPTH));
    if (pack_ready) fail("ready high with a full window");
    hold_acks = 0;
    while (packed_count < 3 * SEQ_N + 5) @(posedge i_clk);
    pack_on = 0;
    wait_quiet(20000);
  endtask

  task automatic test_nak_replay();
    int unsigned n;
    n = (DEPTH < 6) ? DEPTH : 6;
    fresh_link();
    manual_fill(n);
    ev_replay_count = 0;
    push_ack(2, 1);
    wait_cycles(4 * n + 20);
    expect_replay_run(2, n - 1, "nak replay");
    if (ev_replay_count != 1) fail($sformatf("nak replay: %0d replay events", ev_replay_count));
  endtask

  task automatic test_nak_during_replay();
    int unsigned n;
    n = DEPTH;
    fresh_link();
    manual_fill(n);
    ev_replay_count = 0;
    push_ack(0, 1);
    while (sent_log.size() < 2) @(posedge i_clk);
    sent_log.delete();
    push_ack(1, 1);
    wait_cycles(4 * n + 20);
    // up to two flits of the first run are already in flight
    while (sent_log.size() != 0 && sent_log[0].seq != seq_of(1)) void'(sent_log.pop_front());
    expect_replay_run(1, n - 1, "nak during replay");
    if (ev_replay_count != 2)
      fail($sformatf("nak during replay: %0d replay events", ev_replay_count));
  endtask

  task automatic test_nak_ack_corrupt();
    int unsigned n;
    longint start;
    n = DEPTH;
    fresh_link();
    replay_timer = 16'(8 * n + 60);
    manual_fill(n);
    ev_replay_count = 0;
    ev_timer_count  = 0;
    push_ack(1, 1);
    while (sent_log.size() < 1) @(posedge i_clk);
    push_ack(3, 1, 1);
    start = cycle;
    wait_cycles(4 * n + 10);
    expect_replay_run(1, n - 1, "corrupted nak during replay");
    if (ev_replay_count != 1) fail("a corrupted nak restarted the replay");
    sent_log.delete();
    while (ev_timer_count == 0 && cycle - start < 20 * n + 200) @(posedge i_clk);
    if (ev_timer_count == 0) fail("timer did not recover the corrupted nak");
    wait_cycles(4 * n + 10);
    expect_replay_run(1, n - 1, "timer after corrupted nak");
    replay_timer = 16'(12 * latency + 8 * DEPTH + 40);
  endtask

  task automatic test_timer_retrain();
    int unsigned n;
    longint last;
    longint gap;
    n = (DEPTH < 4) ? DEPTH : 4;
    fresh_link();
    replay_timer  = 16'(40 + 4 * n);
    timer_retrain = 4'd3;
    manual_fill(n);
    ev_timer_count = 0;
    last = cycle;
    for (int expiry = 1; expiry <= 3; expiry++) begin
      while (ev_timer_count < expiry) @(posedge i_clk);
      gap  = cycle - last;
      last = cycle;
      if (expiry > 1 && gap != longint'(replay_timer))
        fail($sformatf("timer period %0d, expected %0d", gap, replay_timer));
      wait_cycles(2 * n + 6);
      expect_replay_run(0, n - 1, "timer replay");
      sent_log.delete();
      if (expiry < 3 && retrain_req) fail("retrain requested early");
    end
    wait_cycles(2);
    if (!retrain_req) fail("no retrain request after three expiries");
    push_ack(1, 0);
    wait_cycles(4);
    if (retrain_req) fail("retrain request held after ack progress");
    push_ack(n, 0);
    wait_cycles(4);
    if (!empty) fail("not empty after the last ack");
    timer_retrain = 4'd0;
    replay_timer  = 16'(12 * latency + 8 * DEPTH + 40);
  endtask

  task automatic test_timer_progress();
    int unsigned n;
    int unsigned timers;
    n = (DEPTH < 8) ? DEPTH : 8;
    fresh_link();
    manual_fill(n);
    timers = ev_timer_count;
    for (int unsigned count = 1; count < n; count++) begin
      wait_cycles(32'(replay_timer) / 2);
      push_ack(count, 0);
    end
    wait_cycles(32'(replay_timer) / 2);
    if (ev_timer_count != timers) fail("timer expired while acks made progress");
    push_ack(n, 0);
    wait_cycles(6);
    if (!empty) fail("not empty after the last ack");
  endtask

  task automatic test_retrain_resume();
    int unsigned n;
    n = DEPTH;
    fresh_link();
    manual_fill(n);
    push_ack(1, 0);
    push_flit(KIND_DATA, 0, 1);
    wait_cycles(6);
    if (dut_naks == 0) fail("no nak for a bad flit");
    sent_log.delete();
    ev_replay_count = 0;
    req_retrain = 30;
    wait_cycles(10);
    if (pack_ready) fail("ready while retraining");
    foreach (sent_log[i]) fail("flit sent while retraining");
    wait_cycles(30);
    wait_cycles(4 * n + 10);
    expect_replay_run(1, n - 1, "resume replay");
    if (ev_replay_count != 1) fail($sformatf("resume: %0d replay events", ev_replay_count));
    begin
      int unsigned naks;
      naks = dut_naks;
      push_flit(KIND_DATA, 0, 1);
      wait_cycles(4);
      if (dut_naks != naks + 1) fail("nak-sent state survived the resume");
    end
  endtask

  task automatic test_rx_windows();
    int unsigned naks;
    fresh_link();
    auto_partner = 0;
    for (int unsigned i = 0; i < DEPTH + 2; i++) push_flit(KIND_DATA, i);
    wait_cycles(2 * DEPTH + 8);
    naks = dut_naks;
    push_flit(KIND_REPLAY, d_exp + SEQ_N - DEPTH);
    push_flit(KIND_DATA, d_exp + SEQ_N - 1);
    wait_cycles(6);
    if (dut_naks != naks) fail("duplicate at the window edge raised a nak");
    push_flit(KIND_DATA, d_exp + DEPTH - 1);
    wait_cycles(4);
    if (dut_naks != naks + 1) fail("no nak for a flit at the far edge");
    push_flit(KIND_DATA, d_exp + 1);
    push_flit(KIND_IDLE, 0, 1);
    wait_cycles(6);
    if (dut_naks != naks + 1) fail("second nak before an accept");
    push_flit(KIND_REPLAY, d_exp);
    push_flit(KIND_DATA, d_exp + 2, 0, 1);
    push_flit(KIND_IDLE, 0, 1, 1);
    wait_cycles(6);
    if (dut_naks != naks + 1) fail("a forced drop raised a nak");
    push_flit(KIND_IDLE, 0, 1);
    wait_cycles(6);
    if (dut_naks != naks + 2) fail("no nak after an accept");
  endtask

  task automatic test_ack_overtakes();
    int unsigned n;
    n = DEPTH;
    fresh_link();
    manual_fill(n);
    while (sent_log.size() < 1) @(posedge i_clk);
    push_ack(n - 1, 0);
    wait_cycles(4 * n + 10);
    begin
      int unsigned late;
      late = 0;
      foreach (sent_log[i])
      if (sent_log[i].kind == KIND_REPLAY && sent_log[i].seq == seq_of(n - 1)) late++;
      if (late == 0)
        fail($sformatf("overtaken replay did not reach the last entry:%s", replays_seen()));
    end
    push_ack(n, 0);
    wait_cycles(6);
    if (!empty) fail("not empty after the overtaking ack");
  endtask

  task automatic test_replay_corrupt_timer();
    int unsigned timers;
    fresh_link();
    x32 = 0;
    partner_data_pct = 30;
    pack_on = 1;
    pack_pct = 100;
    wait_cycles(20);
    corrupt_data_of = int'(packed_count) + 2;
    corrupt_replay_of = int'(packed_count) + 2;
    timers = ev_timer_count;
    wait_cycles(60);
    pack_on = 0;
    wait_quiet(20000);
    if (ev_timer_count == timers) fail("the replayed flit's loss was not recovered by the timer");
    if (corrupt_replay_of >= 0) fail("the replay of the corrupted flit never came");
  endtask

  task automatic test_random(int unsigned flits, bit slow);
    fresh_link();
    x32 = slow;
    partner_data_pct = 60;
    pack_pct = 70;
    fwd_bad_pm = 15;
    fwd_lost_pm = 5;
    rev_bad_pm = 15;
    rev_lost_pm = 5;
    retrain_on_req = 1;
    timer_retrain = 4'd3;
    pack_on = 1;
    while (packed_count < flits) begin
      @(posedge i_clk);
      if ($urandom_range(2999) == 0) req_retrain = $urandom_range(40, 5);
      if ($urandom_range(19999) == 0) req_link_reset = $urandom_range(10, 2);
    end
    pack_on = 0;
    calm();
    wait_quiet(50000);
    retrain_on_req = 0;
    timer_retrain  = 4'd0;
  endtask

  initial begin
    running = 0;
    x32 = 0;
    auto_partner = 1;
    pack_on = 0;
    pack_pct = 100;
    partner_data_pct = 50;
    latency = 6;
    hold_acks = 0;
    retrain_on_req = 0;
    corrupt_data_of = -1;
    corrupt_replay_of = -1;
    req_retrain = 0;
    req_link_reset = 0;
    down_left = 0;
    down_is_reset = 0;
    resume_due = 0;
    cycle = 0;
    errors = 0;
    flit_en = 0;
    ll_ctrl = '0;
    pack_valid = 0;
    pack_tags = '0;
    pack_crypt = '0;
    pack_slots = '0;
    chk_valid = 0;
    chk_crc_ok = 0;
    chk_kind = KIND_IDLE;
    chk_seq = '0;
    chk_ack = '0;
    chk_nak = 0;
    chk_drop = 0;
    timer_retrain = 4'd0;
    clear_link_state();
    dut_naks = 0;
    d_naks = 0;
    d_accepts = 0;
    d_dups = 0;
    data_flits = 0;
    replay_flits = 0;
    ev_replay_count = 0;
    ev_timer_count = 0;
    retrains = 0;
    link_resets = 0;
    i_rst_n = 0;
    #1;
    wait (i_run);
    salt = $urandom();
    latency = $urandom_range(12, 3);
    replay_timer = 16'(12 * latency + 8 * DEPTH + 40);
    repeat (4) @(posedge i_clk);
    i_rst_n = 1;
    running = 1;

    test_window_wrap();
    test_nak_replay();
    test_nak_during_replay();
    test_nak_ack_corrupt();
    test_timer_retrain();
    test_timer_progress();
    test_retrain_resume();
    test_rx_windows();
    test_ack_overtakes();
    test_replay_corrupt_timer();
    x32 = 1;
    test_nak_replay();
    test_timer_retrain();
    test_random((SEQ_N < 64) ? 2000 : 20 * SEQ_N + 200, 1'b0);
    test_random((SEQ_N < 64) ? 1000 : 10 * SEQ_N + 100, 1'b1);

    if (crypt_checks == 0) fail("no crypt bits checked");
    if (errors != 0) $fatal(1, "tb_retry[%0d/%0d] failed with %0d errors", DEPTH, SEQ_BITS, errors);
    $display(
        "tb_retry passed: depth %0d, %0d sequence bits, %0d flits packed in the last run, %0d DATA and %0d REPLAY flits, %0d accepts, %0d naks, %0d duplicates, %0d replays, %0d timer expiries, %0d retrains, %0d link resets, %0d cycles",
        DEPTH, SEQ_BITS, packed_count, data_flits, replay_flits, d_accepts, d_naks, d_dups,
        ev_replay_count, ev_timer_count, retrains, link_resets, cycle);
    $finish;
  end

  initial begin
    #1;
    wait (i_run);
    wait (cycle > WATCHDOG_CYCLES);
    $fatal(1, "tb_retry[%0d/%0d]: watchdog expired", DEPTH, SEQ_BITS);
  end

endmodule

module tb_retry;
  import rd2d_pkg::*;

  bit small_run;

  initial small_run = $test$plusargs("small");

  tb_retry_env #(
      .DEPTH   (REPLAY_DEPTH),
      .SEQ_BITS(SEQ_W)
  ) u_full (
      .i_run(!small_run)
  );

  tb_retry_env #(
      .DEPTH   (4),
      .SEQ_BITS(3)
  ) u_small (
      .i_run(small_run)
  );

endmodule
