// deterministic latency

localparam int DET_RETRAINS = 20;
localparam int DET_OFFSET = 64;
localparam int DET_SMALL_OFFSET = 2;
localparam int DET_DWELL = 64;
localparam int DET_SLOT = 768;
localparam int DET_ERROR_ROUNDS = 12;
localparam int DET_ERROR_DRAIN_SLOTS = 40;

// the crypto build raises it to cover the crypto pipelines and the epoch hold
int det_offset = DET_OFFSET;

// fields that the testbench register map does not name
localparam int CFG_LINK_LAT_DET = 3;
localparam int STATUS_OFFSET_SMALL = 9;
localparam int IRQ_OFFSET_SMALL = 3;
localparam int LATENCY_D_W = 8;

// Both fabric clocks are locked to the link clock. 12.8 GT/s has a 2502 ps
// period, so the fabric runs 1876.5 ps on average from halves of 938 and
// 939 ps, which repeat every 3 link clocks.
function automatic void det_lock_fabric(rate_e rate);
  for (int d = 0; d < DIES; d++) begin
    for (int i = 0; i < FAB_HALVES; i++) fab_half_ps[d][i] = rate == RATE_12G8 && i % 4 == 3 ? 939 : 938;
    env.sb.det_fab_ps[d] = rate == RATE_12G8 ? 1876.5 : 1876.0;
  end
endfunction

