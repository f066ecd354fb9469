// crypto build: keys, settings, scoreboard hooks and tests

localparam int CRYPT_ALL = 4'hF;
localparam int CRYPT_KEY_WORDS = 8;
localparam int CRYPT_KEY_WAIT = 2000;
localparam int CRYPT_LATENCY_LIMIT = 56;
localparam int CRYPT_DET_OFFSET = 128;
localparam int CRYPT_SWITCH_WAIT = 2 * LINKUP_LIMIT;
localparam int CRYPT_DOWN_WAIT = 150000;

// REG_CRYPT_STATUS fields
localparam int CS_SECURE = 0;
localparam int CS_BYPASS = 4;
localparam int CS_SET_HELD = 5;
localparam int CS_TX_SET = 8;
localparam int CS_RX_SET = 12;
localparam int CS_SWITCH_PENDING = 16;
localparam int CS_CTR_MAX = 20;
localparam int CS_INTEGRITY = 24;

// settings loaded before the first training, per die
stream_mask_t crypt_secure[DIES] = '{4'hF, 4'hF};
int crypt_epoch[DIES] = '{EPOCH_DEFAULT, EPOCH_DEFAULT};
// the random workload's four TDEST values spread over streams 1 to 3
crypt_match_t crypt_match = '{mask3: 8'h03, value3: 8'h03, mask2: 8'h03, value2: 8'h02};
bit crypt_keys_at_reset = 1'b1;
stream_mask_t crypt_initial_keys = CRYPT_ALL;
bit crypt_force_x32 = 1'b0;

// receive-buffer depths of the crypto build, in the order of the SBM_CAPS depth fields
localparam int CRYPT_CAPS_CHANNELS = 6;
localparam int CRYPT_RX_DEPTH[CRYPT_CAPS_CHANNELS] = '{32, 128, 64, 32, 128, 128};
localparam string CRYPT_CAPS_NAMES[CRYPT_CAPS_CHANNELS] = '{"AW", "W", "B", "AR", "R", "S"};
localparam int CRYPT_CAPS_S = 5;
localparam int CRYPT_CAPS_DEPTH_LSB = 11;
localparam int CRYPT_CAPS_DEPTH_W = 6;

// one-beat writes and stream packets into die B's closed ports
localparam int CRYPT_FILL_WRITES = 60;
localparam int CRYPT_FILL_BEATS = 8;

// stream 1 made secure at a retrain before its keys are loaded
localparam stream_mask_t CRYPT_HOLD_BEFORE = 4'b0001;
localparam stream_mask_t CRYPT_HOLD_AFTER = 4'b0011;
localparam int CRYPT_HOLD_STREAM = 1;
localparam int CRYPT_HOLD_TRIES = 4;
localparam int CRYPT_HOLD_CYCLES = 4000;

task automatic crypt_attach();
  crypt = new(env.sb, MODULES);
  for (int d = 0; d < DIES; d++) begin
    crypt.crypto_partner[d] = DIE_CRYPTO[d] != 0;
    crypt.bypass[d] = DIE_CRYPTO[d] == 0;
    for (int m = 0; m < MODULES; m++) begin
      rd2d_crypt_port port;
      if (DIE_CRYPTO[1-d] == 0) continue;
      port = new(crypt, env.mod_phy[d][m], 1 - d);
      env.mod_phy[d][m].observer = port;
      env.mod_phy[d][m].crypto_fields = 1'b1;
    end
  end
endtask

// register access

int crypt_slverrs = 0;

// past the first few, refused accesses are counted without a message
function automatic void crypt_slverr(int die, string what, logic [APB_ADDR_W-1:0] addr);
  crypt_slverrs++;
  if (crypt_slverrs <= 4)
    fail($sformatf("%s: die %s %s of %03h expected OKAY, seen PSLVERR", test_name, dies[die], what, addr));
  else test_errors++;
endfunction

task automatic crypt_write(int die, logic [APB_ADDR_W-1:0] addr, logic [31:0] value);
  logic [31:0] unused;
  bit slverr;
  env.apb[die].access(1'b1, addr, value, unused, slverr);
  if (slverr) crypt_slverr(die, "write", addr);
endtask

task automatic crypt_read(int die, logic [APB_ADDR_W-1:0] addr, output logic [31:0] value);
  bit slverr;
  env.apb[die].access(1'b0, addr, '0, value, slverr);
  if (slverr) crypt_slverr(die, "read", addr);
endtask

function automatic logic [APB_ADDR_W-1:0] crypt_key_addr(int side, int stream, int set, int word);
  return REG_CRYPT_KEY_BASE + APB_ADDR_W'(32'h200 * side + 32'h80 * stream + 32'h40 * set + 4 * word);
endfunction

