// sideband, stream drop and drift corners

task automatic run_gaps_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "sb_retx_training": test_sb_retx_training();
    "drop_link_reset": test_drop_link_reset();
    "drift_x32_halves": test_drift_x32_halves();
    "retrain_sb_waiting": test_retrain_sb_waiting();
    default: found = 1'b0;
  endcase
endtask

typedef struct {
  realtime start;
  realtime finish;
  logic [SB_FRAME_W-1:0] bits;
  bit killed;
} sb_frame_t;

localparam int TRAIN_TIMEOUT_CYCLES = 2048 * 64;

// idle bit times between sideband frames, at four sideband clocks a bit
localparam int SB_GAP_CLOCKS = 8 * 4;

// sideband frames by sending die
sb_frame_t frames_from[DIES][$];
realtime frame_start[DIES];
bit frame_killed[DIES] = '{1'b0, 1'b0};
int kill_request_code[DIES] = '{-1, -1};
int kill_step[DIES] = '{-1, -1};
int kill_reply_code[DIES] = '{-1, -1};
int unsigned killed_frames[DIES] = '{0, 0};
int unsigned repeats[DIES] = '{0, 0};
logic [SB_FRAME_W-9:0] last_request[DIES];
bit request_seen[DIES] = '{1'b0, 1'b0};
bit sideband_log = 1'b1;

bit kill_after_step5 = 1'b0;

function automatic int frame_code(logic [SB_FRAME_W-1:0] bits);
  return int'(bits[7:2]);
endfunction

function automatic logic [SB_PAYLOAD_W-1:0] frame_payload(logic [SB_FRAME_W-1:0] bits);
  return bits[8+:SB_PAYLOAD_W];
endfunction

function automatic string frame_text(logic [SB_FRAME_W-1:0] bits);
  logic [SB_PAYLOAD_W-1:0] payload = frame_payload(bits);
  string kind = bits[0] ? "reply" : "request";
  case (frame_code(bits))
    SBM_CAPS:
    return $sformatf("%s SBM_CAPS seq %0b epoch %0d fresh %0b", kind, bits[1], payload[6:4], payload[3]);
    SBM_STEP: return $sformatf("%s SBM_STEP seq %0b step %0d epoch %0d", kind, bits[1], payload[2:0], payload[47:45]);
    SBM_MAP: return $sformatf("%s SBM_MAP seq %0b epoch %0d", kind, bits[1], payload[47:45]);
    SBM_MAP_ECHO: return $sformatf("%s SBM_MAP_ECHO seq %0b epoch %0d", kind, bits[1], payload[47:45]);
    SBM_RETRAIN: return $sformatf("%s SBM_RETRAIN seq %0b cause %0h", kind, bits[1], payload);
    SBM_FAIL:
    return $sformatf(
        "%s SBM_FAIL seq %0b reason %0d final %0b epoch %0d", kind, bits[1], payload[2:0], payload[3], payload[47:45]
    );
    default: return $sformatf("%s code %02h seq %0b payload %0h", kind, frame_code(bits), bits[1], payload);
  endcase
endfunction