task automatic det_settings(rate_e rate, int offset, bit x32);
  logic [31:0] value;
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CFG_LINK, value);
    value[rd2d_reg_map::field[RF_CFG_LINK_RATE]+:2] = rate;
    value[CFG_LINK_LAT_DET] = 1'b1;
    value[rd2d_reg_map::field[RF_CFG_LINK_FORCE_X32]] = x32 && d == 0;
    env.apb[d].write(RI_CFG_LINK, value);
    env.apb[d].write(RI_CFG_OFFSET, 32'(offset));
    read_reg(d, RI_CFG_DWELL, value);
    value[15:0] = DET_DWELL;
    env.apb[d].write(RI_CFG_DWELL, value);
  end
endtask

// Deterministic mode at OFFSET 64 and the given rate on a link that is up. Both
// are shadowed settings, so a retrain takes them.
task automatic det_mode(rate_e rate);
  logic [31:0] value;
  det_settings(rate, det_offset, 1'b0);
  retrain_from(0, "deterministic mode");
  wait_link_up("both dies back in TS_ACTIVE in deterministic mode");
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_STATUS, value);
    if (value[rd2d_reg_map::field[RF_STATUS_RATE]+:2] != rate)
      fail($sformatf("%s: die %s rate expected %0d in deterministic mode, seen %0d", test_name, dies[d], rate,
                     value[rd2d_reg_map::field[RF_STATUS_RATE]+:2]));
    if (value[STATUS_OFFSET_SMALL] !== 1'b0)
      fail($sformatf("%s: die %s REG_STATUS.OFFSET_SMALL expected clear at OFFSET %0d, seen %08h", test_name, dies[d],
                     det_offset, value));
  end
endtask

// Skew and eye are drawn again while both dies train, so that no DATA flit
// is hit by the change. dead_lane is killed and live_lane revived in both
// directions.
task automatic det_retrain(rate_e rate, int corner_lane, int dead_lane, int live_lane, output int latency_d[DIES]);
  logic [31:0] value;
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  expect_within("both dies to leave TS_ACTIVE after REG_CTRL.RETRAIN", 20000);
  env.wait_not_active(0);
  env.wait_not_active(1);
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    if (corner_lane >= 0) env.phy_cfg[d].corner_skew(corner_lane);
    if (dead_lane >= 0) env.phy_cfg[d].dead[dead_lane] = 1'b1;
    if (live_lane >= 0) env.phy_cfg[d].dead[live_lane] = 1'b0;
  end
  det_lock_fabric(rate);
  expect_within("both dies back in TS_ACTIVE after the retrain", 2 * LINKUP_LIMIT);
  env.progress_watch = 1'b1;
  env.wait_active();
  env.progress_watch = 1'b0;
  env.sb.det_period_ps = LINK_PERIOD_PS[rate];
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_STATUS, value);
    if (value[rd2d_reg_map::field[RF_STATUS_RATE]+:2] != rate)
      fail($sformatf("%s: die %s rate expected %0d after the retrain, seen %0d", test_name, dies[d], rate,
                     value[rd2d_reg_map::field[RF_STATUS_RATE]+:2]));
    read_reg(d, RI_LATENCY, value);
    latency_d[d] = int'(value[LATENCY_D_W-1:0]);
    env.sb.det_small[d] = env.sb.det_offset[d] < latency_d[d] + 3;
    read_reg(d, RI_STATUS, value);
    if (value[STATUS_OFFSET_SMALL] !== env.sb.det_small[d])
      fail($sformatf("%s: die %s REG_STATUS.OFFSET_SMALL expected %0b with OFFSET %0d and D %0d, seen %0b", test_name,
                     dies[d], env.sb.det_small[d], env.sb.det_offset[d], latency_d[d], value[STATUS_OFFSET_SMALL]));
  end
endtask

// A killed lane must leave the receive map of both dies. At x32 the map
// shows only the half in use, which must be the one without the lane.
task automatic det_check_repair(int lane, bit x32);
  logic [31:0] value;
  for (int d = 0; d < DIES; d++) begin
    if (x32) begin
      width_e expected = lane < HALF_LANES ? WIDTH_X32_HI : WIDTH_X32_LO;
      read_reg(d, RI_STATUS, value);
      if (value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2] != expected)
        fail($sformatf("%s: die %s lane %0d killed at the retrain, expected receive width %0d, seen %0d", test_name,
                       dies[d], lane, expected, value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2]));
      continue;
    end
    read_reg(d, RI_RX_FAIL0, value, 4 * (lane / 32));
    if (value[lane%32] !== 1'b1)
      fail($sformatf("%s: die %s lane %0d killed at the retrain, expected in REG_RX_FAIL%0d, seen %08h", test_name,
                     dies[d], lane, lane / 32, value));
  end
endtask

task automatic det_wait_slot(int die, rate_e rate);
  longint offset = die == 0 ? 0 : link_phase_ps;
  do die_edges("link", die); while ((($time - offset) / LINK_PERIOD_PS[rate]) % DET_SLOT != 0);
endtask

// one stream beat, one write and one read from each die, each handshaken at
// the same point of the multiframe and of the fabric clock
task automatic det_round(rate_e rate, int drain_slots = 4);
  for (int d = 0; d < DIES; d++) env.sb.det_round_base[d] = env.phy[d].launches.size();
  for (int slot = 0; slot < 3 * DIES; slot++) begin
    int die = slot % DIES;
    det_wait_slot(die, rate);
    die_edges("fab_fall", die);
    case (slot / DIES)
      0: env.src[die].packets_left++;
      1: env.mgr[die].writes_left++;
      default: env.mgr[die].reads_left++;
    endcase
  end
  drain(drain_slots * DET_SLOT);
endtask

function automatic string det_list(const ref real values[$]);
  string text = "";
  foreach (values[i]) text = {text, $sformatf("%s%.2f", i == 0 ? "" : " ", values[i])};
  return text;
endfunction

function automatic void det_clear();
  for (int d = 0; d < DIES; d++) begin
    env.sb.det_latency[d].delete();
    env.sb.det_release[d].delete();
  end
endfunction

// REG_CNT_LATE of each receiving die against the flits the model saw accepted late
task automatic det_check_late(string phase, logic [31:0] start_late[DIES], longint unsigned start_model[DIES]);
  // a late flit reaches REG_CNT_LATE 16 sideband clocks plus 18 link clocks after its commit cycle
  for (int d = 0; d < DIES; d++) begin
    die_edges("link", d, 18);
    die_edges("sb", d, 16);
  end
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] value;
    longint unsigned expected;
    env.sb.det_scan(d);
    expected = env.sb.det_late[d] - start_model[d];
    read_reg(d, RI_CNT_LATE, value);
    $display("%s: %s %s late flits %0d (REG_CNT_LATE), model %0d", test_name, phase, route[1-d], value - start_late[d],
             expected);
    if (longint'(value - start_late[d]) != longint'(expected))
      fail($sformatf("%s: %s die %s REG_CNT_LATE expected to rise by %0d, seen %0d", test_name, phase, dies[d],
                     expected, value - start_late[d]));
  end
endtask