// words 0 to 7 hold the key, and word 8, the fixed field, commits the set
// a commit that the test expects refused is not recorded
task automatic crypt_commit(int die, int side, int stream, int set, rd2d_crypt_pkg::key_t value,
                            rd2d_crypt_pkg::fixed_t field, bit record = 1'b1);
  for (int w = 0; w < CRYPT_KEY_WORDS; w++) crypt_write(die, crypt_key_addr(side, stream, set, w), value[32*w+:32]);
  crypt_write(die, crypt_key_addr(side, stream, set, CRYPT_KEY_WORDS), 32'(field));
  if (record) crypt.note_key(die, side, stream, set, value, field);
endtask

function automatic rd2d_crypt_pkg::fixed_t crypt_random_fixed();
  return rd2d_crypt_pkg::fixed_t'($urandom);
endfunction

// the same fresh key in the sender's transmit set and the partner's receive set
task automatic crypt_load_pair(int sender, int stream, int set, bit tx = 1'b1, bit rx = 1'b1);
  rd2d_crypt_pkg::key_t   value = rd2d_crypt_ref_pkg::random_key();
  rd2d_crypt_pkg::fixed_t field = crypt_random_fixed();
  if (tx) crypt_commit(sender, CRYPT_TX, stream, set, value, field);
  if (rx) crypt_commit(1 - sender, CRYPT_RX, stream, set, value, field);
endtask

function automatic int keyvalid_bit(int side, int stream, int set);
  return 8 * side + 2 * stream + set;
endfunction

// every flag of mask set within the key engine's time for the commits ahead of it
task automatic crypt_wait_valid(int die, logic [15:0] mask, string what);
  logic [31:0] value;
  longint unsigned start = env.link_cycle();
  do begin
    crypt_read(die, REG_CRYPT_KEYVALID, value);
  end while ((value[15:0] & mask) != mask && env.link_cycle() - start < CRYPT_KEY_WAIT);
  if ((value[15:0] & mask) != mask)
    fail($sformatf(
         "%s: die %s REG_CRYPT_KEYVALID expected bits %04h set within %0d link clocks after %s, seen %04h",
         test_name,
         dies[die],
         mask,
         CRYPT_KEY_WAIT,
         what,
         value[15:0]
         ));
endtask

// set 0 of every stream, both directions, as software does before the first training
task automatic crypt_load_initial();
  for (int d = 0; d < DIES; d++) begin
    if (DIE_CRYPTO[d] == 0 || DIE_CRYPTO[1-d] == 0) continue;
    for (int n = 0; n < CRYPT_STREAMS; n++) if (crypt_initial_keys[n]) crypt_load_pair(d, n, 0);
  end
  for (int d = 0; d < DIES; d++) begin
    logic [15:0] mask = '0;
    if (DIE_CRYPTO[d] == 0 || DIE_CRYPTO[1-d] == 0) continue;
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      if (!crypt_initial_keys[n]) continue;
      mask[keyvalid_bit(CRYPT_TX, n, 0)] = 1'b1;
      mask[keyvalid_bit(CRYPT_RX, n, 0)] = 1'b1;
    end
    crypt_wait_valid(d, mask, "loading set 0 of every stream");
  end
endtask

task automatic crypt_settings(int die, stream_mask_t secure, int epoch);
  crypt_write(die, REG_CRYPT_CFG, 32'(secure) | (32'(epoch) << 8));
  crypt_write(die, REG_CRYPT_MATCH, 32'(crypt_match));
  crypt.epoch_setting[die] = epoch;
endtask

// The sideband and fabric domains come up first so that the settings are in place before the
// link domain captures them. Keys go to the key engine once the link domain is out of reset.
task automatic crypt_release_die(int die);
  fork
    begin
      repeat (20) @(posedge fab_clk[die]);
      fab_rst_n[die] <= 1'b1;
    end
    begin
      repeat (20) @(posedge sb_clk[die]);
      sb_rst_n[die] <= 1'b1;
    end
  join
  repeat (4) @(posedge sb_clk[die]);
  if (DIE_CRYPTO[die] != 0) crypt_settings(die, crypt_secure[die], crypt_epoch[die]);
  if (crypt_force_x32) begin
    logic [31:0] value;
    read_reg(die, RI_CFG_LINK, value);
    env.apb[die].write(RI_CFG_LINK, value | (32'h1 << rd2d_reg_map::field[RF_CFG_LINK_FORCE_X32]));
  end
  repeat (32) @(posedge sb_clk[die]);
  @(posedge link_clk[die]);
  link_rst_n[die] <= 1'b1;
  if (die == 0) env.reset_cycle = env.link_cycle();
endtask

task automatic crypt_release_resets();
  fork
    crypt_release_die(0);
    crypt_release_die(1);
  join
  if (crypt_keys_at_reset) crypt_load_initial();
endtask

task automatic crypt_status(int die, output logic [31:0] value);
  crypt_read(die, REG_CRYPT_STATUS, value);
endtask

task automatic crypt_check_status(int die, stream_mask_t secure, bit bypass, string when);
  logic [31:0] value;
  crypt_status(die, value);
  if (value[CS_SECURE+:4] != secure || value[CS_BYPASS] != bypass)
    fail($sformatf(
         "%s: die %s REG_CRYPT_STATUS %s expected SECURE %04b BYPASS %0d, seen %08h",
         test_name,
         dies[die],
         when,
         secure,
         bypass,
         value
         ));
endtask

task automatic crypt_check_integrity(int die, int expected);
  logic [31:0] value;
  crypt_read(die, REG_CNT_INTEGRITY, value);
  if (int'(value) != expected)
    fail($sformatf("%s: die %s REG_CNT_INTEGRITY expected %0d, seen %0d", test_name, dies[die], expected, value));
endtask

// link-up with the crypto settings, and the messages and status that the crypto build owes
task automatic crypt_up(stream_mask_t secure, int epoch = EPOCH_DEFAULT, bit full_rate = 1'b1);
  for (int d = 0; d < DIES; d++) begin
    crypt_secure[d] = secure;
    crypt_epoch[d]  = epoch;
  end
  crypt_setup = 1'b1;
  bring_up(full_rate);
  for (int d = 0; d < DIES; d++)
    if (!crypt.seen_crypt[d])
      $fatal(
          1,
          "%s: SBM_CRYPT expected from die %s of the crypto build in its training, seen none, link cycle %0d",
          test_name,
          dies[d],
          env.link_cycle()
      );
  for (int d = 0; d < DIES; d++) crypt_check_status(d, secure, secure == '0, "at link-up");
endtask

// Polls of software leave gaps, so that the status poll of the bench still gets the register port
// and sees every state change.
localparam int CRYPT_POLL_GAP = 16;

// partner register through the remote-access window, started again until it is answered
task automatic crypt_remote_read(int die, logic [APB_ADDR_W-1:0] addr, output logic [31:0] value);
  logic [31:0] status;
  forever begin
    remote_access(die, 1'b0, addr, '0, status, value);
    if (status[rd2d_reg_map::field[RF_RMT_STATUS_DONE]] === 1'b1) break;
    die_edges("sb", die, CRYPT_POLL_GAP);
  end
endtask

task automatic crypt_state(int die, output train_state_e state);
  logic [31:0] value;
  read_reg(die, RI_STATUS, value);
  state = train_state_e'(value[rd2d_reg_map::field[RF_STATUS_STATE]+:5]);
endtask

// key-valid flags that crypt_reload leaves on each die
logic [15:0] crypt_loaded[DIES];

// Load fresh keys wherever a set in use has lost its flag, in the order that software keeps after
// a reset, an integrity failure or the partner's key loss. A receive copy of a transmit set that
// kept its flag takes that set's key. The receive sets are committed only in a new attempt, once
// the partner's transmit sets read valid, so that no counter exchange built before the transmit
// commits invalidates them.
task automatic crypt_reload();
  logic [31:0] status[DIES];
  logic [31:0] valid [DIES];
  logic [15:0] tx_mask[DIES] = '{default: '0};
  expect_within("fresh keys loaded on both dies", 3 * LINKUP_LIMIT);

  // active transmit sets of both dies
  for (int d = 0; d < DIES; d++) begin
    crypt_status(d, status[d]);
    crypt_read(d, REG_CRYPT_KEYVALID, valid[d]);
  end
  for (int d = 0; d < DIES; d++)
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      int set = int'(status[d][CS_TX_SET+n]);
      bit tx_ok = valid[d][keyvalid_bit(CRYPT_TX, n, set)];
      bit rx_ok = valid[1-d][keyvalid_bit(CRYPT_RX, n, set)];
      if (!tx_ok && rx_ok)
        fail($sformatf(
             "%s: die %s receive set %0d of stream %0d valid while the partner's transmit set is not",
             test_name,
             dies[1-d],
             set,
             n
             ));
      if (!tx_ok) crypt_load_pair(d, n, set, 1'b1, 1'b0);
      tx_mask[d][keyvalid_bit(CRYPT_TX, n, set)] = 1'b1;
    end
  for (int d = 0; d < DIES; d++) crypt_wait_valid(d, tx_mask[d], "committing the active transmit sets");

  // Each die's receive sets in turn, because the coverage build shares the locals of an
  // automatic task between forked calls.
  for (int d = 0; d < DIES; d++) crypt_reload_receive(d);

  // a die whose attempts ran out trains again on request
  for (int d = 0; d < DIES; d++) begin
    train_state_e state;
    crypt_state(d, state);
    if (state != TS_FAILED) continue;
    $display("%s: die %s in TS_FAILED with its keys loaded, retrain requested at link cycle %0d", test_name, dies[d],
             env.link_cycle());
    env.apb[d].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
    expect_within($sformatf("die %s to leave TS_FAILED after REG_CTRL.RETRAIN with its keys loaded", dies[d]), 20000);
    while (env.state_text(d) == "TS_FAILED") die_edges("sb", d);
  end
endtask

task automatic crypt_reload_receive(int die);
  logic [31:0] status;
  logic [31:0] valid;
  logic [15:0] needed = '0;
  logic [15:0] loaded = '0;
  train_state_e state;

  // the partner's active transmit sets, valid
  crypt_remote_read(die, REG_CRYPT_STATUS, status);
  for (int n = 0; n < CRYPT_STREAMS; n++) needed[keyvalid_bit(CRYPT_TX, n, int'(status[CS_TX_SET+n]))] = 1'b1;
  forever begin
    crypt_remote_read(die, REG_CRYPT_KEYVALID, valid);
    if ((valid[15:0] & needed) == needed) break;
    die_edges("sb", die, CRYPT_POLL_GAP);
  end

  for (int n = 0; n < CRYPT_STREAMS; n++) loaded[keyvalid_bit(CRYPT_RX, n, int'(status[CS_TX_SET+n]))] = 1'b1;
  crypt_read(die, REG_CRYPT_KEYVALID, valid);
  if ((valid[15:0] & loaded) != loaded) begin
    // a new attempt or no attempt under way
    forever begin
      crypt_state(die, state);
      if (state == TS_SB_UP || state == TS_CAPS || state == TS_FAILED) break;
      die_edges("sb", die, CRYPT_POLL_GAP);
    end

    crypt_read(die, REG_CRYPT_KEYVALID, valid);
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      int set = int'(status[CS_TX_SET+n]);
      if (!valid[keyvalid_bit(CRYPT_RX, n, set)])
        crypt_commit(die, CRYPT_RX, n, set, crypt.key[1-die][CRYPT_TX][n][set], crypt.fixed[1-die][CRYPT_TX][n][set]);
    end
    $display("%s: die %s receive sets committed in %s at link cycle %0d", test_name, dies[die], state.name(),
             env.link_cycle());
    crypt_wait_valid(die, loaded, "committing the receive sets");
  end
  crypt_loaded[die] = valid[15:0] | loaded;
endtask

// no set loaded by crypt_reload invalidated by the training that follows
task automatic crypt_check_loaded(string when);
  logic [31:0] value;
  for (int d = 0; d < DIES; d++) begin
    crypt_read(d, REG_CRYPT_KEYVALID, value);
    $display("%s: die %s REG_CRYPT_KEYVALID %04h %s, loaded %04h", test_name, dies[d], value[15:0], when,
             crypt_loaded[d]);
    if (value[15:0] != crypt_loaded[d])
      fail($sformatf(
           "%s: die %s REG_CRYPT_KEYVALID %s expected %04h as loaded, seen %04h",
           test_name,
           dies[d],
           when,
           crypt_loaded[d],
           value[15:0]
           ));
  end
endtask

// SBM_FAIL frames that die sent with reason 7 and the given crypto reason
function automatic int crypt_fail_frames(int die, crypt_fail_e reason);
  int count = 0;
  logic [SB_FRAME_W-1:0] frames[$];
  if (die == 0) frames = g_die[1].u_sb.sent;
  else frames = g_die[0].u_sb.sent;
  foreach (frames[i]) begin
    fail_payload_t payload = frames[i][2+SB_CODE_W+:$bits(fail_payload_t)];
    if (frames[i][0] || frames[i][2+:SB_CODE_W] != SBM_FAIL || payload.last) continue;
    if (payload.reason == FAIL_CRYPTO && payload.crypt_reason == reason) count++;
  end
  return count;
endfunction

task automatic crypt_keep_frames();
  g_die[0].u_sb.keep_frames = 1'b1;
  g_die[1].u_sb.keep_frames = 1'b1;
endtask

// the link must stay down for a while, with the given crypto reason from either die
task automatic crypt_expect_down(crypt_fail_e reason, string why);
  longint unsigned start = env.link_cycle();
  expect_within($sformatf("the link to stay down (%s)", why), 2 * CRYPT_DOWN_WAIT);
  while (env.link_cycle() - start < CRYPT_DOWN_WAIT) begin
    if (env.active[0] && env.active[1]) begin
      fail(
          $sformatf(
          "%s: link expected down (%s), seen both dies in TS_ACTIVE at link cycle %0d", test_name, why, env.link_cycle()
          ));
      break;
    end
    @(posedge sb_clk[0]);
  end
  $display("%s: SBM_FAIL with reason 7 and crypto reason %0d, die A %0d and die B %0d (%s)", test_name, reason,
           crypt_fail_frames(0, reason), crypt_fail_frames(1, reason), why);
  if (crypt_fail_frames(0, reason) + crypt_fail_frames(1, reason) == 0)
    fail($sformatf("%s: SBM_FAIL with reason 7 and crypto reason %0d expected (%s), seen none", test_name, reason, why
         ));
endtask

task automatic crypt_stop_traffic();
  for (int d = 0; d < DIES; d++) begin
    env.mgr[d].writes_left  = 0;
    env.mgr[d].reads_left   = 0;
    env.src[d].packets_left = 0;
  end
endtask

task automatic crypt_retrain(string why);
  retrain_from(0, why);
  wait_link_up($sformatf("both dies back in TS_ACTIVE (%s)", why));
endtask

task automatic crypt_saturate();
  for (int d = 0; d < DIES; d++) begin
    env.mgr[d].partial_strb_pct = 0;
    env.mem[d].reorder = 0;
  end
  use_random_streams();
endtask

// software key switch of one stream of die, as the switch procedure gives it
bit crypt_switch_requested = 1'b0;

task automatic crypt_switch(int die, int stream);
  logic [31:0] status;
  logic [31:0] valid;
  longint unsigned start = env.link_cycle();
  int partner = 1 - die;
  int idle;
  int free_set = -1;

  do
    crypt_status(die, status);
  while (status[CS_SWITCH_PENDING+stream] && env.link_cycle() - start < CRYPT_SWITCH_WAIT);
  if (status[CS_SWITCH_PENDING+stream]) begin
    fail($sformatf(
         "%s: die %s SWITCH_PENDING of stream %0d expected clear within %0d link clocks",
         test_name,
         dies[die],
         stream,
         CRYPT_SWITCH_WAIT
         ));
    return;
  end
  idle  = 1 - int'(status[CS_TX_SET+stream]);

  // the partner's old receive set reads invalid once its last epoch has checked
  start = env.link_cycle();
  do begin
    crypt_read(partner, REG_CRYPT_KEYVALID, valid);
    for (int s = 0; s < rd2d_crypt_pkg::SETS; s++) if (!valid[keyvalid_bit(CRYPT_RX, stream, s)]) free_set = s;
  end while (free_set < 0 && env.link_cycle() - start < CRYPT_SWITCH_WAIT);
  if (free_set != idle) begin
    fail($sformatf(
         "%s: die %s stream %0d receive set %0d expected invalid before a switch from set %0d, seen REG_CRYPT_KEYVALID %04h",
         test_name,
         dies[partner],
         stream,
         idle,
         1 - idle,
         valid[15:0]
         ));
    return;
  end

  crypt_load_pair(die, stream, idle);
  crypt_wait_valid(die, 16'(1) << keyvalid_bit(CRYPT_TX, stream, idle), "loading the idle transmit set");
  crypt_wait_valid(partner, 16'(1) << keyvalid_bit(CRYPT_RX, stream, idle), "loading the receive set");
  crypt_write(die, REG_CRYPT_CTRL, 32'h1 << stream);
  crypt_switch_requested = 1'b1;

  start = env.link_cycle();
  do
    crypt_status(die, status);
  while ((status[CS_SWITCH_PENDING+stream] || int'(status[CS_TX_SET+stream]) != idle) &&
         env.link_cycle() - start < CRYPT_SWITCH_WAIT);
  if (status[CS_SWITCH_PENDING+stream] || int'(status[CS_TX_SET+stream]) != idle)
    fail($sformatf(
         "%s: die %s stream %0d expected on transmit set %0d with no switch pending, seen REG_CRYPT_STATUS %08h",
         test_name,
         dies[die],
         stream,
         idle,
         status
         ));
endtask

task automatic crypt_switch_all(string when);
  for (int n = 0; n < CRYPT_STREAMS; n++) for (int d = 0; d < DIES; d++) crypt_switch(d, n);
  $display("%s: key switch of every stream on both dies made %s, link cycle %0d", test_name, when, env.link_cycle());
endtask

function automatic real crypt_phy_ps(int die);
  real period = link_period_ps();
  return PHY_LAT_WORDS * period + (die == 0 ? real'(link_phase_ps) : period - real'(link_phase_ps));
endfunction

// tests

task automatic test_crypt_linkup(stream_mask_t secure, bit backpressure);
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  if (MODULES > 1) randomize_modules();
  if (backpressure) env.set_backpressure(80, 70);
  use_random_streams();
  crypt_up(secure);
  if (backpressure) traffic(150, 150, 150);
  else traffic(8, 8, 8);
  drain(400000);
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] epochs;
    crypt_check_integrity(d, 0);
    crypt_read(d, REG_CNT_EPOCH, epochs);
    $display("%s: die %s REG_CNT_EPOCH %0d", test_name, dies[d], epochs);
    if (secure != '0 && epochs == 0)
      fail($sformatf("%s: die %s REG_CNT_EPOCH expected to count checked epochs, seen 0", test_name, dies[d]));
  end
  if (secure != '0 && crypt.macs == 0) fail($sformatf("%s: MAC slots expected on the wire, seen none", test_name));
endtask

task automatic test_crypt_flit_errors();
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    for (int m = 0; m < MODULES; m++) begin
      env.mod_cfg[d][m].randomize_lanes();
      env.mod_cfg[d][m].flit_error_rate = 5.0e-3;
    end
  end
  env.set_backpressure(90, 80);
  use_random_streams();
  crypt_up(CRYPT_ALL);
  traffic(120, 120, 120);
  drain(400000);
  for (int d = 0; d < DIES; d++) begin
    crypt_check_integrity(d, 0);
    if (env.kind_flits(d, KIND_REPLAY) == 0)
      fail($sformatf("%s: REPLAY flits expected from die %s, seen none", test_name, dies[1-d]));
  end
endtask

task automatic test_crypt_retrain();
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.set_backpressure(90, 80);
  use_random_streams();
  crypt_up(CRYPT_ALL);
  traffic(400, 400, 400);
  repeat (3000) @(posedge link_clk[0]);
  crypt_retrain("retrain under secure traffic");
  drain(600000);
  for (int d = 0; d < DIES; d++) begin
    crypt_check_integrity(d, 0);
    crypt_check_status(d, CRYPT_ALL, 1'b0, "after the retrain");
  end
endtask

task automatic test_crypt_latency(stream_mask_t secure);
  int limit = secure == '0 ? LATENCY_LIMIT : CRYPT_LATENCY_LIMIT;
  for (int d = 0; d < DIES; d++) begin
    rd2d_random_workload workload = new(d);
    zero_skew(env.phy_cfg[d]);
    workload.min_beats = 1;
    workload.max_beats = 1;
    env.src[d].workload = workload;
    env.mgr[d].item.min_beats = 1;
    env.mgr[d].item.max_beats = 1;
  end
  crypt_up(secure, 1);
  repeat (2000) @(posedge link_clk[0]);
  measure_single_transfers();
  for (int d = 0; d < DIES; d++) begin
    real period = link_period_ps();
    real worst = (env.sb.latency_max[d] - crypt_phy_ps(d)) / period;
    real best = (env.sb.latency_min[d] - crypt_phy_ps(d)) / period;
    $display(
        "%s: adapter latency %s %.1f to %.1f link cycles over %0d transfers, EPOCH 1, SECURE %04b, zero skew, PHY model excluded, specification's bound at most %0d (make test TESTS=top_%s)",
        test_name, route[d], best, worst, env.sb.latency_samples[d], secure, limit, test_name);
    if (env.sb.latency_samples[d] == 0 || worst > real'(limit))
      fail($sformatf(
           "%s: adapter latency %s expected at most %0d link cycles, seen %.1f over %0d transfers",
           test_name,
           route[d],
           limit,
           worst,
           env.sb.latency_samples[d]
           ));
  end
endtask

task automatic test_crypt_det_latency();
  det_offset = CRYPT_DET_OFFSET;
  for (int d = 0; d < DIES; d++) crypt_secure[d] = CRYPT_ALL;
  crypt_setup = 1'b1;
  test_det_latency(RATE_17G07, 1'b0, 1'b0);
  for (int d = 0; d < DIES; d++) crypt_check_integrity(d, 0);
endtask

// raw-byte efficiency with every stream secure; beats of 0 keep the default mix of 2 to 32
task automatic test_crypt_efficiency(real flit_error_rate, real requirement, bit det, int epoch, int beats = 0);
  longint unsigned start_cycle;
  longint unsigned start_beats[DIES];
  longint unsigned window = 20000;
  expect_clean = flit_error_rate == 0.0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.phy_cfg[d].flit_error_rate = flit_error_rate;
  end
  crypt_saturate();
  if (beats > 0)
    for (int d = 0; d < DIES; d++) begin
      rd2d_random_workload workload = new(d);
      workload.min_beats = beats;
      workload.max_beats = beats;
      env.src[d].workload = workload;
      env.mgr[d].item.min_beats = beats;
      env.mgr[d].item.max_beats = beats;
    end
  det_offset = CRYPT_DET_OFFSET;
  crypt_up(CRYPT_ALL, epoch);
  if (det) det_mode(RATE_17G07);
  traffic(100000, 100000, 100000);
  expect_within("saturated secure traffic to run", 2 * window);
  repeat (3000) @(posedge link_clk[0]);
  start_cycle = env.link_cycle();
  for (int d = 0; d < DIES; d++) start_beats[d] = env.sb.payload_beats(d);
  repeat (window) @(posedge link_clk[0]);
  for (int d = 0; d < DIES; d++) begin
    real raw = real'(env.link_cycle() - start_cycle) * FLIT_BYTES;
    real payload = real'(env.sb.payload_beats(d) - start_beats[d]) * BEAT_BYTES;
    $display(
        "%s: raw-byte efficiency %s %.1f%% with every stream secure, EPOCH %0d, %s, flit error rate %g, %s mode, requirement at least %.0f%% (make test TESTS=top_%s)",
        test_name, route[d], 100.0 * payload / raw, epoch, beats > 0 ? $sformatf("%0d-beat transfers", beats)
        : "2 to 32 beats", flit_error_rate, det ? "deterministic" : "low-latency", requirement, test_name);
    if (100.0 * payload / raw < requirement)
      fail($sformatf(
           "%s: efficiency %s expected at least %.0f%%, seen %.1f%%",
           test_name,
           route[d],
           requirement,
           100.0 * payload / raw
           ));
  end
  crypt_stop_traffic();
  drain(200000);
  for (int d = 0; d < DIES; d++) crypt_check_integrity(d, 0);
endtask

// DR16: the MAC slots travel in a flit that is dropped and replayed
task automatic test_crypt_mac_replay();
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].corrupt_tag   = TAG_MAC;
    env.phy_cfg[d].corrupt_flits = 4;
    env.phy_cfg[d].corrupt_skip  = 50;
  end
  test_crypt_efficiency(1.0e-3, 78.0, 1'b0, EPOCH_DEFAULT);
  for (int d = 0; d < DIES; d++) begin
    $display("%s: %s flits with MAC slots dropped on purpose %0d of 4", test_name, route[1-d],
             4 - env.phy_cfg[d].corrupt_flits);
    if (env.phy_cfg[d].corrupt_flits != 0)
      fail($sformatf(
           "%s: %s four flits with MAC slots expected to be dropped, seen %0d",
           test_name,
           route[1-d],
           4 - env.phy_cfg[d].corrupt_flits
           ));
  end
endtask

// key switch of every stream under saturated traffic, and again with replays in flight
task automatic test_crypt_switch(bit det, bit replay);
  expect_clean = !replay;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    if (replay) env.phy_cfg[d].flit_error_rate = 5.0e-3;
  end
  crypt_saturate();
  det_offset = CRYPT_DET_OFFSET;
  crypt_up(CRYPT_ALL);
  if (det) det_mode(RATE_17G07);
  traffic(100000, 100000, 100000);
  repeat (3000) @(posedge link_clk[0]);
  crypt_switch_all("to set 1");
  repeat (2000) @(posedge link_clk[0]);
  crypt_switch_all("back to set 0");
  repeat (2000) @(posedge link_clk[0]);
  crypt_stop_traffic();
  drain(400000);
  for (int d = 0; d < DIES; d++) crypt_check_integrity(d, 0);
  if (replay && env.kind_flits(0, KIND_REPLAY) + env.kind_flits(1, KIND_REPLAY) == 0)
    fail($sformatf("%s: REPLAY flits expected during the switches, seen none", test_name));
endtask

// light traffic ends epochs early with empty flits, then full queues follow
task automatic test_crypt_epoch_early();
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  crypt_saturate();
  crypt_up(CRYPT_ALL, EPOCH_MAX);
  for (int i = 0; i < 20; i++) begin
    traffic(1, 1, 1);
    repeat ($urandom_range(80, 20)) @(posedge link_clk[0]);
  end
  traffic(2000, 2000, 2000);
  drain(600000);
  $display("%s: epochs ended early %0d of %0d", test_name, crypt.early_ends, crypt.epochs);
  if (crypt.early_ends == 0) fail($sformatf("%s: epochs ended early by an empty flit expected, seen none", test_name));
  for (int d = 0; d < DIES; d++) crypt_check_integrity(d, 0);
endtask

// a ciphertext bit flipped with the CRC made good: nothing of the epoch commits, the link resets
// with every outstanding transaction completed once, and stays down until fresh keys are loaded
task automatic test_crypt_cipher_flip();
  logic [31:0] value;
  expect_clean = 1'b0;
  crypt_keep_frames();
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.set_backpressure(90, 80);
  use_random_streams();
  crypt_up(CRYPT_ALL);
  clear_irqs();
  traffic(300, 300, 300);
  repeat (3000) @(posedge link_clk[0]);
  env.phy_cfg[1].cipher_flips = 1;
  expect_within("a message slot of a DATA flit A->B to be flipped", 20000);
  while (env.phy_cfg[1].cipher_flips != 0) @(posedge link_clk[1]);
  env.sb.link_reset();
  crypt_stop_traffic();
  expect_within("die B to leave TS_ACTIVE at the integrity failure", 2000);
  env.wait_not_active(1);
  die_edges("sb", 1, 64);
  crypt_check_integrity(1, 1);
  crypt_status(1, value);
  if (value[CS_INTEGRITY+:4] == '0)
    fail($sformatf("%s: die B REG_CRYPT_STATUS.INTEGRITY expected set, seen %08h", test_name, value));
  read_reg(1, RI_IRQ_STATUS, value);
  if (!value[IRQ_INTEGRITY])
    fail($sformatf(
         "%s: die B REG_IRQ_STATUS bit %0d (INTEGRITY) expected set, seen %08h", test_name, IRQ_INTEGRITY, value));
  crypt_expect_down(CRYPT_FAIL_KEY, "after the integrity failure, before fresh keys");
  forget_sequences();
  crypt_reload();
  wait_link_up("both dies back in TS_ACTIVE after fresh keys");
  crypt_check_loaded("after link-up");
  env.sb.link_up();
  traffic(50, 50, 50);
  drain(600000);
  $display("%s: beats of the failed epochs held back %0d, delivered %0d", test_name, env.sb.forbidden[0].num(),
           env.sb.forbidden_seen);
  if (env.sb.forbidden[0].num() == 0)
    fail($sformatf("%s: beats expected in the epoch of the flipped flit, seen none", test_name));
endtask

// DR17: a retrain at saturation with unacked flits over several epochs and a key switch among them
task automatic test_crypt_retrain_saturated();
  logic [31:0] retrains;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  crypt_saturate();
  crypt_up(CRYPT_ALL);
  traffic(100000, 100000, 100000);
  repeat (3000) @(posedge link_clk[0]);
  for (int round = 0; round < 3; round++) begin
    crypt_switch_requested = 1'b0;
    fork
      crypt_switch(0, round);
      begin
        wait (crypt_switch_requested);
        repeat (20) @(posedge link_clk[0]);
        crypt_retrain($sformatf("retrain %0d at saturation with a key switch", round));
      end
    join
    repeat (3000) @(posedge link_clk[0]);
  end
  crypt_stop_traffic();
  drain(600000);
  for (int d = 0; d < DIES; d++) begin
    crypt_check_integrity(d, 0);
    read_reg(d, RI_CNT_RETRAIN, retrains);
    $display("%s: die %s REG_CNT_RETRAIN %0d", test_name, dies[d], retrains);
  end
  if (env.sb.lost[MC_W][0] + env.sb.lost[MC_W][1] + env.sb.lost[MC_S][0] + env.sb.lost[MC_S][1] != 0)
    fail($sformatf("%s: no transfer expected lost over state-keeping retrains", test_name));
endtask

// DR17: a stream made secure, and then the last one made clear, at retrains under traffic
task automatic test_crypt_secure_change();
  stream_mask_t steps[4] = '{4'b0001, 4'b0011, 4'b0000, 4'b0100};
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.set_backpressure(90, 80);
  use_random_streams();
  crypt_up(steps[0]);
  traffic(100000, 100000, 100000);
  for (int i = 1; i < 4; i++) begin
    repeat (3000) @(posedge link_clk[0]);
    for (int d = 0; d < DIES; d++) crypt_settings(d, steps[i], EPOCH_DEFAULT);
    die_edges("sb", 0, 64);
    crypt_retrain($sformatf("SECURE %04b", steps[i]));
    for (int d = 0; d < DIES; d++) crypt_check_status(d, steps[i], 1'b0, $sformatf("after SECURE %04b", steps[i]));
  end
  repeat (3000) @(posedge link_clk[0]);
  crypt_stop_traffic();
  drain(600000);
  for (int d = 0; d < DIES; d++) crypt_check_integrity(d, 0);
endtask

// a retrain keeps the last agreed settings when the dies differ or the bypass would end
task automatic test_crypt_set_held();
  logic [31:0] value;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  use_random_streams();
  crypt_up('0);
  clear_irqs();
  traffic(100, 100, 100);
  for (int d = 0; d < DIES; d++) crypt_settings(d, CRYPT_ALL, EPOCH_DEFAULT);
  die_edges("sb", 0, 64);
  crypt_retrain("a stream made secure while bypassed");
  for (int d = 0; d < DIES; d++) begin
    crypt_check_status(d, '0, 1'b1, "after a retrain that would end the bypass");
    crypt_status(d, value);
    if (!value[CS_SET_HELD]) fail($sformatf("%s: die %s SET_HELD expected, seen %08h", test_name, dies[d], value));
    read_reg(d, RI_IRQ_STATUS, value);
    if (!value[IRQ_SET_HELD])
      fail($sformatf(
           "%s: die %s REG_IRQ_STATUS bit %0d (SET_HELD) expected, seen %08h", test_name, dies[d], IRQ_SET_HELD, value
           ));
  end
  drain(400000);
endtask

// DR18: a reset of the link domain of die A, or of die B's link and sideband domains
task automatic test_crypt_domain_reset(int die, bit sideband);
  logic [31:0] value;
  expect_clean = 1'b0;
  crypt_keep_frames();
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
  end
  env.set_backpressure(90, 80);
  use_random_streams();
  crypt_up(CRYPT_ALL);
  traffic(200, 200, 200);
  repeat (3000) @(posedge link_clk[die]);
  @(posedge link_clk[die]);
  env.sb.link_reset();
  link_rst_n[die] <= 1'b0;
  if (sideband) sb_rst_n[die] <= 1'b0;
  die_edges("sb", die, 20);
  // only once the die has stopped sending, so no flit of before the reset meets the cleared state
  crypt.link_domain_reset(die);
  if (sideband) begin
    sb_rst_n[die] <= 1'b1;
    die_edges("sb", die, 4);
    crypt_settings(die, CRYPT_ALL, EPOCH_DEFAULT);
    die_edges("sb", die, 32);
  end
  die_edges("link", die);
  link_rst_n[die] <= 1'b1;
  crypt_read(die, REG_CRYPT_KEYVALID, value);
  if (value[15:0] != '0)
    fail($sformatf(
         "%s: die %s REG_CRYPT_KEYVALID expected 0 after its link-domain reset, seen %04h",
         test_name,
         dies[die],
         value[15:0]
         ));
  crypt_expect_down(CRYPT_FAIL_KEY, $sformatf("after the reset of die %s, before fresh keys", dies[die]));
  forget_sequences();
  crypt_reload();
  wait_link_up($sformatf("both dies back in TS_ACTIVE after die %s's reset and fresh keys", dies[die]));
  crypt_check_loaded("after link-up");
  env.sb.link_up();
  traffic(50, 50, 50);
  drain(600000);
  for (int d = 0; d < DIES; d++) crypt_check_integrity(d, 0);
endtask

// settings that differ at link-layer init, and a partner of another build
task automatic test_crypt_fail(crypt_fail_e reason);
  expect_clean = 1'b0;
  crypt_keep_frames();
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  if (reason == CRYPT_FAIL_SETTINGS) crypt_secure = '{CRYPT_ALL, 4'h0};
  if (reason == CRYPT_FAIL_BUILD && DIE_CRYPTO[1] != 0)
    $fatal(1, "%s: die B of another build expected (dv/top/tb_top_crypt_mixed.f)", test_name);
  crypt_setup = 1'b1;
  env.start();
  crypt_release_resets();
  crypt_expect_down(
      reason, reason == CRYPT_FAIL_SETTINGS ? "SECURE differs between the dies" : "partner without the crypto build");
  if (reason == CRYPT_FAIL_BUILD && crypt_fail_frames(0, reason) == 0)
    fail($sformatf("%s: die A SBM_FAIL with reason 7 and crypto reason 3 expected, seen none", test_name));
endtask

// DR20: saturated secure traffic at every EPOCH, which the Gray-step assertions of every crossing watch
task automatic test_crypt_every_epoch();
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  crypt_saturate();
  crypt_up(CRYPT_ALL, 1);
  traffic(1000000, 1000000, 1000000);
  for (int epoch = 1; epoch <= EPOCH_MAX; epoch++) begin
    if (epoch > 1) begin
      for (int d = 0; d < DIES; d++) crypt_settings(d, CRYPT_ALL, epoch);
      die_edges("sb", 0, 64);
      crypt_retrain($sformatf("EPOCH %0d", epoch));
    end
    repeat (2000) @(posedge link_clk[0]);
  end
  $display("%s: saturated secure traffic at EPOCH 1 to %0d, %0d epochs checked by the monitor", test_name, EPOCH_MAX,
           crypt.epochs);
  crypt_stop_traffic();
  drain(600000);
  for (int d = 0; d < DIES; d++) crypt_check_integrity(d, 0);
endtask

// software sequences on the register map: keys of both sides and sets, refusals and read-back
task automatic test_crypt_regs();
  logic [31:0] value;
  crypt_keys_at_reset = 1'b0;
  crypt_up('0);
  clear_irqs();

  // every set of both sides, words read back as zero
  for (int d = 0; d < DIES; d++)
    for (int n = 0; n < CRYPT_STREAMS; n++) for (int s = 0; s < rd2d_crypt_pkg::SETS; s++) crypt_load_pair(d, n, s);
  for (int d = 0; d < DIES; d++) begin
    crypt_wait_valid(d, 16'hFFFF, "loading every set");
    for (int w = 0; w <= CRYPT_KEY_WORDS; w++) begin
      crypt_read(d, crypt_key_addr(CRYPT_TX, 1, 1, w), value);
      if (value != '0)
        fail($sformatf("%s: die %s key word %0d expected to read 0, seen %08h", test_name, dies[d], w, value));
    end
    crypt_read(d, REG_CRYPT_CTRL, value);
    if (value != '0)
      fail($sformatf("%s: die %s REG_CRYPT_CTRL expected to read 0, seen %08h", test_name, dies[d], value));
  end

  // a commit into a valid set is refused and keeps the set
  crypt_commit(0, CRYPT_TX, 2, 0, rd2d_crypt_ref_pkg::random_key(), crypt_random_fixed(), 1'b0);
  die_edges("sb", 0, 64);
  read_reg(0, RI_IRQ_STATUS, value);
  if (!value[IRQ_KEY_REFUSED])
    fail($sformatf(
         "%s: die A KEY_REFUSED expected after a commit into a valid set, seen REG_IRQ_STATUS %08h", test_name, value));

  // settings read back
  for (int d = 0; d < DIES; d++) begin
    crypt_settings(d, 4'b1010, 17);
    crypt_read(d, REG_CRYPT_CFG, value);
    if (value[3:0] != 4'b1010 || value[13:8] != 17)
      fail($sformatf("%s: die %s REG_CRYPT_CFG expected SECURE 1010 EPOCH 17, seen %08h", test_name, dies[d], value));
    crypt_read(d, REG_CRYPT_MATCH, value);
    if (value != 32'(crypt_match))
      fail($sformatf("%s: die %s REG_CRYPT_MATCH expected %08h, seen %08h", test_name, dies[d], crypt_match, value));
    crypt_check_status(d, '0, 1'b1, "before any retrain");
  end
endtask

// SBM_CAPS frames that die sent, and the SBM_CTR frames of its link-layer inits
function automatic void crypt_sent_frames(int die, output logic [SB_FRAME_W-1:0] frames[$]);
  if (die == 0) frames = g_die[1].u_sb.sent;
  else frames = g_die[0].u_sb.sent;
endfunction

function automatic int crypt_code_frames(int die, int code);
  int count = 0;
  logic [SB_FRAME_W-1:0] frames[$];
  crypt_sent_frames(die, frames);
  foreach (frames[i]) if (!frames[i][0] && frame_code(frames[i]) == code) count++;
  return count;
endfunction

function automatic void crypt_forget_frames();
  g_die[0].u_sb.sent.delete();
  g_die[1].u_sb.sent.delete();
endfunction

// every SBM_CAPS of die gives the depth of each receive buffer in units of four entries minus one
function automatic void crypt_check_caps(int die);
  logic [SB_FRAME_W-1:0] frames[$];
  string expected = "";
  int seen = 0;
  int wrong = 0;
  for (int c = 0; c < CRYPT_CAPS_CHANNELS; c++)
    expected = {expected, $sformatf(" %s %0d", CRYPT_CAPS_NAMES[c], CRYPT_RX_DEPTH[c] / 4 - 1)};
  crypt_sent_frames(die, frames);
  foreach (frames[i]) begin
    logic [SB_PAYLOAD_W-1:0] payload = frame_payload(frames[i]);
    string fields = "";
    bit bad = 1'b0;
    if (frames[i][0] || frame_code(frames[i]) != SBM_CAPS) continue;
    for (int c = 0; c < CRYPT_CAPS_CHANNELS; c++) begin
      int field = int'(payload[CRYPT_CAPS_DEPTH_LSB+CRYPT_CAPS_DEPTH_W*c+:CRYPT_CAPS_DEPTH_W]);
      fields = {fields, $sformatf(" %s %0d", CRYPT_CAPS_NAMES[c], field)};
      if (field != CRYPT_RX_DEPTH[c] / 4 - 1) bad = 1'b1;
    end
    if (seen == 0 || bad)
      $display("%s: die %s SBM_CAPS %0d depth fields%s, expected%s", test_name, dies[die], seen, fields, expected);
    if (bad && wrong == 0)
      fail($sformatf("%s: die %s SBM_CAPS depth fields expected%s, seen%s", test_name, dies[die], expected, fields));
    if (bad) wrong++;
    seen++;
  end
  if (seen == 0) fail($sformatf("%s: SBM_CAPS expected from die %s, seen none", test_name, dies[die]));
  else if (wrong != 0) $display("%s: die %s %0d of %0d SBM_CAPS with wrong depth fields", test_name, dies[die], wrong, seen);
endfunction

// until the count of chan entries that sender has packed stays put for settle link clocks
task automatic crypt_wait_entries(int sender, model_chan_e chan, longint unsigned settle);
  longint unsigned last;
  repeat (settle) @(posedge link_clk[0]);
  do begin
    last = crypt.entries[sender][chan];
    repeat (settle) @(posedge link_clk[0]);
  end while (crypt.entries[sender][chan] != last);
endtask

// SBM_CAPS depth fields, and the credits that follow from them, with the pipelines bypassed
task automatic test_crypt_rx_depth();
  rd2d_random_workload workload = new(0);
  longint unsigned stream_beats;
  longint unsigned stream_freed;
  longint unsigned start_entries[MC_COUNT];
  longint unsigned start_count[MC_COUNT][DIES];
  crypt_keep_frames();
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
  end
  env.sink[1].ready_pct = 0;
  crypt_up('0);
  for (int d = 0; d < DIES; d++) crypt_check_caps(d);

  // stream beats into die B's closed stream output
  workload.min_beats = CRYPT_FILL_BEATS;
  workload.max_beats = CRYPT_FILL_BEATS;
  env.src[0].workload = workload;
  env.src[0].packets_left = 2 * CRYPT_RX_DEPTH[CRYPT_CAPS_S] / CRYPT_FILL_BEATS;
  expect_within("stream beats A->B to stop at die B's S credit", 200000);
  crypt_wait_entries(0, MC_S, 4000);

  // an entry that die B's stream output has read is freed, and its credit comes back
  stream_beats = crypt.entries[0][MC_S];
  stream_freed = env.phy[0].credit_report[CH_S];
  $display("%s: A->B stream beats sent with die B's stream output never ready %0d, of which %0d on credit that die B returned, die B's S buffer depth %0d",
           test_name, stream_beats, stream_freed, CRYPT_RX_DEPTH[CRYPT_CAPS_S]);
  if (stream_beats - stream_freed != CRYPT_RX_DEPTH[CRYPT_CAPS_S])
    fail($sformatf("%s: A->B stream beats on the initial S credit expected equal to die B's S buffer depth %0d, seen %0d",
                   test_name, CRYPT_RX_DEPTH[CRYPT_CAPS_S], stream_beats - stream_freed));
  env.sink[1].ready_pct = 100;
  drain(200000);

  // one-beat writes into die B's manager port with AW and W ready low
  foreach (start_entries[c]) start_entries[c] = crypt.entries[0][c];
  foreach (start_count[c, d]) start_count[c][d] = env.sb.count[c][d];
  env.mem[1].ready_pct = 0;
  env.mgr[0].item.min_beats = 1;
  env.mgr[0].item.max_beats = 1;
  env.mgr[0].writes_left = CRYPT_FILL_WRITES;
  expect_within("writes A->B to stop at die B's closed manager port", 100000);
  crypt_wait_entries(0, MC_AW, 4000);
  $display("%s: A->B sent %0d AW requests and %0d W beats of %0d one-beat writes with die B's AW and W ready low, die B's reported AW and W freed counts %0d and %0d",
           test_name, crypt.entries[0][MC_AW] - start_entries[MC_AW], crypt.entries[0][MC_W] - start_entries[MC_W],
           CRYPT_FILL_WRITES, env.phy[0].credit_report[CH_AW], env.phy[0].credit_report[CH_W]);
  env.mem[1].ready_pct = 100;
  drain(200000);
  $display("%s: after die B's port opened, AW %0d W %0d delivered at die B, B %0d delivered at die A, lost AW %0d W %0d B %0d",
           test_name, env.sb.count[MC_AW][0] - start_count[MC_AW][0], env.sb.count[MC_W][0] - start_count[MC_W][0],
           env.sb.count[MC_B][1] - start_count[MC_B][1], env.sb.lost[MC_AW][0], env.sb.lost[MC_W][0],
           env.sb.lost[MC_B][1]);
  if (env.sb.count[MC_AW][0] - start_count[MC_AW][0] != CRYPT_FILL_WRITES ||
      env.sb.count[MC_W][0] - start_count[MC_W][0] != CRYPT_FILL_WRITES || env.sb.count[MC_B][1] - start_count[MC_B][1] != CRYPT_FILL_WRITES)
    fail($sformatf("%s: each of the %0d writes expected to complete once after die B's port opened", test_name, CRYPT_FILL_WRITES));
  for (int d = 0; d < DIES; d++)
    if (env.sb.lost[MC_AW][d] + env.sb.lost[MC_W][d] + env.sb.lost[MC_B][d] + env.sb.lost[MC_S][d] != 0)
      fail($sformatf("%s: no entry %s expected lost without a link reset", test_name, route[d]));
endtask

// both dies in TS_ACTIVE, or a link-layer init, which its SBM_CTR messages show
task automatic crypt_wait_up_or_reset(string what, output bit reset);
  reset = 1'b0;
  expect_within(what, 2 * LINKUP_LIMIT);
  while (!(env.active[0] && env.active[1])) begin
    if (crypt_code_frames(0, SBM_CTR) + crypt_code_frames(1, SBM_CTR) != 0) begin
      reset = 1'b1;
      return;
    end
    die_edges("sb", 0);
  end
endtask

task automatic crypt_watch_reset(longint unsigned cycles, output bit reset);
  reset = 1'b0;
  expect_within("the link to stay in TS_ACTIVE", cycles + 1000);
  repeat (cycles) begin
    die_edges("link", 0);
    if (crypt_code_frames(0, SBM_CTR) + crypt_code_frames(1, SBM_CTR) != 0 || !(env.active[0] && env.active[1])) begin
      reset = 1'b1;
      return;
    end
  end
endtask

// stream 1 made secure at a retrain before its keys, while one of its beats straddles the retrain
task automatic test_crypt_straddle_hold();
  rd2d_crypt_pkg::key_t value[DIES];
  rd2d_crypt_pkg::fixed_t field[DIES];
  longint unsigned held_flits[DIES];
  logic [31:0] status;
  bit reset = 1'b0;
  bit straddled = 1'b0;
  int tries = 0;

  expect_clean = 1'b0;
  crypt_keep_frames();
  crypt_initial_keys = CRYPT_HOLD_BEFORE;

  // At x32 the link carries fewer slots than a stream beat in every fabric clock brings, so the
  // stream queue backs up and most flits end inside a beat. AXI traffic is kept light.
  crypt_force_x32 = 1'b1;
  for (int d = 0; d < DIES; d++) begin
    rd2d_random_workload workload = new(d);
    workload.dests = 2;
    workload.min_beats = 16;
    env.src[d].workload = workload;
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
    env.mgr[d].valid_pct = 10;
    env.mem[d].valid_pct = 10;
  end
  crypt_up(CRYPT_HOLD_BEFORE, EPOCH_DEFAULT, 1'b0);
  clear_irqs();
  traffic(100000, 100000, 100000);
  repeat (3000) @(posedge link_clk[0]);
  crypt_forget_frames();

  // a retrain that finds no stream-1 beat straddling is undone and tried again
  while (!straddled && tries < CRYPT_HOLD_TRIES && !reset) begin
    tries++;
    if (tries > 1) begin
      for (int d = 0; d < DIES; d++) crypt_settings(d, CRYPT_HOLD_BEFORE, EPOCH_DEFAULT);
      die_edges("sb", 0, 64);
      retrain_from(0, "stream 1 clear again");
      crypt_wait_up_or_reset("both dies back in TS_ACTIVE with stream 1 clear", reset);
      if (reset) break;
      repeat ($urandom_range(3000, 1000)) @(posedge link_clk[0]);
    end
    for (int d = 0; d < DIES; d++) crypt_settings(d, CRYPT_HOLD_AFTER, EPOCH_DEFAULT);
    die_edges("sb", 0, 64);
    retrain_from(0, "stream 1 made secure without a key");
    crypt_wait_up_or_reset("both dies back in TS_ACTIVE with stream 1 secure", reset);
    if (!reset) crypt_watch_reset(CRYPT_HOLD_CYCLES, reset);
    if (!reset)
      for (int d = 0; d < DIES; d++)
        crypt_check_status(d, CRYPT_HOLD_AFTER, 1'b0, $sformatf("after retrain %0d", tries));
    for (int d = 0; d < DIES; d++) begin
      held_flits[d] = crypt.sstream_flits[d][CRYPT_HOLD_STREAM] - crypt.sstream_at_change[d][CRYPT_HOLD_STREAM];
      if (crypt.st[d][0].change_due) begin
        held_flits[d] = 0;
        if (!reset) fail($sformatf("%s: %s flits expected after the retrain, seen none", test_name, route[d]));
      end
    end
    straddled = crypt.change_straddle[0] == CRYPT_HOLD_STREAM || crypt.change_straddle[1] == CRYPT_HOLD_STREAM;
    $display(
        "%s: retrain %0d to SECURE %04b, beat straddling it A->B stream %0d B->A stream %0d (-1 none), stream-1 flits of MAC slots and a remainder alone A->B %0d B->A %0d, flits with stream-1 slots since A->B %0d B->A %0d, link cycle %0d",
        test_name, tries, CRYPT_HOLD_AFTER, crypt.change_straddle[0], crypt.change_straddle[1],
        crypt.alone_flits[0][CRYPT_HOLD_STREAM], crypt.alone_flits[1][CRYPT_HOLD_STREAM], held_flits[0], held_flits[1], env.link_cycle());
    for (int d = 0; d < DIES; d++)
      if (held_flits[d] != 0)
        fail($sformatf("%s: %s stream 1 expected held while its transmit set is not valid, seen %0d flits with its slots",
                       test_name, route[d], held_flits[d]));
  end
  for (int d = 0; d < DIES; d++) begin
    longint unsigned total = 0;
    for (int n = 0; n < CRYPT_STREAMS; n++) total += crypt.sstream_flits[d][n];
    $display("%s: %s DATA flits ending inside a stream beat %0d of %0d", test_name, route[d], crypt.straddles[d], total);
  end
  if (!straddled && !reset)
    fail($sformatf("%s: a stream-1 beat straddling a retrain expected within %0d retrains, seen none", test_name, CRYPT_HOLD_TRIES));

  if (!reset) begin
    // receive sets first, so that no flit names a set its receiver lacks
    for (int d = 0; d < DIES; d++) begin
      value[d] = rd2d_crypt_ref_pkg::random_key();
      field[d] = crypt_random_fixed();
      crypt_commit(1 - d, CRYPT_RX, CRYPT_HOLD_STREAM, 0, value[d], field[d]);
    end
    for (int d = 0; d < DIES; d++)
      crypt_wait_valid(1 - d, 16'(1) << keyvalid_bit(CRYPT_RX, CRYPT_HOLD_STREAM, 0), "loading the receive set of stream 1");
    for (int d = 0; d < DIES; d++) begin
      held_flits[d] = crypt.sstream_flits[d][CRYPT_HOLD_STREAM] - crypt.sstream_at_change[d][CRYPT_HOLD_STREAM];
      if (held_flits[d] != 0)
        fail($sformatf("%s: %s stream 1 expected held until its transmit set is loaded, seen %0d flits with its slots",
                       test_name, route[d], held_flits[d]));
      held_flits[d] = crypt.sstream_flits[d][CRYPT_HOLD_STREAM];
      crypt_commit(d, CRYPT_TX, CRYPT_HOLD_STREAM, 0, value[d], field[d]);
    end
    for (int d = 0; d < DIES; d++)
      crypt_wait_valid(d, 16'(1) << keyvalid_bit(CRYPT_TX, CRYPT_HOLD_STREAM, 0), "loading the transmit set of stream 1");
    crypt_watch_reset(CRYPT_HOLD_CYCLES, reset);
    for (int d = 0; d < DIES; d++) begin
      $display("%s: %s flits with stream-1 slots after its keys were loaded %0d", test_name, route[d],
               crypt.sstream_flits[d][CRYPT_HOLD_STREAM] - held_flits[d]);
      if (!reset && crypt.sstream_flits[d][CRYPT_HOLD_STREAM] == held_flits[d])
        fail($sformatf("%s: %s stream 1 expected to flow once its keys are loaded, seen no flit with its slots",
                       test_name, route[d]));
    end
  end

  crypt_stop_traffic();
  if (reset) fail($sformatf("%s: link expected to stay up, seen a link reset or loss at link cycle %0d (SBM_CTR from die A %0d, die B %0d)",
                            test_name, env.link_cycle(), crypt_code_frames(0, SBM_CTR), crypt_code_frames(1, SBM_CTR)));
  else drain(600000);
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] causes;
    crypt_check_integrity(d, 0);
    crypt_status(d, status);
    read_reg(d, RI_IRQ_STATUS, causes);
    $display("%s: die %s REG_CRYPT_STATUS %08h REG_IRQ_STATUS %08h", test_name, dies[d], status, causes);
    if (status[CS_INTEGRITY+:4] != '0)
      fail($sformatf("%s: die %s REG_CRYPT_STATUS.INTEGRITY expected clear, seen %08h", test_name, dies[d], status));
    if (causes[IRQ_INTEGRITY] || causes[IRQ_SET_HELD] || causes[IRQ_KEY_REFUSED])
      fail($sformatf("%s: die %s INTEGRITY, SET_HELD and KEY_REFUSED causes expected clear, seen REG_IRQ_STATUS %08h",
                     test_name, dies[d], causes));
    if (!reset && env.sb.lost[MC_S][d] != 0)
      fail($sformatf("%s: %s no stream beat expected lost, seen %0d", test_name, route[d], env.sb.lost[MC_S][d]));
  end
endtask

task automatic run_crypt_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "crypt_linkup": test_crypt_linkup(CRYPT_ALL, 1'b0);
    "crypt_traffic": test_crypt_linkup(CRYPT_ALL, 1'b1);
    "crypt_bypass": test_crypt_linkup('0, 1'b1);
    "crypt_flit_errors": test_crypt_flit_errors();
    "crypt_retrain": test_crypt_retrain();
    "crypt_latency": test_crypt_latency(CRYPT_ALL);
    "crypt_latency_bypass": test_crypt_latency('0);
    "crypt_det_latency": test_crypt_det_latency();
    "crypt_efficiency": test_crypt_efficiency(0.0, 85.0, 1'b0, EPOCH_DEFAULT);
    "crypt_efficiency_det": test_crypt_efficiency(0.0, 85.0, 1'b1, EPOCH_DEFAULT);
    "crypt_efficiency_err": test_crypt_efficiency(1.0e-3, 78.0, 1'b0, EPOCH_DEFAULT);
    "crypt_efficiency_err_det": test_crypt_efficiency(1.0e-3, 78.0, 1'b1, EPOCH_DEFAULT);
    "crypt_efficiency_256b": test_crypt_efficiency(0.0, 85.0, 1'b0, EPOCH_MAX, 2);
    "crypt_mac_replay": test_crypt_mac_replay();
    "crypt_switch": test_crypt_switch(1'b0, 1'b0);
    "crypt_switch_det": test_crypt_switch(1'b1, 1'b0);
    "crypt_switch_replay": test_crypt_switch(1'b0, 1'b1);
    "crypt_epoch_early": test_crypt_epoch_early();
    "crypt_cipher_flip": test_crypt_cipher_flip();
    "crypt_retrain_saturated": test_crypt_retrain_saturated();
    "crypt_secure_change": test_crypt_secure_change();
    "crypt_set_held": test_crypt_set_held();
    "crypt_link_domain_reset": test_crypt_domain_reset(0, 1'b0);
    "crypt_partner_reset": test_crypt_domain_reset(1, 1'b1);
    "crypt_settings_differ": test_crypt_fail(CRYPT_FAIL_SETTINGS);
    "crypt_other_build": test_crypt_fail(CRYPT_FAIL_BUILD);
    "crypt_every_epoch": test_crypt_every_epoch();
    "crypt_regs": test_crypt_regs();
    "crypt_rx_depth": test_crypt_rx_depth();
    "crypt_straddle_hold": test_crypt_straddle_hold();
    default: found = 1'b0;
  endcase
endtask
