// restarts of the partner during training, which the die must not count as failed attempts

// last bit of a training request of die A on the wire into die B
task automatic wait_request_sent(logic [SB_CODE_W-1:0] code, int step = -1);
  while (!(g_die[1].u_sb.rises == SB_FRAME_W && !g_die[1].u_sb.shift[0] && frame_code(g_die[1].u_sb.shift) == code &&
           (step < 0 || int'(g_die[1].u_sb.shift[10:8]) == step)) && !failed_seen[0] && !failed_seen[1])
    @(posedge sb_clk[0]);
endtask

// Die A's link domain is reset once die B is at the target step. Die B passes TS_LL_INIT faster than the
// status mirror shows, so for that target die A is reset at the last bit of its SBM_MAP_ECHO on the wire, and
// die B enters TS_LL_INIT with die A in reset.
task automatic reset_a_at(train_state_e target, output string seen, output longint unsigned released);
  if (target == TS_LL_INIT) wait_request_sent(SBM_MAP_ECHO);
  else begin
    while (training_step(env.status[1][rd2d_reg_map::field[RF_STATUS_STATE]+:5]) < training_step(target) &&
           !failed_seen[0] && !failed_seen[1]) begin
      if (env.active[1])
        $fatal(1, "%s: die B expected to pass %s before TS_ACTIVE, seen it active", test_name, target.name());
      @(posedge sb_clk[0]);
    end
  end
  seen = env.state_text(1);
  die_edges("link", 0);
  $display("%s: link-domain reset of die A asserted with die B in %s (target %s), die A in %s, link cycle %0d",
           test_name, seen, target.name(), env.state_text(0), env.link_cycle());
  reset_link_a();
  released = env.link_cycle();
endtask

// die B back before TS_CLK_CAL, in TS_FAILED, or still where it was after the time given
task automatic wait_b_restarted(longint unsigned cycles, output bit restarted);
  longint unsigned start = env.link_cycle();
  restarted = 1'b0;
  while (env.link_cycle() - start < cycles && !failed_seen[1]) begin
    logic [4:0] state = env.status[1][rd2d_reg_map::field[RF_STATUS_STATE]+:5];
    if (state == TS_SB_UP || state == TS_CAPS || state == TS_PHY_RATE) begin
      restarted = 1'b1;
      return;
    end
    @(posedge sb_clk[0]);
  end
endtask

function automatic void expect_no_fail_sent(string when);
  logic [SB_FRAME_W-1:0] requests[$];
  longint unsigned cycles[$];
  for (int d = 0; d < DIES; d++) begin
    if ((d == 0 ? g_die[1].u_sb.sent.size() : g_die[0].u_sb.sent.size()) == 0)
      fail($sformatf("%s: sideband frames of die %s expected kept for the SBM_FAIL check, seen none", test_name,
                     dies[d]));
    fail_requests(d, requests, cycles);
    $display("%s: die %s sent SBM_FAIL: %s", test_name, dies[d], describe_fails(requests, cycles));
    $display("%s: die %s training requests%s", test_name, dies[d], describe_requests(d));
    if (requests.size() != 0)
      fail($sformatf("%s: die %s expected to send no SBM_FAIL %s, seen %0d", test_name, dies[d], when,
                     requests.size()));
  end
endfunction

task automatic expect_failed_clear();
  logic [31:0] status;
  logic [31:0] irq;
  int failed_shift = header_value("STATUS_FAILED_SHIFT");
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_STATUS, status);
    read_reg(d, RI_IRQ_STATUS, irq);
    $display("%s: die %s REG_STATUS %08h, REG_IRQ_STATUS %08h, TS_FAILED seen by the poll %0b", test_name, dies[d],
             status, irq, failed_seen[d]);
    if (failed_seen[d] || status[failed_shift] !== 1'b0 || (irq & header_value("IRQ_FAILED")) != 0)
      fail($sformatf("%s: die %s expected never in TS_FAILED, seen TS_FAILED by the poll %0b, REG_STATUS %08h, REG_IRQ_STATUS %08h",
                     test_name, dies[d], failed_seen[d], status, irq));
  end
endtask

// With ATTEMPTS of 1 on both dies, die A's link domain is reset once die B reaches each target in turn, every
// reset after die B has restarted from the previous one. Both dies must come up within the link-up requirement
// of the last release, with no attempt failed, and then carry traffic.
task automatic test_partner_restarts(train_state_e targets[$]);
  longint unsigned released;
  string seen;

  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) for (int m = 0; m < MODULES; m++) env.mod_cfg[d][m].randomize_lanes();
  use_random_streams();
  g_die[0].u_sb.keep_frames = 1'b1;
  g_die[1].u_sb.keep_frames = 1'b1;
  env.start();
  fork
    stamp_frames();
    trace_states();
  join_none
  watch_failed();
  watch_wires();
  release_with_settings(1);

  foreach (targets[i]) begin
    bit restarted;
    expect_within($sformatf("die B in %s of its training, reset %0d of die A", targets[i].name(), i + 1),
                  2 * LINKUP_LIMIT);
    reset_a_at(targets[i], seen, released);
    if (failed_seen[0] || failed_seen[1]) break;
    if (targets[i] == TS_LL_INIT)
      $display("%s: die A reset at the last bit of its SBM_MAP_ECHO", test_name);
    else if (seen != targets[i].name())
      fail($sformatf("%s: die B expected in %s at reset %0d of die A, seen %s", test_name, targets[i].name(), i + 1,
                     seen));
    if (i == targets.size() - 1) break;

    // the next reset only once die B has taken the new capabilities
    expect_within($sformatf("die B back before TS_CLK_CAL after reset %0d of die A", i + 1), 2 * LINKUP_LIMIT);
    wait_b_restarted(LINKUP_LIMIT, restarted);
    if (!restarted) begin
      fail($sformatf("%s: die B expected back before TS_CLK_CAL within %0d link cycles of reset %0d of die A, seen %s",
                     test_name, LINKUP_LIMIT, i + 1, env.state_text(1)));
      break;
    end
    $display("%s: die B in %s after reset %0d of die A, link cycle %0d", test_name, env.state_text(1), i + 1,
             env.link_cycle());
    check_abandoned();
  end
  finish_restart(released, "die A's last reset");
endtask

// Both dies must come up within the link-up requirement of die A's release, having failed no attempt and with
// nothing of die A's abandoned attempt delivered, and then carry traffic.
task automatic finish_restart(longint unsigned released, string after, bit carry = 1'b1);
  longint unsigned took[DIES];

  // up to three times the requirement, to give the figure when it is missed
  for (int d = 0; d < DIES; d++) env.active_cycle[d] = 0;
  expect_within($sformatf("both dies in TS_ACTIVE, or one in TS_FAILED, after %s", after), 3 * LINKUP_LIMIT + 20000);
  while (!(env.active[0] && env.active[1]) && !failed_seen[0] && !failed_seen[1] &&
         env.link_cycle() - released < 3 * LINKUP_LIMIT)
    @(posedge sb_clk[0]);
  // the other die and the final SBM_FAIL, for the log
  if (failed_seen[0] || failed_seen[1]) begin
    expect_within("the final SBM_FAIL on the wire", 40000);
    for (int i = 0; i < 20000 && !(failed_seen[0] && failed_seen[1]); i++) @(posedge link_clk[0]);
    repeat (10000) @(posedge link_clk[0]);
  end
  for (int d = 0; d < DIES; d++) took[d] = env.active[d] ? env.active_cycle[d] - released : 0;
  $display("%s: after %s, die A %s and die B %s, link-up %0d and %0d link cycles from its release, requirement at most %0d (make test)",
           test_name, after, env.state_text(0), env.state_text(1), took[0], took[1], LINKUP_LIMIT);
  if (!(env.active[0] && env.active[1]))
    fail($sformatf("%s: both dies expected in TS_ACTIVE within %0d link cycles of %s, seen die A in %s and die B in %s after %0d",
                   test_name, LINKUP_LIMIT, after, env.state_text(0), env.state_text(1), env.link_cycle() - released));
  else if (took[0] > LINKUP_LIMIT || took[1] > LINKUP_LIMIT)
    fail($sformatf("%s: link-up expected within %0d link cycles of %s, seen %0d and %0d", test_name, LINKUP_LIMIT,
                   after, took[0], took[1]));

  check_abandoned();
  expect_no_fail_sent("for a restart of the partner");
  expect_failed_clear();
  if (!(env.active[0] && env.active[1]) || !carry) return;

  for (int d = 0; d < DIES; d++) read_reg(d, RI_CNT_CRC, crc_at_linkup[d]);
  traffic(40, 40, 40);
  drain(400000);
endtask

// ATTEMPTS of 2 on die B, with its reset value on die A. Die B's first attempt fails its clock calibration,
// die A restarts in die B's second attempt, and die B's clock calibration fails again. Die B must enter
// TS_FAILED at its second own failure, having sent one SBM_FAIL with reason 2 and then the final one.
task automatic test_partner_restart_count();
  logic [SB_FRAME_W-1:0] requests[$];
  longint unsigned cycles[$];
  longint unsigned released;
  longint unsigned stuck_again;
  string seen;
  bit restarted;
  int failed_shift = header_value("STATUS_FAILED_SHIFT");
  logic [31:0] status;
  logic [31:0] irq;

  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.mem[d].error_pct = 0;
  use_random_streams();
  g_die[0].u_sb.keep_frames = 1'b1;
  g_die[1].u_sb.keep_frames = 1'b1;
  env.phy_cfg[1].track_stuck = 1'b1;
  env.start();
  fork
    stamp_frames();
    trace_states();
  join_none
  watch_failed();
  release_with_settings(2, 1);

  // first own failure of die B
  expect_within("die B's SBM_FAIL for its first clock calibration", 2 * LINKUP_LIMIT);
  do begin
    @(posedge sb_clk[0]);
    fail_requests(1, requests, cycles);
  end while (requests.size() == 0);
  env.phy_cfg[1].track_stuck = 1'b0;
  $display("%s: die B sent SBM_FAIL %s, track lane into die B clean again", test_name,
           describe_fails(requests, cycles));
  if (fail_final(requests[0]) || fail_reason(requests[0]) != 2)
    fail($sformatf("%s: die B first SBM_FAIL expected reason 2 (clock calibration) and not final, seen %s",
                   test_name, describe_fails(requests, cycles)));

  // restart of die A in die B's second attempt
  expect_within("die B back before TS_CLK_CAL after its first failed attempt", 2 * LINKUP_LIMIT);
  wait_b_restarted(LINKUP_LIMIT, restarted);
  if (!restarted) fail($sformatf("%s: die B expected to start its second attempt, seen %s", test_name,
                                 env.state_text(1)));
  expect_within("die B in TS_EYE of its second attempt", 2 * LINKUP_LIMIT);
  reset_a_at(TS_EYE, seen, released);
  expect_within("die B back before TS_CLK_CAL after die A's reset", 2 * LINKUP_LIMIT);
  wait_b_restarted(LINKUP_LIMIT, restarted);
  fail_requests(1, requests, cycles);
  $display("%s: die B in %s after die A's reset, SBM_FAIL sent so far %s", test_name, env.state_text(1),
           describe_fails(requests, cycles));
  if (!restarted || requests.size() != 1) begin
    fail($sformatf("%s: die B expected to restart its attempt on die A's new capabilities with no SBM_FAIL and not in TS_FAILED, seen %s with SBM_FAIL %s",
                   test_name, env.state_text(1), describe_fails(requests, cycles)));
    expect_within("the SBM_FAIL frames on the wire", 20000);
    repeat (10000) @(posedge link_clk[0]);
    fail_requests(1, requests, cycles);
    $display("%s: die B sent SBM_FAIL %s", test_name, describe_fails(requests, cycles));
    return;
  end

  // second own failure of die B
  env.phy_cfg[1].track_stuck = 1'b1;
  stuck_again = env.link_cycle();
  expect_within("die B in TS_FAILED after its second clock calibration", 2 * LINKUP_LIMIT);
  while (!failed_seen[1]) @(posedge sb_clk[0]);
  $display("%s: die B in TS_FAILED at link cycle %0d, track lane into die B stuck again from link cycle %0d",
           test_name, env.link_cycle(), stuck_again);

  // the final SBM_FAIL may still be on the wire when the poll sees TS_FAILED
  expect_within("die B's final SBM_FAIL on the wire", 20000);
  repeat (10000) @(posedge link_clk[0]);
  env.progress_watch = 1'b0;
  fail_requests(1, requests, cycles);
  $display("%s: die B sent SBM_FAIL %s", test_name, describe_fails(requests, cycles));
  $display("%s: die B training requests%s", test_name, describe_requests(1));
  if (requests.size() != 2 || fail_final(requests[0]) || fail_reason(requests[0]) != 2 || !fail_final(requests[1])
      || fail_reason(requests[1]) != 0 || cycles[1] < stuck_again)
    fail($sformatf("%s: die B expected to send SBM_FAIL reason 2 for its first attempt and the final one after its second own failure, seen %s",
                   test_name, describe_fails(requests, cycles)));

  read_reg(1, RI_STATUS, status);
  read_reg(1, RI_IRQ_STATUS, irq);
  $display("%s: die B REG_STATUS %08h, REG_IRQ_STATUS %08h", test_name, status, irq);
  if (field_value(status, rd2d_reg_map::field[RF_STATUS_STATE], 5) != TS_FAILED || status[failed_shift] !== 1'b1 ||
      (irq & header_value("IRQ_FAILED")) == 0)
    fail($sformatf("%s: die B expected in TS_FAILED with REG_STATUS.FAILED and the FAILED cause set, seen REG_STATUS %08h and REG_IRQ_STATUS %08h",
                   test_name, status, irq));
  read_reg(0, RI_STATUS, status);
  $display("%s: die A REG_STATUS %08h", test_name, status);
  if (field_value(status, rd2d_reg_map::field[RF_STATUS_STATE], 5) != TS_FAILED)
    fail($sformatf("%s: die A expected in TS_FAILED after die B's final SBM_FAIL, seen REG_STATUS %08h", test_name,
                   status));
endtask

// sideband frames as a receiver takes them: bits at rising clock edges, and a frame ends after 16 of the
// receiver's sideband clocks without one
typedef struct {
  realtime first;
  realtime last;
  longint unsigned cycle;
  int unsigned bits;
  logic [SB_FRAME_W-1:0] frame;
} wire_frame_t;

localparam int WIRE_A_TX = 0;
localparam int WIRE_B_RX = 1;
localparam int WIRE_B_TX = 2;

// die A's transmit wire, die B's receive wire after the channel's faults, and die B's transmit wire
wire_frame_t wire_log[3][$];

function automatic void wire_rise(int side, logic data, realtime gap);
  int last = wire_log[side].size() - 1;
  if (last < 0 || $realtime - wire_log[side][last].last > gap) begin
    wire_frame_t frame;
    frame.first = $realtime;
    frame.bits = 0;
    frame.frame = '0;
    wire_log[side].push_back(frame);
    last++;
  end
  if (wire_log[side][last].bits < SB_FRAME_W) wire_log[side][last].frame[wire_log[side][last].bits] = data;
  wire_log[side][last].bits++;
  wire_log[side][last].last = $realtime;
  wire_log[side][last].cycle = env.link_cycle();
endfunction

task automatic watch_wires();
  fork
    forever begin
      @(posedge sb_wire_clk[0]);
      wire_rise(WIRE_A_TX, sb_wire_data[0], 16.0 * SB_PERIOD_PS[1]);
    end
    forever begin
      @(posedge sb_rx_clk[1]);
      wire_rise(WIRE_B_RX, sb_rx_data[1], 16.0 * SB_PERIOD_PS[1]);
    end
    forever begin
      @(posedge sb_wire_clk[1]);
      wire_rise(WIRE_B_TX, sb_wire_data[1], 16.0 * SB_PERIOD_PS[0]);
    end
  join_none
endtask

function automatic bit frame_good(wire_frame_t frame);
  return frame.bits == SB_FRAME_W && frame.frame[SB_FRAME_W-1-:SB_CRC_W] == sideband_crc(frame.frame);
endfunction

function automatic bit training_code(int code);
`ifdef RD2D_CRYPTO
  if (code == SBM_CRYPT || code == SBM_CTR) return 1'b1;
`endif
  return code >= SBM_CAPS && code <= SBM_MAP1_ECHO;
endfunction

// epoch of a training message, -1 for one without
function automatic int frame_epoch(logic [SB_FRAME_W-1:0] bits);
  case (frame_code(bits))
    SBM_CAPS: return int'(bits[8+4+:3]);
    SBM_STEP, SBM_MAP, SBM_MAP_ECHO, SBM_FAIL, SBM_MAP1, SBM_MAP1_ECHO: return int'(bits[8+45+:3]);
    default: return -1;
  endcase
endfunction

// The last link-domain reset of die A: the link edge that sampled it, the end of the 4 sideband clocks in
// which the sideband domain may not yet have seen it, and the release.
localparam int RESET_SEEN_SB_CLOCKS = 4;
realtime reset_seen_at = 0;
realtime stale_from = 0;
realtime release_at = 0;
longint unsigned reset_seen_cycle = 0;

// Asserted just after a link edge of die A and held for 20 sideband clocks. The channel into die B takes a
// frame whose last rising edge comes from one bit time before the reset until the sideband domain has seen it
// as cut short by die A, with one clock more for its own count.
task automatic reset_link_a();
  link_rst_n[0] <= 1'b0;
  die_edges("link", 0);
  reset_seen_at = $realtime;
  reset_seen_cycle = env.link_cycle();
  g_die[1].u_sb.cut_from = g_die[1].u_sb.clocks - 4;
  g_die[1].u_sb.cut_until = g_die[1].u_sb.clocks + RESET_SEEN_SB_CLOCKS + 1;
  g_die[1].u_sb.cut_frames = 0;
  die_edges("sb", 0, RESET_SEEN_SB_CLOCKS);
  stale_from = $realtime;
  die_edges("sb", 0, 20 - RESET_SEEN_SB_CLOCKS);
  die_edges("link", 0);
  link_rst_n[0] <= 1'b1;
  release_at = $realtime;
endtask

function automatic string wire_frame_text(wire_frame_t frame);
  return $sformatf("%s at link cycle %0d, %0d link cycles after the reset", frame_text(frame.frame), frame.cycle,
                   frame.cycle - reset_seen_cycle);
endfunction

// From die A's last link-domain reset on, die B's receiver must take no training request of die A until die
// A's new SBM_CAPS, and none of the abandoned epoch after it. Only a frame that was complete before the
// sideband domain can have seen the reset is excused. Die B's replies show which requests it took as new.
function automatic void check_abandoned();
  int epoch = -1;
  int new_caps = -1;
  int voids = 0;
  bit stale[int];
  bit replied = 1'b0;
  logic last_seq;
  int last_code;

  // the abandoned epoch, from die A's last SBM_CAPS before the reset
  for (int i = 0; i < wire_log[WIRE_A_TX].size(); i++) begin
    wire_frame_t frame = wire_log[WIRE_A_TX][i];
    if (frame.first >= reset_seen_at) begin
      if (frame_good(frame) && !frame.frame[0] && frame_code(frame.frame) == SBM_VOID) voids++;
      continue;
    end
    if (frame_good(frame) && !frame.frame[0] && frame_code(frame.frame) == SBM_CAPS) epoch = frame_epoch(frame.frame);
  end

  for (int i = 0; i < wire_log[WIRE_B_RX].size(); i++) begin
    wire_frame_t frame = wire_log[WIRE_B_RX][i];
    int code = frame_code(frame.frame);
    if (frame.last <= stale_from || !frame_good(frame) || frame.frame[0] || !training_code(code)) continue;
    if (new_caps < 0) begin
      if (code == SBM_CAPS && frame.first > release_at && frame_epoch(frame.frame) != epoch) begin
        new_caps = i;
        continue;
      end
    end else if (epoch < 0 || frame_epoch(frame.frame) != epoch) continue;
    stale[i] = 1'b1;
    fail($sformatf("%s: die B's receiver expected no training request of die A's attempt abandoned at its link-domain reset (link cycle %0d), seen %s",
                   test_name, reset_seen_cycle, wire_frame_text(frame)));
  end

  // a reply that differs from the one before answers a request taken as new
  for (int i = 0; i < wire_log[WIRE_B_TX].size(); i++) begin
    wire_frame_t reply = wire_log[WIRE_B_TX][i];
    int code = frame_code(reply.frame);
    bit taken;
    if (!frame_good(reply) || !reply.frame[0] || code == SBM_SESSION_INFO || code == SBM_HELLO) continue;
    taken = !replied || reply.frame[1] != last_seq || code != last_code;
    replied = 1'b1;
    last_seq = reply.frame[1];
    last_code = code;
    if (!taken || reply.first <= stale_from || !training_code(code)) continue;
    for (int j = wire_log[WIRE_B_RX].size() - 1; j >= 0; j--) begin
      wire_frame_t request = wire_log[WIRE_B_RX][j];
      if (request.last >= reply.first || !frame_good(request) || request.frame[0] ||
          request.frame[1] != reply.frame[1] || frame_code(request.frame) != code)
        continue;
      if (stale.exists(j))
        fail($sformatf("%s: die B expected to take no training message of die A's abandoned attempt, seen it answer %s as new at link cycle %0d",
                       test_name, frame_text(request.frame), reply.cycle));
      break;
    end
  end

  $display("%s: after die A's link-domain reset at link cycle %0d (abandoned epoch %0d), die B received %0d training requests of the abandoned attempt, die A sent %0d SBM_VOID and cut %0d frames short, new SBM_CAPS %s",
           test_name, reset_seen_cycle, epoch, stale.num(), voids, g_die[1].u_sb.cut_frames,
           new_caps < 0 ? "not received" : wire_frame_text(wire_log[WIRE_B_RX][new_caps]));
endfunction

// ATTEMPTS as given on both dies, every other setting at its reset value
task automatic start_abandoned(int attempts);
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) for (int m = 0; m < MODULES; m++) env.mod_cfg[d][m].randomize_lanes();
  use_random_streams();
  g_die[0].u_sb.keep_frames = 1'b1;
  g_die[1].u_sb.keep_frames = 1'b1;
  env.start();
  fork
    stamp_frames();
    trace_states();
  join_none
  watch_failed();
  watch_wires();
  release_with_settings(attempts, -1, 1'b1);
endtask

// die A's SBM_STEP 3 request on the wire into die B, once the given number of its bits has gone out
task automatic wait_step3_bits(int unsigned bits);
  do begin
    @(posedge sb_wire_clk[0]);
    #1;
  end while (!(g_die[1].u_sb.rises == bits && !g_die[1].u_sb.shift[0] && frame_code(g_die[1].u_sb.shift) == SBM_STEP &&
               g_die[1].u_sb.shift[10:8] == 3'd3) && !failed_seen[0] && !failed_seen[1]);
endtask

// first link clock of die A's deskew pattern, the only time after the reset that every lane sends its head word
task automatic wait_deskew_pattern();
  int heads;
  do begin
    die_edges("link", 0);
    heads = 0;
    for (int l = 0; l < LANES; l++) if (g_die[0].tx_data[0][l] == rd2d_seed_pkg::LANE_HEAD[l]) heads++;
  end while (!(heads == LANES && training_step(env.status[0][rd2d_reg_map::field[RF_STATUS_STATE]+:5]) >=
               training_step(TS_EYE)) && !failed_seen[0] && !failed_seen[1]);
endtask

typedef enum int {
  ABANDON_LOST,
  ABANDON_CUT,
  ABANDON_HANDED
} abandon_e;

// Die A's link domain is reset around its SBM_STEP 3 in the first training: 11 link clocks after that frame
// ended corrupted, so die B discarded it; while the frame is on the wire; or once die A's deskew pattern has
// started, before the frame.
task automatic test_abandoned_step(abandon_e kind, int attempts);
  longint unsigned released;

  start_abandoned(attempts);
  expect_within("die A's SBM_STEP 3 on the wire, or its deskew pattern", 2 * LINKUP_LIMIT);
  case (kind)
    ABANDON_LOST: begin
      wait_step3_bits(11);
      g_die[1].u_sb.flip_bit = SB_FRAME_W - 1;
      wait_step3_bits(SB_FRAME_W);
      $display("%s: die A's SBM_STEP 3 corrupted on the wire, its last bit at link cycle %0d", test_name,
               env.link_cycle());
      die_edges("link", 0, 11);
    end
    ABANDON_CUT: begin
      wait_step3_bits(24);
      $display("%s: die A's SBM_STEP 3 on the wire, bit 24 at link cycle %0d", test_name, env.link_cycle());
      die_edges("link", 0);
    end
    default: begin
      wait_deskew_pattern();
      $display("%s: die A's deskew pattern from link cycle %0d", test_name, env.link_cycle());
    end
  endcase
  if (failed_seen[0] || failed_seen[1]) fail($sformatf("%s: die A's reset expected in its first attempt, seen TS_FAILED",
                                                       test_name));
  $display("%s: link-domain reset of die A asserted with die A in %s and die B in %s, link cycle %0d", test_name,
           env.state_text(0), env.state_text(1), env.link_cycle());
  reset_link_a();
  released = env.link_cycle();

  if (kind == ABANDON_HANDED)
    for (int i = 0; i < wire_log[WIRE_A_TX].size(); i++) begin
      wire_frame_t frame = wire_log[WIRE_A_TX][i];
      if (frame.first < reset_seen_at && frame.bits > 10 && !frame.frame[0] && frame_code(frame.frame) == SBM_STEP &&
          frame.frame[10:8] == 3'd3)
        fail($sformatf("%s: die A's reset expected before its SBM_STEP 3 started on the wire, seen the frame from link cycle %0d",
                       test_name, frame.cycle));
    end
  finish_restart(released, "die A's reset");
endtask

// With ATTEMPTS of 1, die A's link domain is reset at a random point of a first training of both dies, again
// and again, each time from a reset of both dies' sideband and link domains.
localparam int RANDOM_RESETS = 12;

// A sideband reset cuts short a frame on either wire.
task automatic reset_both_dies();
  env.poll_on = 1'b0;
  die_edges("sb", 0, 40);
  for (int d = 0; d < DIES; d++) begin
    sb_rst_n[d] <= 1'b0;
    link_rst_n[d] <= 1'b0;
  end
  g_die[0].u_sb.cut_from = g_die[0].u_sb.clocks - 4;
  g_die[0].u_sb.cut_until = g_die[0].u_sb.clocks + 4;
  g_die[1].u_sb.cut_from = g_die[1].u_sb.clocks - 4;
  g_die[1].u_sb.cut_until = g_die[1].u_sb.clocks + 4;
  env.forget_sequences();
  for (int d = 0; d < DIES; d++) begin
    env.status[d] = '0;
    env.active[d] = 1'b0;
    for (int m = 0; m < MODULES; m++) env.mod_phy[d][m].crc_check_en = 1'b0;
  end
  for (int side = 0; side < 3; side++) wire_log[side].delete();
endtask

task automatic test_random_restarts();
  longint unsigned released;

  start_abandoned(1);
  for (int round = 0; round < RANDOM_RESETS && !failed_seen[0] && !failed_seen[1]; round++) begin
    longint unsigned point = $urandom_range(56000, 300);
    longint unsigned start;
    if (round > 0) begin
      reset_both_dies();
      release_with_settings(1);
      env.poll_on = 1'b1;
    end
    start = env.link_cycle();
    expect_within($sformatf("reset %0d of die A in its first training", round + 1), point + 1000);
    while (env.link_cycle() - start < point) die_edges("link", 0);
    $display("%s: reset %0d of die A's link domain %0d link cycles into the first training, die A in %s and die B in %s, link cycle %0d",
             test_name, round + 1, point, env.state_text(0), env.state_text(1), env.link_cycle());
    if (env.active[0]) fail($sformatf("%s: die A expected still training at reset %0d, seen TS_ACTIVE", test_name,
                                      round + 1));
    reset_link_a();
    released = env.link_cycle();
    finish_restart(released, $sformatf("reset %0d of die A", round + 1), round == RANDOM_RESETS - 1);
  end
endtask

task automatic run_restart_test(string name, output bit found);
  train_state_e targets[$];
  found = 1'b1;
  case (name)
    "restart_phy_rate": targets = '{TS_PHY_RATE};
    "restart_clk_cal": targets = '{TS_CLK_CAL};
    "restart_deskew": targets = '{TS_DESKEW};
    "restart_agree": targets = '{TS_AGREE};
    "restart_ll_init": targets = '{TS_LL_INIT};
    "restart_marker": targets = '{TS_MARKER};
    "restart_thrice": targets = '{TS_CLK_CAL, TS_EYE, TS_AGREE};
    "restart_count": begin
      test_partner_restart_count();
      return;
    end
    "restart_lost_step3": begin
      test_abandoned_step(ABANDON_LOST, 1);
      return;
    end
    "restart_lost_step3_attempts0": begin
      test_abandoned_step(ABANDON_LOST, 0);
      return;
    end
    "restart_cut_step3": begin
      test_abandoned_step(ABANDON_CUT, 1);
      return;
    end
    "restart_handed_step3": begin
      test_abandoned_step(ABANDON_HANDED, 1);
      return;
    end
    "restart_random": begin
      test_random_restarts();
      return;
    end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test_partner_restarts(targets);
endtask
