// link-domain reset of one die during the first training

// position of a training state in the order of the steps, -1 outside TS_PHY_RATE to TS_MARKER
function automatic int training_step(logic [4:0] state);
  case (state)
    TS_PHY_RATE: return 0;
    TS_CLK_CAL: return 1;
    TS_EYE: return 2;
    TS_DESKEW: return 3;
    TS_REPAIR: return 4;
    TS_AGREE: return 5;
    TS_LL_INIT: return 6;
    TS_MARKER: return 7;
    default: return -1;
  endcase
endfunction

// Link-domain reset of die A while die B is at a given step of the first training after reset. The
// link must come up within the link-up requirement of the reset's release, with no attempt failed.
task automatic test_train_reset(train_state_e target, int attempts);
  longint unsigned released;
  longint unsigned took[DIES];
  logic [SB_FRAME_W-1:0] requests[$];
  longint unsigned cycles[$];
  string seen;
  int failed_shift = header_value("STATUS_FAILED_SHIFT");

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
  if (attempts > 0) release_with_settings(attempts);
  else release_resets();

  // die B at the step, or the first later one that a status read shows
  expect_within($sformatf("die B in %s of its first training", target.name()), 2 * LINKUP_LIMIT);
  while (!(training_step(env.status[1][rd2d_reg_map::field[RF_STATUS_STATE]+:5]) >= training_step(target))) begin
    if (env.active[1]) $fatal(1, "%s: die B expected to pass %s before TS_ACTIVE, seen it active", test_name,
                              target.name());
    @(posedge sb_clk[0]);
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
  for (int d = 0; d < DIES; d++) env.active_cycle[d] = 0;

  // up to three times the requirement, to give the figure when it is missed
  expect_within("both dies in TS_ACTIVE, or one in TS_FAILED, after die A's reset", 3 * LINKUP_LIMIT + 20000);
  while (!(env.active[0] && env.active[1]) && !failed_seen[0] && !failed_seen[1] &&
         env.link_cycle() - released < 3 * LINKUP_LIMIT)
    @(posedge sb_clk[0]);
  // the other die and the final SBM_FAIL, for the log
  for (int i = 0; i < 20000 && (failed_seen[0] || failed_seen[1]) && !(failed_seen[0] && failed_seen[1]); i++)
    @(posedge link_clk[0]);
  for (int d = 0; d < DIES; d++) took[d] = env.active[d] ? env.active_cycle[d] - released : 0;
  $display("%s: after die A's reset, die A %s and die B %s, link-up %0d and %0d link cycles from its release, requirement at most %0d (make test)",
           test_name, env.state_text(0), env.state_text(1), took[0], took[1], LINKUP_LIMIT);
  if (!(env.active[0] && env.active[1]))
    fail($sformatf("%s: both dies expected in TS_ACTIVE within %0d link cycles of die A's reset, seen die A in %s and die B in %s after %0d",
                   test_name, LINKUP_LIMIT, env.state_text(0), env.state_text(1), env.link_cycle() - released));
  else if (took[0] > LINKUP_LIMIT || took[1] > LINKUP_LIMIT)
    fail($sformatf("%s: link-up expected within %0d link cycles of die A's reset, seen %0d and %0d", test_name,
                   LINKUP_LIMIT, took[0], took[1]));

  // a failed attempt sends SBM_FAIL, with its reason or as the final one
  for (int d = 0; d < DIES; d++) begin
    if ((d == 0 ? g_die[1].u_sb.sent.size() : g_die[0].u_sb.sent.size()) == 0)
      fail($sformatf("%s: sideband frames of die %s expected kept for the SBM_FAIL check, seen none", test_name,
                     dies[d]));
    fail_requests(d, requests, cycles);
    $display("%s: die %s sent SBM_FAIL: %s", test_name, dies[d], describe_fails(requests, cycles));
    if (requests.size() != 0 || failed_seen[d])
      fail($sformatf("%s: die %s expected to fail no attempt, seen %0d SBM_FAIL sent%s", test_name, dies[d],
                     requests.size(), failed_seen[d] ? " and TS_FAILED" : ""));
  end
  if (!(env.active[0] && env.active[1])) return;

  for (int d = 0; d < DIES; d++) read_reg(d, RI_CNT_CRC, crc_at_linkup[d]);
  traffic(40, 40, 40);
  drain(400000);
endtask

task automatic run_train_reset_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "train_reset_phy_rate": test_train_reset(TS_PHY_RATE, 0);
    "train_reset_eye": test_train_reset(TS_EYE, 0);
    "train_reset_agree": test_train_reset(TS_AGREE, 0);
    "train_reset_marker": test_train_reset(TS_MARKER, 0);
    "train_reset_attempts1": test_train_reset(TS_EYE, 1);
    default: found = 1'b0;
  endcase
endtask
