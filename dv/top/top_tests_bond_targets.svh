// bonded build: targets and design-review cases

localparam int TARGET_WINDOW = 20000;
localparam int TARGET_WARMUP = 3000;
localparam int TARGET_BEATS = 4;
localparam int TARGET_REPLAY_SPAN = 2000;
localparam int TARGET_BURST_GAP = 10000;
// replay timer expiries can hold a round with flit errors for several timer periods
localparam int TARGET_ERROR_DRAIN_SLOTS = 40;
localparam real TARGET_TAG_ERROR_RATE = 0.2;
localparam int TARGET_PORTS = 3;
localparam string TARGET_PORT_NAMES[TARGET_PORTS] = '{"subordinate W", "manager R", "stream input"};

// module 1, named so that the x64 build, where no bonded test runs, still compiles
localparam int M1 = MODULES - 1;

typedef struct {
  string what;
  logic [DATA_W-1:0] data;
  realtime sent;
  realtime delivered;
} target_beat_t;

// beats of the current deterministic round by sending die, in handshake order
target_beat_t target_beats[DIES][$];
int target_beat_die[string];
int target_beat_pos[string];
int target_log_base[DIES];
bit target_watch_on = 1'b0;

// requests a die accepted while its link was down, and the requests each manager port issued
string target_held[DIES][$];
string target_issued[DIES][$];
int target_early[DIES] = '{0, 0};

// AW and AR taken since each die's last link-reset completions began, and their
// parity then, which is the stack a deal turn that missed its restart would name
int target_taken[DIES][2] = '{'{0, 0}, '{0, 0}};
int target_stale_turn[DIES][2] = '{'{0, 0}, '{0, 0}};
realtime target_slverr_at[DIES] = '{-1.0, -1.0};
bit target_hold_on[DIES] = '{1'b0, 1'b0};
realtime target_completion_at[DIES] = '{-1.0, -1.0};

function automatic void target_guard();
  if (MODULES != 2)
    $fatal(1, "%s: the bonded build expected (dv/top/tb_top_x128.f), seen MODULES %0d", test_name, MODULES);
endfunction

function automatic string direction_of(int to);
  return route[1-to];
endfunction

function automatic real fabric_period_ps(int die);
  real total = 0.0;
  for (int i = 0; i < FAB_HALVES; i++) total += real'(fab_half_ps[die][i]);
  return total / (FAB_HALVES / 2);
endfunction

// placement and module widths of the direction into die to, as its receiver and its sender report them
task automatic expect_direction(int to, place_e place, width_e width0, width_e width1, string when);
  int from = 1 - to;
  logic [31:0] rx_status;
  logic [31:0] tx_status;
  place_e rx_place;
  place_e tx_place;
  place_e unused_place;
  width_e m1_rx;
  width_e m1_tx;
  width_e unused_width;
  read_reg(to, RI_STATUS, rx_status);
  read_reg(from, RI_STATUS, tx_status);
  read_bond_status(to, rx_place, unused_place, m1_rx, unused_width);
  read_bond_status(from, unused_place, tx_place, unused_width, m1_tx);
  $display("%s: %s %s, placement %s at the receiver and %s at the sender, widths %0d and %0d (receiver) %0d and %0d (sender)",
           test_name, direction_of(to), when, rx_place.name(), tx_place.name(), rx_width_of(rx_status), m1_rx,
           tx_width_of(tx_status), m1_tx);
  if (rx_place != place || tx_place != place)
    fail($sformatf("%s: %s %s expected placement %s at both ends, seen %s at the receiver and %s at the sender",
                   test_name, direction_of(to), when, place.name(), rx_place.name(), tx_place.name()));
  if (rx_width_of(rx_status) != width0 || m1_rx != width1 || tx_width_of(tx_status) != width0 || m1_tx != width1)
    fail($sformatf("%s: %s %s expected module widths %0d and %0d at both ends, seen %0d and %0d at the receiver, %0d and %0d at the sender",
                   test_name, direction_of(to), when, width0, width1, rx_width_of(rx_status), m1_rx,
                   tx_width_of(tx_status), m1_tx));
endtask

task automatic expect_rate(rate_e rate, string when);
  logic [31:0] value;
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_STATUS, value);
    if (rate_of(value) != rate)
      fail($sformatf("%s: die %s rate %s expected %0d, seen %0d", test_name, dies[d], when, rate, rate_of(value)));
  end
endtask

