// bonded build: link-up, traffic, placement of the stacks and corner cases

task automatic run_bond_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "bond_linkup": test_bond_linkup();
    "bond_rates": test_bond_rates();
    "bond_traffic": test_bond_traffic();
    "bond_flit_errors": test_bond_flit_errors();
    "bond_retrain": test_bond_retrain();
    "bond_skew": test_bond_skew();
    "bond_dead_m0": test_bond_dead(0);
    "bond_dead_m1": test_bond_dead(1);
    "bond_x32_x64": test_bond_x32_x64();
    "bond_shared_x32": test_bond_shared_x32();
    "bond_d_unequal": test_bond_d_unequal();
    "bond_stack_errors": test_bond_stack_errors(1'b0, 1'b0);
    "bond_stack_errors_det": test_bond_stack_errors(1'b1, 1'b0);
    "bond_stack_errors_shared": test_bond_stack_errors(1'b1, 1'b1);
    "bond_module_drop": test_bond_module_drop();
    "bond_link_reset": test_bond_reset(1'b0);
    "bond_partner_reset": test_bond_reset(1'b1);
    "bond_sideband_loss": test_bond_sideband_loss();
    "bond_drift": test_bond_drift();
    "bond_regs": test_bond_regs();
    "bond_regs_x64": test_bond_regs_x64();
    "bond_other_build": test_bond_other_build();
    default: found = 1'b0;
  endcase
endtask

localparam int BOND_DRIFT_PERIOD = 10000;
localparam int BOND_DRIFT_STEPS = 32;
localparam int BOND_TRACK_LIMIT = 2;
localparam int BOND_FAULT_PRINTS = 10;
localparam int BOND_STATUS_FAILED = 6;
localparam int BOND_CFG_LINK_LAT_DET = 3;
localparam int BOND_CTRL_CNT_CLEAR = 1;

function automatic void bond_only();
  if (DIE_MODULES[0] != 2 || DIE_MODULES[1] != 2)
    $fatal(1, "%s: the bonded build of both dies expected (dv/top/tb_top_x128.f), seen modules %0d and %0d", test_name,
           DIE_MODULES[0], DIE_MODULES[1]);
endfunction

function automatic string place_text(place_e place);
  return place == PLACE_SPLIT ? "split" : place == PLACE_M0 ? "both on module 0" :
      place == PLACE_M1 ? "both on module 1" : $sformatf("code %0d", place);
endfunction

// placement of the direction into die, as its receiver and the partner's transmitter report it
task automatic expect_placement(int die, place_e expected);
  place_e rx_place, tx_place, unused;
  width_e rx_width, tx_width;
  read_bond_status(die, rx_place, unused, rx_width, tx_width);
  read_bond_status(1 - die, unused, tx_place, rx_width, tx_width);
  $display("%s: %s placement %s (die %s RX_PLACE %0d, die %s TX_PLACE %0d, SBM_MAP %0d)", test_name, route[1-die],
           place_text(expected), dies[die], rx_place, dies[1-die], tx_place, map_place[die]);
  if (rx_place !== expected || tx_place !== expected || map_place[die] !== expected)
    fail($sformatf("%s: %s placement expected %0d (%s), seen RX_PLACE %0d at die %s, TX_PLACE %0d at die %s, %0d in SBM_MAP",
                   test_name, route[1-die], expected, place_text(expected), rx_place, dies[die], tx_place, dies[1-die],
                   map_place[die]));
endtask

// widths of the two modules into die, from the receiver's and the transmitter's registers
task automatic expect_widths(int die, width_e module0, width_e module1);
  logic [31:0] status;
  place_e rx_place;
  place_e tx_place;
  width_e m1_rx;
  width_e m1_tx;
  width_e partner_m1_rx;
  width_e partner_m1_tx;
  width_e rx_width;
  width_e tx_width;
  read_reg(die, RI_STATUS, status);
  rx_width = width_e'(status[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2]);
  read_bond_status(die, rx_place, tx_place, m1_rx, m1_tx);
  read_reg(1 - die, RI_STATUS, status);
  tx_width = width_e'(status[rd2d_reg_map::field[RF_STATUS_TX_WIDTH]+:2]);
  read_bond_status(1 - die, rx_place, tx_place, partner_m1_rx, partner_m1_tx);
  if (rx_width !== module0 || tx_width !== module0 || m1_rx !== module1 || partner_m1_tx !== module1)
    fail($sformatf("%s: %s widths expected module 0 %0d and module 1 %0d, seen RX_WIDTH %0d and M1_RX_WIDTH %0d at die %s, TX_WIDTH %0d and M1_TX_WIDTH %0d at die %s",
                   test_name, route[1-die], module0, module1, rx_width, m1_rx, dies[die], tx_width, partner_m1_tx,
                   dies[1-die]));
endtask

// a module that carries nothing keeps every lane on its PRBS
task automatic expect_quiet_module(int die, int module_index, int cycles = 2000);
  int fewest = LANES;
  repeat (cycles) begin
    die_edges("link", die);
    if (env.mod_phy[die][module_index].pattern_lanes < fewest) fewest = env.mod_phy[die][module_index].pattern_lanes;
  end
  $display("%s: %s module %0d carries nothing, at least %0d of %0d lanes on PRBS over %0d link cycles", test_name,
           route[1-die], module_index, fewest, LANES, cycles);
  if (fewest != LANES)
    fail($sformatf("%s: %s module %0d carries no stack, every lane expected on PRBS, seen %0d lanes carrying flits",
                   test_name, route[1-die], module_index, LANES - fewest));
endtask

// flits of both stacks on one module while it carries both
task automatic expect_both_stacks(int die, int module_index, int cycles = 2000);
  longint unsigned start[2];
  longint unsigned seen[2];
  for (int s = 0; s < 2; s++) start[s] = env.mod_phy[die][module_index].stack_flits[s];
  repeat (cycles) die_edges("link", die);
  for (int s = 0; s < 2; s++) seen[s] = env.mod_phy[die][module_index].stack_flits[s] - start[s];
  $display("%s: %s module %0d carries stack 0 and stack 1, %0d and %0d flits in %0d link cycles", test_name,
           route[1-die], module_index, seen[0], seen[1], cycles);
  if (seen[0] == 0 || seen[1] == 0 || seen[0] > seen[1] + 2 || seen[1] > seen[0] + 2)
    fail($sformatf("%s: %s module %0d expected to alternate the flits of both stacks, seen %0d and %0d", test_name,
                   route[1-die], module_index, seen[0], seen[1]));
endtask

task automatic expect_stacks_used();
  for (int d = 0; d < DIES; d++)
    for (int s = 0; s < 2; s++)
      if (env.stack_kind(d, s, KIND_DATA) == 0)
        fail($sformatf("%s: %s DATA flits expected on stack %0d, seen none", test_name, route[1-d], s));
endtask

task automatic bond_retrain(int die, string why);
  env.apb[die].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  expect_within($sformatf("both dies to leave TS_ACTIVE after REG_CTRL.RETRAIN of die %s (%s)", dies[die], why), 20000);
  env.wait_not_active(die);
  env.wait_not_active(1 - die);
endtask

task automatic bond_wait_up(string what);
  expect_within(what, 2 * LINKUP_LIMIT);
  env.progress_watch = 1'b1;
  env.wait_active();
  env.progress_watch = 1'b0;
  $display("%s: %s at link cycle %0d", test_name, what, env.link_cycle());
endtask

task automatic expect_retrains(int expected);
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] value;
    read_reg(d, RI_CNT_RETRAIN, value);
    if (value != expected)
      fail($sformatf("%s: die %s REG_CNT_RETRAIN expected %0d, seen %0d", test_name, dies[d], expected, value));
  end
endtask

task automatic bond_stop_traffic();
  for (int d = 0; d < DIES; d++) begin
    env.mgr[d].writes_left  = 0;
    env.mgr[d].reads_left   = 0;
    env.src[d].packets_left = 0;
  end
endtask

task automatic report_latency();
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] value;
    read_reg(d, RI_LATENCY, value);
    $display("%s: die %s REG_LATENCY D %0d", test_name, dies[d], value[7:0]);
  end
