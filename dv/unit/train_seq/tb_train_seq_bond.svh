  // SBM_FAIL sent by each die, and the last state of training reached
  fail_payload_t bond_fails[2][$];
  train_state_e furthest[2];
  int resumes[2];

  function automatic bit past_caps(input train_state_e state);
    return !(state inside {TS_RESET, TS_SB_UP, TS_CAPS, TS_FAILED});
  endfunction

  task automatic watch_bond();
    furthest = '{TS_RESET, TS_RESET};
    resumes  = '{0, 0};
    fork
      forever begin
        @(posedge link_clk[0]);
        if (msg_tx_valid[0] && msg_tx_ready[0] && msg_tx[0].code == SBM_FAIL)
          bond_fails[0].push_back(tx_payload[0].fail);
        if (past_caps(state[0])) furthest[0] = state[0];
        if (ll_ctrl[0].resume) resumes[0]++;
      end
      forever begin
        @(posedge link_clk[1]);
        if (msg_tx_valid[1] && msg_tx_ready[1] && msg_tx[1].code == SBM_FAIL)
          bond_fails[1].push_back(tx_payload[1].fail);
        if (past_caps(state[1])) furthest[1] = state[1];
        if (ll_ctrl[1].resume) resumes[1]++;
      end
    join_none
  endtask

  function automatic place_e place_without(input int dead_module);
    return (dead_module == 0) ? PLACE_M1 : PLACE_M0;
  endfunction

  task automatic expect_places(input string what, input place_e place0, input place_e place1);
    if (rx_place[0] != place0 || rx_place[1] != place1)
      $error("%s: receive placements %s %s, expected %s %s", what, rx_place[0].name(),
             rx_place[1].name(), place0.name(), place1.name());
  endtask

  task automatic expect_map(input string what, input int die, input int module_index,
                            input width_e width, input logic [LANES-1:0] lanes);
    lane_map_t expected;
    expected = '{width: width, failed: lanes};
    if (rx_map[die][module_index] != expected)
      $error("%s: die %0d module %0d map %s %0h, expected %s %0h", what, die, module_index,
             rx_map[die][module_index].width.name(), rx_map[die][module_index].failed,
             width.name(), lanes);
  endtask

  task automatic expect_kept(input string what, input int resets_before[2],
                             input int retrains_before[2]);
    if (link_resets[0] != resets_before[0] || link_resets[1] != resets_before[1])
      $error("%s: the retrain reset a link layer", what);
    if (retrains[0] != retrains_before[0] + 1 || retrains[1] != retrains_before[1] + 1)
      $error("%s: retrains counted %0d and %0d, expected one each", what,
             retrains[0] - retrains_before[0], retrains[1] - retrains_before[1]);
  endtask

  task automatic software_retrain(input int die);
    @(posedge link_clk[die]);
    sw_retrain[die] = 1'b1;
    @(posedge link_clk[die]);
    sw_retrain[die] = 1'b0;
  endtask

  task automatic replay_retrain(input int die, input int stack);
    @(posedge link_clk[die]);
    retry_retrain[die][stack] = 1'b1;
    @(posedge link_clk[die]);
    retry_retrain[die][stack] = 1'b0;
  endtask

  // the drift tracker holds its request until clock calibration starts again
  task automatic headroom_retrain(input int die, input int module_index);
    @(posedge link_clk[die]);
    drift_retrain[die][module_index] = 1'b1;
    @(posedge link_clk[die] iff cal_start[die][module_index]);
    drift_retrain[die][module_index] = 1'b0;
  endtask

  task automatic retrain_done(input string what);
    if (active == 2'b11) wait (active != 2'b11);
    wait_active(what, 300000);
  endtask

  task automatic check_clean(input string what);
    if (deskew_errors != 0) $error("%s: deskew pattern errors %0d", what, deskew_errors);
    if (track_errors[0] != 0 || track_errors[1] != 0)
      $error("%s: drift trackers wrong %0d/%0d cycles", what, track_errors[0], track_errors[1]);
    if (parity_errors != 0) $error("%s: deskew starts at odd multiframe counts", what);
    if (barrier_errors != 0) $error("%s: barriers passed early %0d", what, barrier_errors);
    if (exclude_errors != 0) $error("%s: deskew exclusions wrong %0d", what, exclude_errors);
  endtask

  task automatic no_fails(input string what);
    if (bond_fails[0].size() != 0 || bond_fails[1].size() != 0)
      $error("%s: SBM_FAIL sent %0d and %0d times", what, bond_fails[0].size(),
             bond_fails[1].size());
  endtask

  task automatic wait_fails(input int die, input int count, input string what);
    for (int cycle = 0; bond_fails[die].size() < count; cycle++) begin
      @(posedge link_clk[die]);
      if (cycle > 300000) $fatal(1, "%s: die %0d sent no SBM_FAIL", what, die);
    end
  endtask

  task automatic bond_test();
    string test;
    int resets_before[2];
    int retrains_before[2];

    if (!$value$plusargs("bond=%s", test)) $fatal(1, "no bonded test named");
    watch_bond();

    // both modules train, and retrains from either stack and either module keep both stacks
    if (test == "both") begin
      wait_active("bonded start", 300000);
      expect_places("bonded start", PLACE_SPLIT, PLACE_SPLIT);
      for (int die = 0; die < 2; die++) begin
        for (int module_index = 0; module_index < 2; module_index++)
          expect_map("bonded start", die, module_index, WIDTH_X64, '0);
      end
      if (link_resets[0] == 0 || link_resets[1] == 0) $error("fresh link without link reset");

      resets_before   = link_resets;
      retrains_before = retrains;
      replay_retrain(0, 1);
      retrain_done("stack 1 replay timer");
      expect_kept("stack 1 replay timer", resets_before, retrains_before);
      expect_places("stack 1 replay timer", PLACE_SPLIT, PLACE_SPLIT);

      resets_before   = link_resets;
      retrains_before = retrains;
      headroom_retrain(1, 1);
      retrain_done("module 1 headroom");
      expect_kept("module 1 headroom", resets_before, retrains_before);

      resets_before   = link_resets;
      retrains_before = retrains;
      headroom_retrain(0, 0);
      retrain_done("module 0 headroom");
      expect_kept("module 0 headroom", resets_before, retrains_before);
      if (resumes[0] != 3 || resumes[1] != 3)
        $error("link layers resumed %0d and %0d times, expected 3", resumes[0], resumes[1]);
      no_fails("both modules");
      check_clean("both modules");
      $display("tb_train_seq: PASS both modules, frame drops %0d", drops);
    end

    // One die's receive on one module is dead from the start. At later retrains the module
    // loses only its forwarded clock, then has a clock but no clean half, and then trains again.
    if (test == "dead") begin
      int die;
      int dead;
      place_e place[2];
      if (!$value$plusargs("dead_die=%d", die)) die = 0;
      if (!$value$plusargs("dead_module=%d", dead)) dead = 1;
      cal_fail_plan[die][dead] = 1'b1;
      sweep_fail_plan[die][dead] = '1;
      wait_active("dead module", 300000);
      place = '{PLACE_SPLIT, PLACE_SPLIT};
      place[die] = place_without(dead);
      expect_places("dead module", place[0], place[1]);
      expect_map("dead module", die, dead, WIDTH_NONE, '0);
      expect_map("dead module", die, 1 - dead, WIDTH_X64, '0);
      expect_map("dead module", 1 - die, dead, WIDTH_X64, '0);
      if (track_enable[die][dead] || !track_enable[die][1-dead])
        $error("drift trackers %b with module %0d dead", track_enable[die], dead);

      sweep_fail_plan[die][dead] = 68'h1 << 7;
      resets_before   = link_resets;
      retrains_before = retrains;
      replay_retrain(die, dead);
      retrain_done("no clock");
      expect_kept("no clock", resets_before, retrains_before);
      expect_places("no clock", place[0], place[1]);
      expect_map("no clock", die, dead, WIDTH_NONE, '0);

      cal_fail_plan[die][dead] = 1'b0;
      sweep_fail_plan[die][dead] = (68'h7 << 1) | (68'h7 << 33);
      resets_before   = link_resets;
      retrains_before = retrains;
      software_retrain(die);
      retrain_done("no clean half");
      expect_kept("no clean half", resets_before, retrains_before);
      expect_places("no clean half", place[0], place[1]);
      expect_map("no clean half", die, dead, WIDTH_NONE, '0);
      if (track_enable[die] != 2'b11) $error("drift trackers %b with a clock", track_enable[die]);

      sweep_fail_plan[die][dead] = '0;
      resets_before   = link_resets;
      retrains_before = retrains;
      software_retrain(1 - die);
      retrain_done("module back");
      expect_kept("module back", resets_before, retrains_before);
      expect_places("module back", PLACE_SPLIT, PLACE_SPLIT);
      expect_map("module back", die, dead, WIDTH_X64, '0);
      no_fails("dead module");
      check_clean("dead module");
      $display("tb_train_seq: PASS die %0d module %0d dead, frame drops %0d", die, dead, drops);
    end

    // module 1 of die 1 at x32 beside module 0 repaired at x64, then both dies forced to x32
    if (test == "x32") begin
      sweep_fail_plan[1][1] = 68'h3f << 33;
      sweep_fail_plan[1][0] = 68'h1 << 5;
      corr_fail_plan[1][0] = 68'h1 << 66;
      wait_active("x32 module", 300000);
      expect_places("x32 module", PLACE_SPLIT, PLACE_SPLIT);
      expect_map("x32 module", 1, 0, WIDTH_X64, (68'h1 << 5) | (68'h1 << 66));
      expect_map("x32 module", 1, 1, WIDTH_X32_LO, '0);
      expect_map("x32 module", 0, 1, WIDTH_X64, '0);
      if (marker_latency[1][1] != marker_latency[1][0] + 1)
        $error("x32 module: D of the x64 and x32 stacks %0d and %0d, expected a clock apart",
               marker_latency[1][0], marker_latency[1][1]);

      cfg_pending[0].force_x32 = 1'b1;
      resets_before   = link_resets;
      retrains_before = retrains;
      software_retrain(0);
      retrain_done("forced x32");
      expect_kept("forced x32", resets_before, retrains_before);
      expect_places("forced x32", PLACE_SPLIT, PLACE_SPLIT);
      expect_map("forced x32", 1, 0, WIDTH_X32_HI, '0);
      expect_map("forced x32", 1, 1, WIDTH_X32_LO, '0);
      expect_map("forced x32", 0, 0, WIDTH_X32_LO, '0);
      expect_map("forced x32", 0, 1, WIDTH_X32_LO, '0);
      no_fails("x32 module");
      check_clean("x32 module");
      $display("tb_train_seq: PASS x32 on one module, frame drops %0d", drops);
    end

    // Stack 1's MARKER from die 0 arrives a clock later than stack 0's, so die 1 fails
    // every attempt with reason 5 until the delays are equal again. With +x32, module 1 of
    // die 1 runs x32 and its flight is a clock shorter instead, so both stacks measure one D
    // although the modules differ. With equal delays the x32 stack then measures a clock more.
    if (test == "d_unequal") begin
      int attempts;
      bit x32;
      x32 = $test$plusargs("x32");
      if (x32) sweep_fail_plan[1][1] = 68'h3f << 33;
      attempts_fail = 1;
      marker_flight[0][1] = x32 ? 11 : 13;
      attempts = (cfg_pending[1].attempts == 0) ? 1 : cfg_pending[1].attempts;
      for (int cycle = 0; failed != 2'b11; cycle++) begin
        @(posedge link_clk[0]);
        if (cycle > 600000)
          $fatal(1, "TS_FAILED not reached: states %s %s", state[0].name(), state[1].name());
      end
      if (bond_fails[1].size() != attempts) begin
        $error("die 1 sent %0d SBM_FAIL, expected %0d", bond_fails[1].size(), attempts);
      end else begin
        for (int attempt = 0; attempt < attempts - 1; attempt++) begin
          if (bond_fails[1][attempt].reason != FAIL_D_UNEQUAL || bond_fails[1][attempt].last)
            $error("attempt %0d failed with reason %0d, last %0d", attempt,
                   bond_fails[1][attempt].reason, bond_fails[1][attempt].last);
        end
        if (!bond_fails[1][attempts-1].last) $error("no final SBM_FAIL on entering TS_FAILED");
      end
      for (int index = 0; index < bond_fails[0].size(); index++) begin
        if (!bond_fails[0][index].last && bond_fails[0][index].reason != FAIL_TIMEOUT)
          $error("die 0 failed an attempt with reason %0d", bond_fails[0][index].reason);
      end

      marker_flight[0][1] = 12;
      repeat (2000) @(posedge link_clk[0]);
      attempts_fail = 0;
      bond_fails[0].delete();
      bond_fails[1].delete();
      software_retrain(0);
      wait_active("equal D", 300000);
      for (int die = 0; die < 2; die++) begin
        if (marker_latency[die][1] != marker_latency[die][0] + ((x32 && die == 1) ? 1 : 0))
          $error("die %0d: D of the stacks %0d and %0d", die, marker_latency[die][0],
                 marker_latency[die][1]);
      end
      if (x32) expect_map("equal D", 1, 1, WIDTH_X32_LO, '0);
      no_fails("equal D");
      check_clean("unequal D");
      $display("tb_train_seq: PASS unequal D, frame drops %0d", drops);
    end

    // A die of the other build fails every attempt with reason 6, and so does this one.
    if (test == "other_build") begin
      int failed_seen[2];
      logic [1:0] failed_before;
      attempts_fail = 1;
      failed_seen = '{0, 0};
      failed_before = '0;
      for (int cycle = 0; cycle < 400000; cycle++) begin
        @(posedge link_clk[0]);
        for (int die = 0; die < 2; die++) begin
          if (failed[die] && !failed_before[die]) failed_seen[die]++;
        end
        failed_before = failed;
      end
      for (int die = 0; die < 2; die++) begin
        int build_fails;
        build_fails = 0;
        if (furthest[die] != TS_RESET) $error("die %0d reached %s", die, furthest[die].name());
        if (failed_seen[die] == 0) $error("die %0d never entered TS_FAILED", die);
        for (int index = 0; index < bond_fails[die].size(); index++) begin
          if (bond_fails[die][index].last) continue;
          if (bond_fails[die][index].reason == FAIL_BUILD) build_fails++;
          else $error("die %0d failed with reason %0d", die, bond_fails[die][index].reason);
        end
        if (build_fails == 0) $error("die %0d never failed an attempt for the build", die);
        $display("die %0d: %0d attempts failed for the build, TS_FAILED %0d times", die,
                 build_fails, failed_seen[die]);
      end
      $display("tb_train_seq: PASS other build, frame drops %0d", drops);
    end

    // A retrain moves both stacks onto module 1 of die 1's receive, and a later one back.
    if (test == "place_change") begin
      wait_active("split", 300000);
      expect_places("split", PLACE_SPLIT, PLACE_SPLIT);

      sweep_fail_plan[1][0] = '1;
      resets_before   = link_resets;
      retrains_before = retrains;
      replay_retrain(1, 0);
      retrain_done("onto module 1");
      expect_kept("onto module 1", resets_before, retrains_before);
      expect_places("onto module 1", PLACE_SPLIT, PLACE_M1);
      if (tx_place[0] != PLACE_M1) $error("die 0 transmits with %s", tx_place[0].name());
      expect_map("onto module 1", 1, 0, WIDTH_NONE, '0);

      sweep_fail_plan[1][0] = '0;
      resets_before   = link_resets;
      retrains_before = retrains;
      headroom_retrain(0, 1);
      retrain_done("back to split");
      expect_kept("back to split", resets_before, retrains_before);
      expect_places("back to split", PLACE_SPLIT, PLACE_SPLIT);
      if (tx_place[0] != PLACE_SPLIT) $error("die 0 transmits with %s", tx_place[0].name());
      if (resumes[0] != 2 || resumes[1] != 2)
        $error("link layers resumed %0d and %0d times, expected 2", resumes[0], resumes[1]);
      no_fails("placement change");
      check_clean("placement change");
      $display("tb_train_seq: PASS placement change at a retrain, frame drops %0d", drops);
    end

    // Die 1's receive has no module that trains, first with no clock on either module, then
    // with no clock on module 0 and no clean half on module 1. Both attempts fail with reason 3.
    if (test == "no_module") begin
      for (int die = 0; die < 2; die++) cfg_pending[die].attempts = 4'd4;
      attempts_fail = 1;
      cal_fail_plan[1] = 2'b11;
      wait_fails(1, 1, "no clock");
      cal_fail_plan[1] = 2'b01;
      sweep_fail_plan[1][1] = (68'h7 << 1) | (68'h7 << 33);
      wait_fails(1, 2, "no width");
      cal_fail_plan[1] = 2'b00;
      sweep_fail_plan[1] = '0;
      wait_active("module back", 300000);
      attempts_fail = 0;
      expect_places("module back", PLACE_SPLIT, PLACE_SPLIT);
      for (int index = 0; index < 2; index++) begin
        if (bond_fails[1][index].reason != FAIL_LANE_MAP || bond_fails[1][index].last)
          $error("die 1 failed attempt %0d with reason %0d", index, bond_fails[1][index].reason);
      end
      if (bond_fails[1].size() != 2 || bond_fails[0].size() != 0)
        $error("SBM_FAIL sent %0d and %0d times", bond_fails[0].size(), bond_fails[1].size());
      check_clean("no module");
      $display("tb_train_seq: PASS no module trains, frame drops %0d", drops);
    end

    // Die 0 sends SBM_MAP1 with another placement than SBM_MAP, then both with a placement
    // that the widths do not give. Die 1 fails both attempts with reason 3.
    if (test == "bad_place") begin
      for (int die = 0; die < 2; die++) cfg_pending[die].attempts = 4'd4;
      tamper_place[0] = PLACE_M0;
      tamper_left[0] = 1;
      wait_fails(1, 1, "unequal placements");
      tamper_map0[0] = 1'b1;
      tamper_left[0] = 2;
      wait_fails(1, 2, "placement against the widths");
      wait_active("good placement", 300000);
      expect_places("good placement", PLACE_SPLIT, PLACE_SPLIT);
      for (int index = 0; index < 2; index++) begin
        if (bond_fails[1][index].reason != FAIL_LANE_MAP || bond_fails[1][index].last)
          $error("die 1 failed attempt %0d with reason %0d", index, bond_fails[1][index].reason);
      end
      if (bond_fails[1].size() != 2 || bond_fails[0].size() != 0)
        $error("SBM_FAIL sent %0d and %0d times", bond_fails[0].size(), bond_fails[1].size());
      if (tamper_left[0] != 0) $error("%0d map messages left to rewrite", tamper_left[0]);
      $display("tb_train_seq: PASS placements that do not fit, frame drops %0d", drops);
    end

    // A software retrain waits behind a held step message, then fabric resets of die 0
    // come while active and after the flits of a retrain started.
    if (test == "resets") begin
      int cycles;
      wait_active("bonded start", 300000);
      @(posedge link_clk[1]);
      hold_armed = 1'b1;
      sw_retrain[1] = 1'b1;
      @(posedge link_clk[1]);
      sw_retrain[1] = 1'b0;
      wait (active != 2'b11);
      wait_active("held step message", 300000);
      if (!hold_r || !msg_tx_valid[0]) $fatal(1, "die 0 active with no message waiting");
      resets_before   = link_resets;
      retrains_before = retrains;
      software_retrain(0);
      repeat (100) @(posedge link_clk[0]);
      if (!active[0]) $error("die 0 left TS_ACTIVE before its message was taken");
      hold_release = 1'b1;
      for (cycles = 0; active[0] && cycles < 5000; cycles++) @(posedge link_clk[0]);
      if (active[0]) $fatal(1, "software retrain made while a message waited was lost");
      retrain_done("retrain after the held message");
      expect_kept("retrain after the held message", resets_before, retrains_before);
      expect_places("retrain after the held message", PLACE_SPLIT, PLACE_SPLIT);

      resets_before   = link_resets;
      retrains_before = retrains;
      @(posedge link_clk[0]);
      fab_reset[0] = 1'b1;
      @(posedge link_clk[0]);
      fab_reset[0] = 1'b0;
      wait (!active[0]);
      wait_active("fabric reset", 300000);
      if (link_resets[0] == resets_before[0] || link_resets[1] == resets_before[1])
        $error("fabric reset while active kept a link layer");
      if (retrains != retrains_before) $error("fabric reset counted as a retrain");
      if (fab_down[0]) $error("fabric reset not cleared by a link reset");

      resets_before = link_resets;
      software_retrain(1);
      wait (state[0] == TS_MARKER);
      @(posedge link_clk[0]);
      fab_reset[0] = 1'b1;
      @(posedge link_clk[0]);
      fab_reset[0] = 1'b0;
      wait_active("fabric reset in training", 300000);
      if (link_resets[0] == resets_before[0] || link_resets[1] == resets_before[1])
        $error("fabric reset in training kept a link layer");
      expect_places("fabric reset in training", PLACE_SPLIT, PLACE_SPLIT);
      no_fails("resets");
      check_clean("resets");
      $display("tb_train_seq: PASS bonded held retrain and fabric resets, frame drops %0d", drops);
    end

    // Die 1 answers the first SBM_MAP1 with a wrong echo. Die 0 fails that attempt with
    // reason 4, and the next attempt comes up.
    if (test == "bad_echo") begin
      for (int die = 0; die < 2; die++) cfg_pending[die].attempts = 4'd4;
      echo_flip_left[1] = 1;
      wait_fails(0, 1, "wrong module 1 echo");
      wait_active("echo again", 300000);
      expect_places("echo again", PLACE_SPLIT, PLACE_SPLIT);
      if (bond_fails[0].size() != 1 || bond_fails[0][0].reason != FAIL_ECHO || bond_fails[0][0].last)
        $error("die 0 sent %0d SBM_FAIL, the first with reason %0d, expected one with reason %0d",
               bond_fails[0].size(), bond_fails[0][0].reason, FAIL_ECHO);
      if (bond_fails[1].size() != 0) $error("die 1 sent SBM_FAIL %0d times", bond_fails[1].size());
      if (echo_flip_left[1] != 0) $error("the wrong echo was never sent");
      check_clean("wrong echo");
      $display("tb_train_seq: PASS wrong module 1 echo, frame drops %0d", drops);
    end

    // the first SBM_MAP1 of die 0 and the first SBM_MAP1_ECHO of die 1 are lost on the wire
    if (test == "lost_message") begin
      cut_code[0]  = SBM_MAP1;
      cut_code[1]  = SBM_MAP1_ECHO;
      cut_armed    = 2'b11;
      wait_active("lost messages", 300000);
      expect_places("lost messages", PLACE_SPLIT, PLACE_SPLIT);
      if (cuts[0] != 1 || cuts[1] != 1) $error("frames cut %0d and %0d", cuts[0], cuts[1]);
      if (code_frames[0] < 2 || code_frames[1] < 2)
        $error("lost frames sent %0d and %0d times", code_frames[0], code_frames[1]);
      no_fails("lost messages");
      check_clean("lost messages");
      $display("tb_train_seq: PASS lost map messages, frames of the codes %0d %0d, frame drops %0d",
               code_frames[0], code_frames[1], drops);
    end
  endtask
