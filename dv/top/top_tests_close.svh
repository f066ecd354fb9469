// B credit exhaustion, a partner that keeps sending new capabilities, and accesses right after each reset

task automatic run_close_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "b_credit_zero": test_b_credit_zero();
    "caps_churn": test_caps_churn();
    "caps_churn_stop": test_caps_churn_stop();
    "reset_first_access": test_reset_first_access();
    default: found = 1'b0;
  endcase
endtask

// B responses that die B has packed for die A and that die A has not yet freed, from the flits on the
// wires. A report of die A's is seen here within 2 link clocks of its launch and reaches die B's packer
// D + 4 link clocks after it, so the report seen D + 2 clocks ago is at least what die B has taken, and
// the count is at most what die B holds: die B's available B credit is its initial credit minus it, or less.
function automatic int b_entries_held(longint unsigned packed_base, int report);
  longint unsigned count = env.phy[0].b_packed - packed_base;
  return mod(int'(count % 256) - report, 256);
endfunction

// Die A's subordinate port holds BREADY low with 64 writes outstanding, and its output stage takes one
// response out of the B buffer, so die B is left one credit once die A's report of it arrives. To use up the
// credit before that report, die B's memory answers the 64 writes while the link retrains, so that die B's
// send queue and B accumulator are full when the link resumes and die B packs all 64 in a burst.
task automatic test_b_credit_zero();
  int writes = MAX_OUTSTANDING + 8;
  int hold_cycles = 20000;
  int settle_cycles = 4000;
  int initial_credit = 64;
  longint unsigned packed_base;
  longint unsigned start_r;
  longint unsigned start_s[DIES];
  longint unsigned start_b;
  longint unsigned zero_cycle = 0;
  int held = 0;
  int most = 0;
  bit watching = 1'b1;
  int reports[$];
  logic [31:0] latency;
  bit link_dropped = 1'b0;
  logic [31:0] retrains[DIES][2];
  logic [31:0] expiries[DIES][2];

  // the receivers count bad flits while the partner retrains
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
  end
  env.mgr[0].max_outstanding = 96;
  env.mgr[0].item.min_beats = 1;
  env.mgr[0].item.max_beats = 4;
  use_random_streams();
  bring_up();
  read_reg(1, RI_LATENCY, latency);

  // 64 writes from die A with B held, their responses kept at die B's memory until all are in
  packed_base = env.phy[0].b_packed;
  start_b = env.sb.count[MC_B][1];
  env.mgr[0].hold_bready = 1'b1;
  env.mem[1].valid_pct = 0;
  env.mgr[0].writes_left = writes;
  expect_within("die A's 64 writes at die B's memory", 100000);
  while (env.mgr[0].accepted_w < MAX_OUTSTANDING || env.mem[1].b_pending.size() < MAX_OUTSTANDING)
    @(posedge link_clk[0]);

  // held responses, counted on every link clock from here on
  repeat (latency[7:0] + 3) reports.push_back(env.phy[1].credit_report[CH_B]);
  fork
    while (watching) begin
      @(posedge link_clk[0]);
      reports.push_back(env.phy[1].credit_report[CH_B]);
      held = b_entries_held(packed_base, reports.pop_front());
      if (held > most) most = held;
      if (held == initial_credit && zero_cycle == 0) zero_cycle = env.link_cycle();
    end
  join_none

  retrain_from(1, "responses answered during the retrain");
  env.mem[1].valid_pct = 100;
  wait_link_up("both dies back in TS_ACTIVE with die B's B responses queued");
  repeat (settle_cycles) @(posedge link_clk[0]);
  watching = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CNT_RETRAIN, retrains[d][0]);
    read_reg(d, RI_CNT_TIMER, expiries[d][0]);
  end
  held = b_entries_held(packed_base, env.phy[1].credit_report[CH_B]);
  $display("%s: %0d writes accepted at die A with BREADY low, %0d B responses held for die A, die B's B credit at least %0d at its lowest and %0d once settled, at link cycle %0d",
           test_name, env.mgr[0].accepted_w, held, initial_credit - most, initial_credit - held, env.link_cycle());
  if (zero_cycle != 0)
    $display("%s: die B's B credit used up at link cycle %0d, D of die B %0d link cycles", test_name, zero_cycle,
             latency[7:0]);
  if (env.mgr[0].accepted_w != MAX_OUTSTANDING)
    fail($sformatf("%s: die A subordinate port expected to hold %0d writes outstanding with BREADY low, seen %0d",
                   test_name, MAX_OUTSTANDING, env.mgr[0].accepted_w));
  if (most > initial_credit)
    fail($sformatf("%s: die B expected to pack at most its %0d B credits ahead of die A's credit reports, seen %0d",
                   test_name, initial_credit, most));
  if (zero_cycle == 0)
    $display("%s: die B's B credit not seen used up from the wires, at least %0d left at its lowest", test_name,
             initial_credit - most);

  // reads, stream and die B's writes
  env.mgr[0].reads_left = 100000;
  env.mgr[1].writes_left = 100000;
  env.mgr[1].reads_left = 100000;
  for (int d = 0; d < DIES; d++) env.src[d].packets_left = 100000;

  // the rest of the traffic keeps moving while B is held
  start_r = env.sb.count[MC_R][1];
  for (int d = 0; d < DIES; d++) start_s[d] = env.sb.count[MC_S][d];
  expect_within("the hold on die A's B channel to end", hold_cycles + 10000);
  for (int i = 0; i < hold_cycles; i++) begin
    @(posedge link_clk[0]);
    if (!env.active[0] || !env.active[1]) link_dropped = 1'b1;
    if (b_entries_held(packed_base, env.phy[1].credit_report[CH_B]) != held)
      fail($sformatf("%s: B responses held for die A expected to stay at %0d while BREADY is low, seen %0d",
                     test_name, held, b_entries_held(packed_base, env.phy[1].credit_report[CH_B])));
  end
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CNT_RETRAIN, retrains[d][1]);
    read_reg(d, RI_CNT_TIMER, expiries[d][1]);
  end
  $display("%s: during the hold of %0d link cycles, R beats B->A %0d, stream beats A->B %0d and B->A %0d, B responses at die A %0d",
           test_name, hold_cycles, env.sb.count[MC_R][1] - start_r, env.sb.count[MC_S][0] - start_s[0],
           env.sb.count[MC_S][1] - start_s[1], env.sb.count[MC_B][1] - start_b);
  for (int d = 0; d < DIES; d++)
    if (link_dropped || retrains[d][1] != retrains[d][0] || expiries[d][1] != expiries[d][0])
      fail($sformatf("%s: die %s expected in TS_ACTIVE with no retrain and no replay timer expiry while B was held, seen active throughout %0b, REG_CNT_RETRAIN +%0d, REG_CNT_TIMER +%0d",
                     test_name, dies[d], !link_dropped, retrains[d][1] - retrains[d][0],
                     expiries[d][1] - expiries[d][0]));
  if (env.sb.count[MC_R][1] == start_r || env.sb.count[MC_S][0] == start_s[0] || env.sb.count[MC_S][1] == start_s[1])
    fail($sformatf("%s: reads and stream expected to flow while B was held, seen R beats B->A +%0d, stream A->B +%0d, B->A +%0d",
                   test_name, env.sb.count[MC_R][1] - start_r, env.sb.count[MC_S][0] - start_s[0],
                   env.sb.count[MC_S][1] - start_s[1]));
  if (env.sb.count[MC_B][1] != start_b)
    fail($sformatf("%s: no B handshake expected at die A with BREADY low, seen %0d", test_name,
                   env.sb.count[MC_B][1] - start_b));

  // release, then every write answered once and in order per ID
  env.mgr[0].hold_bready = 1'b0;
  repeat (1000) @(posedge link_clk[0]);
  stop_traffic();
  drain(400000);
  $display("%s: B responses delivered at die A %0d for %0d writes, die B's B credit back to %0d", test_name,
           env.sb.count[MC_B][1] - start_b, writes,
           initial_credit - b_entries_held(packed_base, env.phy[1].credit_report[CH_B]));
  if (env.sb.count[MC_B][1] - start_b != writes)
    fail($sformatf("%s: one B response at die A expected for each of its %0d writes, seen %0d", test_name, writes,
                   env.sb.count[MC_B][1] - start_b));