endtask

// tests

task automatic test_bond_linkup();
  bond_only();
  randomize_modules();
  bring_up();
  check_lane_codes();
  for (int d = 0; d < DIES; d++) begin
    expect_placement(d, PLACE_SPLIT);
    expect_widths(d, WIDTH_X64, WIDTH_X64);
  end
  report_latency();
  use_random_streams();
  traffic(8, 8, 8);
  drain(100000);
  expect_stacks_used();
endtask

// a retrain at each rate, with traffic after each
task automatic test_bond_rates();
  rate_e rates[4] = '{RATE_12G8, RATE_8G53, RATE_4G27, RATE_17G07};
  bond_only();
  expect_clean = 1'b0;
  randomize_modules();
  use_random_streams();
  bring_up(1'b0);
  traffic(10, 10, 10);
  drain(200000);
  foreach (rates[i]) begin
    logic [31:0] value;
    longint unsigned start = env.link_cycle();
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, RI_CFG_LINK, value);
      value[rd2d_reg_map::field[RF_CFG_LINK_RATE]+:2] = rates[i];
      env.apb[d].write(RI_CFG_LINK, value);
    end
    bond_retrain(i % DIES, $sformatf("rate %0d", rates[i]));
    bond_wait_up($sformatf("both dies in TS_ACTIVE at rate %0d", rates[i]));
    $display("%s: link-up at rate %0d took %0d link cycles of die A", test_name, rates[i], env.link_cycle() - start);
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, RI_STATUS, value);
      if (value[rd2d_reg_map::field[RF_STATUS_RATE]+:2] != rates[i])
        fail($sformatf("%s: die %s rate in use expected %0d, seen %0d", test_name, dies[d], rates[i],
                       value[rd2d_reg_map::field[RF_STATUS_RATE]+:2]));
      expect_placement(d, PLACE_SPLIT);
      expect_widths(d, WIDTH_X64, WIDTH_X64);
    end
    report_latency();
    traffic(20, 20, 20);
    drain(300000);
  end
  expect_stacks_used();
  expect_retrains(4);
endtask

