// training failures by cause, and a lane carrying a shifted copy of another lane

typedef enum int {
  FAULT_CLK_CAL,
  FAULT_LANE_MAP,
  FAULT_ECHO
} train_fault_e;

// five dead lanes into die B, two in the lower half and three in the upper
int map_dead_lanes[5] = '{6, 27, 33, 45, 58};

function automatic bit sbm_fail_request(logic [SB_FRAME_W-1:0] frame);
  return !frame[0] && frame[7:2] == SBM_FAIL;
endfunction

function automatic int unsigned fail_reason(logic [SB_FRAME_W-1:0] frame);
  return int'(frame[8+:3]);
endfunction

function automatic bit fail_final(logic [SB_FRAME_W-1:0] frame);
  return frame[11];
endfunction

// link cycle at which each frame sent by a die had passed the channel
longint unsigned frame_cycle[DIES][$];

task automatic stamp_frames();
  forever begin
    @(posedge sb_clk[0]);
    while (frame_cycle[0].size() < g_die[1].u_sb.sent.size()) frame_cycle[0].push_back(env.link_cycle());
    while (frame_cycle[1].size() < g_die[0].u_sb.sent.size()) frame_cycle[1].push_back(env.link_cycle());
  end
endtask

// SBM_FAIL requests that die sent, a retransmission counted once
function automatic void fail_requests(int die, output logic [SB_FRAME_W-1:0] requests[$],
                                      output longint unsigned cycles[$]);
  logic [SB_FRAME_W-1:0] frames[$];
  requests.delete();
  cycles.delete();
  if (die == 0) frames = g_die[1].u_sb.sent;
  else frames = g_die[0].u_sb.sent;
  foreach (frames[i]) begin
    if (!sbm_fail_request(frames[i])) continue;
    if (requests.size() != 0 && requests[$] == frames[i]) continue;
    requests.push_back(frames[i]);
    cycles.push_back(i < frame_cycle[die].size() ? frame_cycle[die][i] : env.link_cycle());
  end
endfunction

function automatic string describe_fails(logic [SB_FRAME_W-1:0] requests[$], longint unsigned cycles[$]);
  string text = "";
  foreach (requests[i])
    text = {
      text,
      $sformatf(
          "%sreason %0d%s epoch %0d at link cycle %0d",
          i == 0 ? "" : ", ",
          fail_reason(requests[i]),
          fail_final(requests[i]) ? " final" : "",
          requests[i][53+:3],
          cycles[i]
      )
    };
  return requests.size() == 0 ? "none" : text;
endfunction

// training requests of one die in order, as code@link cycle, for the log
function automatic string describe_requests(int die);
  logic [SB_FRAME_W-1:0] frames[$];
  string text = "";
  if (die == 0) frames = g_die[1].u_sb.sent;
  else frames = g_die[0].u_sb.sent;
  foreach (frames[i])
    if (!frames[i][0] && frames[i][7:2] >= SBM_CAPS && frames[i][7:2] <= SBM_FAIL)
      text = {text, $sformatf(" %02h@%0d", frames[i][7:2], i < frame_cycle[die].size() ? frame_cycle[die][i] : 0)};
  return text;
endfunction

// attempts started by each die up to its first TS_FAILED
int caps_entries[DIES] = '{0, 0};

// each training state as the status poll sees it, for the log
task automatic trace_states();
  string seen[DIES] = '{"", ""};
  bit failed[DIES] = '{1'b0, 1'b0};
  forever begin
    @(posedge sb_clk[0]);
    for (int d = 0; d < DIES; d++)
      if (env.state_text(d) != seen[d]) begin
        seen[d] = env.state_text(d);
        $display("%s: die %s in %s at link cycle %0d", test_name, dies[d], seen[d], env.link_cycle());
        if (seen[d] == "TS_FAILED") failed[d] = 1'b1;
        if (seen[d] == "TS_CAPS" && !failed[d]) caps_entries[d]++;
      end
  end
endtask