task automatic det_setup();
  rd2d_random_workload workload;
  for (int d = 0; d < DIES; d++) begin
    workload = new(d);
    workload.min_beats = 1;
    workload.max_beats = 1;
    env.src[d].workload = workload;
    env.mgr[d].item.min_beats = 1;
    env.mgr[d].item.max_beats = 1;
    env.mem[d].error_pct = 0;
    env.phy_cfg[d].randomize_lanes();
  end
  env.sb.det_phase_ps = int'(link_phase_ps);
  // the receiver counts bad flits while its partner trains
  expect_clean = 1'b0;
  bring_up(1'b0);
endtask

// retrains at one rate, each followed by one round; every round's latencies
// must equal those of the first round at this rate
task automatic test_det_latency(rate_e rate, bit x32, bit errors);
  real reference[DIES][$];
  int latency_d[DIES];
  int d_low = 255;
  int d_high = 0;
  int identical = 0;
  int rounds = 0;
  logic [31:0] start_late[DIES];
  longint unsigned start_model[DIES];
  real release_low[DIES];
  real release_high[DIES];

  det_setup();
  for (int d = 0; d < DIES; d++) begin
    env.sb.det_offset[d] = det_offset;
    release_low[d]  = 1.0e9;
    release_high[d] = -1.0e9;
  end
  det_settings(rate, det_offset, x32);
  for (int d = 0; d < DIES; d++) begin
    env.phy[d].launch_log = 1'b1;
    read_reg(d, RI_CNT_LATE, start_late[d]);
    start_model[d] = 0;
  end

  for (int retrain = 0; retrain < DET_RETRAINS; retrain++) begin
    bit same = 1'b1;
    int corner = retrain == 3 ? 16 : -1;
    int dead = retrain == 7 || retrain == 14 ? 20 + retrain : -1;
    // at x32 a second dead lane in the other half would leave no clean half, so the first one comes back
    int live = x32 && retrain == 14 ? 27 : -1;
    det_retrain(rate, corner, dead, live, latency_d);
    if (dead >= 0) det_check_repair(dead, x32);
    env.sb.det_on = 1'b1;
    for (int d = 0; d < DIES; d++) begin
      if (latency_d[d] < d_low) d_low = latency_d[d];
      if (latency_d[d] > d_high) d_high = latency_d[d];
    end
    det_clear();
    det_round(rate);
    rounds++;
    for (int d = 0; d < DIES; d++) begin
      for (int i = 0; i < env.sb.det_release[d].size(); i++) begin
        if (env.sb.det_release[d][i] < 0.0) continue;
        if (env.sb.det_release[d][i] < release_low[d]) release_low[d] = env.sb.det_release[d][i];
        if (env.sb.det_release[d][i] > release_high[d]) release_high[d] = env.sb.det_release[d][i];
      end
      if (retrain == 0) reference[d] = env.sb.det_latency[d];
      else if (env.sb.det_latency[d].size() != reference[d].size()) same = 1'b0;
      else for (int i = 0; i < reference[d].size(); i++) if (env.sb.det_latency[d][i] - reference[d][i] > 0.001 ||
                                         reference[d][i] - env.sb.det_latency[d][i] > 0.001) same = 1'b0;
      if (!same)
        $display("%s: retrain %0d %s latencies %s, first round %s", test_name, retrain, route[d],
                 det_list(env.sb.det_latency[d]), det_list(reference[d]));
    end
    if (same) identical++;
  end
  env.sb.det_on = 1'b0;

  $display("%s: D from %0d to %0d link clocks over %0d retrains, OFFSET %0d", test_name, d_low, d_high,
           DET_RETRAINS, det_offset);
  for (int d = 0; d < DIES; d++) begin
    $display(
        "%s: %s fabric-to-fabric latency %s fabric clocks (stream, requests, responses in delivery order), %0d of %0d rounds identical, requirement all (make test)",
        test_name, route[d], det_list(reference[d]), identical, rounds);
    if (env.sb.det_checked[d] != 0)
      $display("%s: %s delivery after the visible cycle plus one link clock %.2f to %.2f fabric clocks over %0d transfers, allowed 2.00 to 4.00",
               test_name, route[d], release_low[d], release_high[d], env.sb.det_checked[d]);
  end
  if (identical != rounds)
    fail($sformatf("%s: fabric-to-fabric latency expected identical in every round, %0d of %0d rounds differ",
                   test_name, rounds - identical, rounds));
  det_check_late("retrains", start_late, start_model);

  if (!errors) return;

  // flit errors on DATA and REPLAY flits: replayed flits are late and left out
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CNT_LATE, start_late[d]);
    env.sb.det_scan(d);
    start_model[d] = env.sb.det_late[d];
    env.phy_cfg[d].tag_error_rate = 0.2;
    env.phy[d].tag_threshold = rate_threshold(0.2);
  end
  env.sb.det_on = 1'b1;
  // a lost replay is recovered only by the replay timer
  for (int i = 0; i < DET_ERROR_ROUNDS; i++) begin
    det_clear();
    det_round(rate, DET_ERROR_DRAIN_SLOTS);
  end
  env.sb.det_on = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].tag_error_rate = 0.0;
    env.phy[d].tag_threshold = 0;
  end
  repeat (2000) @(posedge link_clk[0]);
  for (int d = 0; d < DIES; d++)
    $display("%s: flit errors %s transfers in replayed flits %0d, on time %0d", test_name, route[d],
             env.sb.det_replayed[d], env.sb.det_checked[d]);
  if (env.sb.det_replayed[0] + env.sb.det_replayed[1] == 0)
    fail($sformatf("%s: flit errors expected to send some transfers in replayed flits, seen none", test_name));
  det_check_late("flit errors", start_late, start_model);