// link-up over one seeded pair of PHY models per direction, for the bonded sweep
task automatic test_bond_sweep_linkup();
  int lanes = 0;
  int centred = 0;
  target_guard();
  randomize_modules();

  // the skew limit spans the two modules
  for (int d = 0; d < DIES; d++) begin
    int late = $urandom_range(1, 0);
    env.mod_cfg[d][late].skew[$urandom_range(LANES-1, 0)] = SKEW_MAX_BITS;
    env.mod_cfg[d][1-late].skew[$urandom_range(LANES-1, 0)] = 0;
  end
  bring_up();
  for (int d = 0; d < DIES; d++) expect_direction(d, PLACE_SPLIT, WIDTH_X64, WIDTH_X64, "after link-up");

  for (int d = 0; d < DIES; d++)
  for (int m = 0; m < MODULES; m++)
  for (int l = 0; l < LANES; l++) begin
    logic [31:0] value;
    int code;
    int centre = env.mod_phy[d][m].true_centre(l);
    if (m == 0) read_reg(d, RI_LANE_BASE, value, 4 * l);
    else read_addr(d, REG_M1_LANE_BASE + APB_ADDR_W'(4 * l), value);
    code = int'(value[rd2d_reg_map::field[RF_LANE_CODE]+:DCODE_W]);
    lanes++;
    if (circ_dist(code, centre, DCODES) <= 1) centred++;
    else
      $display("%s: miss die %s module %0d lane %0d code %0d centre %0d width %0d window %0d skew %0d", test_name,
               dies[d], m, l, code, centre, env.mod_cfg[d][m].width[l],
               value[rd2d_reg_map::field[RF_LANE_WINDOW]+:EYE_W], env.mod_cfg[d][m].skew[l]);
  end
  $display("%s: link-up die A %0d die B %0d link cycles, %0d of %0d lanes within one step of the true centre",
           test_name, env.active_cycle[0] - env.reset_cycle, env.active_cycle[1] - env.reset_cycle, centred, lanes);

  use_random_streams();
  traffic(8, 8, 8);
  drain(100000);
endtask

// subordinate-port wait counts of one die, by request class (0 for AW, 1 for AR)
typedef struct {
  longint unsigned clocks;
  longint unsigned waited[2];
  longint unsigned below[2];
  longint unsigned depth[2];
} port_waits_t;

localparam string WAIT_REQUESTS[2] = '{"AW", "AR"};
localparam string WAIT_CLASSES[2] = '{"writes", "reads"};

function automatic port_waits_t take_waits(int die);
  port_waits_t waits;
  waits.clocks = env.mon[die].clocks;
  for (int c = 0; c < 2; c++) begin
    waits.waited[c] = env.mon[die].waited[c];
    waits.below[c]  = env.mon[die].waited_below[c];
    waits.depth[c]  = env.mon[die].waited_depth[c];
  end
  return waits;
endfunction

// Clocks of the window in which a request waited at the subordinate port while fewer than the
// limit of its class were outstanding. They are only printed, but a count over the limit at any
// time fails.
task automatic report_waits(port_waits_t start[DIES]);
  for (int d = 0; d < DIES; d++) begin
    port_waits_t stop = take_waits(d);
    for (int c = 0; c < 2; c++) begin
      longint unsigned below = stop.below[c] - start[d].below[c];
      real depth = below == 0 ? 0.0 : real'(stop.depth[c] - start[d].depth[c]) / real'(below);
      int unsigned peak = env.mon[d].outstanding_peak[c];
      $display("%s: die %s subordinate port: %s waited in %0d of %0d fabric clocks of the window, in %0d of them with fewer than %0d %s outstanding (%.1f on average then), at most %0d outstanding in the test (make test)",
               test_name, dies[d], WAIT_REQUESTS[c], stop.waited[c] - start[d].waited[c], stop.clocks - start[d].clocks,
               below, MAX_OUTSTANDING, WAIT_CLASSES[c], depth, peak);
      if (peak > MAX_OUTSTANDING)
        fail($sformatf("%s: die %s subordinate port expected at most %0d %s outstanding, seen %0d", test_name, dies[d],
                       MAX_OUTSTANDING, WAIT_CLASSES[c], peak));
    end
  end
endtask

// Raw-byte efficiency and port rate with the subordinate W, manager R and stream
// ports of both dies saturated. Each figure is checked at the rate it is specified for. For
// the port rates the memory answers reads of different ids out of order with their R beats
// interleaved, and at 12.8 GT/s it answers one read at a time in order.
task automatic test_bond_throughput(rate_e rate, real flit_error_rate, bit det = 1'b0);
  model_chan_e port_channels[TARGET_PORTS] = '{MC_W, MC_R, MC_S};
  bit port_rate = rate == RATE_17G07;
  real requirement = port_rate ? (flit_error_rate == 0.0 ? 95.0 : 90.0) : (flit_error_rate == 0.0 ? 85.0 : 78.0);
  longint unsigned start_cycle;
  realtime start_time;
  longint unsigned start_beats[DIES];
  longint unsigned start_accepted[DIES][TARGET_PORTS];
  longint unsigned cycles;
  logic [31:0] replays[DIES][2];
  logic [31:0] start_late[DIES][2];
  logic [31:0] late[DIES][2];
  port_waits_t start_waits[DIES];

  target_guard();
  // a rate change lets the receiver count bad flits while its partner trains
  expect_clean = rate == RATE_17G07 && flit_error_rate == 0.0;
  randomize_modules();
  for (int d = 0; d < DIES; d++) begin
    for (int m = 0; m < MODULES; m++) begin
      env.mod_cfg[d][m].flit_error_rate = flit_error_rate;
      env.mod_cfg[d][m].error_stack = -1;
    end
    env.mgr[d].partial_strb_pct = 0;
    env.mem[d].reorder = port_rate;
    env.mem[d].interleave = port_rate;
  end
  use_random_streams();
  bring_up();
  if (det) begin
    det_mode(rate);
    if (flit_error_rate == 0.0) take_crc_counts();
  end else if (rate != RATE_17G07) begin
    set_rate(rate);
    retrain_from(0, "rate change");
    wait_link_up("both dies back in TS_ACTIVE at the new rate");
  end
  expect_rate(rate, "for the measurement");
  for (int d = 0; d < DIES; d++) expect_direction(d, PLACE_SPLIT, WIDTH_X64, WIDTH_X64, "for the measurement");

  traffic(100000, 100000, 100000);
  expect_within("saturated traffic to run", 2 * TARGET_WINDOW + TARGET_WARMUP);
  repeat (TARGET_WARMUP) @(posedge link_clk[0]);
  start_cycle = env.link_cycle();
  start_time  = $realtime;
  for (int d = 0; d < DIES; d++) begin
    start_beats[d] = env.sb.payload_beats(d);
    for (int p = 0; p < TARGET_PORTS; p++) start_accepted[d][p] = env.model.serial[port_channels[p]][d];
    for (int s = 0; s < 2; s++) read_stack_counter(d, s, "late", start_late[d][s]);
    start_waits[d] = take_waits(d);
  end
  repeat (TARGET_WINDOW) @(posedge link_clk[0]);
  cycles = env.link_cycle() - start_cycle;

  // both modules x64 carry one flit each per link clock
  for (int d = 0; d < DIES; d++) begin
    real raw = real'(cycles) * FLIT_BYTES * MODULES;
    real payload = real'(env.sb.payload_beats(d) - start_beats[d]) * BEAT_BYTES;
    real efficiency = 100.0 * payload / raw;
    $display("%s: raw-byte efficiency %s %.1f%% at %s and flit error rate %g in %s mode, %s (make test)", test_name,
             route[d], efficiency, rate_text(rate), flit_error_rate, det ? "deterministic" : "low-latency",
             port_rate ? "no requirement at this rate" : $sformatf("requirement at least %.0f%%", requirement));
    if (!port_rate && efficiency < requirement)
      fail($sformatf("%s: efficiency %s expected at least %.0f%%, seen %.1f%%", test_name, route[d], requirement,
                     efficiency));
  end
  for (int d = 0; d < DIES; d++)
  for (int p = 0; p < TARGET_PORTS; p++) begin
    real clocks = ($realtime - start_time) / fabric_period_ps(d);
    real percent = 100.0 * real'(env.model.serial[port_channels[p]][d] - start_accepted[d][p]) / clocks;
    $display("%s: die %s %s port %.1f%% of one beat per fabric clock at %s and flit error rate %g, %s (make test)",
             test_name, dies[d], TARGET_PORT_NAMES[p], percent, rate_text(rate), flit_error_rate,
             port_rate ? $sformatf("requirement at least %.0f%%", requirement) : "no requirement at this rate");
    if (port_rate && percent < requirement)
      fail($sformatf("%s: die %s %s port expected at least %.0f%% of one beat per fabric clock, seen %.1f%%",
                     test_name, dies[d], TARGET_PORT_NAMES[p], requirement, percent));
  end
  if (port_rate) report_waits(start_waits);
  for (int d = 0; d < DIES; d++) begin
    for (int s = 0; s < 2; s++) read_stack_counter(1 - d, s, "replay", replays[d][s]);
    $display("%s: %s flit errors injected on stack 0 %0d and stack 1 %0d, replays started by die %s stack 0 %0d and stack 1 %0d",
             test_name, route[1-d], env.stack_injected(d, 0), env.stack_injected(d, 1), dies[1-d], replays[d][0],
             replays[d][1]);
  end

  // replayed flits are late only in deterministic mode
  if (det && flit_error_rate > 0.0)
    for (int d = 0; d < DIES; d++) begin
      for (int s = 0; s < 2; s++) read_stack_counter(d, s, "late", late[d][s]);
      $display("%s: %s late flits in the window, stack 0 %0d and stack 1 %0d", test_name, route[1-d],
               late[d][0] - start_late[d][0], late[d][1] - start_late[d][1]);
      if (late[d][0] == start_late[d][0] && late[d][1] == start_late[d][1])
        fail($sformatf("%s: die %s late flit counts expected to rise with replays in deterministic mode, seen %0d and %0d",
                       test_name, dies[d], late[d][0], late[d][1]));
    end

  stop_traffic();
  drain(400000);
endtask

// Port rates under read and write load: on both dies the subordinate port takes write and read
// bursts of 2 to 32 beats, the memory answers each read 2 to 8 fabric clocks after its AR and
// interleaves the R beats of reads of different ids, each beat from the read opened last, which
// leaves the older reads of other ids open longest, and the stream input takes packets of 2 to
// 32 beats, with every ready and valid high. The bonded build must carry each port at 95% of one
// beat per fabric clock. The x64 build cannot carry three ports at that rate, so it is held to
// the raw-byte efficiency and its port rates are only printed.
localparam int RW_WARMUP = 4000;
localparam int RW_READ_DELAY_MIN = 2;
localparam int RW_READ_DELAY_MAX = 8;
localparam int RW_PORTS = 4;
localparam string RW_PORT_NAMES[RW_PORTS] = '{"W accepted at the subordinate port", "R delivered at the subordinate port",
                                              "S accepted at the stream input", "S delivered at the stream output"};
localparam real RW_PORT_REQUIREMENT = 0.95;
localparam real RW_EFFICIENCY_REQUIREMENT = 85.0;

// W and S beats that entered the link at die, and R and S beats delivered there
function automatic longint unsigned port_beats(int die, int port);
  case (port)
    0: return env.model.serial[MC_W][die];
    1: return env.sb.count[MC_R][1-die];
    2: return env.model.serial[MC_S][die];
    default: return env.sb.count[MC_S][1-die];
  endcase
endfunction

task automatic read_held(output logic [31:0] held[DIES][2]);
  for (int d = 0; d < DIES; d++) for (int s = 0; s < 2; s++) read_stack_counter(d, s, "held", held[d][s]);
endtask

task automatic test_port_rate_rw(bit det);
  bit bonded = MODULES > 1;
  string mode = det ? "deterministic" : "low-latency";
  longint unsigned traffic_cycle;
  longint unsigned start_cycle;
  longint unsigned held_start_cycle;
  longint unsigned cycles;
  realtime start_time;
  real window_ps;
  longint unsigned start_ports[DIES][RW_PORTS];
  longint unsigned end_ports[DIES][RW_PORTS];
  longint unsigned start_payload[DIES];
  longint unsigned end_payload[DIES];
  logic [31:0] held_traffic[DIES][2];
  logic [31:0] held_start[DIES][2];
  logic [31:0] held_end[DIES][2];
  port_waits_t start_waits[DIES];

  expect_clean = 1'b1;
  randomize_modules();
  for (int d = 0; d < DIES; d++) begin
    for (int m = 0; m < MODULES; m++) begin
      env.mod_cfg[d][m].flit_error_rate = 0.0;
      env.mod_cfg[d][m].error_stack = -1;
    end
    env.mgr[d].item.min_beats = 2;
    env.mgr[d].item.max_beats = 32;
    env.mgr[d].partial_strb_pct = 0;
    env.mem[d].reorder = 1;
    env.mem[d].interleave = 1'b1;
    env.mem[d].newest_first = 1'b1;
    env.mem[d].read_delay_min = RW_READ_DELAY_MIN;
    env.mem[d].read_delay_max = RW_READ_DELAY_MAX;
  end
  env.set_backpressure(100, 100);
  use_random_streams();
  bring_up();
  if (det) begin
    det_mode(RATE_17G07);
    take_crc_counts();
  end
  expect_rate(RATE_17G07, "for the measurement");
  if (bonded) for (int d = 0; d < DIES; d++) expect_direction(d, PLACE_SPLIT, WIDTH_X64, WIDTH_X64, "for the measurement");

  traffic(100000, 100000, 100000);
  expect_within("saturated traffic to run", 2 * TARGET_WINDOW + RW_WARMUP);
  traffic_cycle = env.link_cycle();
  if (bonded) read_held(held_traffic);
  while (env.link_cycle() < traffic_cycle + RW_WARMUP) @(posedge link_clk[0]);

  // the hold counts are read just outside the port window, so theirs is a few link clocks longer
  held_start_cycle = env.link_cycle();
  if (bonded) read_held(held_start);
  start_cycle = env.link_cycle();
  start_time  = $realtime;
  for (int d = 0; d < DIES; d++) begin
    start_payload[d] = env.sb.payload_beats(d);
    for (int p = 0; p < RW_PORTS; p++) start_ports[d][p] = port_beats(d, p);
    start_waits[d] = take_waits(d);
  end
  repeat (TARGET_WINDOW) @(posedge link_clk[0]);
  cycles = env.link_cycle() - start_cycle;
  window_ps = $realtime - start_time;
  for (int d = 0; d < DIES; d++) begin
    end_payload[d] = env.sb.payload_beats(d);
    for (int p = 0; p < RW_PORTS; p++) end_ports[d][p] = port_beats(d, p);
  end
  if (bonded) read_held(held_end);

  $display("%s: %s mode at 17.07 GT/s, %0d link clocks measured after %0d of traffic, reads answered %0d to %0d fabric clocks after their AR with the R beats of different ids interleaved, newest read first",
           test_name, mode, cycles, start_cycle - traffic_cycle, RW_READ_DELAY_MIN, RW_READ_DELAY_MAX);
  for (int d = 0; d < DIES; d++)
  for (int p = 0; p < RW_PORTS; p++) begin
    real clocks = window_ps / fabric_period_ps(d);
    real rate = real'(end_ports[d][p] - start_ports[d][p]) / clocks;
    $display("%s: die %s %s %.3f beats per fabric clock, %s (make test)", test_name, dies[d], RW_PORT_NAMES[p],
             rate, bonded ? $sformatf("requirement at least %.2f", RW_PORT_REQUIREMENT) :
             "no per-port requirement in the x64 build");
    if (bonded && rate < RW_PORT_REQUIREMENT)
      fail($sformatf("%s: die %s %s expected at least %.2f beats per fabric clock in %s mode, seen %.3f", test_name,
                     dies[d], RW_PORT_NAMES[p], RW_PORT_REQUIREMENT, mode, rate));
  end
  report_waits(start_waits);

  for (int d = 0; d < DIES; d++) begin
    real raw = real'(cycles) * FLIT_BYTES * MODULES;
    real efficiency = 100.0 * real'(end_payload[d] - start_payload[d]) * BEAT_BYTES / raw;
    $display("%s: raw-byte efficiency %s %.1f%% in %s mode, %s (make test)", test_name, route[d], efficiency, mode,
             bonded ? "no requirement at this rate, where the port rates stand in for it" :
             $sformatf("requirement at least %.0f%%", RW_EFFICIENCY_REQUIREMENT));
    if (!bonded && efficiency < RW_EFFICIENCY_REQUIREMENT)
      fail($sformatf("%s: efficiency %s expected at least %.0f%% in %s mode, seen %.1f%%", test_name, route[d],
                     RW_EFFICIENCY_REQUIREMENT, mode, efficiency));
  end

  // each die counts the entries of the direction into it
  if (bonded)
    for (int d = 0; d < DIES; d++) begin
      $display("%s: %s entries held by the merge, REG_CNT_HELD %0d and REG_S1_CNT_HELD %0d at die %s over %0d link clocks around the window, %0d and %0d over the %0d link clocks since traffic started",
               test_name, route[1-d], held_end[d][0] - held_start[d][0], held_end[d][1] - held_start[d][1], dies[d],
               env.link_cycle() - held_start_cycle, held_end[d][0] - held_traffic[d][0],
               held_end[d][1] - held_traffic[d][1], env.link_cycle() - traffic_cycle);
      if (!det && (held_end[d][0] != held_traffic[d][0] || held_end[d][1] != held_traffic[d][1]))
        fail($sformatf("%s: die %s merge-hold counts expected to stay put in low-latency mode, seen them rise by %0d and %0d",
                       test_name, dies[d], held_end[d][0] - held_traffic[d][0], held_end[d][1] - held_traffic[d][1]));
    end

  stop_traffic();
  drain(400000);
endtask

function automatic string rate_text(rate_e rate);
  case (rate)
    RATE_4G27: return "4.27 GT/s";
    RATE_8G53: return "8.53 GT/s";
    RATE_12G8: return "12.8 GT/s";
    default: return "17.07 GT/s";
  endcase
endfunction

// Low-latency mode at zero skew. With shared set, module 1 is dead both ways and
// both stacks take turns on module 0, each sending in every second link clock.
task automatic test_bond_latency(bit shared);
  place_e place = shared ? PLACE_M0 : PLACE_SPLIT;
  width_e width1 = shared ? WIDTH_NONE : WIDTH_X64;
  target_guard();
  for (int d = 0; d < DIES; d++) begin
    rd2d_random_workload workload = new(d);
    for (int m = 0; m < MODULES; m++) set_module_skew(d, m, 0);
    if (shared) kill_module(d, M1, 1'b1);
    workload.min_beats = 1;
    workload.max_beats = 1;
    env.src[d].workload = workload;
    env.mgr[d].item.min_beats = 1;
    env.mgr[d].item.max_beats = 1;
  end
  bring_up(!shared);
  for (int d = 0; d < DIES; d++) expect_direction(d, place, WIDTH_X64, width1, "after link-up");
  repeat (2000) @(posedge link_clk[0]);
  measure_single_transfers();
  report_adapter_latency($sformatf(" with placement %s", place.name()),
                         shared ? LATENCY_LIMIT_HALF_RATE : LATENCY_LIMIT);
endtask

// deterministic latency

function automatic void target_sent(int die, string what, logic [DATA_W-1:0] data);
  string key = $sformatf("%s %h", what, data[63:0]);
  target_beat_t beat;
  beat.what = what;
  beat.data = data;
  beat.sent = $realtime;
  beat.delivered = -1.0;
  target_beat_die[key] = die;
  target_beat_pos[key] = target_beats[die].size();
  target_beats[die].push_back(beat);
endfunction

function automatic void target_delivered(string what, logic [DATA_W-1:0] data);
  string key = $sformatf("%s %h", what, data[63:0]);
  if (target_beat_pos.exists(key)) target_beats[target_beat_die[key]][target_beat_pos[key]].delivered = $realtime;
endfunction

// Every beat, AW and AR that enters the link at this die, and every one that
// leaves it here. The R beats enter at the manager port that the memory answers.
task automatic watch_beats(int die);
  // Read the ports through env on every edge, never through task locals. Verilator 5.052 shares
  // the locals of the two forked calls, so die A's copy would watch die B's ports.
  forever begin
    die_edges("fab", die);
    if (!target_watch_on || env.mgr[die].vif.rst_n !== 1'b1) continue;
    if (env.src[die].vif.tvalid === 1'b1 && env.src[die].vif.tready === 1'b1)
      target_sent(die, "S", env.src[die].vif.t.data);
    if (env.mgr[die].vif.awvalid === 1'b1 && env.mgr[die].vif.awready === 1'b1)
      target_sent(die, "AW", DATA_W'(env.mgr[die].vif.aw));
    if (env.mgr[die].vif.wvalid === 1'b1 && env.mgr[die].vif.wready === 1'b1)
      target_sent(die, "W", env.mgr[die].vif.w.data);
    if (env.mgr[die].vif.arvalid === 1'b1 && env.mgr[die].vif.arready === 1'b1)
      target_sent(die, "AR", DATA_W'(env.mgr[die].vif.ar));
    if (env.mem[die].vif.rvalid === 1'b1 && env.mem[die].vif.rready === 1'b1)
      target_sent(die, "R", env.mem[die].vif.r.data);
    if (env.sink[die].vif.tvalid === 1'b1 && env.sink[die].vif.tready === 1'b1)
      target_delivered("S", env.sink[die].vif.t.data);
    if (env.mem[die].vif.awvalid === 1'b1 && env.mem[die].vif.awready === 1'b1)
      target_delivered("AW", DATA_W'(env.mem[die].vif.aw));
    if (env.mem[die].vif.wvalid === 1'b1 && env.mem[die].vif.wready === 1'b1)
      target_delivered("W", env.mem[die].vif.w.data);
    if (env.mem[die].vif.arvalid === 1'b1 && env.mem[die].vif.arready === 1'b1)
      target_delivered("AR", DATA_W'(env.mem[die].vif.ar));
    if (env.mgr[die].vif.rvalid === 1'b1 && env.mgr[die].vif.rready === 1'b1)
      target_delivered("R", env.mgr[die].vif.r.data);
  end
endtask

function automatic bit data_tag(logic [TAG_W-1:0] tag);
  return tag inside {TAG_W_DATA, TAG_W_DATA_LAST, TAG_R_DATA, TAG_R_DATA_LAST, TAG_S_DATA, TAG_S_DATA_LAST};
endfunction

function automatic bit carries(flit_launch_t flit, target_beat_t beat);
  flit_hdr_t hdr = flit.content[HDR_W-1:0];
  for (int s = 0; s < SLOTS; s++) begin
    logic [SLOT_W-1:0] slot = flit.content[HDR_W+SLOT_W*s+:SLOT_W];
    ax_slot_t request = slot;
    if (beat.what == "AW" || beat.what == "AR") begin
      if (hdr.tags[s] == (beat.what == "AW" ? TAG_AW : TAG_AR) && request.req == beat.data[AX_REQ_W-1:0]) return 1'b1;
    end else if (data_tag(hdr.tags[s])) begin
      for (int k = 0; k < BEAT_SLOTS; k++) if (slot == beat.data[SLOT_W*k+:SLOT_W]) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// a DATA flit is replayed when a REPLAY of its stack and sequence number follows it
function automatic bit replayed_flit(int to, int index, real period);
  flit_launch_t flit = env.phy[to].launches[index];
  for (int i = index + 1; i < env.phy[to].launches.size(); i++) begin
    flit_launch_t later = env.phy[to].launches[i];
    if (later.at - flit.at > TARGET_REPLAY_SPAN * period) break;
    if (later.kind == KIND_REPLAY && later.stack == flit.stack && later.seq == flit.seq) return 1'b1;
  end
  return 1'b0;
endfunction

// The stacks whose DATA flits carry any part of a beat, whether any of those
// flits was hit or replayed, and the commit cycle that the last of them has on
// time, in ps on the receiver's link clock.
function automatic void beat_flits(int to, target_beat_t beat, real period, output int stacks, output bit replayed,
                                   output real commit);
  int from = 1 - to;
  longint skew = from == 0 ? env.sb.det_phase_ps : -env.sb.det_phase_ps;
  stacks   = 0;
  replayed = 1'b0;
  commit   = -1.0;
  for (int i = target_log_base[to]; i < env.phy[to].launches.size(); i++) begin
    flit_launch_t flit = env.phy[to].launches[i];
    real flit_commit;
    if (flit.kind != KIND_DATA || !carries(flit, beat)) continue;
    stacks |= 1 << flit.stack;
    if (flit.corrupt || replayed_flit(to, i, period)) replayed = 1'b1;
    flit_commit = real'(env.sb.det_launch(from, flit) + skew) + DET_OFFSET * period;
    if (flit_commit > commit) commit = flit_commit;
  end
endfunction

// REPLAY flits into die to since index base, one per stack and sequence number, each being one late flit
function automatic int replayed_flits(int to, int stack, int base, real period);
  flit_launch_t counted[$];
  for (int i = base; i < env.phy[to].launches.size(); i++) begin
    flit_launch_t flit = env.phy[to].launches[i];
    bit again = 1'b0;
    if (flit.kind != KIND_REPLAY || flit.stack != stack) continue;
    foreach (counted[k]) if (counted[k].seq == flit.seq && flit.at - counted[k].at <= TARGET_REPLAY_SPAN * period) again = 1'b1;
    if (!again) counted.push_back(flit);
  end
  return counted.size();
endfunction

// one stream packet, one write and one read of TARGET_BEATS beats from each die,
// each handshaken at the same point of the multiframe and of the fabric clock
task automatic target_round(rate_e rate, int drain_slots = 4);
  longint unsigned start_cycle;
  for (int d = 0; d < DIES; d++) begin
    target_log_base[d] = env.phy[d].launches.size();
    target_beats[d].delete();
  end
  target_beat_die.delete();
  target_beat_pos.delete();
  target_watch_on = 1'b1;
  // a lost replay is recovered only by the replay timer, so a round with flit errors can take
  // several timer periods
  expect_within("every transfer delivered and answered", 16 * DET_SLOT);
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
  start_cycle = env.link_cycle();
  drain(drain_slots * DET_SLOT + 16 * 512);
  if (env.link_cycle() - start_cycle > 4 * DET_SLOT)
    $display("%s: round took %0d link cycles to drain after its last handshake", test_name,
             env.link_cycle() - start_cycle);
  die_edges("fab", 0, 4);
  target_watch_on = 1'b0;
endtask

// the flits of both stacks around a beat that came late on a flit that was not replayed
function automatic void dump_flits(int to, target_beat_t beat, real period);
  realtime first = -1.0;
  for (int i = target_log_base[to]; i < env.phy[to].launches.size(); i++)
    if (env.phy[to].launches[i].kind == KIND_DATA && carries(env.phy[to].launches[i], beat)) begin
      first = env.phy[to].launches[i].at;
      break;
    end
  for (int i = target_log_base[to]; i < env.phy[to].launches.size(); i++) begin
    flit_launch_t flit = env.phy[to].launches[i];
    if (first >= 0.0 && (flit.at < first - 40 * period || flit.at > first + 40 * period)) continue;
    $display("%s:   %s stack %0d %s seq %0d logged at link cycle %0d%s%s%s", test_name, direction_of(to), flit.stack,
             flit.kind == KIND_DATA ? "DATA" : "REPLAY", flit.seq, longint'(flit.at / period),
             flit.corrupt ? ", hit" : "", flit.kind == KIND_DATA && replayed_flit(to, i, period) ? ", replayed" : "",
             carries(flit, beat) ? ", carries the beat" : "");
  end
endfunction


// whether the merge held a beat or request behind the other stack, from the scoreboard
function automatic int target_held_entry(int to, target_beat_t beat);
  case (beat.what)
    "AW": return env.sb.det_held_of(to, MC_AW, SLOT_W'(beat.data[AX_REQ_W-1:0]));
    "AR": return env.sb.det_held_of(to, MC_AR, SLOT_W'(beat.data[AX_REQ_W-1:0]));
    "W": return env.sb.det_held_of(to, MC_W, beat.data[SLOT_W-1:0]);
    "R": return env.sb.det_held_of(to, MC_R, beat.data[SLOT_W-1:0]);
    default: return env.sb.det_held_of(to, MC_S, beat.data[SLOT_W-1:0]);
  endcase
endfunction

function automatic string held_text(int held);
  return held < 0 ? "merge hold undecided" : held == 0 ? "not held by the merge" : "held by the merge";
endfunction

// Latencies of one round against the reference round. Every beat must match it
// after a retrain, a beat that the merge held behind the other stack included.
// With flit errors, a beat on a flit that was hit or replayed is committed soon
// after it arrives, which with a large OFFSET can be earlier than on time, so it
// is only counted, and so is a beat that the merge held behind the other stack
// by the scoreboard's count. The first beat of each transfer finds
// its send queue empty and must match exactly. A later beat may wait on the
// send side, so it is measured from the on-time commit of its own flits, and
// must reach the fabric within one fabric clock of the first round.
task automatic target_compare(string phase, int round, rate_e rate, ref real reference[DIES][$],
                              ref real reference_commit[DIES][$], ref string labels[DIES][$], output bit same,
                              output int replayed_beats, output int forced_beats, output int held_beats);
  real period = real'(LINK_PERIOD_PS[rate]);
  bit errors = phase != "retrains";
  bit request_replayed[DIES] = '{1'b0, 1'b0};
  same = 1'b1;
  replayed_beats = 0;
  forced_beats = 0;
  held_beats = 0;
  // A read whose request was on a replayed flit is answered at another phase of the fabric
  // clock against the link clock, so its R beats are only counted.
  foreach (target_beats[from, i]) begin
    if (target_beats[from][i].what == "AR") begin
      int stacks;
      bit replayed;
      real commit;
      beat_flits(1 - from, target_beats[from][i], period, stacks, replayed, commit);
      if (replayed) request_replayed[from] = 1'b1;
    end
  end
  for (int from = 0; from < DIES; from++) begin
    int to = 1 - from;
    string text = "";
    if (labels[from].size() != 0 && labels[from].size() != target_beats[from].size()) begin
      same = 1'b0;
      fail($sformatf("%s: %s %s round %0d expected %0d beats, seen %0d", test_name, route[from], phase, round,
                     labels[from].size(), target_beats[from].size()));
      continue;
    end
    for (int i = 0; i < target_beats[from].size(); i++) begin
      target_beat_t beat = target_beats[from][i];
      real latency = (beat.delivered - beat.sent) / env.sb.det_fab_ps[to];
      bit first = i == 0 || beat.what != target_beats[from][i-1].what || beat.what inside {"AW", "AR"};
      int stacks;
      bit replayed;
      int held;
      real commit;
      real after_commit;
      beat_flits(to, beat, period, stacks, replayed, commit);
      after_commit = (beat.delivered - commit - period) / env.sb.det_fab_ps[to];
      text = {text, $sformatf(" %s%.2f%s", beat.what, latency, replayed ? "r" : "")};
      if (beat.delivered < 0.0) fail($sformatf("%s: %s %s round %0d %s beat %0d never delivered", test_name,
                                               route[from], phase, round, beat.what, i));
      if (stacks == 0)
        fail($sformatf("%s: %s %s round %0d %s beat %0d handshaken at %0t found in no DATA flit", test_name,
                       route[from], phase, round, beat.what, i, beat.sent));
      if (labels[from].size() < target_beats[from].size()) begin
        if (replayed)
          fail($sformatf("%s: %s first round %s beat %0d on a replayed flit, so it cannot be the reference",
                         test_name, route[from], beat.what, i));
        labels[from].push_back(beat.what);
        reference[from].push_back(latency);
        reference_commit[from].push_back(after_commit);
        continue;
      end
      if (labels[from][i] != beat.what) begin
        same = 1'b0;
        fail($sformatf("%s: %s %s round %0d beat %0d expected %s as in the first round, seen %s", test_name,
                       route[from], phase, round, i, labels[from][i], beat.what));
        continue;
      end
      if (replayed) begin
        replayed_beats++;
        if (stacks[1]) forced_beats++;
        continue;
      end
      held = target_held_entry(to, beat);
      if (held == 1) begin
        held_beats++;
        text = {text, "h"};
        if (errors) continue;
      end
      if (errors && beat.what == "R" && request_replayed[to]) continue;
      if ((!errors || first) && (latency - reference[from][i] > 0.001 || reference[from][i] - latency > 0.001)) begin
        same = 1'b0;
        fail($sformatf("%s: %s %s round %0d %s beat %0d on flits of stacks %b, none replayed, %s, delivered after %.2f fabric clocks, expected %.2f as in the first round",
                       test_name, route[from], phase, round, beat.what, i, stacks[1:0], held_text(held), latency,
                       reference[from][i]));
        dump_flits(to, beat, period);
      end else if (errors && (after_commit - reference_commit[from][i] > 1.001 || reference_commit[from][i] - after_commit > 1.001)) begin
        same = 1'b0;
        fail($sformatf("%s: %s %s round %0d %s beat %0d on flits of stacks %b, none replayed, %s, reached the fabric %.2f fabric clocks after its on-time commit, expected %.2f as in the first round",
                       test_name, route[from], phase, round, beat.what, i, stacks[1:0], held_text(held),
                       after_commit, reference_commit[from][i]));
        dump_flits(to, beat, period);
      end
    end
    if (round == 0 || !same) $display("%s: %s %s round %0d latencies%s", test_name, route[from], phase, round, text);
  end
endtask

// late flits and merge holds counted by each stack of each receiver since the phase began
task automatic target_late_start(output logic [31:0] start_late[DIES][2], output longint unsigned start_model[DIES][2],
                                 output logic [31:0] start_held[DIES][2],
                                 output longint unsigned start_held_model[DIES][2], output int base[DIES]);
  for (int d = 0; d < DIES; d++) begin
    env.sb.det_scan(d);
    base[d] = env.phy[d].launches.size();
    for (int s = 0; s < 2; s++) begin
      read_stack_counter(d, s, "late", start_late[d][s]);
      start_model[d][s] = env.sb.det_late_stack[d][s];
      read_stack_counter(d, s, "held", start_held[d][s]);
      start_held_model[d][s] = env.sb.det_held_stack[d][s];
    end
  end
endtask

// Each stack's late count against the REPLAY copies that the scoreboard finds
// taken, and its merge-hold count against the entries that the scoreboard finds
// held, both exactly. The distinct REPLAY flits seen are printed beside them.
task automatic target_check_late(string phase, rate_e rate, logic [31:0] start_late[DIES][2],
                                 longint unsigned start_model[DIES][2], logic [31:0] start_held[DIES][2],
                                 longint unsigned start_held_model[DIES][2], int base[DIES]);
  real period = real'(LINK_PERIOD_PS[rate]);
  expect_within("the late flit counts to be read", 10000);
  // a held entry is counted 22 link clocks and 16 sideband clocks after its publish cycle
  for (int d = 0; d < DIES; d++) begin
    die_edges("link", d, 22);
    die_edges("sb", d, 16);
  end
  for (int d = 0; d < DIES; d++) begin
    env.sb.det_scan(d);
    if (env.sb.det_unscanned(d) != 0)
      fail($sformatf("%s: %s %s %0d of %0d logged flits left unresolved by the scoreboard, so its late count is incomplete",
                     test_name, phase, route[1-d], env.sb.det_unscanned(d), env.phy[d].launches.size()));
    check_merge_holds(phase, d, start_held[d], start_held_model[d]);
    for (int s = 0; s < 2; s++) begin
      logic [31:0] value;
      logic [31:0] timers;
      longint unsigned expected = env.sb.det_late_stack[d][s] - start_model[d][s];
      read_stack_counter(d, s, "late", value);
      read_stack_counter(d, s, "timer", timers);
      $display("%s: %s %s stack %0d late flits %0d, model %0d, REPLAY flits %0d, replay timer expiries %0d", test_name,
               phase, route[1-d], s, value - start_late[d][s], expected, replayed_flits(d, s, base[d], period), timers);
      if (longint'(value - start_late[d][s]) != longint'(expected))
        fail($sformatf("%s: %s die %s stack %0d late flit count expected to rise by %0d, seen %0d", test_name, phase,
                       dies[d], s, expected, value - start_late[d][s]));
    end
  end
endtask

// Each stack's merge-hold count of receiver to against the scoreboard's own count
// of held entries
task automatic check_merge_holds(string phase, int to, logic [31:0] start_held[2], longint unsigned start_model[2]);
  if (env.sb.det_held_pending(to) != 0)
    fail($sformatf("%s: %s %s %0d entries left without a merge decision by the scoreboard, so its hold count is incomplete",
                   test_name, phase, route[1-to], env.sb.det_held_pending(to)));
  for (int s = 0; s < 2; s++) begin
    logic [31:0] value;
    longint unsigned expected = env.sb.det_held_stack[to][s] - start_model[s];
    read_stack_counter(to, s, "held", value);
    $display("%s: %s %s stack %0d entries held by the merge %0d, model %0d, of %0d entries", test_name, phase,
             route[1-to], s, value - start_held[s], expected, env.sb.det_entries[to]);
    if (longint'(value - start_held[s]) != longint'(expected))
      fail($sformatf("%s: %s die %s stack %0d merge-hold count expected to rise by %0d, seen %0d", test_name, phase,
                     dies[to], s, expected, value - start_held[s]));
  end
endtask

// skew redrawn on both modules and lanes killed while both dies train
task automatic target_det_retrain(rate_e rate, int retrain, output int latency_d[DIES]);
  logic [31:0] value;
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  expect_within("both dies to leave TS_ACTIVE after REG_CTRL.RETRAIN", 20000);
  env.wait_not_active(0);
  env.wait_not_active(1);
  randomize_modules();
  for (int d = 0; d < DIES; d++) begin
    if (retrain == 3) begin
      env.mod_cfg[d][0].skew[16] = SKEW_MAX_BITS;
      env.mod_cfg[d][M1].skew[16] = 0;
    end
    if (retrain == 10) begin
      env.mod_cfg[d][M1].skew[40] = SKEW_MAX_BITS;
      env.mod_cfg[d][0].skew[41] = 0;
    end
    if (retrain == 7) env.mod_cfg[d][0].dead[27] = 1'b1;
    if (retrain == 14) env.mod_cfg[d][M1].dead[34] = 1'b1;
  end
  det_lock_fabric(rate);
  wait_link_up("both dies back in TS_ACTIVE after the retrain");
  env.sb.det_period_ps = LINK_PERIOD_PS[rate];
  expect_rate(rate, "after the retrain");
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_LATENCY, value);
    latency_d[d] = int'(value[LATENCY_D_W-1:0]);
    env.sb.det_d[d] = latency_d[d];
  end

  // a killed lane must be in the receive map of its module on both dies
  for (int d = 0; d < DIES; d++) begin
    if (retrain >= 7) begin
      read_reg(d, RI_RX_FAIL0, value);
      if (value[27] !== 1'b1)
        fail($sformatf("%s: die %s module 0 lane 27 killed, expected in REG_RX_FAIL0, seen %08h", test_name, dies[d],
                       value));
    end
    if (retrain >= 14) begin
      read_addr(d, REG_M1_RX_FAIL1, value);
      if (value[34-32] !== 1'b1)
        fail($sformatf("%s: die %s module 1 lane 34 killed, expected in REG_M1_RX_FAIL1, seen %08h", test_name,
                       dies[d], value));
    end
  end
endtask

// Twenty retrains at one rate, each followed by a round whose latencies must
// equal the first round's. Rounds with flit errors on stack 0 follow, in which
// a beat held behind a replayed one must itself be on a replayed flit or be
// counted as held by the merge.
task automatic test_bond_det_latency(rate_e rate);
  real reference[DIES][$];
  real reference_commit[DIES][$];
  string labels[DIES][$];
  int latency_d[DIES];
  int d_low = 255;
  int d_high = 0;
  int identical = 0;
  int on_time = 0;
  int replayed_total = 0;
  int forced_total = 0;
  int held_total = 0;
  logic [31:0] start_late[DIES][2];
  longint unsigned start_model[DIES][2];
  logic [31:0] start_held[DIES][2];
  longint unsigned start_held_model[DIES][2];
  int base[DIES];

  target_guard();
  for (int d = 0; d < DIES; d++) begin
    rd2d_random_workload workload = new(d);
    workload.min_beats = TARGET_BEATS;
    workload.max_beats = TARGET_BEATS;
    env.src[d].workload = workload;
    env.mgr[d].item.min_beats = TARGET_BEATS;
    env.mgr[d].item.max_beats = TARGET_BEATS;
    env.mgr[d].partial_strb_pct = 0;
    env.mem[d].error_pct = 0;
  end
  randomize_modules();
  env.sb.det_phase_ps = int'(link_phase_ps);
  for (int d = 0; d < DIES; d++) begin
    env.sb.det_offset[d] = DET_OFFSET;
    env.sb.det_small[d]  = 1'b0;
  end
  expect_clean = 1'b0;
  bring_up(1'b0);
  det_settings(rate, DET_OFFSET, 1'b0);
  target_late_start(start_late, start_model, start_held, start_held_model, base);
  for (int d = 0; d < DIES; d++) begin
    automatic int die = d;
    env.phy[d].launch_log = 1'b1;
    fork
      watch_beats(die);
    join_none
  end

  for (int retrain = 0; retrain < DET_RETRAINS; retrain++) begin
    bit same;
    int replayed_beats;
    int forced_beats;
    int held_beats;
    target_det_retrain(rate, retrain, latency_d);
    for (int d = 0; d < DIES; d++) begin
      if (latency_d[d] < d_low) d_low = latency_d[d];
      if (latency_d[d] > d_high) d_high = latency_d[d];
      expect_direction(d, PLACE_SPLIT, WIDTH_X64, WIDTH_X64, $sformatf("after retrain %0d", retrain));
    end
    target_round(rate);
    target_compare("retrains", retrain, rate, reference, reference_commit, labels, same, replayed_beats, forced_beats,
                   held_beats);
    if (same && replayed_beats == 0) identical++;
  end
  $display("%s: D from %0d to %0d link clocks over %0d retrains, OFFSET %0d", test_name, d_low, d_high, DET_RETRAINS,
           DET_OFFSET);
  for (int d = 0; d < DIES; d++) begin
    string text = "";
    for (int i = 0; i < reference[d].size(); i++) text = {text, $sformatf(" %s %.2f", labels[d][i], reference[d][i])};
    $display("%s: %s fabric-to-fabric latency at %s in fabric clocks:%s", test_name, route[d], rate_text(rate), text);
  end
  $display("%s: %0d of %0d rounds identical over as many retrains, requirement all (make test)", test_name, identical,
           DET_RETRAINS);
  if (identical != DET_RETRAINS)
    fail($sformatf("%s: fabric-to-fabric latency expected identical after every retrain, %0d of %0d rounds differ",
                   test_name, DET_RETRAINS - identical, DET_RETRAINS));
  target_check_late("retrains", rate, start_late, start_model, start_held, start_held_model, base);

  // flit errors on stack 0 alone
  target_late_start(start_late, start_model, start_held, start_held_model, base);
  for (int d = 0; d < DIES; d++) begin
    for (int m = 0; m < MODULES; m++) begin
      env.mod_cfg[d][m].tag_error_rate = TARGET_TAG_ERROR_RATE;
      env.mod_cfg[d][m].error_stack = 0;
      env.mod_phy[d][m].update_rates();
    end
  end
  for (int round = 0; round < DET_ERROR_ROUNDS; round++) begin
    bit same;
    int replayed_beats;
    int forced_beats;
    int held_beats;
    target_round(rate, TARGET_ERROR_DRAIN_SLOTS);
    target_compare("flit errors", round + 1, rate, reference, reference_commit, labels, same, replayed_beats,
                   forced_beats, held_beats);
    replayed_total += replayed_beats;
    forced_total += forced_beats;
    held_total += held_beats;
    for (int d = 0; d < DIES; d++) on_time += target_beats[d].size();
  end
  on_time -= replayed_total + held_total;
  for (int d = 0; d < DIES; d++)
  for (int m = 0; m < MODULES; m++) begin
    env.mod_cfg[d][m].tag_error_rate = 0.0;
    env.mod_cfg[d][m].error_stack = -1;
    env.mod_phy[d][m].update_rates();
  end
  expect_within("the last replays to settle", 10000);
  repeat (2000) @(posedge link_clk[0]);
  expect_within("the late counts read after the error rounds", 8000);
  $display("%s: flit errors on stack 0, %0d beats on replayed flits (%0d of them on stack 1, dropped with stack 0), %0d held by the merge, %0d on flits that were not replayed and checked against the first round (make test)",
           test_name, replayed_total, forced_total, held_total, on_time);
  if (replayed_total == 0 || forced_total == 0)
    fail($sformatf("%s: flit errors on stack 0 expected to send beats of both stacks in replayed flits, seen %0d beats, %0d on stack 1",
                   test_name, replayed_total, forced_total));
  target_check_late("flit errors", rate, start_late, start_model, start_held, start_held_model, base);
endtask

// DR12: a retrain under traffic after which module 1 no longer trains A->B, and one after which it trains again
task automatic test_bond_dr12();
  longint unsigned carried[DIES];
  logic [31:0] retrains;

  target_guard();
  expect_clean = 1'b0;
  randomize_modules();
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up();
  expect_direction(1, PLACE_SPLIT, WIDTH_X64, WIDTH_X64, "after link-up");
  traffic(3000, 3000, 3000);
  repeat (3000) @(posedge link_clk[0]);

  // rate change, and module 1 loses every lane into die B while both dies train
  set_rate(RATE_12G8);
  retrain_from(0, "rate change to 12.8 GT/s");
  env.wait_not_active(1);
  kill_module(1, M1);
  wait_link_up("both dies back in TS_ACTIVE at 12.8 GT/s");
  expect_rate(RATE_12G8, "after the first retrain");
  expect_direction(1, PLACE_M0, WIDTH_X64, WIDTH_NONE, "without module 1");
  expect_direction(0, PLACE_SPLIT, WIDTH_X64, WIDTH_X64, "without module 1 A->B");

  for (int d = 0; d < DIES; d++) carried[d] = env.sb.payload_beats(d);
  expect_within("traffic to run on module 0 alone", 40000);
  repeat (20000) @(posedge link_clk[0]);
  for (int d = 0; d < DIES; d++) begin
    $display("%s: %s carried %0d beats in 20000 link cycles after the first retrain", test_name, route[d],
             env.sb.payload_beats(d) - carried[d]);
    if (env.sb.payload_beats(d) == carried[d])
      fail($sformatf("%s: %s expected to carry traffic after the first retrain, seen none", test_name, route[d]));
  end

  // back to 17.07 GT/s with module 1 trained again
  set_rate(RATE_17G07);
  retrain_from(1, "rate change back to 17.07 GT/s");
  env.wait_not_active(0);
  revive_module(1, M1);
  wait_link_up("both dies back in TS_ACTIVE at 17.07 GT/s");
  expect_rate(RATE_17G07, "after the second retrain");
  for (int d = 0; d < DIES; d++) expect_direction(d, PLACE_SPLIT, WIDTH_X64, WIDTH_X64, "with module 1 again");

  repeat (5000) @(posedge link_clk[0]);
  stop_traffic();
  drain(600000);

  // nothing completed by the link-reset rules, so nothing was lost
  for (int d = 0; d < DIES; d++)
  for (int c = 0; c < MC_COUNT; c++) begin
    model_chan_e channel = model_chan_e'(c);
    if (env.sb.completions[c][d] != 0 || env.sb.lost[c][d] != 0)
      fail($sformatf("%s: %s %s expected nothing lost or completed over the retrains, seen %0d completions and %0d lost",
                     test_name, route[d], channel.name(), env.sb.completions[c][d], env.sb.lost[c][d]));
  end
  read_reg(0, RI_CNT_RETRAIN, retrains);
  $display("%s: %0d transfers checked over two retrains, die A REG_CNT_RETRAIN %0d (make test)", test_name,
           env.transfers(), retrains);
  if (retrains < 2) fail($sformatf("%s: die A REG_CNT_RETRAIN expected at least 2, seen %0d", test_name, retrains));
endtask

// Requests accepted at a die's subordinate port while its link is down, split at
// the first link-reset completion the port gives, and the requests each manager
// port issues.
task automatic watch_requests(int die);
  // Read the ports through env on every edge, never through task locals. Verilator 5.052 shares
  // the locals of the two forked calls, so die A's copy would watch die B's ports.
  forever begin
    bit completed;
    die_edges("fab", die);
    if (env.mgr[die].vif.rst_n !== 1'b1) continue;
    completed = target_completion_at[die] >= 0.0;
    if (target_hold_on[die] && env.mgr[die].vif.awvalid === 1'b1 && env.mgr[die].vif.awready === 1'b1) begin
      if (completed) target_held[die].push_back($sformatf("AW %h", env.mgr[die].vif.aw));
      else target_early[die]++;
    end
    if (target_hold_on[die] && env.mgr[die].vif.arvalid === 1'b1 && env.mgr[die].vif.arready === 1'b1) begin
      if (completed) target_held[die].push_back($sformatf("AR %h", env.mgr[die].vif.ar));
      else target_early[die]++;
    end
    if (env.mgr[die].vif.awvalid === 1'b1 && env.mgr[die].vif.awready === 1'b1) target_taken[die][0]++;
    if (env.mgr[die].vif.arvalid === 1'b1 && env.mgr[die].vif.arready === 1'b1) target_taken[die][1]++;
    if (slverr_taken(die)) begin
      if (target_slverr_at[die] < 0.0 || $realtime - target_slverr_at[die] > TARGET_BURST_GAP * fabric_period_ps(die))
        for (int c = 0; c < 2; c++) begin
          target_stale_turn[die][c] = target_taken[die][c] % 2;
          target_taken[die][c] = 0;
        end
      target_slverr_at[die] = $realtime;
    end
    if (env.mem[die].vif.awvalid === 1'b1 && env.mem[die].vif.awready === 1'b1)
      target_issued[die].push_back($sformatf("AW %h", env.mem[die].vif.aw));
    if (env.mem[die].vif.arvalid === 1'b1 && env.mem[die].vif.arready === 1'b1)
      target_issued[die].push_back($sformatf("AR %h", env.mem[die].vif.ar));
    if (target_hold_on[die] && !completed && slverr_taken(die)) target_completion_at[die] = $realtime;
  end
endtask

// an SLVERR response taken at the subordinate port of die
function automatic bit slverr_taken(int die);
  return (env.mgr[die].vif.bvalid === 1'b1 && env.mgr[die].vif.bready === 1'b1 &&
          env.mgr[die].vif.b.resp == RESP_SLVERR) ||
         (env.mgr[die].vif.rvalid === 1'b1 && env.mgr[die].vif.rready === 1'b1 &&
          env.mgr[die].vif.r.resp == RESP_SLVERR);
endfunction

// Link-domain reset of die reset under traffic that goes on while the link is
// down. Requests the partner accepts before its own link reset may be lost
// with it. Those it accepts after its first completion must each be issued once
// and in order at the reset die.
task automatic partner_reset_round(int reset, inout int stale_turns);
  int survivor = 1 - reset;
  int held_aw = 0;
  int held_ar = 0;

  traffic(2000, 2000, 2000);
  expect_within("traffic running up to the link-domain reset", 20000);
  repeat (3000) @(posedge link_clk[0]);
  die_edges("link", reset);
  env.sb.link_reset();
  forget_sequences();
  link_rst_n[reset] <= 1'b0;
  $display("%s: link-domain reset of die %s asserted at %0t", test_name, dies[reset], $time);
  die_edges("sb", reset, 20);
  die_edges("link", reset);
  link_rst_n[reset] <= 1'b1;
  expect_within($sformatf("die %s to leave TS_ACTIVE after the reset of die %s", dies[survivor], dies[reset]), 20000);
  env.wait_not_active(survivor);

  target_held[survivor].delete();
  target_early[survivor] = 0;
  target_completion_at[survivor] = -1.0;
  target_hold_on[survivor] = 1'b1;
  wait_link_up($sformatf("both dies back in TS_ACTIVE after the reset of die %s", dies[reset]));
  target_hold_on[survivor] = 1'b0;
  env.sb.link_up();
  for (int i = 0; i < target_held[survivor].size(); i++)
    if (target_held[survivor][i].substr(0, 1) == "AW") held_aw++;
    else held_ar++;
  $display("%s: die %s took %0d requests while its link was down before its first completion (at %0t), and %0d writes and %0d reads after it (make test)",
           test_name, dies[survivor], target_early[survivor], target_completion_at[survivor], held_aw, held_ar);
  $display("%s: die %s AW and AR deal turns left at stacks %0d and %0d by the requests before its link reset",
           test_name, dies[survivor], target_stale_turn[survivor][0], target_stale_turn[survivor][1]);
  stale_turns += target_stale_turn[survivor][0] + target_stale_turn[survivor][1];
  if (target_completion_at[survivor] < 0.0)
    fail($sformatf("%s: die %s expected to complete its outstanding transactions, seen no SLVERR", test_name,
                   dies[survivor]));
  if (target_early[survivor] + held_aw + held_ar == 0)
    fail($sformatf("%s: die %s expected to take requests while its link was down, seen none", test_name,
                   dies[survivor]));

  repeat (3000) @(posedge link_clk[0]);
  stop_traffic();
  drain(600000);
endtask

// every held request issued exactly once at the partner, and in the order of its channel
task automatic check_held(int from);
  int to = 1 - from;
  int last_position[string];
  for (int i = 0; i < target_held[from].size(); i++) begin
    string key = target_held[from][i];
    string channel = key.substr(0, 1);
    int position = -1;
    int copies = 0;
    for (int k = 0; k < target_issued[to].size(); k++)
      if (target_issued[to][k] == key) begin
        if (copies == 0) position = k;
        copies++;
      end
    if (copies != 1) begin
      fail($sformatf("%s: %s request accepted while the link was down (%s) expected issued once at die %s, seen %0d times",
                     test_name, route[from], key, dies[to], copies));
      continue;
    end
    if (last_position.exists(channel) && position < last_position[channel])
      fail($sformatf("%s: %s %s request accepted while the link was down issued out of order at die %s (%s)",
                     test_name, route[from], channel, dies[to], key));
    last_position[channel] = position;
  end
endtask

// DR13: partner resets under traffic, with requests accepted while the link is down
task automatic test_bond_dr13();
  int stale_turns = 0;
  target_guard();
  expect_clean = 1'b0;
  randomize_modules();
  for (int d = 0; d < DIES; d++) begin
    automatic int die = d;
    env.mem[d].error_pct = 0;
    env.mgr[d].item.id_count = 2;
    fork
      watch_requests(die);
    join_none
  end
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up();
  partner_reset_round(1, stale_turns);
  partner_reset_round(0, stale_turns);
  if (stale_turns == 0)
    fail($sformatf("%s: no deal turn was left at stack 1 by the requests before a link reset, so the turn restart went untested",
                   test_name));
  for (int d = 0; d < DIES; d++) check_held(d);
  for (int d = 0; d < DIES; d++)
    $display("%s: %s completions w %0d b %0d r %0d s %0d, lost at the resets aw %0d w %0d ar %0d b %0d r %0d s %0d",
             test_name, route[d], env.sb.completions[MC_W][d], env.sb.completions[MC_B][d],
             env.sb.completions[MC_R][d], env.sb.completions[MC_S][d], env.sb.lost[MC_AW][d], env.sb.lost[MC_W][d],
             env.sb.lost[MC_AR][d], env.sb.lost[MC_B][d], env.sb.lost[MC_R][d], env.sb.lost[MC_S][d]);
endtask

// DR15: every lane and the track lane of one module dead in the direction into die to
task automatic test_bond_dr15(int to, int dead);
  longint unsigned start_cycle;
  longint unsigned start_beats[DIES];
  target_guard();
  randomize_modules();
  kill_module(to, dead, 1'b1);
  use_random_streams();
  bring_up(1'b0);
  expect_direction(to, dead == 0 ? PLACE_M1 : PLACE_M0, dead == 0 ? WIDTH_NONE : WIDTH_X64,
                   dead == 0 ? WIDTH_X64 : WIDTH_NONE, $sformatf("with module %0d dead", dead));
  expect_direction(1 - to, PLACE_SPLIT, WIDTH_X64, WIDTH_X64, "the other way");

  // every channel saturated, so that the queues fill in both stacks
  start_cycle = env.link_cycle();
  for (int d = 0; d < DIES; d++) start_beats[d] = env.sb.payload_beats(d);
  traffic(400, 400, 400);
  drain(600000);
  for (int d = 0; d < DIES; d++)
    $display("%s: %s %.3f beats per link cycle with module %0d dead into die %s (make test)", test_name, route[d],
             real'(env.sb.payload_beats(d) - start_beats[d]) / real'(env.link_cycle() - start_cycle), dead,
             dies[to]);
endtask

task automatic run_bond_target_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "bond_sweep_linkup": test_bond_sweep_linkup();
    "bond_efficiency_12g8": test_bond_throughput(RATE_12G8, 0.0);
    "bond_efficiency_12g8_err": test_bond_throughput(RATE_12G8, 1.0e-3);
    "bond_efficiency_12g8_err_det": test_bond_throughput(RATE_12G8, 1.0e-3, 1'b1);
    "bond_port_rate": test_bond_throughput(RATE_17G07, 0.0);
    "bond_port_rate_err": test_bond_throughput(RATE_17G07, 1.0e-3);
    "bond_port_rate_det": test_bond_throughput(RATE_17G07, 0.0, 1'b1);
    "bond_port_rate_rw": begin
      target_guard();
      test_port_rate_rw(1'b0);
    end
    "bond_port_rate_rw_det": begin
      target_guard();
      test_port_rate_rw(1'b1);
    end
    "port_rate_rw_det": begin
      if (MODULES != 1)
        $fatal(1, "%s: the x64 build expected (dv/top/tb_top.f), seen MODULES %0d", test_name, MODULES);
      test_port_rate_rw(1'b1);
    end
    "bond_latency": test_bond_latency(1'b0);
    "bond_latency_shared": test_bond_latency(1'b1);
    "bond_det_latency_4g27": test_bond_det_latency(RATE_4G27);
    "bond_det_latency_8g53": test_bond_det_latency(RATE_8G53);
    "bond_det_latency_12g8": test_bond_det_latency(RATE_12G8);
    "bond_det_latency_17g07": test_bond_det_latency(RATE_17G07);
    "bond_dr12": test_bond_dr12();
    "bond_dr13": test_bond_dr13();
    "bond_dr15_m0": test_bond_dr15(1, 0);
    "bond_dr15_m1": test_bond_dr15(0, 1);
    default: found = 1'b0;
  endcase
endtask
