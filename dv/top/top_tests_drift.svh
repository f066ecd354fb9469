// drift tracking and the seed sweep

task automatic run_drift_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "drift": test_drift();
    "drift_x32": test_drift_settings(1'b1, -1);
    "drift_hyst_min": test_drift_settings(1'b0, 0);
    "drift_hyst_max": test_drift_settings(1'b0, 255);
    "drift_headroom": test_drift_headroom();
    "sweep_linkup": test_sweep_linkup();
    default: found = 1'b0;
  endcase
endtask

localparam int DRIFT_PERIOD = 10000;
localparam int DRIFT_HEADROOM_STEPS = 896;
localparam int TRACK_LIMIT = 2;
localparam int FAULT_PRINTS = 10;

// code monitor results, per receiving die
int track_worst[DIES] = '{0, 0};
int clock_worst[DIES] = '{0, 0};
string worst_seen[DIES] = '{"", ""};
int crossings_up[DIES] = '{0, 0};
int crossings_down[DIES] = '{0, 0};
longint unsigned code_moves[DIES] = '{0, 0};
int net_moves[DIES] = '{0, 0};
int net_peak[DIES] = '{0, 0};
int code_faults[DIES] = '{0, 0};
string drift_steps[DIES] = '{"", ""};
int drift_target[DIES];

// retrain requests seen on the sideband, per sending die
int retrain_requests[DIES] = '{0, 0};
logic [SB_PAYLOAD_W-1:0] retrain_cause[DIES];

function automatic int signed_step(int code, int previous, int codes);
  return mod(code - previous + codes / 2, codes) - codes / 2;
endfunction

function automatic int magnitude(int value);
  return value < 0 ? -value : value;
endfunction

function automatic void code_fault(int die, string text);
  code_faults[die]++;
  if (code_faults[die] <= FAULT_PRINTS) fail($sformatf("%s: die %s %s", test_name, dies[die], text));
endfunction

// the clock code belongs 32 steps past either data edge of the track pattern
function automatic int clock_error(int die);
  int ideal = int'(env.phy_cfg[die].track_phase) + env.phy[die].drift + DCODES / 2;
  return circ_dist(int'(env.phy[die].vif.ccode), ideal, DCODES);
endfunction

function automatic void check_codes(int die, logic [LANES-1:0][DCODE_W-1:0] previous,
                                    logic [CCODE_W-1:0] clock_previous, bit moved);
  virtual rd2d_phy_if vif = env.phy[die].vif;
  int clock_step = moved ? signed_step(int'(vif.ccode), int'(clock_previous), CCODES) : 0;
  int worst = 0;
  int worst_lane = 0;
  int strays = 0;
  string stray;
  int clock_distance = clock_error(die);

  if (clock_step != 0) begin
    code_moves[die]++;
    net_moves[die] += clock_step;
    if (magnitude(net_moves[die]) > net_peak[die]) net_peak[die] = magnitude(net_moves[die]);
  end
  if (magnitude(clock_step) > 1)
    code_fault(die, $sformatf(
               "clock code expected to move by at most one step, seen %0d to %0d at link cycle %0d",
               clock_previous,
               vif.ccode,
               env.phy[die].cycle
               ));

  for (int l = 0; l < LANES; l++) begin
    int code = int'(vif.dcode[l]);
    int old_code = int'(previous[l]);
    int distance = circ_dist(code, env.phy[die].true_centre(l), DCODES);
    if (moved && signed_step(code, old_code, DCODES) != clock_step) begin
      if (strays == 0) stray = $sformatf("lane %0d from %0d to %0d", l, old_code, code);
      strays++;
    end
    if (moved && old_code == DCODES - 1 && code == 0) crossings_up[die]++;
    if (moved && old_code == 0 && code == DCODES - 1) crossings_down[die]++;
    if (distance > worst) begin
      worst = distance;
      worst_lane = l;
    end
  end

  if (strays != 0)
    code_fault(die, $sformatf(
               "lane codes expected to move with the clock code by %0d at link cycle %0d, seen %0d lanes move otherwise, first %s",
               clock_step,
               env.phy[die].cycle,
               strays,
               stray
               ));
  if (worst > track_worst[die] || clock_distance > clock_worst[die])
    worst_seen[die] = $sformatf(
        "lane %0d at %0d and clock code at %0d steps in link cycle %0d, drift %0d",
        worst_lane,
        worst,
        clock_distance,
        env.phy[die].cycle,
        env.phy[die].drift
    );
  if (worst > track_worst[die]) track_worst[die] = worst;
  if (clock_distance > clock_worst[die]) clock_worst[die] = clock_distance;
  if (worst > TRACK_LIMIT || clock_distance > TRACK_LIMIT)
    code_fault(die, $sformatf(
               "codes expected within %0d steps of the true centre, seen lane %0d at %0d and the clock code at %0d, drift %0d, link cycle %0d",
               TRACK_LIMIT,
               worst_lane,
               worst,
               clock_distance,
               env.phy[die].drift,
               env.phy[die].cycle
               ));
endfunction

// every code move and every drift step in TS_ACTIVE, against the model's true centres
task automatic watch_codes(int die);
  virtual rd2d_phy_if vif = env.phy[die].vif;
  logic [LANES-1:0][DCODE_W-1:0] codes;
  logic [CCODE_W-1:0] clock;
  int drift;
  bit armed = 1'b0;
  bit seen_inactive = 1'b0;
  forever begin
    die_edges("link", die);

    // training sweeps the codes, so the check stops at a calibrate request and resumes in TS_ACTIVE
    if (vif.cal_req === 1'b1) armed = 1'b0;
    if (!armed) begin
      if (!env.active[die]) seen_inactive = 1'b1;
      if (seen_inactive && env.active[die] && vif.cal_req !== 1'b1) begin
        armed = 1'b1;
        seen_inactive = 1'b0;
        net_moves[die] = 0;
        net_peak[die] = 0;
        codes = vif.dcode;
        clock = vif.ccode;
        drift = env.phy[die].drift;
        check_codes(die, codes, clock, 1'b0);
      end
      continue;
    end

    if (vif.dcode === codes && vif.ccode === clock && env.phy[die].drift == drift) continue;
    check_codes(die, codes, clock, vif.dcode !== codes || vif.ccode !== clock);
    codes = vif.dcode;
    clock = vif.ccode;
    drift = env.phy[die].drift;

    // At the headroom the die leaves TS_ACTIVE and stops tracking until it calibrates again.
    // A drift far above the specified rate leaves the frozen codes behind within that gap,
    // so the check stops there and the headroom count is checked by the test.
    if (magnitude(net_moves[die]) >= DRIFT_HEADROOM_STEPS) armed = 1'b0;
  end
endtask

function automatic void note_frame(int sender, logic [SB_FRAME_W-1:0] frame);
  if (frame[0] == 1'b0 && frame[7:2] == SBM_RETRAIN) begin
    retrain_requests[sender]++;
    retrain_cause[sender] = frame[8+:SB_PAYLOAD_W];
    $display("%s: SBM_RETRAIN from die %s, cause %0h, link cycle %0d", test_name, dies[sender], retrain_cause[sender],
             env.link_cycle());
  end
  if (frame[0] == 1'b0 && frame[7:2] == SBM_FAIL)
    $display(
        "%s: SBM_FAIL from die %s, reason %0d, final %0b, link cycle %0d",
        test_name,
        dies[sender],
        frame[8+:3],
        frame[11],
        env.link_cycle()
    );
endfunction

task automatic start_watch();
  fork
    watch_codes(0);
    watch_codes(1);
    forever begin
      @(g_die[1].u_sb.frames);
      note_frame(0, g_die[1].u_sb.shift);
    end
    forever begin
      @(g_die[0].u_sb.frames);
      note_frame(1, g_die[0].u_sb.shift);
    end
  join_none
endtask

// one step per period on each direction, die A's receive direction in sign_a and die B's in the other
task automatic start_drift(int steps, int period, int sign_a);
  for (int d = 0; d < DIES; d++) begin
    int sign = d == 0 ? sign_a : -sign_a;
    drift_target[d] = env.phy[d].drift + sign * steps;
    env.phy_cfg[d].drift_period = period;
    env.phy_cfg[d].drift_sign = sign;
    drift_steps[d] = {drift_steps[d], $sformatf(" %s%0d", sign > 0 ? "+" : "-", steps)};
  end
endtask

task automatic finish_drift();
  int done = 0;
  int left = 0;
  for (int d = 0; d < DIES; d++)
    if (magnitude(drift_target[d] - env.phy[d].drift) > left) left = magnitude(drift_target[d] - env.phy[d].drift);
  expect_within($sformatf("%0d more steps of drift", left), longint'(left + 1) * env.phy_cfg[0].drift_period);
  while (done < DIES) begin
    @(posedge link_clk[0]);
    for (int d = 0; d < DIES; d++)
    if (env.phy_cfg[d].drift_period != 0 && env.phy[d].drift == drift_target[d]) begin
      env.phy_cfg[d].drift_period = 0;
      done++;
    end
  end
endtask

task automatic drift_for(int steps, int period, int sign_a);
  start_drift(steps, period, sign_a);
  finish_drift();
endtask

task automatic saturate();
  for (int d = 0; d < DIES; d++) env.mgr[d].partial_strb_pct = 0;
  traffic(1000000, 1000000, 1000000);
endtask

task automatic stop_and_drain();
  for (int d = 0; d < DIES; d++) begin
    env.mgr[d].writes_left  = 0;
    env.mgr[d].reads_left   = 0;
    env.src[d].packets_left = 0;
  end
  drain(300000);
endtask

// settings are shadowed, so they are taken by a retrain
task automatic retrain_for_settings();
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  expect_within("die A to leave TS_ACTIVE after REG_CTRL.RETRAIN", 20000);
  env.wait_not_active(0);
  expect_within("both dies back in TS_ACTIVE after the retrain", 2 * LINKUP_LIMIT);
  env.wait_active();
  $display("%s: both dies back in TS_ACTIVE with the new settings at link cycle %0d", test_name, env.link_cycle());
  for (int d = 0; d < DIES; d++) read_reg(d, RI_CNT_CRC, crc_at_linkup[d]);
endtask

task automatic report_tracking(int retrains_expected, bit crossings_expected);
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] crc;
    logic [31:0] retrains;
    read_reg(d, RI_CNT_CRC, crc);
    read_reg(d, RI_CNT_RETRAIN, retrains);
    $display(
        "%s: die %s drift%s steps, code moves %0d, lane crossings 63 to 0 %0d and 0 to 63 %0d, worst lane code %0d and clock code %0d steps from the true centre, %0d CRC errors after link-up, requirement within %0d steps and no CRC error (make test)",
        test_name, dies[d], drift_steps[d], code_moves[d], crossings_up[d], crossings_down[d], track_worst[d],
        clock_worst[d], crc - crc_at_linkup[d], TRACK_LIMIT);
    $display("%s: die %s last new worst distance: %s", test_name, dies[d], worst_seen[d]);
    if (code_faults[d] > FAULT_PRINTS)
      $display("%s: die %s %0d further code faults not printed", test_name, dies[d], code_faults[d] - FAULT_PRINTS);
    if (crc != crc_at_linkup[d])
      fail($sformatf(
           "%s: die %s REG_CNT_CRC expected to stay at %0d under drift, seen %0d",
           test_name,
           dies[d],
           crc_at_linkup[d],
           crc
           ));
    if (retrains != retrains_expected)
      fail($sformatf(
           "%s: die %s REG_CNT_RETRAIN expected %0d, seen %0d", test_name, dies[d], retrains_expected, retrains));
    if (code_moves[d] == 0)
      fail($sformatf("%s: die %s codes expected to follow the drift, seen no move", test_name, dies[d]));
    if (crossings_expected && (crossings_up[d] == 0 || crossings_down[d] == 0))
      fail($sformatf(
           "%s: die %s lane codes expected to cross 0/63 both ways, seen %0d up and %0d down",
           test_name,
           dies[d],
           crossings_up[d],
           crossings_down[d]
           ));
  end
endtask

// one step per 10,000 cycles under saturated traffic, 32 steps in opposite signs from reset on, then 32 swapped
task automatic test_drift();
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  use_random_streams();
  start_watch();
  start_drift(32, DRIFT_PERIOD, 1);
  bring_up();
  saturate();
  finish_drift();
  drift_for(32, DRIFT_PERIOD, -1);
  stop_and_drain();
  report_tracking(0, 1'b1);
endtask

// x32 on both directions, or a hysteresis (HYST) when hyst is not negative
task automatic test_drift_settings(bit x32, int hyst);
  logic [31:0] value;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  use_random_streams();
  start_watch();
  bring_up();

  if (x32) begin
    read_reg(0, RI_CFG_LINK, value);
    env.apb[0].write(RI_CFG_LINK, value | (32'h1 << rd2d_reg_map::field[RF_CFG_LINK_FORCE_X32]));
  end
  if (hyst >= 0)
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, RI_CFG_EYE, value);
      value[rd2d_reg_map::field[RF_CFG_EYE_HYST]+:8] = 8'(hyst);
      env.apb[d].write(RI_CFG_EYE, value);
    end
  retrain_for_settings();

  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_STATUS, value);
    if (x32 && (value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2] != WIDTH_X32_LO ||
                value[rd2d_reg_map::field[RF_STATUS_TX_WIDTH]+:2] != WIDTH_X32_LO))
      fail($sformatf(
           "%s: die %s widths expected x32 on lanes 0 to 31 both ways, seen receive %0d transmit %0d",
           test_name,
           dies[d],
           value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2],
           value[rd2d_reg_map::field[RF_STATUS_TX_WIDTH]+:2]
           ));
  end

  saturate();
  drift_for(16, DRIFT_PERIOD, 1);
  stop_and_drain();
  report_tracking(1, 1'b0);
endtask

// drift a hundred times faster into die A until the headroom retrain, with traffic across it
task automatic test_drift_headroom();
  logic [31:0] crc[DIES];
  logic [31:0] retrains[DIES];
  longint unsigned exit_cycle;
  int peak;
  int limit_low = DRIFT_HEADROOM_STEPS - 4;
  int limit_high = DRIFT_HEADROOM_STEPS + 4;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.set_backpressure(90, 80);
  use_random_streams();
  start_watch();
  bring_up();
  saturate();
  crc = crc_at_linkup;

  env.phy_cfg[0].drift_period = 100;
  env.phy_cfg[0].drift_sign = -1;
  expect_within("die A to leave TS_ACTIVE at the drift headroom", 100 * (DRIFT_HEADROOM_STEPS + 64));
  while (env.active[0]) begin
    repeat (1000) @(posedge link_clk[0]);
    if (env.active[0] && env.active[1]) for (int d = 0; d < DIES; d++) read_reg(d, RI_CNT_CRC, crc[d]);
  end
  env.phy_cfg[0].drift_period = 0;
  exit_cycle = env.link_cycle();
  peak = net_peak[0];
  drift_steps[0] = $sformatf(" -%0d", -env.phy[0].drift);

  // the status is polled over APB, so the exit is seen up to a few hundred link cycles late
  $display(
      "%s: die A left TS_ACTIVE at link cycle %0d after %0d steps of drift and a net %0d code moves, headroom %0d steps",
      test_name, exit_cycle, -env.phy[0].drift, peak, DRIFT_HEADROOM_STEPS);
  if (peak < limit_low || peak > limit_high)
    fail($sformatf(
         "%s: die A headroom retrain expected at %0d net code moves (within %0d to %0d as polled), seen %0d",
         test_name,
         DRIFT_HEADROOM_STEPS,
         limit_low,
         limit_high,
         peak
         ));
  for (int d = 0; d < DIES; d++)
    if (crc[d] != crc_at_linkup[d])
      fail($sformatf(
           "%s: die %s REG_CNT_CRC expected to stay at %0d before the retrain, seen %0d",
           test_name,
           dies[d],
           crc_at_linkup[d],
           crc[d]
           ));

  expect_within("both dies back in TS_ACTIVE after the headroom retrain", 2 * LINKUP_LIMIT);
  env.wait_active();
  $display("%s: headroom retrain took %0d link cycles", test_name, env.link_cycle() - exit_cycle);
  repeat (5000) @(posedge link_clk[0]);
  stop_and_drain();

  for (int d = 0; d < DIES; d++) read_reg(d, RI_CNT_RETRAIN, retrains[d]);
  $display("%s: REG_CNT_RETRAIN die A %0d die B %0d, SBM_RETRAIN from die A %0d (cause %0h) and die B %0d", test_name,
           retrains[0], retrains[1], retrain_requests[0], retrain_cause[0], retrain_requests[1]);
  if (retrains[0] != 1) fail($sformatf("%s: die A REG_CNT_RETRAIN expected 1, seen %0d", test_name, retrains[0]));
  if (retrain_requests[0] == 0 || retrain_cause[0] != 48'h8)
    fail($sformatf(
         "%s: SBM_RETRAIN from die A expected with cause 8 (drift headroom), seen %0d requests, cause %0h",
         test_name,
         retrain_requests[0],
         retrain_cause[0]
         ));
  if (retrain_requests[1] != 0)
    fail($sformatf("%s: no SBM_RETRAIN expected from die B, seen %0d", test_name, retrain_requests[1]));
endtask

// link-up of one seeded PHY model per run, for the seed sweep
task automatic test_sweep_linkup();
  int lanes = 0;
  int centred = 0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.phy_cfg[d].corner_skew(int'($urandom_range(LANES - 2, 0)));
  end
  bring_up();

  for (int d = 0; d < DIES; d++)
    for (int l = 0; l < LANES; l++) begin
      logic [31:0] value;
      int code;
      int centre = env.phy[d].true_centre(l);
      read_reg(d, RI_LANE_BASE, value, 4 * l);
      code = int'(value[rd2d_reg_map::field[RF_LANE_CODE]+:DCODE_W]);
      lanes++;
      if (circ_dist(code, centre, DCODES) <= 1) centred++;
      else
        $display(
            "%s: miss die %s lane %0d code %0d centre %0d width %0d window %0d skew %0d",
            test_name,
            dies[d],
            l,
            code,
            centre,
            env.phy_cfg[d].width[l],
            value[rd2d_reg_map::field[RF_LANE_WINDOW]+:EYE_W],
            env.phy_cfg[d].skew[l]
        );
    end
  $display("%s: link-up die A %0d die B %0d link cycles, %0d of %0d lanes within one step of the true centre",
           test_name, env.active_cycle[0] - env.reset_cycle, env.active_cycle[1] - env.reset_cycle, centred, lanes);

  use_random_streams();
  traffic(8, 8, 8);
  drain(100000);
endtask
