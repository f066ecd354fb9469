`timescale 1ps / 1ps

module tb_proto_sub;
  import rd2d_pkg::*;

  localparam int FAB_PS = 1876;
  localparam int IDS = 1 << ID_W;
  localparam int SMALL_IDS = 4;
  localparam int LIMIT = MAX_OUTSTANDING;
  localparam int ERROR_LIMIT = 40;
  localparam int STRETCHES_SHOWN = 4;
  localparam int QUIET_CYCLES = 100000;
  localparam longint CYCLE_LIMIT = 3000000;

  class txn_c;
    int serial;
    bit write;
    logic [ID_W-1:0] id;
    int len;
    longint accepted = -1;
    int order;
    bit failed_mode;
    bit lost;
    w_beat_t beats[$];
    int taken;
    longint last_taken = -1;
    int pushed;
    bit sent;
    longint due;
    logic [1:0] resp;
    bit answered;
    r_beat_t reply[$];
    int popped;
    int delivered;
  endclass

  string test_name = "random";
  longint cycle = 0;
  int errors = 0;

  // clock, reset and unit
  logic i_clk = 1'b0;
  initial forever #(FAB_PS / 2) i_clk = ~i_clk;

  logic i_rst_n = 1'b0;
  logic link_up = 1'b1;
  logic link_active = 1'b1;
  logic link_failed = 1'b0;

  logic awvalid = 1'b0;
  logic [ID_W-1:0] awid = '0;
  logic [LEN_W-1:0] awlen = '0;
  logic wvalid = 1'b0;
  logic [DATA_W-1:0] wdata = '0;
  logic [STRB_W-1:0] wstrb = '0;
  logic wlast = 1'b0;
  logic bready = 1'b0;
  logic arvalid = 1'b0;
  logic [ID_W-1:0] arid = '0;
  logic [LEN_W-1:0] arlen = '0;
  logic rready = 1'b0;
  logic aw_ready = 1'b1;
  logic w_ready = 1'b1;
  logic ar_ready = 1'b1;
  logic b_valid = 1'b0;
  b_rsp_t b_rsp = '0;
  logic r_valid = 1'b0;
  r_beat_t r_beat = '0;

  logic o_s_axi_awready, o_s_axi_wready, o_s_axi_bvalid, o_s_axi_arready, o_s_axi_rvalid;
  logic [ID_W-1:0] o_s_axi_bid, o_s_axi_rid;
  logic [1:0] o_s_axi_bresp, o_s_axi_rresp;
  logic [DATA_W-1:0] o_s_axi_rdata;
  logic o_s_axi_rlast;
  logic o_aw_push, o_w_push, o_ar_push, o_b_pop, o_r_pop;
  w_beat_t o_w_beat;

  rd2d_proto_sub u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_up           (link_up),
      .i_failed       (link_failed),
      .i_active       (link_active),
      .i_s_axi_awvalid(awvalid),
      .o_s_axi_awready(o_s_axi_awready),
      .i_s_axi_awid   (awid),
      .i_s_axi_awlen  (awlen),
      .i_s_axi_wvalid (wvalid),
      .o_s_axi_wready (o_s_axi_wready),
      .i_s_axi_wdata  (wdata),
      .i_s_axi_wstrb  (wstrb),
      .i_s_axi_wlast  (wlast),
      .o_s_axi_bvalid (o_s_axi_bvalid),
      .i_s_axi_bready (bready),
      .o_s_axi_bid    (o_s_axi_bid),
      .o_s_axi_bresp  (o_s_axi_bresp),
      .i_s_axi_arvalid(arvalid),
      .o_s_axi_arready(o_s_axi_arready),
      .i_s_axi_arid   (arid),
      .i_s_axi_arlen  (arlen),
      .o_s_axi_rvalid (o_s_axi_rvalid),
      .i_s_axi_rready (rready),
      .o_s_axi_rid    (o_s_axi_rid),
      .o_s_axi_rdata  (o_s_axi_rdata),
      .o_s_axi_rresp  (o_s_axi_rresp),
      .o_s_axi_rlast  (o_s_axi_rlast),
      .o_aw_push      (o_aw_push),
      .i_aw_ready     (aw_ready),
      .o_w_push       (o_w_push),
      .o_w_beat       (o_w_beat),
      .i_w_ready      (w_ready),
      .o_ar_push      (o_ar_push),
      .i_ar_ready     (ar_ready),
      .i_b_valid      (b_valid),
      .i_b_rsp        (b_rsp),
      .o_b_pop        (o_b_pop),
      .i_r_valid      (r_valid),
      .i_r_beat       (r_beat),
      .o_r_pop        (o_r_pop)
  );

  // knobs, set by the test between clock edges
  int aw_pct = 30;
  int ar_pct = 30;
  int gap_pct = 20;
  int w_gap_pct = 20;
  int bready_pct = 85;
  int rready_pct = 85;
  int small_pct = 50;
  int long_pct = 5;
  int lat_min = 1;
  int lat_max = 40;
  int answer_pct = 90;
  int slverr_pct = 10;
  int queue_ready_pct = 90;
  int budget_w = -1;
  int budget_r = -1;
  bit held[IDS];
  bit avoid_held = 1'b0;
  bit stop = 1'b0;
  bit want_up = 1'b1;
  bit want_active = 1'b1;
  bit want_failed = 1'b0;

  // manager
  txn_c aw_wait[$];
  txn_c w_wait[$];
  txn_c ar_wait[$];
  bit aw_on = 1'b0;
  bit w_on = 1'b0;
  bit ar_on = 1'b0;
  int serial = 0;

  // reference model
  txn_c out_w[IDS][$];
  txn_c out_r[IDS][$];
  txn_c open_w[$];
  txn_c open_r[$];
  int count_w = 0;
  int count_r = 0;
  int order_w = 0;
  int order_r = 0;
  bit drain_w = 1'b1;
  bit drain_r = 1'b1;
  longint exit_w = -1;
  longint exit_r = -1;
  txn_c w_send[$];
  int w_send_beat[$];
  bit grace_b = 1'b0;
  bit grace_r = 1'b0;
  longint b_since = 0;
  longint r_since = 0;

  // partner and receive buffers
  txn_c partner_w[$];
  txn_c partner_r[$];
  txn_c b_fifo[$];
  txn_c r_fifo_txn[$];
  r_beat_t r_fifo[$];

  int clear_delay = 0;
  longint clear_at = -1;
  int pops_down = 0;

  // previous clock
  int prev_count_w = 0;
  int prev_count_r = 0;
  bit prev_up = 1'b1;
  bit prev_active = 1'b1;
  bit prev_failed = 1'b0;
  bit prev_bvalid = 1'b0;
  bit prev_bready = 1'b0;
  logic [ID_W-1:0] prev_bid;
  logic [1:0] prev_bresp;
  bit prev_rvalid = 1'b0;
  bit prev_rready = 1'b0;
  logic [ID_W-1:0] prev_rid;
  logic [DATA_W-1:0] prev_rdata;
  logic [1:0] prev_rresp;
  logic prev_rlast;

  // figures
  int joined_w = 0, joined_r = 0, b2b_w = 0, b2b_r = 0;
  bit prev_b_done = 1'b0, prev_r_done = 1'b0;
  logic [ID_W-1:0] prev_b_id, prev_r_id;
  int done_w = 0, done_r = 0;
  int drained_w = 0, drained_r = 0;
  int failed_w = 0, failed_r = 0;
  int behind_w = 0, behind_r = 0;
  int max_w = 0, max_r = 0;
  int full_w = 0, full_r = 0;
  int losses = 0, failures = 0;
  int lost_owing = 0, lost_partial = 0, lost_answered = 0;
  int holes_at_loss = 0;
  bit stuck_w = 1'b0, stuck_r = 1'b0;
  int stretches_w = 0, stretches_r = 0;
  int shown_w = 0, shown_r = 0;
  int other_w = 0, other_r = 0;
  int stuck_w_clocks = 0, stuck_r_clocks = 0;
  int pushed_beats = 0, delivered_beats = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s @%0t, clock %0d: %s", test_name, $time, cycle, text);
    if (errors >= ERROR_LIMIT) $fatal(1, "%s: stopped after %0d errors", test_name, errors);
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int i = 0; i < DATA_W / 32; i++) data[i*32+:32] = $urandom;
    return data;
  endfunction

  function automatic logic [1:0] random_resp();
    return $urandom_range(99) < slverr_pct ? RESP_SLVERR : RESP_OKAY;
  endfunction

  function automatic int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  function automatic string describe(txn_c t);
    if (t == null) return "none";
    return $sformatf("%s ID %02h len %0d accepted at clock %0d%s%s, %0d W taken, %0d pushed, %0s, %0d of %0d R popped, %0d delivered",
                     t.write ? "write" : "read", t.id, t.len, t.accepted, t.lost ? ", lost" : "",
                     t.failed_mode ? ", in TS_FAILED" : "", t.taken, t.pushed,
                     t.answered ? "B popped" : "no B popped", t.popped, t.len + 1, t.delivered);
  endfunction

  // manager requests
  function automatic logic [ID_W-1:0] pick_id();
    logic [ID_W-1:0] id;
    for (int tries = 0; tries < 64; tries++) begin
      id = $urandom_range(99) < small_pct ? ID_W'($urandom_range(SMALL_IDS - 1)) : ID_W'($urandom);
      if (!(avoid_held && held[id])) return id;
    end
    for (int other = 0; other < IDS; other++) if (!held[other]) return ID_W'(other);
    return id;
  endfunction

  function automatic int pick_len();
    return $urandom_range(99) < long_pct ? $urandom_range(255, 16) : $urandom_range(15);
  endfunction

  function automatic txn_c new_txn(bit write, logic [ID_W-1:0] id, int len);
    txn_c t = new();
    t.serial = serial++;
    t.write = write;
    t.id = id;
    t.len = len;
    if (write) begin
      for (int beat = 0; beat <= len; beat++) begin
        w_beat_t w;
        w.data = random_data();
        w.strb = $urandom_range(3) == 0 ? STRB_W'({(STRB_W / 32) {$urandom}}) : '1;
        w.last = beat == len;
        t.beats.push_back(w);
      end
      aw_wait.push_back(t);
      w_wait.push_back(t);
    end else begin
      ar_wait.push_back(t);
    end
    return t;
  endfunction

  function automatic void issue(bit write, logic [ID_W-1:0] id, int len);
    void'(new_txn(write, id, len));
  endfunction

  // completion bookkeeping
  function automatic void complete(txn_c t);
    int index = -1;
    if (t.write) begin
      foreach (open_w[i]) if (open_w[i] == t) index = i;
      if (index > 0) behind_w++;
      if (index >= 0) open_w.delete(index);
      count_w--;
      done_w++;
    end else begin
      foreach (open_r[i]) if (open_r[i] == t) index = i;
      if (index > 0) behind_r++;
      if (index >= 0) open_r.delete(index);
      count_r--;
      done_r++;
    end
  endfunction

  // checks at each clock edge, on the values of the clock that ends there
  function automatic void check_known();
    if ($isunknown({o_s_axi_awready, o_s_axi_wready, o_s_axi_bvalid, o_s_axi_arready,
                    o_s_axi_rvalid, o_aw_push, o_w_push, o_ar_push, o_b_pop, o_r_pop}))
      fail("a handshake or push output is unknown");
    if (o_s_axi_bvalid === 1'b1 && $isunknown({o_s_axi_bid, o_s_axi_bresp}))
      fail("BID or BRESP unknown while BVALID");
    if (o_s_axi_rvalid === 1'b1 && $isunknown({o_s_axi_rid, o_s_axi_rdata, o_s_axi_rresp, o_s_axi_rlast}))
      fail("an R field unknown while RVALID");
    if (o_w_push === 1'b1 && $isunknown(o_w_beat)) fail("W beat unknown at a push");
  endfunction

  function automatic void check_stable();
    if (prev_bvalid && !prev_bready) begin
      if (!o_s_axi_bvalid) fail($sformatf("BVALID dropped without a handshake (ID %02h)", prev_bid));
      else if (o_s_axi_bid != prev_bid || o_s_axi_bresp != prev_bresp)
        fail($sformatf("B changed while waiting: ID %02h resp %0d became ID %02h resp %0d", prev_bid,
                       prev_bresp, o_s_axi_bid, o_s_axi_bresp));
    end
    if (prev_rvalid && !prev_rready) begin
      if (!o_s_axi_rvalid) fail($sformatf("RVALID dropped without a handshake (ID %02h)", prev_rid));
      else if (o_s_axi_rid != prev_rid || o_s_axi_rdata != prev_rdata || o_s_axi_rresp != prev_rresp
               || o_s_axi_rlast != prev_rlast)
        fail($sformatf("R changed while waiting (ID %02h became %02h)", prev_rid, o_s_axi_rid));
    end
    if (o_s_axi_bvalid && (!prev_bvalid || prev_bready)) b_since = cycle;
    if (o_s_axi_rvalid && (!prev_rvalid || prev_rready)) r_since = cycle;
  endfunction

  // A class leaves its drain in the first clock with nothing outstanding, the link up and
  // active and not failed. Its ready may follow one clock later, and one clock after a
  // completion that takes the count below the limit.
  function automatic void check_ready();
    int spread_w;
    int spread_r;
    bit steady = link_up && link_active && !link_failed && prev_up && prev_active && !prev_failed;
    if (drain_w && count_w == 0 && link_up && link_active && !link_failed) begin
      drain_w = 1'b0;
      exit_w = cycle;
    end
    if (drain_r && count_r == 0 && link_up && link_active && !link_failed) begin
      drain_r = 1'b0;
      exit_r = cycle;
    end
    if (count_w >= LIMIT && awvalid) full_w++;
    if (count_r >= LIMIT && arvalid) full_r++;

    // One error for each stretch of a wrongly low ready, which ends when the ready rises. A
    // stretch with at least LIMIT - 2 taken since the oldest open transaction is printed only
    // among the first few, and the rest are counted as one error at the end. Every other
    // stretch is printed.
    spread_w = open_w.size() != 0 ? order_w - open_w[0].order : 0;
    spread_r = open_r.size() != 0 ? order_r - open_r[0].order : 0;
    if (steady && !drain_w && exit_w < cycle && count_w < LIMIT && prev_count_w < LIMIT && aw_ready
        && !o_s_axi_awready) begin
      if (!stuck_w) begin
        stretches_w++;
        if (spread_w < LIMIT - 2) other_w++;
        if (spread_w < LIMIT - 2 || shown_w++ < STRETCHES_SHOWN)
          fail($sformatf("AWREADY low with %0d writes outstanding (%0d taken since the oldest open one), the link up and active, no drain since clock %0d and the send queue ready; oldest open: %s",
                         count_w, spread_w, exit_w, describe(open_w.size() != 0 ? open_w[0] : null)));
      end
      stuck_w = 1'b1;
      stuck_w_clocks++;
    end
    if (o_s_axi_awready) stuck_w = 1'b0;
    if (steady && !drain_r && exit_r < cycle && count_r < LIMIT && prev_count_r < LIMIT && ar_ready
        && !o_s_axi_arready) begin
      if (!stuck_r) begin
        stretches_r++;
        if (spread_r < LIMIT - 2) other_r++;
        if (spread_r < LIMIT - 2 || shown_r++ < STRETCHES_SHOWN)
          fail($sformatf("ARREADY low with %0d reads outstanding (%0d taken since the oldest open one), the link up and active, no drain since clock %0d and the send queue ready; oldest open: %s",
                         count_r, spread_r, exit_r, describe(open_r.size() != 0 ? open_r[0] : null)));
      end
      stuck_r = 1'b1;
      stuck_r_clocks++;
    end
    if (o_s_axi_arready) stuck_r = 1'b0;
    prev_count_w = count_w;
    prev_count_r = count_r;
  endfunction

  function automatic void take_pops();
    txn_c t;
    if ((o_b_pop && b_valid || o_r_pop && r_valid) && !link_up) pops_down++;
    if (o_b_pop) begin
      if (!b_valid) begin
        fail("B popped from an empty receive buffer");
      end else begin
        t = b_fifo.pop_front();
        t.answered = 1'b1;
      end
    end
    if (o_r_pop) begin
      if (!r_valid) begin
        fail("R popped from an empty receive buffer");
      end else begin
        void'(r_fifo.pop_front());
        t = r_fifo_txn.pop_front();
        t.popped++;
      end
    end
  endfunction

  function automatic bit may_take(bit write, int count, bit draining);
    string name = write ? "AW" : "AR";
    if (link_failed) begin
      if (count != 0) begin
        fail($sformatf("%s taken in TS_FAILED with %0d of its class outstanding", name, count));
        return 1'b0;
      end
      return 1'b1;
    end
    if (!link_up) fail($sformatf("%s taken with the link down", name));
    else if (!link_active) fail($sformatf("%s taken before the link was active", name));
    else if (draining) fail($sformatf("%s taken while %0d of its class from before the link loss are outstanding", name, count));
    else if (count >= LIMIT) fail($sformatf("%s taken with %0d of its class outstanding", name, count));
    else return 1'b1;
    return 1'b0;
  endfunction

  function automatic void take_aw();
    txn_c t;
    bit shake = awvalid && o_s_axi_awready;
    if (o_aw_push) begin
      if (!aw_ready) fail("AW pushed while the send queue was not ready");
      if (!link_up) fail("AW pushed with the link down");
      if (!shake) fail("AW pushed without an AW handshake");
    end
    if (!shake) return;
    t = aw_wait.pop_front();
    aw_on = 1'b0;
    void'(may_take(1'b1, count_w, drain_w));
    t.accepted = cycle;
    t.order = order_w++;
    t.failed_mode = link_failed;
    out_w[t.id].push_back(t);
    open_w.push_back(t);
    count_w++;
    if (count_w > max_w) max_w = count_w;
    if (o_aw_push) begin
      t.sent = 1'b1;
      partner_w.push_back(t);
    end else if (link_up) begin
      fail($sformatf("AW of ID %02h taken but not pushed", t.id));
    end
  endfunction

  function automatic void take_w();
    txn_c t;
    int beat;
    // a beat taken in the same clock as the AW of its write counts as taken after it
    if (wvalid && o_s_axi_wready) begin
      t = w_wait[0];
      w_on = 1'b0;
      if (t.accepted < 0) fail($sformatf("W beat %0d of a write of ID %02h taken before its AW", t.taken, t.id));
      if (t.sent && !t.lost) begin
        w_send.push_back(t);
        w_send_beat.push_back(t.taken);
      end
      t.taken++;
      if (t.taken == t.len + 1) begin
        t.last_taken = cycle;
        void'(w_wait.pop_front());
      end
    end
    if (o_w_push) begin
      if (!w_ready) fail("W pushed while the send queue was not ready");
      if (!link_up) fail("W pushed with the link down");
      if (w_send.size() == 0) begin
        fail("W beat pushed with no taken beat owed to the partner");
      end else begin
        t = w_send.pop_front();
        beat = w_send_beat.pop_front();
        if (o_w_beat !== t.beats[beat])
          fail($sformatf("W beat %0d of the write of ID %02h pushed with last %b, differing from the beat taken (last %b)%s%s",
                         beat, t.id, o_w_beat.last, t.beats[beat].last,
                         o_w_beat.data !== t.beats[beat].data ? ", data differs" : "",
                         o_w_beat.strb !== t.beats[beat].strb ? ", strobes differ" : ""));
        t.pushed++;
        pushed_beats++;
        if (t.pushed == t.len + 1) t.due = cycle + longint'(latency());
      end
    end
  endfunction

  function automatic void take_ar();
    txn_c t;
    bit shake = arvalid && o_s_axi_arready;
    if (o_ar_push) begin
      if (!ar_ready) fail("AR pushed while the send queue was not ready");
      if (!link_up) fail("AR pushed with the link down");
      if (!shake) fail("AR pushed without an AR handshake");
    end
    if (!shake) return;
    t = ar_wait.pop_front();
    ar_on = 1'b0;
    void'(may_take(1'b0, count_r, drain_r));
    t.accepted = cycle;
    t.order = order_r++;
    t.failed_mode = link_failed;
    out_r[t.id].push_back(t);
    open_r.push_back(t);
    count_r++;
    if (count_r > max_r) max_r = count_r;
    if (o_ar_push) begin
      t.sent = 1'b1;
      t.due = cycle + longint'(latency());
      partner_r.push_back(t);
    end else if (link_up) begin
      fail($sformatf("AR of ID %02h taken but not pushed", t.id));
    end
  endfunction

  // The response shown in the first clock with the link down may still be the partner's. Every
  // later one of a transaction open at the loss must be the unit's own SLVERR.
  function automatic void take_b();
    txn_c t;
    bit grace;
    if (!(o_s_axi_bvalid && bready)) return;
    grace = grace_b;
    grace_b = 1'b0;
    if (out_w[o_s_axi_bid].size() == 0) begin
      fail($sformatf("B of ID %02h with no write of that ID outstanding", o_s_axi_bid));
      return;
    end
    t = out_w[o_s_axi_bid].pop_front();
    if (t.last_taken < 0 || t.last_taken >= b_since)
      fail($sformatf("B shown from clock %0d before the last W beat was taken: %s", b_since, describe(t)));
    if (t.failed_mode || t.lost) begin
      if (o_s_axi_bresp != RESP_SLVERR && !(grace && t.lost && t.answered && o_s_axi_bresp == t.resp))
        fail($sformatf("BRESP %0d, expected SLVERR: %s", o_s_axi_bresp, describe(t)));
      if (t.failed_mode) failed_w++;
      else drained_w++;
    end else if (!t.answered) begin
      fail($sformatf("B given before the partner's B was popped: %s", describe(t)));
    end else if (o_s_axi_bresp != t.resp) begin
      fail($sformatf("BRESP %0d, the partner gave %0d: %s", o_s_axi_bresp, t.resp, describe(t)));
    end
    complete(t);
  endfunction

  function automatic void take_r();
    txn_c t;
    bit grace;
    bit partner_beat;
    int beat;
    if (!(o_s_axi_rvalid && rready)) return;
    grace = grace_r;
    grace_r = 1'b0;
    if (out_r[o_s_axi_rid].size() == 0) begin
      fail($sformatf("R beat of ID %02h with no read of that ID outstanding", o_s_axi_rid));
      return;
    end
    t = out_r[o_s_axi_rid][0];
    beat = t.delivered;
    delivered_beats++;
    if (beat == 0 && t.accepted >= r_since)
      fail($sformatf("R shown from clock %0d before its AR was taken: %s", r_since, describe(t)));
    if (o_s_axi_rlast != (beat == t.len))
      fail($sformatf("RLAST %b on beat %0d: %s", o_s_axi_rlast, beat, describe(t)));
    if (t.failed_mode || t.lost) begin
      partner_beat = grace && t.lost && beat < t.popped && o_s_axi_rdata == t.reply[beat].data
          && o_s_axi_rresp == t.reply[beat].resp;
      if (!partner_beat && (o_s_axi_rresp != RESP_SLVERR || o_s_axi_rdata != '0))
        fail($sformatf("R beat %0d with RRESP %0d%s, expected SLVERR and RDATA zero: %s", beat,
                       o_s_axi_rresp, o_s_axi_rdata != '0 ? " and data" : "", describe(t)));
    end else if (beat >= t.popped) begin
      fail($sformatf("R beat %0d given before the partner's beat was popped: %s", beat, describe(t)));
    end else if (o_s_axi_rdata != t.reply[beat].data || o_s_axi_rresp != t.reply[beat].resp) begin
      fail($sformatf("R beat %0d differs from the partner's (RRESP %0d, partner %0d%s): %s", beat,
                     o_s_axi_rresp, t.reply[beat].resp,
                     o_s_axi_rdata != t.reply[beat].data ? ", data differs" : "", describe(t)));
    end
    t.delivered++;
    if (t.delivered == t.len + 1) begin
      void'(out_r[o_s_axi_rid].pop_front());
      if (t.failed_mode) failed_r++;
      else if (t.lost) drained_r++;
      complete(t);
    end
  endfunction

  function automatic void remember();
    prev_up = link_up;
    prev_active = link_active;
    prev_failed = link_failed;
    prev_bvalid = o_s_axi_bvalid;
    prev_bready = bready;
    prev_bid = o_s_axi_bid;
    prev_bresp = o_s_axi_bresp;
    prev_rvalid = o_s_axi_rvalid;
    prev_rready = rready;
    prev_rid = o_s_axi_rid;
    prev_rdata = o_s_axi_rdata;
    prev_rresp = o_s_axi_rresp;
    prev_rlast = o_s_axi_rlast;
  endfunction

  // At a link loss the partner forgets. The receive buffers are emptied by their own reset,
  // which in the real design may come up to a few clocks after the loss (+clear_delay).
  // Their entries stay visible until then.
  function automatic void lose_link();
    losses++;
    if (open_w.size() != 0) holes_at_loss += order_w - open_w[0].order - open_w.size();
    if (open_r.size() != 0) holes_at_loss += order_r - open_r[0].order - open_r.size();
    foreach (open_w[i]) begin
      if (!open_w[i].failed_mode && !open_w[i].lost) begin
        open_w[i].lost = 1'b1;
        if (open_w[i].taken <= open_w[i].len) lost_owing++;
        if (open_w[i].answered) lost_answered++;
      end
    end
    foreach (open_r[i]) begin
      if (!open_r[i].failed_mode && !open_r[i].lost) begin
        open_r[i].lost = 1'b1;
        if (open_r[i].delivered != 0) lost_partial++;
        if (open_r[i].popped > open_r[i].delivered) lost_answered++;
      end
    end
    partner_w.delete();
    partner_r.delete();
    clear_at = cycle + longint'($urandom_range(clear_delay));
    w_send.delete();
    w_send_beat.delete();
    drain_w = 1'b1;
    drain_r = 1'b1;
  endfunction

  function automatic void clear_buffers();
    b_fifo.delete();
    r_fifo.delete();
    r_fifo_txn.delete();
    clear_at = -1;
  endfunction

  // the partner keeps the order of each ID and interleaves the reads of different IDs
  function automatic void partner_step();
    logic [IDS-1:0] seen;
    int pick[$];
    int index;
    txn_c t;
    r_beat_t beat;
    if (!want_up) return;

    seen = '0;
    foreach (partner_w[i]) begin
      t = partner_w[i];
      if (!seen[t.id] && !held[t.id] && t.pushed == t.len + 1 && t.due <= cycle) pick.push_back(i);
      seen[t.id] = 1'b1;
    end
    if (pick.size() != 0 && $urandom_range(99) < answer_pct) begin
      index = pick[$urandom_range(pick.size() - 1)];
      t = partner_w[index];
      partner_w.delete(index);
      t.resp = random_resp();
      b_fifo.push_back(t);
    end

    seen = '0;
    pick.delete();
    foreach (partner_r[i]) begin
      t = partner_r[i];
      if (!seen[t.id] && !held[t.id] && t.due <= cycle) pick.push_back(i);
      seen[t.id] = 1'b1;
    end
    if (pick.size() != 0 && $urandom_range(99) < answer_pct) begin
      index = pick[$urandom_range(pick.size() - 1)];
      t = partner_r[index];
      beat.id = t.id;
      beat.data = random_data();
      beat.resp = random_resp();
      beat.last = t.reply.size() == t.len;
      t.reply.push_back(beat);
      r_fifo.push_back(beat);
      r_fifo_txn.push_back(t);
      if (beat.last) partner_r.delete(index);
    end
  endfunction

  function automatic void manager_step();
    if (!stop) begin
      if (aw_wait.size() < 3 && budget_w != 0 && $urandom_range(99) < aw_pct) begin
        issue(1'b1, pick_id(), pick_len());
        if (budget_w > 0) budget_w--;
      end
      if (ar_wait.size() < 3 && budget_r != 0 && $urandom_range(99) < ar_pct) begin
        issue(1'b0, pick_id(), pick_len());
        if (budget_r > 0) budget_r--;
      end
    end
    if (!aw_on && aw_wait.size() != 0 && $urandom_range(99) >= gap_pct) aw_on = 1'b1;
    if (!ar_on && ar_wait.size() != 0 && $urandom_range(99) >= gap_pct) ar_on = 1'b1;
    if (!w_on && w_wait.size() != 0 && $urandom_range(99) >= w_gap_pct) w_on = 1'b1;
  endfunction

  // inputs change just after the edge
  task automatic drive();
    w_beat_t beat;
    awvalid <= aw_on;
    if (aw_on) begin
      awid  <= aw_wait[0].id;
      awlen <= LEN_W'(aw_wait[0].len);
    end else begin
      awid  <= ID_W'($urandom);
      awlen <= LEN_W'($urandom);
    end
    arvalid <= ar_on;
    if (ar_on) begin
      arid  <= ar_wait[0].id;
      arlen <= LEN_W'(ar_wait[0].len);
    end else begin
      arid  <= ID_W'($urandom);
      arlen <= LEN_W'($urandom);
    end
    wvalid <= w_on;
    if (w_on) begin
      beat = w_wait[0].beats[w_wait[0].taken];
      wdata <= beat.data;
      wstrb <= beat.strb;
      wlast <= beat.last;
    end else begin
      wdata <= {(DATA_W / 32) {$urandom}};
      wstrb <= STRB_W'({(STRB_W / 32) {$urandom}});
      wlast <= 1'($urandom);
    end
    bready <= $urandom_range(99) < bready_pct;
    rready <= $urandom_range(99) < rready_pct;
    aw_ready <= $urandom_range(99) < queue_ready_pct;
    w_ready <= $urandom_range(99) < queue_ready_pct;
    ar_ready <= $urandom_range(99) < queue_ready_pct;

    b_valid <= b_fifo.size() != 0;
    if (b_fifo.size() != 0) b_rsp <= '{resp: b_fifo[0].resp, id: b_fifo[0].id};
    else b_rsp <= '{resp: 2'($urandom), id: ID_W'($urandom)};
    r_valid <= r_fifo.size() != 0;
    if (r_fifo.size() != 0) r_beat <= r_fifo[0];
    else r_beat <= '{last: 1'($urandom), resp: 2'($urandom), id: ID_W'($urandom), data: {(DATA_W / 32) {$urandom}}};

    link_up <= want_up;
    link_active <= want_active;
    link_failed <= want_failed;
  endtask

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cycle++;
      if (cycle > CYCLE_LIMIT) $fatal(1, "%s: no end after %0d clocks", test_name, cycle);
      check_known();
      check_stable();
      if (prev_up && !link_up) begin
        grace_b = o_s_axi_bvalid;
        grace_r = o_s_axi_rvalid;
      end
      check_ready();
      if (awvalid && o_s_axi_awready && o_s_axi_bvalid && bready && o_s_axi_bid == awid
          && out_w[awid].size() == 1) joined_w++;
      if (arvalid && o_s_axi_arready && o_s_axi_rvalid && rready && o_s_axi_rlast && o_s_axi_rid == arid
          && out_r[arid].size() == 1) joined_r++;
      if (o_s_axi_bvalid && bready && prev_b_done && o_s_axi_bid == prev_b_id) b2b_w++;
      if (o_s_axi_rvalid && rready && o_s_axi_rlast && prev_r_done && o_s_axi_rid == prev_r_id) b2b_r++;
      prev_b_done = o_s_axi_bvalid && bready;
      prev_b_id = o_s_axi_bid;
      prev_r_done = o_s_axi_rvalid && rready && o_s_axi_rlast;
      prev_r_id = o_s_axi_rid;
      take_pops();
      take_aw();
      take_w();
      take_ar();
      take_b();
      take_r();
      remember();
      if (link_up && !want_up) lose_link();
      if (clear_at >= 0 && (clear_at <= cycle || want_up)) clear_buffers();
      if (!link_failed && want_failed) failures++;
      partner_step();
      manager_step();
    end
    drive();
  end

  // test steps, between clock edges
  task automatic run(int cycles);
    repeat (cycles) @(negedge i_clk);
  endtask

  function automatic bit quiet();
    return aw_wait.size() == 0 && w_wait.size() == 0 && ar_wait.size() == 0 && count_w == 0
        && count_r == 0;
  endfunction

  function automatic void dump();
    $display("%s: %0d writes and %0d reads outstanding, %0d AW, %0d W and %0d AR waiting at the port",
             test_name, count_w, count_r, aw_wait.size(), w_wait.size(), ar_wait.size());
    $display("  AWREADY %b WREADY %b ARREADY %b BVALID %b RVALID %b, link up %b active %b failed %b",
             o_s_axi_awready, o_s_axi_wready, o_s_axi_arready, o_s_axi_bvalid, o_s_axi_rvalid,
             link_up, link_active, link_failed);
    $display("  partner holds %0d writes and %0d reads, buffers hold %0d B and %0d R", partner_w.size(),
             partner_r.size(), b_fifo.size(), r_fifo.size());
    $display("  oldest write: %s", describe(open_w.size() != 0 ? open_w[0] : null));
    $display("  oldest read: %s", describe(open_r.size() != 0 ? open_r[0] : null));
  endfunction

  task automatic wait_quiet();
    int waited = 0;
    stop = 1'b1;
    while (!quiet()) begin
      @(negedge i_clk);
      waited++;
      if (waited > QUIET_CYCLES) begin
        dump();
        fail($sformatf("traffic did not complete within %0d clocks", QUIET_CYCLES));
        finish();
      end
    end
    stop = 1'b0;
  endtask

  task automatic release_all();
    foreach (held[i]) held[i] = 1'b0;
    avoid_held = 1'b0;
  endtask

  task automatic link_loss(int down, int training);
    want_up = 1'b0;
    want_active = 1'b0;
    run(down);
    want_up = 1'b1;
    run(training);
    want_active = 1'b1;
  endtask

  task automatic link_fail(int down, int failed_cycles, int training);
    want_up = 1'b0;
    want_active = 1'b0;
    run(down);
    want_failed = 1'b1;
    run(failed_cycles);
    want_failed = 1'b0;
    want_up = 1'b1;
    run(training);
    want_active = 1'b1;
  endtask

  task automatic random_knobs();
    aw_pct = $urandom_range(70, 5);
    ar_pct = $urandom_range(70, 5);
    gap_pct = $urandom_range(60);
    w_gap_pct = $urandom_range(60);
    bready_pct = $urandom_range(100, 30);
    rready_pct = $urandom_range(100, 30);
    small_pct = $urandom_range(90, 10);
    long_pct = $urandom_range(3) == 0 ? $urandom_range(20, 5) : $urandom_range(3);
    queue_ready_pct = $urandom_range(100, 60);
    answer_pct = $urandom_range(100, 40);
    slverr_pct = $urandom_range(30);
    case ($urandom_range(2))
      0: begin lat_min = 1; lat_max = $urandom_range(30, 2); end
      1: begin lat_min = $urandom_range(40, 5); lat_max = lat_min + $urandom_range(200); end
      default: begin lat_min = $urandom_range(600, 100); lat_max = lat_min + $urandom_range(1200); end
    endcase
  endtask

  // random traffic, random holds and link losses, some into TS_FAILED
  task automatic test_random();
    int event_pick;
    logic [ID_W-1:0] id;
    for (int phase = 0; phase < 24; phase++) begin
      random_knobs();
      if ($urandom_range(2) == 0) begin
        id = pick_id();
        held[id] = 1'b1;
        avoid_held = 1'($urandom_range(1));
      end
      run($urandom_range(4000, 1500));
      release_all();
      event_pick = phase % 4 == 3 ? $urandom_range(2) : phase % 4;
      if (event_pick == 0) link_loss($urandom_range(2000, 1), $urandom_range(400, 1));
      else if (event_pick == 1)
        link_fail($urandom_range(40), $urandom_range(3000, 300), $urandom_range(300, 1));
      if ($urandom_range(4) == 0) wait_quiet();
    end
    wait_quiet();
    if (max_w < LIMIT || max_r < LIMIT) fail($sformatf("the limit was not reached (%0d writes, %0d reads at most)", max_w, max_r));
    if (losses < 12 || failures < 6) fail($sformatf("too few link losses (%0d, %0d into TS_FAILED)", losses, failures));
  endtask

  // IDs held by the partner while other IDs complete many times the limit
  task automatic held_round(bit writes, bit reads, int ids, int long);
    int before_w = behind_w;
    int before_r = behind_r;
    logic [ID_W-1:0] id;
    aw_pct = writes ? 60 : 0;
    ar_pct = reads ? 60 : 0;
    long_pct = long;
    for (int i = 0; i < ids; i++) begin
      id = i == 0 ? ID_W'($urandom_range(SMALL_IDS - 1)) : pick_id();
      held[id] = 1'b1;
      repeat ($urandom_range(2, 1)) begin
        if (writes) issue(1'b1, id, $urandom_range(15));
        if (reads) issue(1'b0, id, $urandom_range(15));
      end
    end
    avoid_held = 1'b1;
    run(6000);
    if (writes && behind_w - before_w < 2 * LIMIT)
      fail($sformatf("only %0d writes completed behind the held ones", behind_w - before_w));
    if (reads && behind_r - before_r < 2 * LIMIT)
      fail($sformatf("only %0d reads completed behind the held ones", behind_r - before_r));
    release_all();
    wait_quiet();
  endtask

  task automatic test_held();
    lat_min = 1;
    lat_max = 16;
    answer_pct = 95;
    bready_pct = 90;
    rready_pct = 90;
    gap_pct = 10;
    w_gap_pct = 5;
    small_pct = 30;
    slverr_pct = 10;
    queue_ready_pct = 95;
    held_round(1'b1, 1'b0, 1, 0);
    held_round(1'b0, 1'b1, 1, 0);
    held_round(1'b1, 1'b1, 3, 2);
    held_round(1'b1, 1'b1, 2, 15);
  endtask

  // link losses with held IDs, completions behind them, W beats owed and reads part delivered
  task automatic test_drain();
    logic [ID_W-1:0] id;
    for (int round = 0; round < 12; round++) begin
      random_knobs();
      lat_min = 1;
      lat_max = $urandom_range(60, 4);
      answer_pct = $urandom_range(100, 60);
      long_pct = $urandom_range(25, 5);
      w_gap_pct = $urandom_range(80, 20);
      rready_pct = $urandom_range(90, 30);
      repeat ($urandom_range(3, 1)) begin
        id = pick_id();
        held[id] = 1'b1;
        repeat ($urandom_range(2, 1)) begin
          issue(1'b1, id, pick_len());
          issue(1'b0, id, pick_len());
        end
      end
      avoid_held = 1'b1;
      // the last rounds let more than the limit complete behind the held IDs
      budget_w = round < 10 ? $urandom_range(40, 5) : $urandom_range(200, 100);
      budget_r = round < 10 ? $urandom_range(40, 5) : $urandom_range(200, 100);
      run(round < 10 ? $urandom_range(800, 60) : 3000);
      // responses piled up in the receive buffers at the loss
      if (round % 2 == 1) begin
        bready_pct = 3;
        rready_pct = 3;
        budget_w = $urandom_range(12, 4);
        budget_r = $urandom_range(6, 2);
        run($urandom_range(300, 50));
      end
      budget_w = round % 2 == 0 ? $urandom_range(20, 2) : -1;
      budget_r = round % 2 == 0 ? $urandom_range(20, 2) : -1;
      if (round % 3 == 2) link_fail($urandom_range(30), $urandom_range(4000, 1500), $urandom_range(300, 1));
      else link_loss($urandom_range(600, 1), $urandom_range(300, 1));
      release_all();
      budget_w = -1;
      budget_r = -1;
      bready_pct = $urandom_range(100, 30);
      rready_pct = $urandom_range(100, 30);
      run($urandom_range(800, 300));
      wait_quiet();
    end
    if (lost_owing == 0 || lost_partial == 0 || lost_answered == 0 || drained_w == 0 || drained_r == 0
        || failed_w == 0 || failed_r == 0 || holes_at_loss == 0)
      fail($sformatf("a drain case did not occur: %0d writes lost owing W, %0d reads lost part delivered, %0d answers dropped, %0d and %0d drained, %0d and %0d in TS_FAILED, %0d completed behind an open one at a loss",
                     lost_owing, lost_partial, lost_answered, drained_w, drained_r, failed_w, failed_r,
                     holes_at_loss));
  endtask

  task automatic directed_knobs();
    aw_pct = 0;
    ar_pct = 0;
    gap_pct = 0;
    w_gap_pct = 0;
    bready_pct = 100;
    rready_pct = 100;
    queue_ready_pct = 100;
    answer_pct = 100;
    slverr_pct = 20;
    long_pct = 0;
    lat_min = 3;
    lat_max = 3;
  endtask

  // a request of an ID taken in the clock where the only outstanding request of that ID completes
  task automatic test_coincide();
    logic [ID_W-1:0] id;
    directed_knobs();
    for (int len = 0; len < 3; len++) begin
      for (int delay = 0; delay < 48; delay++) begin
        id = ID_W'($urandom);
        issue(1'b1, id, len);
        issue(1'b0, id, len);
        run(delay);
        issue(1'b1, id, len);
        issue(1'b0, id, len);
        wait_quiet();
      end
    end
    $display("coincide: %0d writes and %0d reads taken in the clock of the completion of the only one of their ID", joined_w, joined_r);
    if (joined_w == 0 || joined_r == 0) fail("the coincidence was not reached");
  endtask

  // back-to-back completions of one ID, with other IDs between
  task automatic test_back_to_back();
    logic [ID_W-1:0] id;
    directed_knobs();
    for (int round = 0; round < 40; round++) begin
      id = ID_W'($urandom);
      repeat ($urandom_range(6, 2)) begin
        issue(1'b1, id, 0);
        issue(1'b0, id, 0);
        if ($urandom_range(1)) begin
          issue(1'b1, ID_W'($urandom), $urandom_range(2));
          issue(1'b0, ID_W'($urandom), $urandom_range(2));
        end
      end
      lat_min = $urandom_range(8, 1);
      lat_max = lat_min;
      wait_quiet();
    end
    $display("back_to_back: %0d and %0d back-to-back completions of one ID", b2b_w, b2b_r);
    if (b2b_w == 0 || b2b_r == 0) fail("no back-to-back completions");
  endtask

  // a link loss at each clock around a completion
  task automatic test_loss_sweep();
    logic [ID_W-1:0] id;
    directed_knobs();
    for (int delay = 0; delay < 60; delay++) begin
      id = ID_W'($urandom);
      issue(1'b1, id, 1);
      issue(1'b0, id, 1);
      issue(1'b1, id, 0);
      issue(1'b0, id, 2);
      issue(1'b1, ID_W'(id + 1), 0);
      issue(1'b0, ID_W'(id + 1), 0);
      run(delay);
      if (delay % 3 == 0) link_fail(1, 200, 5);
      else link_loss(1 + delay % 4, 3);
      wait_quiet();
    end
  endtask

  // a full table, then a completion and a new request on consecutive clocks
  task automatic test_full_table();
    logic [ID_W-1:0] id;
    directed_knobs();
    for (int round = 0; round < 16; round++) begin
      id = ID_W'($urandom);
      held[id] = 1'b1;
      for (int i = 0; i < LIMIT + 4; i++) begin
        issue(1'b1, i < LIMIT ? id : ID_W'(id + 1 + i % 3), 0);
        issue(1'b0, i < LIMIT ? id : ID_W'(id + 1 + i % 3), $urandom_range(1));
      end
      run(400);
      if (count_w != LIMIT || count_r != LIMIT) fail($sformatf("table not full: %0d writes, %0d reads", count_w, count_r));
      held[id] = 1'b0;
      run($urandom_range(60, 1));
      if (round % 4 == 3) link_loss(2, 4);
      wait_quiet();
    end
  endtask

  task automatic finish();
    if (!quiet() || b_fifo.size() != 0 || r_fifo.size() != 0 || partner_w.size() != 0
        || partner_r.size() != 0) begin
      dump();
      fail("transactions left at the end");
    end
    if (stretches_w - other_w > shown_w || stretches_r - other_r > shown_r)
      fail($sformatf("%0d more stretches of AWREADY and %0d of ARREADY wrongly low, each with at least %0d taken since the oldest open one",
                     stretches_w - other_w - shown_w, stretches_r - other_r - shown_r, LIMIT - 2));
    $display("tb_proto_sub %s: %0s, %0d clocks, %0d writes and %0d reads completed, %0d and %0d behind an older open one",
             test_name, errors == 0 ? "PASS" : "FAIL", cycle, done_w, done_r, behind_w, behind_r);
    $display("  at most %0d writes and %0d reads outstanding, %0d and %0d clocks waiting at the limit",
             max_w, max_r, full_w, full_r);
    $display("  %0d link losses, %0d into TS_FAILED, %0d writes and %0d reads drained, %0d and %0d answered in TS_FAILED",
             losses, failures, drained_w, drained_r, failed_w, failed_r);
    $display("  at losses: %0d writes owing W, %0d reads part delivered, %0d answers dropped, %0d completed behind an open one, %0d entries popped with the link down",
             lost_owing, lost_partial, lost_answered, holes_at_loss, pops_down);
    $display("  %0d W beats pushed, %0d R beats delivered, AWREADY and ARREADY wrongly low in %0d and %0d stretches of %0d and %0d clocks, of which %0d and %0d with fewer than %0d taken since the oldest open one, %0d errors",
             pushed_beats, delivered_beats, stretches_w, stretches_r, stuck_w_clocks, stuck_r_clocks,
             other_w, other_r, LIMIT - 2, errors);
    if (errors != 0) $fatal(1, "tb_proto_sub %s: %0d errors", test_name, errors);
    $finish;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("clear_delay=%d", clear_delay));
    repeat (10) @(negedge i_clk);
    i_rst_n = 1'b1;
    case (test_name)
      "random": test_random();
      "held": test_held();
      "drain": test_drain();
      "coincide": test_coincide();
      "back_to_back": test_back_to_back();
      "loss_sweep": test_loss_sweep();
      "full_table": test_full_table();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish();
  end

endmodule