endtask

// OFFSET below D + 3 is flagged, every flit is late and traffic still flows
task automatic test_det_offset_small();
  int latency_d[DIES];
  logic [31:0] start_late[DIES];
  longint unsigned start_model[DIES];
  logic [31:0] value;

  det_setup();
  for (int d = 0; d < DIES; d++) env.sb.det_offset[d] = DET_SMALL_OFFSET;
  det_settings(RATE_17G07, DET_SMALL_OFFSET, 1'b0);
  for (int d = 0; d < DIES; d++) begin
    env.apb[d].write(RI_IRQ_STATUS, 32'hFFFF_FFFF);
    env.phy[d].launch_log = 1'b1;
    read_reg(d, RI_CNT_LATE, start_late[d]);
    start_model[d] = 0;
  end
  det_retrain(RATE_17G07, -1, -1, -1, latency_d);
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_IRQ_STATUS, value);
    if (value[IRQ_OFFSET_SMALL] !== 1'b1)
      fail($sformatf("%s: die %s OFFSET_SMALL interrupt cause expected with OFFSET %0d and D %0d, seen REG_IRQ_STATUS %08h",
                     test_name, dies[d], DET_SMALL_OFFSET, latency_d[d], value));
  end
  env.sb.det_on = 1'b1;
  for (int i = 0; i < 4; i++) begin
    det_clear();
    det_round(RATE_17G07);
    det_check_late($sformatf("OFFSET too small, round %0d", i), start_late, start_model);
    for (int d = 0; d < DIES; d++) begin
      string text = "";
      for (int f = env.sb.det_round_base[d]; f < env.phy[d].launches.size(); f++)
        text = {text, $sformatf(" seq %0d at link cycle %0d;", env.phy[d].launches[f].seq,
                                longint'(env.phy[d].launches[f].at) / LINK_PERIOD_PS[RATE_17G07])};
      $display("%s: round %0d flits %s:%s", test_name, i, route[1-d], text);
    end
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, RI_CNT_LATE, start_late[d]);
      start_model[d] = env.sb.det_late[d];
    end
  end
  env.sb.det_on = 1'b0;
  for (int d = 0; d < DIES; d++)
    if (!env.active[d]) fail($sformatf("%s: die %s expected to stay in TS_ACTIVE with OFFSET too small", test_name, dies[d]));
endtask

// link-domain reset of die A in mid-traffic, with a checked round before and after it
task automatic test_det_link_reset();
  int die = 0;
  int partner = 1;
  int latency_d[DIES];
  real reference[DIES][$];
  longint unsigned completed;
  longint unsigned checked[DIES];
  logic [31:0] value;

  det_setup();
  for (int d = 0; d < DIES; d++) env.sb.det_offset[d] = DET_OFFSET;
  det_settings(RATE_17G07, DET_OFFSET, 1'b0);
  for (int d = 0; d < DIES; d++) env.phy[d].launch_log = 1'b1;
  det_retrain(RATE_17G07, -1, -1, -1, latency_d);
  env.sb.det_on = 1'b1;
  det_clear();
  det_round(RATE_17G07);
  env.sb.det_on = 1'b0;
  for (int d = 0; d < DIES; d++) reference[d] = env.sb.det_latency[d];

  // reset in mid-traffic
  env.set_backpressure(90, 80);
  expect_within("traffic running up to the link-domain reset", 20000);
  traffic(2000, 2000, 2000);
  repeat (3000) @(posedge link_clk[0]);
  die_edges("link", die);
  env.sb.link_reset();
  for (int d = 0; d < DIES; d++) env.phy[d].last_data_seq = -1;
  link_rst_n[die] <= 1'b0;
  $display("%s: link-domain reset of die %s asserted at %0t, link cycle %0d", test_name, dies[die], $time,
           env.link_cycle());
  die_edges("sb", die, 20);
  die_edges("link", die);
  link_rst_n[die] <= 1'b1;
  $display("%s: link-domain reset of die %s released at %0t", test_name, dies[die], $time);
  expect_within($sformatf("die %s to leave TS_ACTIVE after the link-domain reset of die %s", dies[partner], dies[die]),
                20000);
  env.wait_not_active(partner);
  wait_link_up($sformatf("both dies back in TS_ACTIVE after the link-domain reset of die %s", dies[die]));
  env.sb.link_up();

  // sequence numbers restart with the new link layer
  for (int d = 0; d < DIES; d++) begin
    env.sb.det_scan(d);
    env.sb.det_expected[d] = -1;
  end

  completed = 0;
  for (int d = 0; d < DIES; d++) completed += env.sb.completions[MC_B][d] + env.sb.completions[MC_R][d];
  $display("%s: link-reset completions B %0d and %0d, R beats %0d and %0d (from die A, from die B)", test_name,
           env.sb.completions[MC_B][0], env.sb.completions[MC_B][1], env.sb.completions[MC_R][0],
           env.sb.completions[MC_R][1]);
  if (completed == 0)
    fail($sformatf("%s: no write or read outstanding at the link-domain reset, so no completion was checked",
                   test_name));

  // settings kept in the sideband domain
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CFG_LINK, value);
    if (value[CFG_LINK_LAT_DET] !== 1'b1)
      fail($sformatf("%s: die %s REG_CFG_LINK.LAT_DET expected kept over the link-domain reset, seen %08h",
                     test_name, dies[d], value));
    read_reg(d, RI_CFG_OFFSET, value);
    if (value != DET_OFFSET)
      fail($sformatf("%s: die %s REG_CFG_OFFSET expected %0d kept over the link-domain reset, seen %0d", test_name,
                     dies[d], DET_OFFSET, value));
    read_reg(d, RI_LATENCY, value);
    latency_d[d] = int'(value[LATENCY_D_W-1:0]);
    env.sb.det_small[d] = env.sb.det_offset[d] < latency_d[d] + 3;
    read_reg(d, RI_STATUS, value);
    if (value[STATUS_OFFSET_SMALL] !== env.sb.det_small[d])
      fail($sformatf("%s: die %s REG_STATUS.OFFSET_SMALL expected %0b with OFFSET %0d and D %0d, seen %0b", test_name,
                     dies[d], env.sb.det_small[d], env.sb.det_offset[d], latency_d[d], value[STATUS_OFFSET_SMALL]));
  end

  // The checked round needs every ready held high, because the window
  // assumes the fabric takes an entry at the first edge it can.
  env.set_backpressure(100, 100);
  drain(600000);

  // round after the link comes back
  for (int d = 0; d < DIES; d++) checked[d] = env.sb.det_checked[d];
  env.sb.det_on = 1'b1;
  det_clear();
  det_round(RATE_17G07);
  env.sb.det_on = 1'b0;
  // a metastable sample may add one fabric clock at each of the two crossings
  for (int d = 0; d < DIES; d++) begin
    bit close = env.sb.det_latency[d].size() == reference[d].size();
    for (int i = 0; close && i < reference[d].size(); i++)
      if (env.sb.det_latency[d][i] - reference[d][i] > 2.001 || reference[d][i] - env.sb.det_latency[d][i] > 2.001)
        close = 1'b0;
    $display("%s: %s fabric-to-fabric latency %s fabric clocks after the link-domain reset, %s before it",
             test_name, route[d], det_list(env.sb.det_latency[d]), det_list(reference[d]));
    if (!close)
      fail($sformatf("%s: %s fabric-to-fabric latency expected within 2 fabric clocks of the round before the link-domain reset",
                     test_name, route[d]));
    if (env.sb.det_checked[d] == checked[d])
      fail($sformatf("%s: %s no transfer checked against its commit cycle", test_name, route[d]));
  end
endtask

task automatic run_det_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "det_latency_4g27": test_det_latency(RATE_4G27, 1'b0, 1'b0);
    "det_latency_8g53": test_det_latency(RATE_8G53, 1'b0, 1'b0);
    "det_latency_12g8": test_det_latency(RATE_12G8, 1'b0, 1'b0);
    "det_latency_17g07": test_det_latency(RATE_17G07, 1'b0, 1'b1);
    "det_latency_x32": test_det_latency(RATE_17G07, 1'b1, 1'b0);
    "det_offset_small": test_det_offset_small();
    "det_link_reset": test_det_link_reset();
    default: found = 1'b0;
  endcase
endtask