// decided from the first 11 bits, while the frame is still on the wire
function automatic bit kill_frame(int sender, logic [SB_FRAME_W-1:0] bits);
  if (sender == 0 && kill_after_step5 && !bits[0] && frame_code(bits) == SBM_STEP && bits[10:8] == 3'd5)
    kill_reply_code[1] = SBM_STEP;
  if (!bits[0] && frame_code(bits) == kill_request_code[sender] &&
      (kill_step[sender] < 0 || int'(bits[10:8]) == kill_step[sender]))
    return 1'b1;
  return bits[0] && frame_code(bits) == kill_reply_code[sender];
endfunction

// a new request toggles seq, so an unchanged one is a retransmission
function automatic void frame_done(int sender, logic [SB_FRAME_W-1:0] bits);
  sb_frame_t frame;
  frame.start = frame_start[sender];
  frame.finish = $realtime;
  frame.bits = bits;
  frame.killed = frame_killed[sender];
  frames_from[sender].push_back(frame);
  frame_killed[sender] = 1'b0;
  if (!bits[0]) begin
    if (request_seen[sender] && bits[SB_FRAME_W-9:0] == last_request[sender]) repeats[sender]++;
    last_request[sender] = bits[SB_FRAME_W-9:0];
    request_seen[sender] = 1'b1;
  end
  if (sideband_log && frame_code(bits) >= SBM_CAPS && frame_code(bits) <= SBM_FAIL)
    $display("%s: die %s sends %s%s, link cycle %0d", test_name, dies[sender], frame_text(bits),
             frame.killed ? " (corrupted)" : "", env.link_cycle());
endfunction

// the channel into die B carries die A's frames, and the channel into die A die B's
task automatic watch_sideband();
  fork
    forever begin
      @(posedge g_die[1].u_sb.in_clk);
      #1;
      if (g_die[1].u_sb.rises == 1) frame_start[0] = $realtime;
      if (g_die[1].u_sb.rises == 11 && kill_frame(0, g_die[1].u_sb.shift)) begin
        g_die[1].u_sb.flip_bit = SB_FRAME_W - 1;
        frame_killed[0] = 1'b1;
        killed_frames[0]++;
      end
    end
    forever begin
      @(posedge g_die[0].u_sb.in_clk);
      #1;
      if (g_die[0].u_sb.rises == 1) frame_start[1] = $realtime;
      if (g_die[0].u_sb.rises == 11 && kill_frame(1, g_die[0].u_sb.shift)) begin
        g_die[0].u_sb.flip_bit = SB_FRAME_W - 1;
        frame_killed[1] = 1'b1;
        killed_frames[1]++;
      end
    end
    forever begin
      @(g_die[1].u_sb.frames);
      frame_done(0, g_die[1].u_sb.shift);
    end
    forever begin
      @(g_die[0].u_sb.frames);
      frame_done(1, g_die[0].u_sb.shift);
    end
  join_none
endtask

function automatic int find_frame(int sender, int from, bit reply, int code, int step = -1);
  for (int i = from; i < frames_from[sender].size(); i++) begin
    logic [SB_FRAME_W-1:0] bits = frames_from[sender][i].bits;
    if (bits[0] == reply && frame_code(bits) == code && (step < 0 || int'(bits[10:8]) == step)) return i;
  end
  return -1;
endfunction

function automatic int last_frame(int sender, bit reply, int code);
  for (int i = frames_from[sender].size() - 1; i >= 0; i--) begin
    logic [SB_FRAME_W-1:0] bits = frames_from[sender][i].bits;
    if (bits[0] == reply && frame_code(bits) == code) return i;
  end
  return -1;
endfunction

bit failed_seen[DIES] = '{1'b0, 1'b0};

task automatic watch_failed();
  int failed_shift = header_value("STATUS_FAILED_SHIFT");
  fork
    forever begin
      @(posedge sb_clk[0]);
      for (int d = 0; d < DIES; d++) if (env.status[d][failed_shift] === 1'b1) failed_seen[d] = 1'b1;
    end
  join_none
endtask

task automatic wait_link_cycles(longint unsigned cycles);
  longint unsigned stop_at = env.link_cycle() + cycles;
  while (env.link_cycle() < stop_at) @(posedge link_clk[0]);
endtask

// every SBM_STEP 1 of die A is lost until die B's step timeout fails the attempt, and the next attempt keeps the
// link-layer state
task automatic test_sb_retx_training();
  logic [31:0] retx[DIES][2];
  logic [31:0] retrains[DIES][2];
  logic [31:0] value;
  int first;
  int fail_index;
  int start_frame[DIES];
  int timeout_sb = 1024;
  real waited;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
  end
  env.set_backpressure(90, 80);
  use_random_streams();
  watch_sideband();
  bring_up();
  watch_failed();
  clear_irqs();
  traffic(200, 200, 200);
  repeat (3000) @(posedge link_clk[0]);
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CNT_SB_RETX, retx[d][0]);
    read_reg(d, RI_CNT_RETRAIN, retrains[d][0]);
    repeats[d] = 0;
    start_frame[d] = frames_from[d].size();
  end

  kill_request_code[0] = SBM_STEP;
  kill_step[0] = 1;
  retrain_from(0, "with die A's SBM_STEP 1 lost");
  expect_within("die B to fail its attempt on the step timeout", TRAIN_TIMEOUT_CYCLES + 60000);
  do begin
    @(posedge sb_clk[0]);
    fail_index = find_frame(1, start_frame[1], 1'b0, SBM_FAIL);
  end while (fail_index < 0);
  kill_request_code[0] = -1;
  kill_step[0] = -1;
  wait_link_up("both dies back in TS_ACTIVE after the failed attempt");
  repeat (5000) @(posedge link_clk[0]);
  stop_traffic();
  drain(600000);

  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CNT_SB_RETX, retx[d][1]);
    read_reg(d, RI_CNT_RETRAIN, retrains[d][1]);
    $display("%s: die %s REG_CNT_SB_RETX +%0d, repeated request frames %0d, REG_CNT_RETRAIN +%0d", test_name, dies[d],
             retx[d][1] - retx[d][0], repeats[d], retrains[d][1] - retrains[d][0]);
    if (retx[d][1] - retx[d][0] != repeats[d])
      fail($sformatf(
           "%s: die %s REG_CNT_SB_RETX expected +%0d, one for every request frame sent again, seen +%0d",
           test_name,
           dies[d],
           repeats[d],
           retx[d][1] - retx[d][0]
           ));
  end

  // retransmission interval
  first = find_frame(0, start_frame[0], 1'b0, SBM_STEP, 1);
  if (first < 0) fail($sformatf("%s: SBM_STEP 1 from die A expected after the retrain, seen none", test_name));
  else begin
    int copies = 0;
    int slow = 0;
    real slow_first = 0.0;
    realtime previous = frames_from[0][first].finish;
    realtime previous_start = frames_from[0][first].start;
    real busy = 0.0;
    int between = 0;
    real slow_expected = 0.0;
    for (int i = first + 1; i < frames_from[0].size(); i++) begin
      sb_frame_t frame = frames_from[0][i];
      // the channel sees a frame end 19 sideband clocks after the last bit, and a start 2 clocks after the first
      if (frame.bits[0] || frame.bits[SB_FRAME_W-9:0] != frames_from[0][first].bits[SB_FRAME_W-9:0]) begin
        busy += (frame.finish - frame.start) / real'(SB_PERIOD_PS[0]) - 17.0 + real'(SB_GAP_CLOCKS);
        between++;
        continue;
      end
      copies++;
      waited = (frame.start - previous) / real'(SB_PERIOD_PS[0]) + 17.0;
      if (copies <= 3)
        $display("%s: die A SBM_STEP 1 copy %0d starts %.1f sideband clocks after the previous start, %.1f after its end, %.1f of them sending other frames",
                 test_name, copies, (frame.start - previous_start) / real'(SB_PERIOD_PS[0]), waited, busy);

      // the timeout counts idle wire only, from the end of the gap after the request
      // a frame's length is seen to within one clock, so each frame sent between widens the window by one
      if (waited < real'(timeout_sb + SB_GAP_CLOCKS) + busy - real'(between)
          || waited > real'(timeout_sb + SB_GAP_CLOCKS) + busy + 4.0) begin
        $display("%s: die A SBM_STEP 1 copy %0d %.1f sideband clocks after the previous end, %.1f of them sending other frames",
                 test_name, copies, waited, busy);
        if (slow == 0) begin
          slow_first = waited;
          slow_expected = real'(timeout_sb + SB_GAP_CLOCKS) + busy;
        end
        slow++;
      end
      previous = frame.finish;
      previous_start = frame.start;
      busy = 0.0;
      between = 0;
    end
    if (slow != 0)
      fail($sformatf(
           "%s: die A SBM_STEP 1 expected again TIMEOUT %0d plus the %0d-clock gap plus other frames sent between, after the end of the previous copy, seen %0d copies outside, the first at %.1f against %.1f",
           test_name,
           timeout_sb,
           SB_GAP_CLOCKS,
           slow,
           slow_first,
           slow_expected
           ));
    $display("%s: die A sent SBM_STEP 1 %0d times, %0d frames corrupted", test_name, copies + 1, killed_frames[0]);
    if (copies < 10)
      fail($sformatf(
           "%s: die A expected to send SBM_STEP 1 again every timeout until die B failed, seen %0d copies",
           test_name,
           copies
           ));
  end

  // failure message of die B
  if (fail_index >= 0) begin
    logic [SB_FRAME_W-1:0] bits = frames_from[1][fail_index].bits;
    logic [SB_PAYLOAD_W-1:0] payload = frame_payload(bits);
    int step1 = find_frame(1, start_frame[1], 1'b0, SBM_STEP, 1);
    int caps = -1;
    for (int i = start_frame[1]; i < fail_index; i++)
    if (!frames_from[1][i].bits[0] && frame_code(frames_from[1][i].bits) == SBM_CAPS) caps = i;
    if (payload[2:0] != 3'd1 || payload[3] != 1'b0)
      fail($sformatf("%s: die B SBM_FAIL expected reason 1 (timeout) and not final, seen %s", test_name, frame_text(
           bits)));
    if (caps < 0 || payload[47:45] != frame_payload(frames_from[1][caps].bits)[6:4])
      fail($sformatf("%s: die B SBM_FAIL expected with the epoch of its last SBM_CAPS, seen %s", test_name,
                     frame_text(bits)));
    if (step1 < 0 || step1 > fail_index)
      fail($sformatf("%s: die B SBM_STEP 1 expected before its SBM_FAIL, seen none", test_name));
    else begin
      real cycles = (frames_from[1][fail_index].start - frames_from[1][step1].start) / link_period_ps();
      $display("%s: die B SBM_FAIL %.0f link cycles after its SBM_STEP 1, step timeout %0d", test_name, cycles,
               TRAIN_TIMEOUT_CYCLES);
      // the step message may follow the calibrate handshake, and the SBM_FAIL may wait behind a reply
      if (cycles < real'(TRAIN_TIMEOUT_CYCLES) - 2500.0 || cycles > real'(TRAIN_TIMEOUT_CYCLES) + 2500.0)
        fail($sformatf(
             "%s: die B SBM_FAIL expected %0d link cycles after its SBM_STEP 1 (within 2500), seen %.0f",
             test_name,
             TRAIN_TIMEOUT_CYCLES,
             cycles
             ));
    end
  end

  // capabilities of the next attempt
  for (int d = 0; d < DIES; d++) begin
    int older = -1;
    int newer = -1;
    for (int i = start_frame[d]; i < frames_from[d].size(); i++) begin
      logic [SB_FRAME_W-1:0] bits = frames_from[d][i].bits;
      if (bits[0] || frame_code(bits) != SBM_CAPS) continue;
      if (frames_from[d][i].start < frames_from[1][fail_index].start) older = i;
      else if (newer < 0) newer = i;
    end
    if (older < 0 || newer < 0)
      fail($sformatf("%s: die %s SBM_CAPS expected before and after die B's SBM_FAIL, seen %0d and %0d", test_name,
                     dies[d], older, newer));
    else begin
      logic [SB_PAYLOAD_W-1:0] old_caps = frame_payload(frames_from[d][older].bits);
      logic [SB_PAYLOAD_W-1:0] new_caps = frame_payload(frames_from[d][newer].bits);
      if (new_caps[6:4] != 3'(old_caps[6:4] + 1) || new_caps[3] != 1'b0)
        fail($sformatf(
             "%s: die %s SBM_CAPS of the next attempt expected epoch %0d and not fresh, seen %s",
             test_name,
             dies[d],
             3'(old_caps[6:4] + 1),
             frame_text(
                 frames_from[d][newer].bits
             )
             ));
    end
  end

  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_IRQ_STATUS, value);
    if (failed_seen[d] || (value & header_value("IRQ_FAILED")) != 0)
      fail($sformatf(
           "%s: die %s expected never in TS_FAILED after one failed attempt, seen it %0b, REG_IRQ_STATUS %08h",
           test_name,
           dies[d],
           failed_seen[d],
           value
           ));
    expect_irq(d, "LINK_DOWN");
    expect_irq(d, "LINK_UP");
  end
endtask

// stream source of die stopped inside a packet that the partner's output has started
task automatic hold_packet_open(int die);
  int partner = 1 - die;
  env.src[die].packets_left = 1;
  expect_within($sformatf("a packet from die %s open at die %s's stream output", dies[die], dies[partner]), 20000);
  while (env.src[die].beat < 3) die_edges("fab", die);
  env.src[die].valid_pct = 0;
  while (!env.sb.out_open[partner]) die_edges("fab", die);
  repeat (2000) @(posedge link_clk[0]);
  if (!env.sb.out_open[partner] || env.src[die].current == null)
    fail($sformatf("%s: a packet from die %s expected open at both ends before the reset, seen output open %0b",
                   test_name, dies[die], env.sb.out_open[partner]));
endtask

task automatic link_reset_of(int die);
  die_edges("link", die);
  env.sb.link_reset();
  for (int d = 0; d < DIES; d++) env.phy[d].last_data_seq = -1;
  link_rst_n[die] <= 1'b0;
  die_edges("sb", die, 20);
  die_edges("link", die);
  link_rst_n[die] <= 1'b1;
  $display("%s: link-domain reset of die %s released at link cycle %0d", test_name, dies[die], env.link_cycle());
endtask

task automatic expect_drops(int die, int expected, string when);
  logic [31:0] value;
  die_edges("sb", die, 64);
  read_reg(die, RI_CNT_DROP, value);
  $display("%s: die %s REG_CNT_DROP %0d %s", test_name, dies[die], value, when);
  if (value != expected)
    fail($sformatf("%s: die %s REG_CNT_DROP expected %0d %s, seen %0d", test_name, dies[die], expected, when, value));
endtask

// a stream packet held open across a link-domain reset of its sender, on each die in turn
task automatic test_drop_link_reset();
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    rd2d_random_workload workload = new(d);
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
    workload.min_beats = 12;
    workload.max_beats = 12;
    env.src[d].workload = workload;
  end
  bring_up();
  traffic(30, 30, 20);
  drain(200000);
  for (int d = 0; d < DIES; d++) expect_drops(d, 0, "after traffic with no link loss");

  for (int round = 0; round < DIES; round++) begin
    int die = round;
    int partner = 1 - die;
    int closes = env.sb.closes[partner];
    hold_packet_open(die);
    link_reset_of(die);
    expect_within($sformatf("die %s to leave TS_ACTIVE after the link-domain reset of die %s", dies[partner],
                            dies[die]), 20000);
    env.wait_not_active(partner);
    wait_link_up($sformatf("both dies back in TS_ACTIVE after the link-domain reset of die %s", dies[die]));
    env.sb.link_up();
    if (env.sb.closes[partner] != closes + 1)
      fail($sformatf("%s: die %s stream output expected to close one packet, seen %0d", test_name, dies[partner],
                     env.sb.closes[partner] - closes));
    expect_drops(die, 0, "after its own link-domain reset, with the open packet's TLAST not yet taken");
    expect_drops(partner, round + 1, $sformatf("after closing the packet of die %s", dies[die]));

    // rest of the open packet
    env.src[die].valid_pct = 100;
    expect_within($sformatf("die %s to take the rest of its open packet", dies[die]), 20000);
    while (!env.src[die].idle()) die_edges("fab", die);
    expect_drops(die, 1, "after the open packet's TLAST was taken");

    traffic(20, 20, 10);
    drain(400000);
    expect_drops(die, 1, "after traffic on the new link");
    expect_drops(partner, round + 1, "after traffic on the new link");
  end
endtask

// half that ended at a code move seen at this edge, 0 for the first. The move was made at the edge before, and the
// partner's PHY model has already taken the word that followed it.
function automatic int half_before(int die);
  rd2d_phy_model monitor = env.phy[1-die];
  if (!monitor.x32_locked) return -1;
  return monitor.x32_second ? 1 : 0;
endfunction

int moves_after[DIES][2];
int steps_after[DIES][2];
int moves_unpaired[DIES] = '{0, 0};

task automatic watch_halves(int die);
  virtual rd2d_phy_if vif = env.phy[die].vif;
  logic [CCODE_W-1:0] clock = vif.ccode;
  int drift = env.phy[die].drift;
  forever begin
    die_edges("link", die);
    if (vif.ccode !== clock) begin
      int half = half_before(die);
      if (half < 0) moves_unpaired[die]++;
      else moves_after[die][half]++;
      clock = vif.ccode;
    end
    if (env.phy[die].drift != drift) begin
      int half = half_before(die);
      if (half >= 0) steps_after[die][half]++;
      drift = env.phy[die].drift;
    end
  end
endtask

// drift at x32 with an odd period, so the steps fall in both halves of a flit
task automatic test_drift_x32_halves();
  int period = 3001;
  logic [31:0] value;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  use_random_streams();
  start_watch();
  bring_up();
  read_reg(0, RI_CFG_LINK, value);
  env.apb[0].write(RI_CFG_LINK, value | (32'h1 << rd2d_reg_map::field[RF_CFG_LINK_FORCE_X32]));
  retrain_for_settings();
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_STATUS, value);
    if (rx_width_of(value) != WIDTH_X32_LO || tx_width_of(value) != WIDTH_X32_LO)
      fail($sformatf("%s: die %s widths expected x32 on lanes 0 to 31 both ways, seen receive %0d transmit %0d",
                     test_name, dies[d], rx_width_of(value), tx_width_of(value)));
    moves_after[d] = '{0, 0};
    steps_after[d] = '{0, 0};
  end
  fork
    watch_halves(0);
    watch_halves(1);
  join_none

  saturate();
  drift_for(16, period, 1);
  drift_for(16, period, -1);
  stop_and_drain();
  report_tracking(1, 1'b0);

  for (int d = 0; d < DIES; d++) begin
    $display(
        "%s: die %s drift steps after a first and a second half %0d and %0d, code moves %0d and %0d, %0d while unpaired",
        test_name, dies[d], steps_after[d][0], steps_after[d][1], moves_after[d][0], moves_after[d][1],
        moves_unpaired[d]);
    if (steps_after[d][0] == 0 || steps_after[d][1] == 0)
      fail($sformatf("%s: die %s drift steps expected in both halves of a flit, seen %0d and %0d", test_name, dies[d],
                     steps_after[d][0], steps_after[d][1]));
    if (moves_after[d][0] == 0 || moves_after[d][1] != 0 || moves_unpaired[d] != 0)
      fail($sformatf(
           "%s: die %s every code move expected at the end of a clock that sent a first half, seen %0d there, %0d after a second half and %0d while unpaired",
           test_name,
           dies[d],
           moves_after[d][0],
           moves_after[d][1],
           moves_unpaired[d]
           ));
  end
endtask

task automatic expect_software_retrain(longint unsigned request_cycle, int requests, logic [31:0] retrains,
                                       string while_what, output bit left);
  logic [31:0] value;
  int index;
  expect_within("die A to leave TS_ACTIVE for the software retrain", 40000);
  while (env.active[0] && env.link_cycle() < request_cycle + 35000) @(posedge sb_clk[0]);
  left = !env.active[0];
  if (!left) begin
    fail($sformatf(
         "%s: die A expected to leave TS_ACTIVE after REG_CTRL.RETRAIN written at link cycle %0d %s, seen it stay there until link cycle %0d",
         test_name,
         request_cycle,
         while_what,
         env.link_cycle()
         ));
    return;
  end
  wait_link_up("both dies back in TS_ACTIVE after the software retrain");
  index = find_frame(0, requests, 1'b0, SBM_RETRAIN);
  if (index < 0 || frame_payload(frames_from[0][index].bits) != 48'h1)
    fail($sformatf("%s: SBM_RETRAIN from die A expected with cause 1 (software), seen %s", test_name,
                   index < 0 ? "none" : frame_text(frames_from[0][index].bits)));
  read_reg(0, RI_CNT_RETRAIN, value);
  if (value - retrains != 1)
    fail($sformatf("%s: die A REG_CNT_RETRAIN expected +1 for the software retrain %s, seen +%0d", test_name,
                   while_what, value - retrains));
endtask

// software retrains of die A in TS_ACTIVE, first with its SBM_STEP 5 unanswered, then behind a remote read
task automatic test_retrain_sb_waiting();
  logic [31:0] retrains;
  logic [31:0] status;
  logic [31:0] rdata;
  int requests;
  int step5;
  bit left;
  longint unsigned request_cycle;
  int timeout_sb = 1024;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.set_backpressure(90, 80);
  use_random_streams();
  watch_sideband();
  bring_up();
  traffic(300, 300, 300);
  repeat (3000) @(posedge link_clk[0]);

  kill_after_step5 = 1'b1;
  retrain_from(1, "first retrain");
  expect_within("die A to leave TS_ACTIVE after die B's retrain", 20000);
  env.wait_not_active(0);
  wait_link_up("both dies back in TS_ACTIVE with die A's SBM_STEP 5 unanswered");
  kill_after_step5 = 1'b0;
  read_reg(0, RI_CNT_RETRAIN, retrains);
  requests = frames_from[0].size();
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  request_cycle = env.link_cycle();

  step5 = -1;
  for (int i = 0; i < requests; i++)
  if (!frames_from[0][i].bits[0] && frame_code(frames_from[0][i].bits) == SBM_STEP && frames_from[0][i].bits[10:8] == 3'd5)
    step5 = i;
  for (int i = 0; i < frames_from[1].size(); i++)
  if (step5 >= 0 && frames_from[1][i].start > frames_from[0][step5].start && frames_from[1][i].bits[0] &&
      frame_code(frames_from[1][i].bits) == SBM_STEP && !frames_from[1][i].killed)
    step5 = -1;
  if (step5 < 0 || kill_reply_code[1] != SBM_STEP)
    fail($sformatf("%s: die A's SBM_STEP 5 expected unanswered when REG_CTRL.RETRAIN was written", test_name));
  $display("%s: REG_CTRL.RETRAIN written on die A at link cycle %0d with its SBM_STEP 5 unanswered", test_name,
           request_cycle);
  repeat (3 * timeout_sb) @(posedge sb_clk[0]);
  kill_reply_code[1] = -1;
  $display("%s: die B's replies pass again at link cycle %0d, %0d lost", test_name, env.link_cycle(),
           killed_frames[1]);
  expect_software_retrain(request_cycle, requests, retrains, "while its SBM_STEP 5 was unanswered", left);
  if (!left) begin
    stop_traffic();
    drain(400000);
    return;
  end
  repeat (3000) @(posedge link_clk[0]);

  // remote read with its answers lost
  read_reg(0, RI_CNT_RETRAIN, retrains);
  requests = frames_from[0].size();
  kill_reply_code[1] = SBM_REG_RDATA;
  env.apb[0].write(RI_RMT_ADDR, 32'(rd2d_reg_map::addr[RI_ID]));
  env.apb[0].write(RI_RMT_CTRL, 32'h1 << rd2d_reg_map::field[RF_RMT_CTRL_START]);
  repeat (600) @(posedge sb_clk[0]);
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  request_cycle = env.link_cycle();
  $display("%s: REG_CTRL.RETRAIN written on die A at link cycle %0d behind a remote read, %0d answers lost", test_name,
           request_cycle, killed_frames[1]);
  repeat (3 * timeout_sb) @(posedge sb_clk[0]);
  kill_reply_code[1] = -1;
  expect_software_retrain(request_cycle, requests, retrains, "behind a remote read", left);
  do read_reg(0, RI_RMT_STATUS, status); while (status[rd2d_reg_map::field[RF_RMT_STATUS_BUSY]] === 1'b1);
  read_reg(0, RI_RMT_RDATA, rdata);
  if (status[rd2d_reg_map::field[RF_RMT_STATUS_DONE]] !== 1'b1 || rdata != rd2d_id_value())
    fail($sformatf("%s: remote read of REG_ID expected DONE with %08h once its answer passed, seen status %0h data %08h",
                   test_name, rd2d_id_value(), status, rdata));
  repeat (3000) @(posedge link_clk[0]);
  stop_traffic();
  drain(600000);
endtask