endtask

// sideband frames of a forging partner, injected on die A's sideband input

localparam int SB_SETTLE_CLOCKS = 700;
localparam int SB_REPLY_WAIT_CLOCKS = 1500;
localparam int CHURN_MARGIN_CYCLES = 4096;

function automatic logic [SB_CRC_W-1:0] sideband_crc(logic [SB_FRAME_W-1:0] frame);
  logic [SB_CRC_W-1:0] crc = '0;
  for (int i = 0; i < SB_FRAME_W - SB_CRC_W; i++) begin
    logic feedback = crc[SB_CRC_W-1] ^ frame[i];
    crc = {crc[SB_CRC_W-2:0], 1'b0} ^ (feedback ? SB_CRC_POLY : '0);
  end
  return crc;
endfunction

function automatic logic [SB_FRAME_W-1:0] sideband_frame(bit reply, bit seq, logic [SB_CODE_W-1:0] code,
                                                         logic [SB_PAYLOAD_W-1:0] payload);
  logic [SB_FRAME_W-1:0] frame = '0;
  frame[0] = reply;
  frame[1] = seq;
  frame[7:2] = code;
  frame[8+:SB_PAYLOAD_W] = payload;
  frame[SB_FRAME_W-1-:SB_CRC_W] = sideband_crc(frame);
  return frame;
endfunction

function automatic int reply_code(int code);
  case (code)
    SBM_SESSION_QUERY: return SBM_SESSION_INFO;
    SBM_REG_READ: return SBM_REG_RDATA;
    SBM_REG_WRITE: return SBM_REG_WACK;
    default: return code;
  endcase
endfunction

// die A's expected request bit, read from its replies
bit a_expected = 1'b0;

// die B's last request and whether die A has answered it
bit b_last_seq = 1'b1;
bit b_answered = 1'b1;
int b_last_code = -1;
int b_epoch = 0;
realtime b_request_end = 0.0;

// the forged request waiting for its reply, which is kept from die B
bit forge_seq = 1'b0;
bit forge_waiting = 1'b0;
bit forge_answered = 1'b0;
int forge_reply = -1;
bit forge_stop = 1'b0;
bit forge_running = 1'b0;
int unsigned forged_sent = 0;
int unsigned forged_taken = 0;
int unsigned swallowed = 0;

// die A's last request, open until die B's answer to it has passed
bit a_open = 1'b0;
bit a_open_seq = 1'b0;
int a_open_code = -1;
realtime a_open_end = 0.0;

// requests die A sent, with the link cycle each was seen
logic [SB_FRAME_W-1:0] a_requests[$];
longint unsigned a_request_cycles[$];

function automatic bit b_next_seq();
  return b_answered ? !b_last_seq : b_last_seq;
endfunction