task automatic test_bond_traffic();
  bond_only();
  randomize_modules();
  env.set_backpressure(80, 70);
  for (int d = 0; d < DIES; d++) env.mgr[d].max_outstanding = 96;
  use_random_streams();
  bring_up(1'b0);
  traffic(150, 150, 150);
  drain(400000);
  expect_stacks_used();
endtask

task automatic test_bond_flit_errors();
  bond_only();
  expect_clean = 1'b0;
  randomize_modules();
  for (int d = 0; d < DIES; d++) for (int m = 0; m < MODULES; m++) env.mod_cfg[d][m].flit_error_rate = 5.0e-3;
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up(1'b0);
  traffic(120, 120, 120);
  drain(400000);
  for (int d = 0; d < DIES; d++)
    for (int s = 0; s < 2; s++) begin
      logic [31:0] crc;
      read_stack_counter(d, s, "crc", crc);
      if (env.stack_kind(d, s, KIND_REPLAY) == 0 || crc == 0)
        fail($sformatf("%s: %s stack %0d expected REPLAY flits and bad CRCs counted after %0d injected errors, seen %0d and %0d",
                       test_name, route[1-d], s, env.stack_injected(d, s), env.stack_kind(d, s, KIND_REPLAY), crc));
    end
endtask

task automatic test_bond_retrain();
  longint unsigned retrain_cycle;
  bond_only();
  expect_clean = 1'b0;
  randomize_modules();
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up(1'b0);
  traffic(400, 400, 400);
  repeat (3000) @(posedge link_clk[0]);
  retrain_cycle = env.link_cycle();
  bond_retrain(0, "under traffic");
  bond_wait_up("both dies back in TS_ACTIVE after the retrain");
  $display("%s: retrain under traffic took %0d link cycles", test_name, env.link_cycle() - retrain_cycle);
  for (int d = 0; d < DIES; d++) expect_placement(d, PLACE_SPLIT);
  drain(600000);
  expect_retrains(1);
  expect_stacks_used();
endtask

// module 1 at the skew limit beside module 0 at none, then the other way round after a retrain
task automatic test_bond_skew();
  bond_only();
  expect_clean = 1'b0;
  randomize_modules();
  for (int d = 0; d < DIES; d++) begin
    set_module_skew(d, 0, 0);
    set_module_skew(d, 1, SKEW_MAX_BITS);
  end
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up(1'b0);
  for (int d = 0; d < DIES; d++) expect_placement(d, PLACE_SPLIT);
  report_latency();
  traffic(60, 60, 60);
  drain(300000);

  bond_retrain(1, "skew swapped");
  for (int d = 0; d < DIES; d++) begin
    set_module_skew(d, 0, SKEW_MAX_BITS);
    set_module_skew(d, 1, 0);
  end
  bond_wait_up("both dies back in TS_ACTIVE with the skew swapped");
  for (int d = 0; d < DIES; d++) expect_placement(d, PLACE_SPLIT);
  report_latency();
  traffic(60, 60, 60);
  drain(300000);
  expect_stacks_used();
endtask

// Module m into die B is dead, its lanes for m = 0 and also its track lane for m = 1, so die A
// sends both stacks on the other module at half rate while B->A stays split.
task automatic test_bond_dead(int module_index);
  int other = 1 - module_index;
  logic [31:0] value;
  bond_only();
  randomize_modules();
  kill_module(1, module_index, module_index == 1);
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up(1'b0);
  expect_placement(1, module_index == 0 ? PLACE_M1 : PLACE_M0);
  expect_placement(0, PLACE_SPLIT);
  expect_widths(1, module_index == 0 ? WIDTH_NONE : WIDTH_X64, module_index == 1 ? WIDTH_NONE : WIDTH_X64);
  for (int i = 0; i < 3; i++) begin
    if (module_index == 0) read_reg(1, RI_RX_FAIL0, value, 4 * i);
    else read_addr(1, REG_M1_RX_FAIL0 + APB_ADDR_W'(4 * i), value);
    if (value != 0)
      fail($sformatf("%s: die B failed lanes of module %0d's receive map (word %0d) expected 0 with width NONE, seen %08h",
                     test_name, module_index, i, value));
  end
  traffic(150, 150, 150);
  expect_quiet_module(1, module_index);
  expect_both_stacks(1, other);
  drain(600000);
  expect_stacks_used();
endtask

// module 1 into die B runs x32 on lanes 32 to 63 beside module 0 at x64
task automatic test_bond_x32_x64();
  bond_only();
  randomize_modules();
  for (int l = 3; l < 20; l += 4) env.mod_cfg[1][1].dead[l] = 1'b1;
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up(1'b0);
  expect_widths(1, WIDTH_X64, WIDTH_X32_HI);
  expect_widths(0, WIDTH_X64, WIDTH_X64);
  for (int d = 0; d < DIES; d++) expect_placement(d, PLACE_SPLIT);
  traffic(150, 150, 150);
  drain(600000);
  expect_stacks_used();
endtask

// Module 0 into die B is dead and module 1 runs x32 on lanes 32 to 63, so die A sends both stacks
// on module 1 at x32, each stack in every fourth link clock.
task automatic test_bond_shared_x32();
  bond_only();
  randomize_modules();
  kill_module(1, 0);
  for (int l = 3; l < 20; l += 4) env.mod_cfg[1][1].dead[l] = 1'b1;
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up(1'b0);
  expect_placement(1, PLACE_M1);
  expect_placement(0, PLACE_SPLIT);
  expect_widths(1, WIDTH_NONE, WIDTH_X32_HI);
  report_latency();
  traffic(150, 150, 150);
  expect_quiet_module(1, 0);
  expect_both_stacks(1, 1);
  drain(600000);
  expect_stacks_used();
endtask

// Every lane of module 1 into die B is delayed by one more word once die B has deskewed and before
// its receivers are enabled, so that stack 1 measures a D one larger than stack 0. Die B must fail
// that attempt with reason 5, and the next attempt deskews the new delay and comes up.
task automatic test_bond_d_unequal();
  logic [SB_FRAME_W-1:0] frames[$];
  logic [SB_FRAME_W-1:0] last_fail;
  int fails = 0;
  int wrong = 0;
  bond_only();
  expect_clean = 1'b0;
  randomize_modules(SKEW_MAX_BITS - WORD_W);
  g_die[0].u_sb.keep_frames = 1'b1;
  fork
    begin
      while (env.state_text(1) != "TS_REPAIR" && env.state_text(1) != "TS_AGREE") @(posedge sb_clk[1]);
      for (int l = 0; l < LANES; l++) env.mod_cfg[1][1].skew[l] += WORD_W;
      $display("%s: A->B module 1 delayed by one word at link cycle %0d, die B in %s", test_name, env.link_cycle(),
               env.state_text(1));
    end
  join_none
  bring_up(1'b0);

  frames = g_die[0].u_sb.sent;
  foreach (frames[i]) begin
    logic [SB_PAYLOAD_W-1:0] payload = frames[i][8+:SB_PAYLOAD_W];
    if (frames[i][0] || frames[i][7:2] != SBM_FAIL || payload[3]) continue;
    if (fails != 0 && frames[i] == last_fail) continue;
    last_fail = frames[i];
    fails++;
    if (payload[2:0] != FAIL_D_UNEQUAL) wrong++;
    $display("%s: die B SBM_FAIL reason %0d", test_name, payload[2:0]);
  end
  if (fails != 1 || wrong != 0)
    fail($sformatf("%s: die B expected to send one SBM_FAIL with reason %0d, seen %0d, %0d with another reason",
                   test_name, FAIL_D_UNEQUAL, fails, wrong));

  for (int d = 0; d < DIES; d++) begin
    expect_placement(d, PLACE_SPLIT);
    expect_widths(d, WIDTH_X64, WIDTH_X64);
  end
  report_latency();
  env.set_backpressure(90, 80);
  use_random_streams();
  traffic(60, 60, 60);
  drain(300000);
  expect_stacks_used();
endtask

// Errors on stack 1 only. In low-latency mode stack 0 neither counts nor replays; in deterministic
// mode it drops in lockstep and replays, still without counting a bad CRC. With shared set, module 1
// into die B is dead, so both stacks of A->B share module 0.
task automatic test_bond_stack_errors(bit det, bit shared);
  logic [31:0] value;
  logic [31:0] start[DIES][2][3];
  longint unsigned replays_start[DIES][2];
  longint unsigned late_start[DIES][2];
  logic [31:0] held_start[DIES][2];
  longint unsigned held_model_start[DIES][2];
  // crc and late are counted by the receiving die, replay by the sending one
  string names[3] = '{"crc", "replay", "late"};
  bond_only();
  expect_clean = 1'b0;
  randomize_modules();
  if (shared) kill_module(1, 1);
  for (int d = 0; d < DIES; d++) for (int m = 0; m < MODULES; m++) env.mod_cfg[d][m].error_stack = 1;
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up(1'b0);
  if (det) begin
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, RI_CFG_LINK, value);
      value[BOND_CFG_LINK_LAT_DET] = 1'b1;
      env.apb[d].write(RI_CFG_LINK, value);
    end
    bond_retrain(0, "deterministic mode");
    bond_wait_up("both dies in TS_ACTIVE in deterministic mode");
  end
  expect_placement(1, shared ? PLACE_M0 : PLACE_SPLIT);
  expect_placement(0, PLACE_SPLIT);

  // in deterministic mode the scoreboard finds the taken copies, and so the late flits of each stack
  if (det) begin
    env.sb.det_phase_ps = int'(link_phase_ps);
    env.sb.det_period_ps = LINK_PERIOD_PS[RATE_17G07];
    for (int d = 0; d < DIES; d++) begin
      env.sb.det_small[d] = 1'b0;
      env.sb.det_offset[d] = DET_OFFSET;
      read_reg(d, RI_LATENCY, value);
      env.sb.det_d[d] = int'(value[LATENCY_D_W-1:0]);
      env.phy[d].launch_log = 1'b1;
      for (int s = 0; s < 2; s++) begin
        read_stack_counter(d, s, "held", held_start[d][s]);
        held_model_start[d][s] = env.sb.det_held_stack[d][s];
      end
    end
  end
  for (int d = 0; d < DIES; d++) begin
    for (int s = 0; s < 2; s++) begin
      foreach (names[k]) read_stack_counter(names[k] == "replay" ? 1 - d : d, s, names[k], start[d][s][k]);
      replays_start[d][s] = env.stack_kind(d, s, KIND_REPLAY);
      late_start[d][s] = env.sb.det_late_stack[d][s];
    end
    for (int m = 0; m < MODULES; m++) begin
      env.mod_cfg[d][m].flit_error_rate = 5.0e-3;
      env.mod_phy[d][m].update_rates();
    end
  end
  traffic(150, 150, 150);
  expect_within("traffic with errors on stack 1", 300000);
  repeat (40000) @(posedge link_clk[0]);
  for (int d = 0; d < DIES; d++)
    for (int m = 0; m < MODULES; m++) begin
      env.mod_cfg[d][m].flit_error_rate = 0.0;
      env.mod_phy[d][m].update_rates();
    end
  drain(600000);
  for (int d = 0; d < DIES; d++) begin
    die_edges("link", d, 200);
    die_edges("sb", d, 16);
    if (det) env.sb.det_scan(d);
  end
  for (int d = 0; d < DIES && det; d++)
    check_merge_holds("errors on stack 1", d, held_start[d], held_model_start[d]);

  for (int d = 0; d < DIES; d++) begin
    logic [31:0] seen[2][3];
    longint unsigned replays[2];
    for (int s = 0; s < 2; s++) begin
      foreach (names[k]) begin
        read_stack_counter(names[k] == "replay" ? 1 - d : d, s, names[k], value);
        seen[s][k] = value - start[d][s][k];
      end
      replays[s] = env.stack_kind(d, s, KIND_REPLAY) - replays_start[d][s];
      $display("%s: %s stack %0d, %0d errors injected, REPLAY flits %0d, die %s counted crc %0d late %0d, die %s replays %0d",
               test_name, route[1-d], s, env.stack_injected(d, s), replays[s], dies[d], seen[s][0], seen[s][2],
               dies[1-d], seen[s][1]);
    end
    if (env.stack_injected(d, 0) != 0)
      fail($sformatf("%s: %s bench injected %0d errors on stack 0, expected none", test_name, route[1-d],
                     env.stack_injected(d, 0)));
    if (env.stack_injected(d, 1) == 0 || seen[1][0] == 0 || seen[1][1] == 0 || replays[1] == 0)
      fail($sformatf("%s: %s stack 1 expected to count bad CRCs and replay, seen %0d errors injected, crc %0d, replay %0d, REPLAY flits %0d",
                     test_name, route[1-d], env.stack_injected(d, 1), seen[1][0], seen[1][1], replays[1]));
    if (seen[0][0] != 0)
      fail($sformatf("%s: die %s REG_CNT_CRC of stack 0 expected unchanged with errors on stack 1 only, seen %0d more",
                     test_name, dies[d], seen[0][0]));
    if (!det && (seen[0][1] != 0 || replays[0] != 0))
      fail($sformatf("%s: %s stack 0 expected no replay in low-latency mode with errors on stack 1 only, seen %0d counted and %0d REPLAY flits",
                     test_name, route[1-d], seen[0][1], replays[0]));
    if (det && (seen[0][1] == 0 || replays[0] == 0))
      fail($sformatf("%s: %s stack 0 expected to replay in lockstep in deterministic mode, seen %0d counted and %0d REPLAY flits",
                     test_name, route[1-d], seen[0][1], replays[0]));
    if (!det && (seen[0][2] != 0 || seen[1][2] != 0))
      fail($sformatf("%s: die %s late flits expected none in low-latency mode, seen %0d and %0d", test_name, dies[d],
                     seen[0][2], seen[1][2]));
    if (det && (seen[0][2] == 0 || seen[1][2] == 0))
      fail($sformatf("%s: die %s late flits expected on both stacks in deterministic mode, seen %0d and %0d", test_name,
                     dies[d], seen[0][2], seen[1][2]));
    if (det && env.sb.det_unscanned(d) != 0)
      fail($sformatf("%s: %s %0d of %0d logged flits left unresolved by the scoreboard, so its late count is incomplete",
                     test_name, route[1-d], env.sb.det_unscanned(d), env.phy[d].launches.size()));
    for (int s = 0; s < 2 && det; s++) begin
      longint unsigned expected = env.sb.det_late_stack[d][s] - late_start[d][s];
      $display("%s: %s stack %0d late flits %0d counted, %0d taken REPLAY copies found by the scoreboard", test_name,
               route[1-d], s, seen[s][2], expected);
      if (longint'(seen[s][2]) != longint'(expected))
        fail($sformatf("%s: die %s stack %0d late count expected %0d from the taken REPLAY copies, seen %0d", test_name,
                       dies[d], s, expected, seen[s][2]));
    end
  end
endtask

// a retrain under traffic after which module 1 into die A no longer trains, and a later one after which it does
task automatic test_bond_module_drop();
  bond_only();
  expect_clean = 1'b0;
  randomize_modules();
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up(1'b0);
  traffic(600, 600, 600);
  repeat (3000) @(posedge link_clk[0]);

  bond_retrain(1, "module 1 into die A to stop training");
  kill_module(0, 1);
  bond_wait_up("both dies back in TS_ACTIVE without module 1 into die A");
  expect_placement(0, PLACE_M0);
  expect_placement(1, PLACE_SPLIT);
  expect_widths(0, WIDTH_X64, WIDTH_NONE);
  expect_quiet_module(0, 1);
  expect_both_stacks(0, 0);
  repeat (10000) @(posedge link_clk[0]);

  bond_retrain(0, "module 1 into die A to train again");
  revive_module(0, 1);
  bond_wait_up("both dies back in TS_ACTIVE with module 1 into die A again");
  for (int d = 0; d < DIES; d++) begin
    expect_placement(d, PLACE_SPLIT);
    expect_widths(d, WIDTH_X64, WIDTH_X64);
  end
  drain(800000);
  expect_retrains(2);
  expect_stacks_used();
endtask

// Link-domain reset of die A, or fabric-domain reset of die B, under traffic that keeps being
// offered while the link is down. Requests taken then are dealt from stack 0 after the flush.
task automatic test_bond_reset(bit fabric);
  int kept = fabric ? 0 : 1;
  int accepted_down = 0;
  int serial_reset[MC_COUNT][DIES];
  logic [31:0] value;
  bond_only();
  expect_clean = 1'b0;
  randomize_modules();
  for (int d = 0; d < DIES; d++) env.mem[d].error_pct = 0;
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up(1'b0);
  traffic(400, 400, 400);
  repeat (3000) @(posedge link_clk[0]);

  if (fabric) begin
    assert_fabric_reset(1);
    forget_sequences();
    foreach (serial_reset[c, d]) serial_reset[c][d] = env.model.serial[c][d];
    die_edges("sb", 1, 20);
    die_edges("fab", 1);
    fab_rst_n[1] <= 1'b1;
  end else begin
    die_edges("link", 0);
    env.sb.link_reset();
    forget_sequences();
    foreach (serial_reset[c, d]) serial_reset[c][d] = env.model.serial[c][d];
    link_rst_n[0] <= 1'b0;
    die_edges("sb", 0, 20);
    die_edges("link", 0);
    link_rst_n[0] <= 1'b1;
  end
  expect_within($sformatf("die %s to leave TS_ACTIVE after the reset", dies[kept]), 20000);
  env.wait_not_active(kept);
  bond_wait_up("both dies back in TS_ACTIVE after the reset");
  for (int d = 0; d < DIES; d++) begin
    $display("%s: die %s accepted while the link was down aw %0d w %0d ar %0d s %0d", test_name, dies[d],
             env.model.serial[MC_AW][d] - serial_reset[MC_AW][d], env.model.serial[MC_W][d] - serial_reset[MC_W][d],
             env.model.serial[MC_AR][d] - serial_reset[MC_AR][d], env.model.serial[MC_S][d] - serial_reset[MC_S][d]);
    accepted_down += env.model.serial[MC_AW][d] - serial_reset[MC_AW][d] + env.model.serial[MC_AR][d] -
        serial_reset[MC_AR][d] + env.model.serial[MC_S][d] - serial_reset[MC_S][d];
  end
  env.sb.link_up();
  if (accepted_down == 0)
    fail($sformatf("%s: requests or stream beats expected accepted while the link was down, seen none", test_name));
  for (int d = 0; d < DIES; d++) expect_placement(d, PLACE_SPLIT);
  traffic(50, 50, 50);
  drain(800000);
  for (int d = 0; d < DIES; d++)
    $display("%s: %s completions w %0d b %0d r %0d s %0d, lost at the reset aw %0d w %0d ar %0d b %0d r %0d s %0d",
             test_name, route[d], env.sb.completions[MC_W][d], env.sb.completions[MC_B][d],
             env.sb.completions[MC_R][d], env.sb.completions[MC_S][d], env.sb.lost[MC_AW][d], env.sb.lost[MC_W][d],
             env.sb.lost[MC_AR][d], env.sb.lost[MC_B][d], env.sb.lost[MC_R][d], env.sb.lost[MC_S][d]);
  settle_drop_count();
  check_drop_count(kept);
  expect_stacks_used();
endtask

int bond_frames_killed[DIES] = '{0, 0};

// The first SBM_MAP1 from die A and the first SBM_MAP1_ECHO from die B lose their last CRC bit on
// the wire, so each receiver discards the frame and its sender must send it again.
task automatic test_bond_sideband_loss();
  logic [31:0] retx[DIES];
  bond_only();
  randomize_modules();
  fork
    forever begin
      @(posedge g_die[1].u_sb.in_clk);
      #1;
      if (g_die[1].u_sb.rises == 11 && bond_frames_killed[0] == 0 && !g_die[1].u_sb.shift[0] &&
          g_die[1].u_sb.shift[7:2] == SBM_MAP1) begin
        g_die[1].u_sb.flip_bit = SB_FRAME_W - 1;
        bond_frames_killed[0]++;
        $display("%s: SBM_MAP1 from die A corrupted at link cycle %0d", test_name, env.link_cycle());
      end
    end
    forever begin
      @(posedge g_die[0].u_sb.in_clk);
      #1;
      if (g_die[0].u_sb.rises == 11 && bond_frames_killed[1] == 0 && !g_die[0].u_sb.shift[0] &&
          g_die[0].u_sb.shift[7:2] == SBM_MAP1_ECHO) begin
        g_die[0].u_sb.flip_bit = SB_FRAME_W - 1;
        bond_frames_killed[1]++;
        $display("%s: SBM_MAP1_ECHO from die B corrupted at link cycle %0d", test_name, env.link_cycle());
      end
    end
  join_none
  bring_up(1'b0);
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CNT_SB_RETX, retx[d]);
    expect_placement(d, PLACE_SPLIT);
  end
  $display("%s: sideband retransmissions die A %0d die B %0d", test_name, retx[0], retx[1]);
  if (bond_frames_killed[0] == 0 || bond_frames_killed[1] == 0)
    fail($sformatf("%s: SBM_MAP1 from die A and SBM_MAP1_ECHO from die B expected on the wire, corrupted %0d and %0d",
                   test_name, bond_frames_killed[0], bond_frames_killed[1]));
  if (retx[0] == 0 || retx[1] == 0)
    fail($sformatf("%s: both dies expected to retransmit a lost training message, seen %0d and %0d", test_name, retx[0],
                   retx[1]));
  use_random_streams();
  traffic(20, 20, 20);
  drain(200000);
endtask

// drift tracking of each module against its own model

int bond_worst[DIES][MAX_MODULES];
int bond_clock_worst[DIES][MAX_MODULES];
longint unsigned bond_moves[DIES][MAX_MODULES];
int bond_code_faults[DIES][MAX_MODULES];

function automatic void bond_code_fault(int die, int module_index, string text);
  bond_code_faults[die][module_index]++;
  if (bond_code_faults[die][module_index] <= BOND_FAULT_PRINTS)
    fail($sformatf("%s: die %s module %0d %s", test_name, dies[die], module_index, text));
endfunction

function automatic void bond_check_codes(int die, int module_index, logic [LANES-1:0][DCODE_W-1:0] previous,
                                         logic [CCODE_W-1:0] clock_previous, bit moved);
  rd2d_phy_model model = env.mod_phy[die][module_index];
  int ideal = int'(env.mod_cfg[die][module_index].track_phase) + model.drift + DCODES / 2;
  int clock_distance = circ_dist(int'(model.vif.ccode), ideal, DCODES);
  int clock_step = moved ? mod(int'(model.vif.ccode) - int'(clock_previous) + CCODES / 2, CCODES) - CCODES / 2 : 0;
  int worst = 0;
  int strays = 0;
  if (clock_step != 0) bond_moves[die][module_index]++;
  if (clock_step > 1 || clock_step < -1)
    bond_code_fault(die, module_index, $sformatf("clock code expected to move by at most one step, seen %0d to %0d",
                                                 clock_previous, model.vif.ccode));
  for (int l = 0; l < LANES; l++) begin
    int step = mod(int'(model.vif.dcode[l]) - int'(previous[l]) + DCODES / 2, DCODES) - DCODES / 2;
    int distance = circ_dist(int'(model.vif.dcode[l]), model.true_centre(l), DCODES);
    if (moved && step != clock_step) strays++;
    if (distance > worst) worst = distance;
  end
  if (strays != 0)
    bond_code_fault(die, module_index, $sformatf("lane codes expected to move with the clock code by %0d, seen %0d lanes move otherwise at link cycle %0d",
                                                 clock_step, strays, model.cycle));
  if (worst > bond_worst[die][module_index]) bond_worst[die][module_index] = worst;
  if (clock_distance > bond_clock_worst[die][module_index]) bond_clock_worst[die][module_index] = clock_distance;
  if (worst > BOND_TRACK_LIMIT || clock_distance > BOND_TRACK_LIMIT)
    bond_code_fault(die, module_index, $sformatf("codes expected within %0d steps of the true centre, seen a lane at %0d and the clock code at %0d, drift %0d, link cycle %0d",
                                                 BOND_TRACK_LIMIT, worst, clock_distance, model.drift, model.cycle));
endfunction

logic [LANES-1:0][DCODE_W-1:0] bond_codes[DIES][MAX_MODULES];
logic [CCODE_W-1:0] bond_clock[DIES][MAX_MODULES];
int bond_drift_at[DIES][MAX_MODULES];
bit bond_armed[DIES][MAX_MODULES];
bit bond_seen_inactive[DIES][MAX_MODULES];

// Every code move in TS_ACTIVE. The check stops at a calibrate request and resumes in TS_ACTIVE.
// Each watch keeps its state in the arrays above and reads the model through env on every edge,
// because Verilator 5.052 shares the locals of forked calls between the watches.
task automatic bond_watch_codes(int die, int module_index);
  bond_worst[die][module_index] = 0;
  bond_clock_worst[die][module_index] = 0;
  bond_moves[die][module_index] = 0;
  bond_code_faults[die][module_index] = 0;
  bond_armed[die][module_index] = 1'b0;
  bond_seen_inactive[die][module_index] = 1'b0;
  forever begin
    die_edges("link", die);
    if (env.mod_phy[die][module_index].vif.cal_req === 1'b1) bond_armed[die][module_index] = 1'b0;
    if (!bond_armed[die][module_index]) begin
      if (!env.active[die]) bond_seen_inactive[die][module_index] = 1'b1;
      if (bond_seen_inactive[die][module_index] && env.active[die] &&
          env.mod_phy[die][module_index].vif.cal_req !== 1'b1) begin
        bond_armed[die][module_index] = 1'b1;
        bond_seen_inactive[die][module_index] = 1'b0;
        bond_take_codes(die, module_index);
        bond_check_codes(die, module_index, bond_codes[die][module_index], bond_clock[die][module_index], 1'b0);
      end
      continue;
    end
    if (env.mod_phy[die][module_index].vif.dcode === bond_codes[die][module_index] &&
        env.mod_phy[die][module_index].vif.ccode === bond_clock[die][module_index] &&
        env.mod_phy[die][module_index].drift == bond_drift_at[die][module_index])
      continue;
    bond_check_codes(die, module_index, bond_codes[die][module_index], bond_clock[die][module_index],
                     env.mod_phy[die][module_index].vif.dcode !== bond_codes[die][module_index] ||
                     env.mod_phy[die][module_index].vif.ccode !== bond_clock[die][module_index]);
    bond_take_codes(die, module_index);
  end
endtask

function automatic void bond_take_codes(int die, int module_index);
  bond_codes[die][module_index] = env.mod_phy[die][module_index].vif.dcode;
  bond_clock[die][module_index] = env.mod_phy[die][module_index].vif.ccode;
  bond_drift_at[die][module_index] = env.mod_phy[die][module_index].drift;
endfunction

// module 0 of each direction drifts up and module 1 down, then the other way, under saturated traffic
task automatic test_bond_drift();
  int target[DIES][MAX_MODULES];
  bond_only();
  randomize_modules();
  use_random_streams();
  for (int d = 0; d < DIES; d++)
    for (int m = 0; m < MODULES; m++) begin
      automatic int die = d;
      automatic int module_index = m;
      fork
        bond_watch_codes(die, module_index);
      join_none
    end
  for (int phase = 0; phase < 2; phase++) begin
    int done = 0;
    for (int d = 0; d < DIES; d++)
      for (int m = 0; m < MODULES; m++) begin
        int sign = (m == 0) == (phase == 0) ? 1 : -1;
        target[d][m] = env.mod_phy[d][m].drift + sign * BOND_DRIFT_STEPS;
        env.mod_cfg[d][m].drift_period = BOND_DRIFT_PERIOD;
        env.mod_cfg[d][m].drift_sign = sign;
      end
    if (phase == 0) begin
      bring_up(1'b0);
      for (int d = 0; d < DIES; d++) env.mgr[d].partial_strb_pct = 0;
      traffic(1000000, 1000000, 1000000);
    end
    expect_within($sformatf("%0d steps of drift on every module", BOND_DRIFT_STEPS),
                  longint'(BOND_DRIFT_STEPS + 1) * BOND_DRIFT_PERIOD);
    while (done < DIES * MODULES) begin
      @(posedge link_clk[0]);
      for (int d = 0; d < DIES; d++)
        for (int m = 0; m < MODULES; m++)
          if (env.mod_cfg[d][m].drift_period != 0 && env.mod_phy[d][m].drift == target[d][m]) begin
            env.mod_cfg[d][m].drift_period = 0;
            done++;
          end
    end
  end
  bond_stop_traffic();
  drain(300000);
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] crc[2];
    logic [31:0] retrains;
    read_stack_counter(d, 0, "crc", crc[0]);
    read_stack_counter(d, 1, "crc", crc[1]);
    read_reg(d, RI_CNT_RETRAIN, retrains);
    for (int m = 0; m < MODULES; m++) begin
      $display("%s: die %s module %0d drift +-%0d steps, code moves %0d, worst lane code %0d and clock code %0d steps from the true centre, requirement within %0d",
               test_name, dies[d], m, BOND_DRIFT_STEPS, bond_moves[d][m], bond_worst[d][m], bond_clock_worst[d][m],
               BOND_TRACK_LIMIT);
      if (bond_moves[d][m] == 0)
        fail($sformatf("%s: die %s module %0d codes expected to follow the drift, seen no move", test_name, dies[d], m));
    end
    $display("%s: die %s CRC errors after link-up stack 0 %0d stack 1 %0d, retrains %0d", test_name, dies[d],
             crc[0] - crc_at_linkup[d], crc[1] - crc1_at_linkup[d], retrains);
    if (retrains != 0) fail($sformatf("%s: die %s REG_CNT_RETRAIN expected 0, seen %0d", test_name, dies[d], retrains));
    if (crc[0] != crc_at_linkup[d] || crc[1] != crc1_at_linkup[d])
      fail($sformatf("%s: die %s bad CRCs expected none after link-up under drift, seen %0d on stack 0 and %0d on stack 1",
                     test_name, dies[d], crc[0] - crc_at_linkup[d], crc[1] - crc1_at_linkup[d]));
  end
endtask

// module 1 and stack 1 registers, REG_BOND_STATUS and the counter clear
task automatic test_bond_regs();
  logic [31:0] value;
  logic [LANES-1:0] expected_rx[DIES][MAX_MODULES];
  bond_only();
  expect_clean = 1'b0;
  randomize_modules();
  for (int d = 0; d < DIES; d++) for (int m = 0; m < MODULES; m++) expected_rx[d][m] = '0;
  env.mod_cfg[1][1].dead[5] = 1'b1;
  env.mod_cfg[1][1].dead[40] = 1'b1;
  env.mod_cfg[1][0].dead[7] = 1'b1;
  env.mod_cfg[0][1].cross_a = 12;
  env.mod_cfg[0][1].cross_b = 13;
  expected_rx[1][1][5] = 1'b1;
  expected_rx[1][1][40] = 1'b1;
  expected_rx[1][0][7] = 1'b1;
  expected_rx[0][1][12] = 1'b1;
  expected_rx[0][1][13] = 1'b1;
  use_random_streams();
  bring_up(1'b0);

  for (int d = 0; d < DIES; d++) begin
    read_addr(d, REG_BOND_STATUS, value);
    $display("%s: die %s REG_BOND_STATUS %08h", test_name, dies[d], value);
    if (value !== 32'h0)
      fail($sformatf("%s: die %s REG_BOND_STATUS expected 0 (split both ways, module 1 x64 both ways), seen %08h",
                     test_name, dies[d], value));
    for (int m = 0; m < MODULES; m++)
      for (int i = 0; i < 3; i++) begin
        logic [31:0] rx;
        logic [31:0] tx;
        logic [31:0] expected = 32'(expected_rx[d][m] >> (32 * i));
        logic [31:0] expected_tx = 32'(expected_rx[1-d][m] >> (32 * i));
        if (m == 0) begin
          read_reg(d, RI_RX_FAIL0, rx, 4 * i);
          read_reg(d, RI_TX_FAIL0, tx, 4 * i);
        end else begin
          read_addr(d, REG_M1_RX_FAIL0 + APB_ADDR_W'(4 * i), rx);
          read_addr(d, REG_M1_TX_FAIL0 + APB_ADDR_W'(4 * i), tx);
        end
        if (rx !== expected || tx !== expected_tx)
          fail($sformatf("%s: die %s module %0d failed lanes word %0d expected receive %08h transmit %08h, seen %08h and %08h",
                         test_name, dies[d], m, i, expected, expected_tx, rx, tx));
      end
    for (int l = 0; l < LANES; l++) begin
      logic [31:0] lane;
      read_addr(d, REG_M1_LANE_BASE + APB_ADDR_W'(4 * l), lane);
      if (expected_rx[d][1][l] !== (lane[rd2d_reg_map::field[RF_LANE_FAIL_SWEEP]] | lane[rd2d_reg_map::field[RF_LANE_FAIL_CORR]]))
        fail($sformatf("%s: die %s REG_M1_LANE %0d expected failed %0b, seen %08h", test_name, dies[d], l,
                       expected_rx[d][1][l], lane));
    end
  end

  // errors on stack 1 only, then the counter clear
  for (int d = 0; d < DIES; d++)
    for (int m = 0; m < MODULES; m++) begin
      env.mod_cfg[d][m].error_stack = 1;
      env.mod_cfg[d][m].flit_error_rate = 5.0e-3;
      env.mod_phy[d][m].update_rates();
    end
  traffic(60, 60, 60);
  drain(300000);
  for (int d = 0; d < DIES; d++)
    for (int m = 0; m < MODULES; m++) begin
      env.mod_cfg[d][m].flit_error_rate = 0.0;
      env.mod_phy[d][m].update_rates();
    end
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] s0;
    logic [31:0] s1;
    read_stack_counter(d, 0, "crc", s0);
    read_stack_counter(d, 1, "crc", s1);
    $display("%s: die %s bad CRCs stack 0 %0d stack 1 %0d", test_name, dies[d], s0, s1);
    if (s1 == 0 || s0 != crc_at_linkup[d])
      fail($sformatf("%s: die %s REG_S1_CNT_CRC expected above 0 and REG_CNT_CRC at %0d, seen %0d and %0d", test_name,
                     dies[d], crc_at_linkup[d], s1, s0));
    read_stack_counter(d, 1, "replay", s1);
    if (s1 == 0) fail($sformatf("%s: die %s REG_S1_CNT_REPLAY expected above 0, seen 0", test_name, dies[d]));
    env.apb[d].write(RI_CTRL, 32'h1 << BOND_CTRL_CNT_CLEAR);
  end
  die_edges("sb", 0, 64);
  die_edges("sb", 1, 64);
  for (int d = 0; d < DIES; d++)
    for (int s = 0; s < 2; s++) begin
      string names[4] = '{"crc", "replay", "timer", "late"};
      foreach (names[k]) begin
        read_stack_counter(d, s, names[k], value);
        if (value != 0)
          fail($sformatf("%s: die %s stack %0d %s counter expected 0 after REG_CTRL.CNT_CLEAR, seen %0d", test_name,
                         dies[d], s, names[k], value));
      end
    end
  report_latency();
endtask

// the bonded registers are not in the map of the x64 build
task automatic test_bond_regs_x64();
  logic [APB_ADDR_W-1:0] addresses[6] = '{REG_BOND_STATUS, REG_M1_RX_FAIL0, REG_M1_TX_FAIL2, REG_S1_CNT_CRC,
                                           REG_S1_CNT_LATE, REG_M1_LANE_BASE};
  if (MODULES != 1) $fatal(1, "%s: the x64 build expected (dv/top/tb_top.f)", test_name);
  expect_clean = 1'b0;
  env.start();
  release_resets();
  expect_within("register accesses to complete", 20000);
  for (int d = 0; d < DIES; d++)
    foreach (addresses[i]) begin
      logic [31:0] value;
      bit slverr;
      env.apb[d].access(1'b0, addresses[i], '0, value, slverr);
      if (!slverr || value != 0)
        fail($sformatf("%s: die %s read of %03h expected PSLVERR and zero in the x64 build, seen %0b and %08h",
                       test_name, dies[d], addresses[i], slverr, value));
    end
endtask

// a bonded die A beside an x64 die B: every attempt fails with reason 6 on both dies
task automatic test_bond_other_build();
  int fails[DIES] = '{0, 0};
  int finals[DIES] = '{0, 0};
  int wrong[DIES] = '{0, 0};
  if (DIE_MODULES[0] != 2 || DIE_MODULES[1] != 1)
    $fatal(1, "%s: a bonded die A and an x64 die B expected (dv/top/tb_top_x128_x64.f)", test_name);
  expect_clean = 1'b0;
  g_die[0].u_sb.keep_frames = 1'b1;
  g_die[1].u_sb.keep_frames = 1'b1;
  env.start();
  release_resets();
  expect_within("both dies in TS_FAILED", 400000);
  while (env.status[0][BOND_STATUS_FAILED] !== 1'b1 || env.status[1][BOND_STATUS_FAILED] !== 1'b1) begin
    if (env.active[0] || env.active[1])
      fail($sformatf("%s: no link expected between a bonded and an x64 die, seen TS_ACTIVE", test_name));
    @(posedge sb_clk[0]);
  end
  $display("%s: both dies in TS_FAILED at link cycle %0d", test_name, env.link_cycle());

  // the final SBM_FAIL goes out as the die enters TS_FAILED and may still be on the wire
  die_edges("sb", 0, 4000);
  for (int d = 0; d < DIES; d++) begin
    logic [SB_FRAME_W-1:0] frames[$];
    if (d == 0) frames = g_die[1].u_sb.sent;
    else frames = g_die[0].u_sb.sent;
    foreach (frames[i]) begin
      logic [SB_PAYLOAD_W-1:0] payload = frames[i][8+:SB_PAYLOAD_W];
      if (frames[i][0] || frames[i][7:2] != SBM_FAIL) continue;
      if (payload[3]) begin
        finals[d]++;
        if (payload[2:0] != FAIL_NONE) wrong[d]++;
      end else begin
        fails[d]++;
        if (payload[2:0] != FAIL_BUILD) wrong[d]++;
        $display("%s: die %s SBM_FAIL reason %0d", test_name, dies[d], payload[2:0]);
      end
    end
    $display("%s: die %s sent %0d SBM_FAIL frames with a reason and %0d final ones", test_name, dies[d], fails[d],
             finals[d]);
    if (fails[d] == 0 || finals[d] == 0 || wrong[d] != 0)
      fail($sformatf("%s: die %s expected SBM_FAIL with reason 6 (partner of the other build) and a final SBM_FAIL, seen %0d, %0d final and %0d with another reason",
                     test_name, dies[d], fails[d], finals[d], wrong[d]));
  end
endtask