// Sideband first, so that the first training already takes any setting written here. ATTEMPTS of 0 keeps the
// reset value unless write_zero is set.
task automatic release_with_settings(int attempts, int only_die = -1, bit write_zero = 1'b0);
  fork
    begin
      repeat (20) @(posedge sb_clk[0]);
      sb_rst_n[0] <= 1'b1;
    end
    begin
      repeat (20) @(posedge sb_clk[1]);
      sb_rst_n[1] <= 1'b1;
    end
  join
  for (int d = 0; d < DIES; d++) begin
    if ((attempts > 0 || write_zero) && (only_die < 0 || only_die == d))
      env.apb[d].write(RI_CFG_TRAIN, (32'(attempts) << header_value("CFG_TRAIN_ATTEMPTS_SHIFT")) |
                       (32'd2048 << header_value("CFG_TRAIN_STEP_TIMEOUT_SHIFT")));
    env.apb[d].write(RI_IRQ_ENABLE, header_value("IRQ_ALL"));
  end
  fork
    begin
      repeat (20) @(posedge link_clk[0]);
      link_rst_n[0] <= 1'b1;
      env.reset_cycle = env.link_cycle();
    end
    begin
      repeat (20) @(posedge link_clk[1]);
      link_rst_n[1] <= 1'b1;
    end
    begin
      repeat (20) @(posedge fab_clk[0]);
      fab_rst_n[0] <= 1'b1;
    end
    begin
      repeat (20) @(posedge fab_clk[1]);
      fab_rst_n[1] <= 1'b1;
    end
  join
endtask

function automatic void set_train_fault(train_fault_e fault, bit on);
  case (fault)
    FAULT_CLK_CAL: env.phy_cfg[1].track_stuck = on;
    FAULT_LANE_MAP: foreach (map_dead_lanes[i]) env.phy_cfg[1].dead[map_dead_lanes[i]] = on;
    FAULT_ECHO: g_die[0].u_sb.corrupt_echoes = on ? 1000 : 0;
  endcase
endfunction

// One die's own attempts fail from the first training on, until both dies
// are in TS_FAILED. ATTEMPTS keeps its reset value unless attempts is given.
task automatic test_train_fail(train_fault_e fault, bit ports, int attempts = 0);
  // the die that sees the fault, and the SBM_FAIL reason it must send
  int faulty = fault == FAULT_ECHO ? 0 : 1;
  int unsigned reason = fault == FAULT_CLK_CAL ? 2 : fault == FAULT_LANE_MAP ? 3 : 4;
  int failed_shift = header_value("STATUS_FAILED_SHIFT");
  int packets = 12;
  logic [31:0] drops[DIES];
  logic [SB_FRAME_W-1:0] requests[DIES][$];
  longint unsigned sent_cycle[DIES][$];
  int unsigned answered_b[DIES];
  int unsigned answered_r[DIES];
  int reset_attempts = (header_value("CFG_TRAIN_RESET") >> header_value("CFG_TRAIN_ATTEMPTS_SHIFT")) & 'hF;
  int expected = attempts > 0 ? attempts : reset_attempts == 0 ? 1 : reset_attempts;

  for (int d = 0; d < DIES; d++) env.mem[d].error_pct = 0;
  g_die[0].u_sb.keep_frames = 1'b1;
  g_die[1].u_sb.keep_frames = 1'b1;
  set_train_fault(fault, 1'b1);
  use_random_streams();
  env.start();
  release_with_settings(attempts);
  watch_ports();
  fork
    trace_states();
    stamp_frames();
  join_none
  expect_within("both dies in TS_FAILED", 4 * LINKUP_LIMIT);
  while (env.status[0][failed_shift] !== 1'b1 || env.status[1][failed_shift] !== 1'b1) @(posedge sb_clk[0]);
  $display("%s: both dies in TS_FAILED at link cycle %0d", test_name, env.link_cycle());

  // the final SBM_FAIL may still be on the wire when the status poll sees TS_FAILED
  repeat (10000) @(posedge link_clk[0]);

  // status, interrupts and the messages sent
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] status;
    logic [31:0] irq;
    logic [31:0] allowed = header_value("IRQ_FAILED");
    read_reg(d, RI_STATUS, status);
    if (field_value(status, rd2d_reg_map::field[RF_STATUS_STATE], 5) != TS_FAILED ||
        status[rd2d_reg_map::field[RF_STATUS_ACTIVE]] !== 1'b0 || status[failed_shift] !== 1'b1)
      fail($sformatf("%s: die %s REG_STATUS expected TS_FAILED with FAILED set, seen %08h", test_name, dies[d], status));

    // the partner of a bad echo passes its own barrier and enables its receiver in TS_MARKER
    if (fault == FAULT_ECHO && d != faulty) allowed |= header_value("IRQ_CRC_ERR");
    read_reg(d, RI_IRQ_STATUS, irq);
    if ((irq & header_value("IRQ_FAILED")) == 0 || (irq & ~allowed) != 0)
      fail($sformatf("%s: die %s REG_IRQ_STATUS expected FAILED%s and no other cause, seen %08h", test_name, dies[d],
                     allowed == header_value("IRQ_FAILED") ? "" : " (CRC_ERR allowed)", irq));
    if (env.apb[d].vif.irq !== 1'b1)
      fail($sformatf("%s: die %s o_irq expected high with FAILED enabled, seen %b", test_name, dies[d],
                     env.apb[d].vif.irq));
    fail_requests(d, requests[d], sent_cycle[d]);
    $display("%s: die %s sent SBM_FAIL %s", test_name, dies[d], describe_fails(requests[d], sent_cycle[d]));
    $display("%s: die %s training requests%s", test_name, dies[d], describe_requests(d));
  end

  // ATTEMPTS as written, against the attempts seen
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] train;
    read_reg(d, RI_CFG_TRAIN, train);
    $display("%s: die %s REG_CFG_TRAIN %08h", test_name, dies[d], train);
    if (caps_entries[d] != expected)
      fail($sformatf("%s: die %s expected to enter TS_FAILED after attempt %0d, seen after attempt %0d", test_name,
                     dies[d], expected, caps_entries[d]));
  end

  // one SBM_FAIL with the reason for every attempt but the last, then one final
  begin
    logic [SB_FRAME_W-1:0] own[$] = requests[faulty];
    int sent = 0;
    int finals = 0;
    foreach (own[i]) begin
      if (fail_final(own[i])) finals++;
      else begin
        sent++;
        if (fail_reason(own[i]) != reason)
          fail($sformatf("%s: die %s SBM_FAIL reason expected %0d, seen %0d", test_name, dies[faulty], reason,
                         fail_reason(own[i])));
      end
    end
    if (sent != expected - 1 || finals != 1 || own.size() == 0 || !fail_final(own[$]))
      fail($sformatf(
           "%s: die %s expected to send SBM_FAIL reason %0d for each of its first %0d attempts and a final one last, seen %s",
           test_name, dies[faulty], reason, expected - 1, describe_fails(own, sent_cycle[faulty])));
  end

  // lane results of the last attempt
  for (int d = 0; d < DIES; d++) begin
    logic [LANES-1:0] sweep = '0;
    logic [LANES-1:0] corr = '0;
    logic [LANES-1:0] dead = '0;
    for (int l = 0; l < LANES; l++) begin
      logic [31:0] lane;
      read_reg(d, RI_LANE_BASE, lane, 4 * l);
      sweep[l] = lane[rd2d_reg_map::field[RF_LANE_FAIL_SWEEP]];
      corr[l]  = lane[rd2d_reg_map::field[RF_LANE_FAIL_CORR]];
      dead[l]  = env.phy_cfg[d].dead[l];
    end
    $display("%s: die %s lanes failing the sweep %017h, failing correlation %017h", test_name, dies[d], sweep, corr);
    if (fault == FAULT_LANE_MAP && d == faulty && sweep != dead)
      fail($sformatf("%s: die %s lanes failing the sweep expected to be the dead lanes %017h, seen %017h", test_name,
                     dies[d], dead, sweep));
  end
  if (fault == FAULT_ECHO && g_die[0].u_sb.echoes_corrupted < expected)
    fail($sformatf("%s: an echo corrupted on each of %0d attempts expected, seen %0d", test_name, expected,
                   g_die[0].u_sb.echoes_corrupted));

  // the ports answer on their own in TS_FAILED
  env.sb.link_reset();
  if (ports) begin
    for (int d = 0; d < DIES; d++) begin
      only_slverr[d] = 1'b1;
      read_reg(d, RI_CNT_DROP, drops[d]);
      answered_b[d] = slverr_b[d];
      answered_r[d] = slverr_r[d];
    end
    traffic(20, 20, packets);
    expect_within("every transfer answered in TS_FAILED", 250000);
    for (int i = 0; i < 200000 && !env.traffic_idle(); i++) @(posedge link_clk[0]);
    if (!env.traffic_idle()) begin
      for (int d = 0; d < DIES; d++)
        fail($sformatf(
             "%s: die %s 20 writes, 20 reads and %0d stream packets expected done in TS_FAILED within 200000 link cycles, seen %0d B and %0d R beats answered, %0d packets not sent, manager idle %b, stream source idle %b",
             test_name, dies[d], packets, slverr_b[d] - answered_b[d], slverr_r[d] - answered_r[d],
             env.src[d].packets_left, env.mgr[d].idle(), env.src[d].idle()));
      return;
    end
    settle_drop_count();
    for (int d = 0; d < DIES; d++) begin
      logic [31:0] value;
      read_reg(d, RI_CNT_DROP, value);
      if (value - drops[d] != packets)
        fail($sformatf("%s: die %s REG_CNT_DROP expected +%0d for the packets sent in TS_FAILED, seen +%0d", test_name,
                       dies[d], packets, value - drops[d]));
      if (slverr_b[d] - answered_b[d] != 20 || slverr_r[d] - answered_r[d] < 20)
        fail($sformatf("%s: die %s 20 writes and 20 reads expected answered SLVERR in TS_FAILED, seen %0d B and %0d R beats",
                       test_name, dies[d], slverr_b[d] - answered_b[d], slverr_r[d] - answered_r[d]));
      only_slverr[d] = 1'b0;
    end
  end

  // the fault clears and software asks for a retrain
  set_train_fault(fault, 1'b0);
  for (int d = 0; d < DIES; d++) begin
    env.apb[d].write(RI_CFG_TRAIN, header_value("CFG_TRAIN_RESET"));
    env.phy[d].last_data_seq = -1;
  end
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  wait_link_up("both dies in TS_ACTIVE after a retrain request in TS_FAILED");
  env.sb.link_up();
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CNT_CRC, crc_at_linkup[d]);
    expect_irq(d, "LINK_UP");
  end
  traffic(60, 60, 60);
  drain(400000);
endtask

// a lane that carries another lane's stream, shifted, passes the sweep, fails correlation and is repaired
task automatic test_corr_shifted();
  int lane[DIES] = '{12, 50};
  int source[DIES] = '{13, 5};
  int shift[DIES] = '{32, 200};
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.phy_cfg[d].copy_lane = lane[d];
    env.phy_cfg[d].copy_from = source[d];
    env.phy_cfg[d].copy_shift = shift[d];
  end
  bring_up();
  for (int d = 0; d < DIES; d++) begin
    logic [LANES-1:0] expected = '0;
    logic [LANES-1:0] received;
    logic [LANES-1:0] sent;
    logic [31:0] status;
    logic [31:0] partner;
    logic [31:0] value;
    expected[lane[d]] = 1'b1;
    read_fail_lanes(d, 1'b0, received);
    read_fail_lanes(1 - d, 1'b1, sent);
    $display("%s: into die %s lane %0d carries lane %0d %0d bits later, receive map %017h, partner transmit map %017h",
             test_name, dies[d], lane[d], source[d], shift[d], received, sent);
    if (received != expected || sent != expected)
      fail($sformatf("%s: die %s receive map and die %s transmit map expected %017h, seen %017h and %017h", test_name,
                     dies[d], dies[1-d], expected, received, sent));
    read_reg(d, RI_LANE_BASE, value, 4 * lane[d]);
    if (value[rd2d_reg_map::field[RF_LANE_FAIL_SWEEP]] !== 1'b0 || value[rd2d_reg_map::field[RF_LANE_FAIL_CORR]] !== 1'b1)
      fail($sformatf("%s: die %s lane %0d expected to pass the sweep and fail correlation, seen REG_LANE %08h",
                     test_name, dies[d], lane[d], value));
    read_reg(d, RI_STATUS, status);
    read_reg(1 - d, RI_STATUS, partner);
    if (rx_width_of(status) != WIDTH_X64 || tx_width_of(partner) != WIDTH_X64)
      fail($sformatf("%s: into die %s width expected x64 on both dies, seen receive %0d and transmit %0d", test_name,
                     dies[d], rx_width_of(status), tx_width_of(partner)));
  end
  use_random_streams();
  traffic(60, 60, 60);
  drain(400000);
endtask

task automatic run_fail_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "fail_clk_cal": test_train_fail(FAULT_CLK_CAL, 1'b0);
    "fail_lane_map": test_train_fail(FAULT_LANE_MAP, 1'b0);
    "fail_echo": test_train_fail(FAULT_ECHO, 1'b0);
    "fail_ports": test_train_fail(FAULT_CLK_CAL, 1'b1);
    "fail_settings": test_train_fail(FAULT_CLK_CAL, 1'b0, 1);
    "corr_shifted": test_corr_shifted();
    default: found = 1'b0;
  endcase
endtask