task automatic watch_forging();
  fork
    // die A's replies to forged requests get a bad CRC on their way to die B
    forever begin
      @(posedge g_die[1].u_sb.in_clk);
      #1;
      if (g_die[1].u_sb.rises == 11 && forge_waiting && g_die[1].u_sb.shift[0] &&
          g_die[1].u_sb.shift[1] == forge_seq && int'(g_die[1].u_sb.shift[7:2]) == forge_reply)
        g_die[1].u_sb.flip_bit = SB_FRAME_W - 1;
    end
    forever begin
      logic [SB_FRAME_W-1:0] bits;
      @(g_die[1].u_sb.frames);
      bits = g_die[1].u_sb.shift;
      if (!bits[0]) begin
        a_requests.push_back(bits);
        a_request_cycles.push_back(env.link_cycle());
        a_open = 1'b1;
        a_open_seq = bits[1];
        a_open_code = frame_code(bits);
        a_open_end = $realtime;
      end else if (frame_code(bits) == SBM_HELLO) a_expected = 1'b0;
      else if (frame_code(bits) != SBM_SESSION_INFO) begin
        a_expected = !bits[1];
        if (forge_waiting && bits[1] == forge_seq && frame_code(bits) == forge_reply) begin
          forge_answered = 1'b1;
          swallowed++;
        end else if (bits[1] == b_last_seq && frame_code(bits) == reply_code(b_last_code)) b_answered = 1'b1;
      end
    end
    forever begin
      logic [SB_FRAME_W-1:0] bits;
      @(g_die[0].u_sb.frames);
      bits = g_die[0].u_sb.shift;
      if (bits[0]) begin
        if (!g_die[0].u_sb.frame_held && bits[1] == a_open_seq && frame_code(bits) == reply_code(a_open_code))
          a_open = 1'b0;
        continue;
      end
      if (frame_code(bits) == SBM_SESSION_QUERY || frame_code(bits) == SBM_HELLO) begin
        b_last_seq  = 1'b1;
        b_answered  = 1'b1;
        b_last_code = -1;
        continue;
      end
      b_last_seq  = bits[1];
      b_last_code = frame_code(bits);
      b_answered  = 1'b0;
      if (frame_code(bits) == SBM_CAPS) b_epoch = int'(frame_payload(bits)[6:4]);
      if (!g_die[0].u_sb.frame_held) b_request_end = $realtime;
    end
  join_none
endtask

// Die B's requests are held back from here on, while its replies still reach die A. Once the last request
// that got through has had time to be answered, die A's expected bit is known.
task automatic forge_open();
  realtime settle = real'(SB_SETTLE_CLOCKS * SB_PERIOD_PS[1]);
  expect_within("die A's sideband up for the forged frames", 4 * LINKUP_LIMIT);
  while (env.status[0][rd2d_reg_map::field[RF_STATUS_SB_UP]] !== 1'b1) @(posedge sb_clk[1]);
  g_die[0].u_sb.hold_requests = 1'b1;
  do @(posedge sb_clk[1]);
  while ((g_die[0].u_sb.rises != 0 && !g_die[0].u_sb.frame_held) || g_die[1].u_sb.rises != 0 ||
         $realtime - b_request_end < settle);
  forge_seq = a_expected;
  $display("%s: die B's requests held from link cycle %0d, die A expects request bit %0b, die B's next %0b", test_name,
           env.link_cycle(), a_expected, b_next_seq());
endtask

// one forged request, sent again until die A answers it
task automatic forge_request(logic [SB_CODE_W-1:0] code, logic [SB_PAYLOAD_W-1:0] payload);
  logic [SB_FRAME_W-1:0] frame = sideband_frame(1'b0, forge_seq, code, payload);
  forge_reply = reply_code(code);
  forge_answered = 1'b0;
  forge_waiting = 1'b1;
  while (!forge_answered) begin
    int waited = 0;
    // a forged frame on the wire would hold back die B's answer to die A
    while (g_die[1].u_sb.rises != 0 ||
           (a_open && $realtime - a_open_end < real'(SB_SETTLE_CLOCKS * SB_PERIOD_PS[1])))
      @(posedge sb_clk[1]);
    g_die[0].u_sb.inject_queue.push_back(frame);
    forged_sent++;
    while (g_die[0].u_sb.inject_queue.size() != 0 || g_die[0].u_sb.claim) @(posedge sb_clk[1]);
    while (!forge_answered && waited < SB_REPLY_WAIT_CLOCKS) begin
      @(posedge sb_clk[1]);
      waited++;
    end
  end
  forge_waiting = 1'b0;
  forge_seq = !forge_seq;
  if (code == SBM_CAPS) begin
    forged_taken++;
    $display("%s: forged SBM_CAPS %0d epoch %0d rate %0d fresh %0b taken by die A at link cycle %0d, die A in %s",
             test_name, forged_taken, payload[6:4], payload[1:0], payload[3], env.link_cycle(), env.state_text(0));
  end
endtask

// capabilities with a new epoch each time, and no epoch of die A's reported as received
function automatic logic [SB_PAYLOAD_W-1:0] forged_caps(int index);
  int depth[NUM_CH] = '{RXB_DEPTH_AW, RXB_DEPTH_W, RXB_DEPTH_B, RXB_DEPTH_AR, RXB_DEPTH_R, RXB_DEPTH_S};
  logic [SB_PAYLOAD_W-1:0] payload = '0;
  payload[1:0] = 2'(RATE_17G07 - index % 4);
  payload[3] = index[0];
  payload[6:4] = 3'(b_epoch + 4 + index);
  for (int k = 0; k < NUM_CH; k++) payload[11+6*k+:6] = 6'(depth[k] / 4 - 1);
  return payload;
endfunction

task automatic forge_caps_loop(int period_sb, int count);
  forge_running = 1'b1;
  for (int i = 0; (count == 0 || i < count) && !forge_stop; i++) begin
    forge_request(SBM_CAPS, forged_caps(i));
    for (int c = 0; c < period_sb && !forge_stop; c++) @(posedge sb_clk[1]);
  end
  forge_running = 1'b0;
endtask

// A read of REG_ID toggles die A's expected bit when it would not match die B's next request.
task automatic forge_close();
  forge_stop = 1'b1;
  while (forge_running) @(posedge sb_clk[1]);
  if (forge_seq != b_next_seq()) forge_request(SBM_REG_READ, SB_PAYLOAD_W'(rd2d_reg_map::addr[RI_ID]));
  g_die[0].u_sb.hold_requests = 1'b0;
  $display("%s: forging stopped at link cycle %0d, %0d forged SBM_CAPS taken, %0d frames injected, %0d of die B's requests held, %0d replies kept from die B",
           test_name, env.link_cycle(), forged_taken, g_die[0].u_sb.injected, g_die[0].u_sb.held, swallowed);
endtask

// SBM_CAPS requests of die A from index first on, each new epoch counted once
function automatic int caps_attempts(int first, longint unsigned last_cycle);
  int attempts = 0;
  int epoch = -1;
  for (int i = first; i < a_requests.size() && a_request_cycles[i] <= last_cycle; i++) begin
    if (frame_code(a_requests[i]) != SBM_CAPS) continue;
    if (int'(frame_payload(a_requests[i])[6:4]) != epoch) attempts++;
    epoch = int'(frame_payload(a_requests[i])[6:4]);
  end
  return attempts;
endfunction

// a partner that keeps sending new capabilities, from a software retrain until die A is in TS_FAILED
task automatic test_caps_churn();
  int attempts = 3;
  int step_timeout = 256;
  int period_sb = 1500;
  longint unsigned limit = longint'(attempts) * (step_timeout * 64 + CHURN_MARGIN_CYCLES);
  longint unsigned start;
  longint unsigned took;
  int failed_shift = header_value("STATUS_FAILED_SHIFT");
  int first_request;
  int finals = 0;
  int seen_attempts;
  logic [SB_FRAME_W-1:0] fails[$];
  logic [31:0] status;
  logic [31:0] value;

  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
  end
  env.set_backpressure(90, 80);
  use_random_streams();
  watch_forging();
  bring_up();
  watch_ports();
  clear_irqs();
  traffic(300, 300, 300);
  repeat (3000) @(posedge link_clk[0]);
  env.apb[0].write(RI_CFG_TRAIN, (32'(attempts) << header_value("CFG_TRAIN_ATTEMPTS_SHIFT")) |
                   (32'(step_timeout) << header_value("CFG_TRAIN_STEP_TIMEOUT_SHIFT")));
  forge_open();

  stop_traffic();
  first_request = a_requests.size();
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  start = env.link_cycle();
  $display("%s: retrain requested on die A at link cycle %0d", test_name, start);
  fork
    forge_caps_loop(period_sb, 0);
    trace_states();
  join_none
  // The settings were captured at the retrain. Should a forged frame already on the wire reach die A in
  // TS_FAILED and restart it, that training takes the reset values and can complete.
  expect_within("die A to leave TS_ACTIVE after REG_CTRL.RETRAIN", 20000);
  env.wait_not_active(0);
  env.apb[0].write(RI_CFG_TRAIN, header_value("CFG_TRAIN_RESET"));

  // no flit crosses once both dies train, and the churn ends in TS_FAILED, which discards the link-layer state
  expect_within("die B to leave TS_ACTIVE after die A's retrain request", 20000);
  env.wait_not_active(1);
  repeat (2000) @(posedge link_clk[0]);
  env.sb.link_reset();
  expect_within("die A in TS_FAILED under the forged capabilities", limit + 60000);
  while (env.status[0][failed_shift] !== 1'b1 && env.link_cycle() - start < limit + 40000) @(posedge sb_clk[0]);
  forge_stop = 1'b1;
  status = env.status[0];
  took = env.link_cycle() - start;
  for (int i = first_request; i < a_requests.size(); i++)
    $display("%s: die A sent %s at link cycle %0d", test_name, frame_text(a_requests[i]), a_request_cycles[i]);
  $display("%s: die A %s %0d link cycles after the retrain request, %0d forged SBM_CAPS taken, limit %0d (%0d attempts of %0d plus %0d)",
           test_name, status[failed_shift] === 1'b1 ? "in TS_FAILED" : "still training", took, forged_taken,
           limit, attempts, step_timeout * 64, CHURN_MARGIN_CYCLES);
  if (status[failed_shift] !== 1'b1 || took > limit)
    fail($sformatf("%s: die A expected in TS_FAILED within %0d link cycles of the retrain request (%0d attempts of one step timeout, %0d, plus %0d), seen %s after %0d, state %s",
                   test_name, limit, attempts, step_timeout * 64, CHURN_MARGIN_CYCLES,
                   status[failed_shift] === 1'b1 ? "TS_FAILED" : "no TS_FAILED", took, env.state_text(0)));

  if (status[failed_shift] === 1'b1) begin
    expect_within("die A's link-reset completions in TS_FAILED", 40000);
    for (int i = 0; i < 30000 && !(env.mgr[0].idle() && env.src[0].idle()); i++) @(posedge link_clk[0]);
    $display("%s: die A link-loss completions B %0d R beats %0d, manager idle %0b, stream source idle %0b", test_name,
             slverr_b[0], slverr_r[0], env.mgr[0].idle(), env.src[0].idle());
    if (!env.mgr[0].idle() || !env.src[0].idle())
      fail($sformatf("%s: every transfer outstanding at die A expected complete within 30000 link cycles of TS_FAILED, seen %0d writes and %0d reads outstanding, stream source idle %0b",
                     test_name, env.mgr[0].outstanding_w, env.mgr[0].outstanding_r, env.src[0].idle()));
    if (field_value(status, rd2d_reg_map::field[RF_STATUS_STATE], 5) != TS_FAILED)
      fail($sformatf("%s: die A REG_STATUS expected TS_FAILED with FAILED set, seen %08h", test_name, status));
    expect_irq(0, "FAILED");

    // the final SBM_FAIL may wait behind a request still unanswered
    seen_attempts = caps_attempts(first_request, start + took);
    for (int i = 0; i < 30000; i++) begin
      bit sent = 1'b0;
      for (int k = first_request; k < a_requests.size(); k++)
        if (frame_code(a_requests[k]) == SBM_FAIL && a_requests[k][11]) sent = 1'b1;
      if (sent) break;
      @(posedge link_clk[0]);
    end
    for (int i = first_request; i < a_requests.size(); i++)
      if (frame_code(a_requests[i]) == SBM_FAIL && (fails.size() == 0 || fails[$] != a_requests[i]))
        fails.push_back(a_requests[i]);
    foreach (fails[i]) begin
      $display("%s: die A sent %s", test_name, frame_text(fails[i]));
      if (fails[i][11]) finals++;
    end
    $display("%s: die A sent SBM_CAPS for %0d attempts under the forged capabilities", test_name, seen_attempts);
    if (seen_attempts != attempts)
      fail($sformatf("%s: die A expected to make %0d attempts before TS_FAILED, seen SBM_CAPS of %0d", test_name,
                     attempts, seen_attempts));
    if (finals != 1 || fails.size() == 0 || !fails[$][11] || fails[$][10:8] != 3'd0)
      fail($sformatf("%s: die A expected to send one final SBM_FAIL with reason 0 last, seen %0d final of %0d", test_name,
                     finals, fails.size()));
  end

  // the forging stops and software asks die A for a retrain
  forge_close();
  for (int d = 0; d < DIES; d++) env.phy[d].last_data_seq = -1;
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  wait_link_up("both dies in TS_ACTIVE after the forging stopped and a retrain request");
  env.sb.link_up();
  for (int d = 0; d < DIES; d++) read_reg(d, RI_CNT_CRC, crc_at_linkup[d]);
  read_reg(0, RI_CNT_RETRAIN, value);
  $display("%s: link up again at link cycle %0d, die A REG_CNT_RETRAIN %0d", test_name, env.link_cycle(), value);
  traffic(60, 60, 60);
  drain(400000);
endtask

// a few forged capabilities during the first training, then the partner behaves
task automatic test_caps_churn_stop();
  int forged = 3;
  int attempts = 8;
  int period_sb = 1500;
  int timeout_sb = 1024;
  longint unsigned stop;
  longint unsigned lost;
  longint unsigned cycles[DIES];
  logic [31:0] reported[DIES];

  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  use_random_streams();
  env.start();
  watch_forging();
  watch_failed();
  release_with_settings(attempts);
  forge_open();
  forge_caps_loop(period_sb, forged);
  forge_close();
  stop = env.link_cycle();

  // die B's held request goes out again after its sideband timeout and gap
  lost = stop - env.reset_cycle +
      longint'(real'((timeout_sb + SB_GAP_CLOCKS) * SB_PERIOD_PS[1]) / link_period_ps());
  wait_link_up("both dies in TS_ACTIVE after the forged capabilities stopped");
  for (int d = 0; d < DIES; d++) begin
    cycles[d] = env.active_cycle[d] - env.reset_cycle;
    read_reg(d, RI_LINKUP_CYCLES, reported[d]);
    read_reg(d, RI_CNT_CRC, crc_at_linkup[d]);
  end
  $display("%s: link-up from reset, die A %0d and die B %0d link cycles (REG_LINKUP_CYCLES %0d and %0d), forging stopped at %0d, requirement at most %0d plus %0d lost",
           test_name, cycles[0], cycles[1], reported[0], reported[1], stop - env.reset_cycle, LINKUP_LIMIT, lost);
  for (int d = 0; d < DIES; d++)
    if (cycles[d] > LINKUP_LIMIT + lost)
      fail($sformatf("%s: die %s link-up expected within %0d link cycles of reset (%0d plus %0d lost to the forging), seen %0d",
                     test_name, dies[d], LINKUP_LIMIT + lost, LINKUP_LIMIT, lost, cycles[d]));
  if (forged_taken != forged)
    fail($sformatf("%s: %0d forged SBM_CAPS expected taken by die A, seen %0d", test_name, forged, forged_taken));
  for (int d = 0; d < DIES; d++)
    if (failed_seen[d])
      fail($sformatf("%s: die %s expected never in TS_FAILED with %0d attempts allowed, seen it", test_name, dies[d],
                     attempts));
  traffic(60, 60, 60);
  drain(400000);
endtask

// registers mirrored from the link domain, with the sideband's own retransmission count among them
reg_index_e mirrored[] = '{
    RI_STATUS,
    RI_LATENCY,
    RI_CNT_CRC,
    RI_CNT_REPLAY,
    RI_CNT_TIMER,
    RI_CNT_LATE,
    RI_CNT_RETRAIN,
    RI_CNT_SB_RETX,
    RI_CNT_DROP,
    RI_LINKUP_CYCLES
};

// one read of each, back to back, driven by hand from the current sideband edge, lead first
task automatic read_mirrored(int die, string what, output logic [31:0] values[], input int lead = 0);
  int order[$];
  values = new[mirrored.size()];
  order.push_back(lead);
  foreach (mirrored[i]) if (i != lead) order.push_back(i);
  foreach (order[k])
    apb_raw(die, 1'b0, rd2d_reg_map::addr[mirrored[order[k]]], '0, what, values[order[k]], k == order.size() - 1);
endtask

function automatic string mirrored_text(logic [31:0] values[]);
  string text = "";
  foreach (mirrored[i]) text = {text, $sformatf("%s%s %0h", i == 0 ? "" : ", ", mirrored[i].name(), values[i])};
  return text;
endfunction

// write and read offered by die's manager and a stream beat by its source, from the first fabric clock
ax_req_t probe_aw;
ax_req_t probe_ar;
bit probe_on = 1'b0;
bit probe_aw_taken = 1'b0;
bit probe_ar_taken = 1'b0;
longint unsigned probe_aw_cycle;
longint unsigned probe_ar_cycle;
int probe_b = 0;
int probe_b_resp = -1;
int probe_r_bursts = 0;
int probe_r_beats = 0;
int probe_r_resp = -1;
int probe_aw_issued = 0;
int probe_ar_issued = 0;

task automatic watch_probe(int die);
  virtual rd2d_axi_if port = env.mgr[die].vif;
  virtual rd2d_axi_if partner = env.mem[1-die].vif;
  fork
    while (probe_on) begin
      die_edges("fab", die);
      if (port.rst_n !== 1'b1) continue;
      if (!probe_aw_taken && port.awvalid === 1'b1 && port.awready === 1'b1 && port.aw == probe_aw) begin
        probe_aw_taken = 1'b1;
        probe_aw_cycle = env.link_cycle();
      end
      if (!probe_ar_taken && port.arvalid === 1'b1 && port.arready === 1'b1 && port.ar == probe_ar) begin
        probe_ar_taken = 1'b1;
        probe_ar_cycle = env.link_cycle();
      end

      // the first response of the probe's ID after its request is the probe's own, since the port started empty
      if (probe_aw_taken && port.bvalid === 1'b1 && port.bready === 1'b1 && port.b.id == probe_aw.id &&
          probe_b == 0) begin
        probe_b++;
        probe_b_resp = port.b.resp;
      end
      if (probe_ar_taken && port.rvalid === 1'b1 && port.rready === 1'b1 && port.r.id == probe_ar.id &&
          probe_r_bursts == 0) begin
        probe_r_beats++;
        probe_r_resp = port.r.resp;
        if (port.r.last) probe_r_bursts++;
      end
    end
    while (probe_on) begin
      die_edges("fab", 1 - die);
      if (partner.awvalid === 1'b1 && partner.awready === 1'b1 && partner.aw == probe_aw) probe_aw_issued++;
      if (partner.arvalid === 1'b1 && partner.arready === 1'b1 && partner.ar == probe_ar) probe_ar_issued++;
    end
  join_none
endtask

// Accepted before the die was up again, the request must end as a link-reset completion and never reach the
// partner. Accepted after, it crosses once and is answered OKAY. The status poll sees TS_ACTIVE up to a few
// hundred link cycles late, so a request taken in that window may end either way.
function automatic void check_probe(string kind, bit taken, longint unsigned taken_cycle, longint unsigned up_cycle,
                                    int answers, int resp, int issued);
  longint unsigned window = 400;
  bit early = taken && taken_cycle + window < up_cycle;
  bit late = taken && taken_cycle >= up_cycle;
  $display("%s: probe %s taken %0b at link cycle %0d, die up at %0d, answered %0d times with resp %0d, issued at the partner %0d times",
           test_name, kind, taken, taken_cycle, up_cycle, answers, resp, issued);
  if (!taken || answers != 1) begin
    fail($sformatf("%s: probe %s offered in the first fabric clock expected taken and answered once, seen taken %0b and %0d answers",
                   test_name, kind, taken, answers));
    return;
  end
  if (resp == RESP_OKAY && issued != 1)
    fail($sformatf("%s: probe %s answered OKAY expected issued once at the partner, seen %0d times", test_name, kind,
                   issued));
  if (resp == RESP_SLVERR && issued > 1)
    fail($sformatf("%s: probe %s expected issued at most once at the partner, seen %0d times", test_name, kind, issued));
  if (early && (resp != RESP_SLVERR || issued != 0))
    fail($sformatf("%s: probe %s taken at link cycle %0d, before the link was up again at %0d, expected a link-reset completion with nothing issued at the partner, seen resp %0d and %0d issued",
                   test_name, kind, taken_cycle, up_cycle, resp, issued));
  if (late && resp != RESP_OKAY)
    fail($sformatf("%s: probe %s taken at link cycle %0d with the link up since %0d expected answered OKAY, seen resp %0d",
                   test_name, kind, taken_cycle, up_cycle, resp));
endfunction

// SB_UP on both dies after a sideband-domain reset of die, with die's APB held by the test. Each of the
// four session requests is allowed one retransmission timeout and a frame and gap each way.
task automatic wait_sb_up(int die, realtime released);
  int partner = 1 - die;
  int sb_up_shift = rd2d_reg_map::field[RF_STATUS_SB_UP];
  int sb_timeout = field_value(header_value("CFG_SB_RESET"), header_value("CFG_SB_TIMEOUT_SHIFT"), 16);
  int sb_up_limit = 4 * (sb_timeout + 2 * (SB_FRAME_W * SB_OVERSAMPLE + SB_GAP_CLOCKS));
  int waited;
  logic [31:0] value;
  logic [31:0] partner_value;
  do begin
    die_edges("sb", die, 8);
    apb_raw(die, 1'b0, rd2d_reg_map::addr[RI_STATUS], '0, "while the sideband re-initializes", value);
    read_reg(partner, RI_STATUS, partner_value);
    waited = int'(($realtime - released) / SB_PERIOD_PS[die]);
  end while ((value[sb_up_shift] !== 1'b1 || partner_value[sb_up_shift] !== 1'b1) && waited <= sb_up_limit);
  $display("%s: REG_STATUS.SB_UP on dies %s and %s %b and %b, %0d sideband clocks after the last sideband-domain reset",
           test_name, dies[die], dies[partner], value[sb_up_shift], partner_value[sb_up_shift], waited);
  if (value[sb_up_shift] !== 1'b1 || partner_value[sb_up_shift] !== 1'b1)
    fail($sformatf("%s: REG_STATUS.SB_UP expected set on both dies within %0d sideband clocks of the last sideband-domain reset of die %s, seen %08h on die %s and %08h on die %s after %0d",
                   test_name, sb_up_limit, dies[die], value, dies[die], partner_value, dies[partner], waited));
endtask

// each domain reset alone on one die in mid-traffic, with APB reads of status and counters and a fabric request
// from the first clock after it
task automatic test_reset_first_access();
  int die = $urandom_range(1, 0);
  int partner;
  int crc_index = 2;
  int replay_index = 3;
  int retrain_index = 6;
  int retx_index = 7;
  int drop_index = 8;
  int sb_up_shift = rd2d_reg_map::field[RF_STATUS_SB_UP];
  int active_shift = rd2d_reg_map::field[RF_STATUS_ACTIVE];
  logic [31:0] prior[];
  logic [31:0] during[];
  logic [31:0] first[];
  logic [31:0] second[];
  logic [31:0] settled[];
  logic [31:0] value;
  realtime released;

  // +reset_die=0 or 1 names the die in place of the seed's draw
  void'($value$plusargs("reset_die=%d", die));
  partner = 1 - die;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
    env.mgr[d].max_outstanding = 96;
  end
  env.set_backpressure(90, 80);
  env.mgr[die].valid_pct = 100;
  env.src[die].valid_pct = 100;
  env.mgr[die].early_w = 1'b1;
  use_random_streams();
  bring_up();
  watch_ports();
  $display("%s: resets on die %s", test_name, dies[die]);

  // sideband domain, once for each register read first: a flit lost each way in the first reset makes the
  // link-domain counts differ from the values mirrored before it
  traffic(300, 300, 300);
  repeat (3000) @(posedge link_clk[0]);
  env.poll_on = 1'b0;
  grab_apb(die);
  foreach (mirrored[lead]) begin
    die_edges("sb", die);
    read_mirrored(die, "before the sideband-domain reset", prior);
    die_edges("sb", die);
    sb_rst_n[die] <= 1'b0;
    if (lead == 0)
      for (int d = 0; d < DIES; d++) begin
        env.phy_cfg[d].corrupt_kind  = -1;
        env.phy_cfg[d].corrupt_skip  = 0;
        env.phy_cfg[d].corrupt_flits = 1;
      end
    die_edges("sb", die, 2);
    for (int i = 2; i < 20; i++) begin
      if (env.apb[die].vif.pready !== 1'b0)
        fail($sformatf("%s: die %s PREADY expected low in a sideband-domain reset, seen %b", test_name, dies[die],
                       env.apb[die].vif.pready));
      die_edges("sb", die);
    end
    sb_rst_n[die] <= 1'b1;
    released = $realtime;
    read_mirrored(die, "in the first sideband clock after the sideband-domain reset", first, lead);
    read_mirrored(die, "right after the sideband-domain reset", second);
    die_edges("sb", die, 200);
    read_mirrored(die, "200 sideband clocks after the sideband-domain reset", settled);
    $display("%s: sideband-domain reset %0d, %s read first", test_name, lead, mirrored[lead].name());
    $display("%s: before the reset %s", test_name, mirrored_text(prior));
    $display("%s: first reads after it %s", test_name, mirrored_text(first));
    $display("%s: second reads %s", test_name, mirrored_text(second));
    $display("%s: reads 200 sideband clocks later %s", test_name, mirrored_text(settled));
    if (first[lead] != 0)
      fail($sformatf("%s: die %s %s in the first access after a sideband-domain reset expected its reset value 0, seen %0h (%0h before the reset, %0h from the link later)",
                     test_name, dies[die], mirrored[lead].name(), first[lead], prior[lead], settled[lead]));
    foreach (mirrored[i]) begin
      logic [31:0] early[2] = '{first[i], second[i]};
      if (i == retx_index) continue;
      foreach (early[k])
        if (early[k] != 0 && early[k] != settled[i])
          fail($sformatf("%s: die %s %s read %0d after a sideband-domain reset expected 0 until the first status mirror and then the link's value %0h, seen %0h (%0h before the reset)",
                         test_name, dies[die], mirrored[i].name(), k + 1, settled[i], early[k], prior[i]));
    end
    if (first[0][sb_up_shift] === 1'b1 || second[0][sb_up_shift] === 1'b1)
      fail($sformatf("%s: die %s REG_STATUS.SB_UP expected 0 before the sideband has re-initialized, seen %08h and %08h",
                     test_name, dies[die], first[0], second[0]));
    if (lead == 0 && (settled[crc_index] == prior[crc_index] || settled[replay_index] == prior[replay_index]))
      fail($sformatf("%s: die %s REG_CNT_CRC and REG_CNT_REPLAY expected to count the flits lost during the sideband-domain reset, seen %0d to %0d and %0d to %0d",
                     test_name, dies[die], prior[crc_index], settled[crc_index], prior[replay_index],
                     settled[replay_index]));
    if (settled[0][active_shift] !== 1'b1 || settled[retrain_index] != prior[retrain_index])
      fail($sformatf("%s: die %s expected in TS_ACTIVE with no retrain across its sideband-domain reset, seen REG_STATUS %08h, REG_CNT_RETRAIN %0d to %0d",
                     test_name, dies[die], settled[0], prior[retrain_index], settled[retrain_index]));
  end

  // checked only after the last reset, since the resets come closer together than a re-initialization takes
  wait_sb_up(die, released);
  env.apb[die].busy = 1'b0;
  env.poll_on = 1'b1;
  clear_irqs();
  drain(400000);

  // link domain: status and counters read zero from 4 sideband clocks into the reset
  traffic(300, 300, 300);
  repeat (3000) @(posedge link_clk[0]);
  env.poll_on = 1'b0;
  grab_apb(die);
  die_edges("sb", die);
  read_mirrored(die, "before the link-domain reset", prior);
  die_edges("link", die);
  env.sb.link_reset();
  for (int d = 0; d < DIES; d++) env.phy[d].last_data_seq = -1;
  link_rst_n[die] <= 1'b0;
  die_edges("fab", die, 4);
  guard_what[die] = "while the link domain is in reset";
  guard_on[die] = 1'b1;
  die_edges("sb", die, 4);
  read_mirrored(die, "during the link-domain reset", during);
  die_edges("sb", die, 6);
  die_edges("link", die);
  link_rst_n[die] <= 1'b1;
  fork
    begin
      die_edges("fab", die);
      guard_what[die] = "in the first 5 fabric cycles after the link-domain reset";
      check_first_fabric_cycle(die, 1'b0, "link-domain reset");
      die_edges("fab", die, 4);
      guard_on[die] = 1'b0;
    end
    begin
      die_edges("sb", die);
      read_mirrored(die, "in the first sideband clock after the link-domain reset", first);
    end
  join
  die_edges("sb", die, 200);
  read_mirrored(die, "200 sideband clocks after the link-domain reset", settled);
  $display("%s: before the link-domain reset %s", test_name, mirrored_text(prior));
  $display("%s: during it %s", test_name, mirrored_text(during));
  $display("%s: first reads after it %s", test_name, mirrored_text(first));
  $display("%s: reads 200 sideband clocks later %s", test_name, mirrored_text(settled));
  foreach (mirrored[i]) begin
    // SB_UP comes from the sideband domain and is kept through the reset
    logic [31:0] kept = i == 0 ? 32'(1) << sb_up_shift : '0;
    if (i == retx_index) continue;
    if (during[i] != (prior[i] & kept))
      fail($sformatf("%s: die %s %s during the link-domain reset expected %0h, seen %0h (last mirrored %0h)",
                     test_name, dies[die], mirrored[i].name(), prior[i] & kept, during[i], prior[i]));
    if (i >= crc_index && i != drop_index && first[i] != 0)
      fail($sformatf("%s: die %s %s in the first access after the link-domain reset expected 0, seen %0h (last mirrored %0h)",
                     test_name, dies[die], mirrored[i].name(), first[i], prior[i]));
  end
  for (int i = crc_index; i <= retrain_index; i++)
    if (settled[i] != 0)
      fail($sformatf("%s: die %s %s expected cleared by the link-domain reset, seen %0d", test_name, dies[die],
                     mirrored[i].name(), settled[i]));
  if (first[drop_index] > 2 || settled[drop_index] > 2)
    fail($sformatf("%s: die %s REG_CNT_DROP expected cleared by the link-domain reset, with at most the packets open at each stream port since, seen %0d and %0d",
                   test_name, dies[die], first[drop_index], settled[drop_index]));
  if (settled[retx_index] < prior[retx_index])
    fail($sformatf("%s: die %s REG_CNT_SB_RETX expected kept through a link-domain reset, seen %0d to %0d", test_name,
                   dies[die], prior[retx_index], settled[retx_index]));
  env.apb[die].busy = 1'b0;
  env.poll_on = 1'b1;
  expect_within($sformatf("die %s to leave TS_ACTIVE after the link-domain reset of die %s", dies[partner], dies[die]),
                20000);
  env.wait_not_active(partner);
  wait_link_up($sformatf("both dies back in TS_ACTIVE after the link-domain reset of die %s", dies[die]));
  env.sb.link_up();
  drain(600000);

  // fabric domain: a write, a read and a stream beat offered in the first fabric clock after it
  traffic(300, 300, 300);
  repeat (3000) @(posedge link_clk[0]);
  env.poll_on = 1'b0;
  grab_apb(die);
  die_edges("sb", die);
  read_mirrored(die, "before the fabric-domain reset", prior);
  assert_fabric_reset(die);
  // the port starts empty, so a link-reset completion of a request taken after the reset is allowed
  env.sb.loss[die] = 1'b1;
  die_edges("sb", die, 30);
  die_edges("fab", die);
  fab_rst_n[die] <= 1'b1;
  #1;
  env.mgr[die].step();
  env.src[die].step();
  #1;
  probe_aw = env.mgr[die].vif.aw;
  probe_ar = env.mgr[die].vif.ar;
  probe_on = 1'b1;
  watch_probe(die);
  guard_what[die] = "in the first 5 fabric cycles after the fabric-domain reset";
  guard_on[die] = 1'b1;
  fork
    begin
      die_edges("fab", die);
      check_first_fabric_cycle(die, 1'b1, "fabric-domain reset");
      die_edges("fab", die, 4);
      guard_on[die] = 1'b0;
    end
    begin
      die_edges("sb", die);
      read_mirrored(die, "in the first sideband clock after the fabric-domain reset", first);
    end
  join
  $display("%s: before the fabric-domain reset %s", test_name, mirrored_text(prior));
  $display("%s: first reads after it %s", test_name, mirrored_text(first));
  for (int i = crc_index; i < mirrored.size(); i++)
    if (first[i] < prior[i])
      fail($sformatf("%s: die %s %s expected kept through a fabric-domain reset, seen %0d to %0d", test_name,
                     dies[die], mirrored[i].name(), prior[i], first[i]));
  env.apb[die].busy = 1'b0;
  env.poll_on = 1'b1;
  expect_within($sformatf("die %s to leave TS_ACTIVE after the fabric-domain reset of die %s", dies[partner],
                          dies[die]), 20000);
  env.wait_not_active(partner);
  wait_link_up($sformatf("both dies back in TS_ACTIVE after the fabric-domain reset of die %s", dies[die]));
  env.sb.link_up();
  drain(600000);
  probe_on = 1'b0;
  check_probe("write", probe_aw_taken, probe_aw_cycle, env.active_cycle[die], probe_b, probe_b_resp, probe_aw_issued);
  check_probe("read", probe_ar_taken, probe_ar_cycle, env.active_cycle[die], probe_r_bursts, probe_r_resp,
              probe_ar_issued);
  if (probe_r_beats != probe_ar.len + 1)
    fail($sformatf("%s: probe read of %0d beats expected answered with %0d beats, seen %0d", test_name,
                   probe_ar.len + 1, probe_ar.len + 1, probe_r_beats));
  read_reg(die, RI_CNT_RETRAIN, value);
  if (value != prior[retrain_index])
    fail($sformatf("%s: die %s restart after its fabric-domain reset expected not counted as a retrain, REG_CNT_RETRAIN %0d to %0d",
                   test_name, dies[die], prior[retrain_index], value));
endtask
