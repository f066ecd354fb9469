// restarts of the partner during training, which the die must not count as failed attempts

// last bit of a training request of die A on the wire into die B
task automatic wait_request_sent(logic [SB_CODE_W-1:0] code, int step = -1);
  while (!(g_die[1].u_sb.rises == SB_FRAME_W && !g_die[1].u_sb.shift[0] && frame_code(g_die[1].u_sb.shift) == code &&
           (step < 0 || int'(g_die[1].u_sb.shift[10:8]) == step)) && !failed_seen[0] && !failed_seen[1])
    @(posedge sb_clk[0]);
endtask

// For TS_DESKEW die A is reset once the step number of its SBM_STEP 2 is on the wire, so that die B enters
// TS_DESKEW with die A in reset. A SBM_STEP 3 that die A has already handed to the sideband is still delivered,
// with the epoch that die B holds, and die B then correlates lanes that carry die A's reset PRBS, which fails
// die B's own attempt.
task automatic wait_deskew_entry();
  while (!(g_die[1].u_sb.rises == 12 && !g_die[1].u_sb.shift[0] && frame_code(g_die[1].u_sb.shift) == SBM_STEP &&
           g_die[1].u_sb.shift[10:8] == 3'd2) && !failed_seen[0] && !failed_seen[1])
    @(posedge sb_clk[0]);
endtask

// Die A's link domain is reset once die B is at the target step. Die B passes TS_LL_INIT faster than the
// status mirror shows, so for that target die A is reset at the last bit of its SBM_MAP_ECHO on the wire, and
// die B enters TS_LL_INIT with die A in reset.
task automatic reset_a_at(train_state_e target, output string seen, output longint unsigned released);
  if (target == TS_LL_INIT) wait_request_sent(SBM_MAP_ECHO);
  else if (target == TS_DESKEW) wait_deskew_entry();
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
  link_rst_n[0] <= 1'b0;
  $display("%s: link-domain reset of die A asserted with die B in %s (target %s), die A in %s, link cycle %0d",
           test_name, seen, target.name(), env.state_text(0), env.link_cycle());
  die_edges("sb", 0, 20);
  die_edges("link", 0);
  link_rst_n[0] <= 1'b1;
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
  longint unsigned took[DIES];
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
  release_with_settings(1);

  foreach (targets[i]) begin
    bit restarted;
    expect_within($sformatf("die B in %s of its training, reset %0d of die A", targets[i].name(), i + 1),
                  2 * LINKUP_LIMIT);
    reset_a_at(targets[i], seen, released);
    if (failed_seen[0] || failed_seen[1]) break;
    if (targets[i] == TS_LL_INIT)
      $display("%s: die A reset at the last bit of its SBM_MAP_ECHO", test_name);
    else if (targets[i] == TS_DESKEW)
      $display("%s: die A reset as its SBM_STEP 2 starts on the wire", test_name);
    else if (seen != targets[i].name())
      fail($sformatf("%s: die B expected in %s at reset %0d of die A, seen %s", test_name, targets[i].name(), i + 1,
                     seen));

    // die B must wait in TS_DESKEW for the step that die A lost with its reset
    if (targets[i] == TS_DESKEW) begin
      expect_within("die B in TS_DESKEW after die A's reset", 20000);
      while (env.state_text(1) != "TS_DESKEW" && env.link_cycle() - released < 20000 && !failed_seen[1])
        @(posedge sb_clk[0]);
      $display("%s: die B in %s after die A's reset, link cycle %0d", test_name, env.state_text(1),
               env.link_cycle());
      if (env.state_text(1) != "TS_DESKEW")
        fail($sformatf("%s: die B expected in TS_DESKEW after die A's reset, seen %s", test_name,
                       env.state_text(1)));
    end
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
  end
  for (int d = 0; d < DIES; d++) env.active_cycle[d] = 0;

  // up to three times the requirement, to give the figure when it is missed
  expect_within("both dies in TS_ACTIVE, or one in TS_FAILED, after die A's last reset", 3 * LINKUP_LIMIT + 20000);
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
  $display("%s: after die A's last reset, die A %s and die B %s, link-up %0d and %0d link cycles from its release, requirement at most %0d (make test)",
           test_name, env.state_text(0), env.state_text(1), took[0], took[1], LINKUP_LIMIT);
  if (!(env.active[0] && env.active[1]))
    fail($sformatf("%s: both dies expected in TS_ACTIVE within %0d link cycles of die A's last reset, seen die A in %s and die B in %s after %0d",
                   test_name, LINKUP_LIMIT, env.state_text(0), env.state_text(1), env.link_cycle() - released));
  else if (took[0] > LINKUP_LIMIT || took[1] > LINKUP_LIMIT)
    fail($sformatf("%s: link-up expected within %0d link cycles of die A's last reset, seen %0d and %0d", test_name,
                   LINKUP_LIMIT, took[0], took[1]));

  expect_no_fail_sent("for a restart of the partner");
  expect_failed_clear();
  if (!(env.active[0] && env.active[1])) return;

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
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test_partner_restarts(targets);
endtask
