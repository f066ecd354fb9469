// send side of the W, R and S channels

localparam int TXQ_REPEATS = 20;
// link cycles from one offer at a fixed phase to the next, even so that the x32 flit phase repeats
localparam int TXQ_SLOT = 64;
localparam int TXQ_WINDOW = 40000;
localparam int TXQ_PAIR_WINDOW = 15000;
// fabric clocks of a beat offered and not taken that count as a full send queue
localparam int TXQ_FULL_CLOCKS = 16;
localparam int TXQ_MIN_SPELLS = 2;
localparam model_chan_e TXQ_CHANNELS[3] = '{MC_W, MC_R, MC_S};
localparam string TXQ_STALL_KINDS[4] = '{"stream output", "manager port", "subordinate responses", "all outputs"};

bit txq_stalling = 1'b0;
bit txq_blipping = 1'b0;
bit txq_watching = 1'b0;
int unsigned txq_stalls[DIES][4][2];
int unsigned txq_blips[DIES];
int unsigned txq_spells[DIES][3];
longint unsigned txq_pairs[DIES][3];

// die whose port starts the transfer that carries a beat of chan from source
function automatic int txq_requester(model_chan_e chan, int source);
  return chan == MC_R ? 1 - source : source;
endfunction

function automatic string txq_name(model_chan_e chan);
  return chan == MC_W ? "W" : chan == MC_R ? "R" : "S";
endfunction

// one single-beat write, read or stream packet whose beat on chan travels from source
function automatic void txq_offer(model_chan_e chan, int source);
  int die = txq_requester(chan, source);
  case (chan)
    MC_W: env.mgr[die].writes_left++;
    MC_R: env.mgr[die].reads_left++;
    default: env.src[die].packets_left++;
  endcase
endfunction

// rising fabric edges of each die while the latency is measured
realtime txq_fab_edges[DIES][$];
int txq_latency_d[DIES];
bit txq_x32 = 1'b0;

task automatic txq_log_edges(int die);
  forever begin
    die_edges("fab", die);
    if (env.sb.channel_latency_on) txq_fab_edges[die].push_back($realtime);
  end
endtask

// the count-th rising fabric edge of die strictly after at, or 0 when the log does not reach it
function automatic realtime txq_fab_edge(int die, realtime at, int count);
  int low = 0;
  int high = txq_fab_edges[die].size();
  while (low < high) begin
    int middle = (low + high) / 2;
    if (txq_fab_edges[die][middle] <= at) low = middle + 1;
    else high = middle;
  end
  return low + count - 1 < txq_fab_edges[die].size() ? txq_fab_edges[die][low+count-1] : 0.0;
endfunction

// Delivery time of a beat handshaken at sent, from the stages of Low-latency mode. The multiframe
// count of the cycle that starts at link edge k of either die is k modulo 256, and D counts
// from the sender's edge to the receiver's edge of the same index. The first cycle in which the
// packer can pop starts at the first link edge after the handshake. At x32 the pop waits for an
// even count, where the flit enable falls.
function automatic realtime txq_predicted(int source, realtime sent);
  longint period = LINK_PERIOD_PS[RATE_17G07];
  longint offset = source == 0 ? 0 : link_phase_ps;
  longint partner_offset = source == 0 ? link_phase_ps : 0;
  longint first_edge = (longint'(sent) - offset) / period + 1;
  longint pop = first_edge + 1;
  longint launch;
  if (txq_x32 && pop % 2 != 0) pop++;
  launch = pop + (txq_x32 ? 8 : 5);
  return txq_fab_edge(1 - source, real'(partner_offset + (launch + txq_latency_d[1-source] + 4) * period), 3);
endfunction

// every latency taken since index first against the stage table's prediction
function automatic void txq_check_predicted(model_chan_e chan, int source, int first, string where);
  int misses = 0;
  for (int i = first; i < env.sb.channel_latency[chan][source].size(); i++) begin
    realtime sent = env.sb.channel_sent[chan][source][i];
    realtime seen = sent + env.sb.channel_latency[chan][source][i];
    realtime expected = txq_predicted(source, sent);
    // the manager port presents a W beat only from the fabric clock after its AW handshake
    if (chan == MC_W) begin
      realtime after_aw = txq_fab_edge(1 - source, txq_predicted(source, env.sb.channel_sent[MC_AW][source][i]), 1);
      if (after_aw > expected) expected = after_aw;
    end
    if (seen == expected) continue;
    if (misses++ == 0)
      fail($sformatf("%s: %s %s%s handshaken at %0t expected delivered at %0t from the stages of Low-latency mode (D %0d), seen at %0t, %.2f link cycles off",
                     test_name, route[source], txq_name(chan), where, sent, expected, txq_latency_d[1-source], seen,
                     (seen - expected) / real'(LINK_PERIOD_PS[RATE_17G07])));
  end
  $display("%s: %s %s%s %0d of %0d deliveries at the time the stages of Low-latency mode predict", test_name,
           route[source], txq_name(chan), where, env.sb.channel_latency[chan][source].size() - first - misses,
           env.sb.channel_latency[chan][source].size() - first);
endfunction

function automatic real txq_adapter_cycles(int source, realtime delta);
  real period = link_period_ps();
  real phy_ps = PHY_LAT_WORDS * period + (source == 0 ? real'(link_phase_ps) : period - real'(link_phase_ps));
  return (delta - phy_ps) / period;
endfunction

function automatic void txq_free_fabric();
  for (int d = 0; d < DIES; d++) for (int i = 0; i < FAB_HALVES; i++) fab_half_ps[d][i] = FAB_PERIOD_PS[d] / 2;
endfunction

task automatic txq_wait_slot(int die);
  longint offset = die == 0 ? 0 : link_phase_ps;
  do die_edges("link", die); while ((($time - offset) / LINK_PERIOD_PS[RATE_17G07]) % TXQ_SLOT != 0);
endtask

task automatic force_x32_retrain();
  logic [31:0] value;
  read_reg(0, RI_CFG_LINK, value);
  env.apb[0].write(RI_CFG_LINK, value | (32'h1 << rd2d_reg_map::field[RF_CFG_LINK_FORCE_X32]));
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  expect_within("die A to leave TS_ACTIVE after REG_CTRL.RETRAIN", 20000);
  env.wait_not_active(0);
  expect_within("both dies back in TS_ACTIVE after the retrain", 2 * LINKUP_LIMIT);
  env.wait_active();
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_STATUS, value);
    if (value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2] != WIDTH_X32_LO ||
        value[rd2d_reg_map::field[RF_STATUS_TX_WIDTH]+:2] != WIDTH_X32_LO)
      fail($sformatf("%s: die %s widths expected x32 on lanes 0 to 31 both ways, seen receive %0d transmit %0d",
                     test_name, dies[d], value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2],
                     value[rd2d_reg_map::field[RF_STATUS_TX_WIDTH]+:2]));
  end
endtask

// latencies of chan from source taken since index first, in link cycles with the PHY model excluded
function automatic void txq_range(model_chan_e chan, int source, int first, output real low, output real high,
                                  output int samples);
  low = 1.0e9;
  high = -1.0e9;
  samples = env.sb.channel_latency[chan][source].size() - first;
  for (int i = first; i < env.sb.channel_latency[chan][source].size(); i++) begin
    real value = txq_adapter_cycles(source, env.sb.channel_latency[chan][source][i]);
    if (value < low) low = value;
    if (value > high) high = value;
  end
endfunction

function automatic string txq_bound(int limit);
  return limit == LATENCY_LIMIT ? $sformatf("requirement at most %0d", LATENCY_LIMIT) :
      $sformatf("specification's bound at most %0d", limit);
endfunction

// transfers with random gaps, so the phase of the free-running fabric clocks drifts between them
task automatic txq_free_phase(model_chan_e chan, int source, int limit, string where);
  int first = env.sb.channel_latency[chan][source].size();
  real low, high;
  int samples;
  for (int i = 0; i < TXQ_REPEATS; i++) begin
    txq_offer(chan, source);
    drain(5000);
    repeat ($urandom_range(40, 20)) @(posedge link_clk[0]);
  end
  txq_range(chan, source, first, low, high, samples);
  txq_check_predicted(chan, source, first, where);
  $display("%s: adapter latency %s %s %.1f to %.1f link cycles over %0d transfers%s at free-running fabric clocks, PHY model excluded, %s (make test)",
           test_name, route[source], txq_name(chan), low, high, samples, where, txq_bound(limit));
  if (samples != TXQ_REPEATS || high > real'(limit))
    fail($sformatf("%s: adapter latency %s %s%s expected at most %0d link cycles over %0d transfers, seen %.1f over %0d",
                   test_name, route[source], txq_name(chan), where, limit, TXQ_REPEATS, high, samples));
endtask

// Every offer is made at the same link slot of the requesting die and the fabric edge after it.
// Both fabric clocks are locked to the link clock here, so every transfer has one phase.
task automatic txq_fixed_phase(model_chan_e chan, int source, int limit, string where, int phase);
  int die = txq_requester(chan, source);
  int first = env.sb.channel_latency[chan][source].size();
  real low, high;
  int samples;
  for (int i = 0; i < TXQ_REPEATS; i++) begin
    txq_wait_slot(die);
    die_edges("fab_fall", die);
    txq_offer(chan, source);
    drain(5000);
  end
  txq_range(chan, source, first, low, high, samples);
  txq_check_predicted(chan, source, first, where);
  $display("%s: adapter latency %s %s %.2f to %.2f link cycles over %0d transfers%s at fixed phase %0d, PHY model excluded, %s (make test)",
           test_name, route[source], txq_name(chan), low, high, samples, where, phase, txq_bound(limit));
  if (samples != TXQ_REPEATS || high > real'(limit))
    fail($sformatf("%s: adapter latency %s %s%s at fixed phase %0d expected at most %0d link cycles over %0d transfers, seen %.2f over %0d",
                   test_name, route[source], txq_name(chan), where, phase, limit, TXQ_REPEATS, high, samples));
  if (high != low)
    fail($sformatf("%s: adapter latency %s %s%s at fixed phase %0d expected identical in every transfer, seen %.2f to %.2f link cycles",
                   test_name, route[source], txq_name(chan), where, phase, low, high));
endtask

task automatic txq_measure_channels(int limit, string where);
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] value;
    read_reg(d, RI_LATENCY, value);
    txq_latency_d[d] = int'(value[LATENCY_D_W-1:0]);
    $display("%s: die %s REG_LATENCY D %0d%s", test_name, dies[d], txq_latency_d[d], where);
  end
  env.sb.channel_latency_on = 1'b1;
  txq_free_fabric();
  for (int source = 0; source < DIES; source++)
    foreach (TXQ_CHANNELS[c]) txq_free_phase(TXQ_CHANNELS[c], source, limit, where);

  // two fabric phases, the second some 600 ps from the first
  for (int phase = 1; phase <= 2; phase++) begin
    if (phase == 2) begin
      txq_free_fabric();
      repeat (300) @(posedge link_clk[0]);
    end
    det_lock_fabric(RATE_17G07);
    repeat (20) @(posedge link_clk[0]);
    for (int source = 0; source < DIES; source++)
      foreach (TXQ_CHANNELS[c]) txq_fixed_phase(TXQ_CHANNELS[c], source, limit, where, phase);
  end
  txq_free_fabric();
  env.sb.channel_latency_on = 1'b0;
endtask

task automatic test_latency_channels();
  for (int d = 0; d < DIES; d++) begin
    rd2d_random_workload workload = new(d);
    zero_skew(env.phy_cfg[d]);
    workload.min_beats = 1;
    workload.max_beats = 1;
    env.src[d].workload = workload;
    env.mgr[d].item.min_beats = 1;
    env.mgr[d].item.max_beats = 1;
    env.mem[d].error_pct = 0;
  end
  bring_up();
  for (int d = 0; d < DIES; d++) begin
    automatic int die = d;
    fork
      txq_log_edges(die);
    join_none
  end
  repeat (2000) @(posedge link_clk[0]);
  txq_measure_channels(LATENCY_LIMIT, "");
  force_x32_retrain();
  txq_x32 = 1'b1;
  repeat (2000) @(posedge link_clk[0]);
  txq_measure_channels(LATENCY_LIMIT_HALF_RATE, " at x32");
endtask

// ready of the receiving die's output ports: the stream output, the manager port's AW, W and AR,
// the subordinate port's B and R, or all of them
function automatic void txq_hold(int die, int kind, bit on);
  int unsigned pct = on ? 0 : 100;
  if (kind == 0 || kind == 3) env.sink[die].ready_pct = pct;
  if (kind == 1 || kind == 3) env.mem[die].ready_pct = pct;
  if (kind == 2 || kind == 3) env.mgr[die].ready_pct = pct;
endfunction

// Every kind of stall comes once in each pass of four, in random order, so that each output
// meets long stalls in every window. A stall starts after a fabric falling edge, so the agents
// drive ready low from the next rising edge.
task automatic txq_stall_loop(int die);
  int kinds[$];
  while (txq_stalling) begin
    int kind;
    bit long_stall = chance(667);
    int length = long_stall ? $urandom_range(3000, 600) : $urandom_range(8, 1);
    if (kinds.size() == 0) begin
      kinds = '{0, 1, 2, 3};
      kinds.shuffle();
    end
    kind = kinds.pop_front();
    die_edges("fab_fall", die, $urandom_range(800, 50));
    if (!txq_stalling) break;
    txq_hold(die, kind, 1'b1);
    die_edges("fab_fall", die, length);
    txq_hold(die, kind, 1'b0);
    txq_stalls[die][kind][long_stall]++;
  end
endtask

// one clock without ready on some outputs, then at least one clock with it
task automatic txq_blip_loop(int die);
  while (txq_blipping) begin
    int kind = $urandom_range(3, 0);
    die_edges("fab_fall", die, $urandom_range(12, 1));
    if (!txq_blipping) break;
    txq_hold(die, kind, 1'b1);
    die_edges("fab_fall", die);
    txq_hold(die, kind, 1'b0);
    txq_blips[die]++;
  end
endtask

// spells of a full send queue at the sending ports of die: W at the subordinate port, R at the
// manager port and the stream input
task automatic txq_watch_inputs(int die);
  int waiting[3] = '{0, 0, 0};
  forever begin
    die_edges("fab", die);
    for (int c = 0; c < 3; c++) begin
      logic offered = c == 0 ? env.mgr[die].vif.wvalid : c == 1 ? env.mem[die].vif.rvalid : env.src[die].vif.tvalid;
      logic taken = c == 0 ? env.mgr[die].vif.wready : c == 1 ? env.mem[die].vif.rready : env.src[die].vif.tready;
      if (txq_watching && offered === 1'b1 && taken !== 1'b1) begin
        if (++waiting[c] == TXQ_FULL_CLOCKS) txq_spells[die][c]++;
      end else waiting[c] = 0;
    end
  end
endtask

task automatic txq_start_watch();
  for (int d = 0; d < DIES; d++) begin
    automatic int die = d;
    fork
      txq_watch_inputs(die);
    join_none
  end
endtask

task automatic txq_check_spells(string phase);
  for (int d = 0; d < DIES; d++)
    for (int c = 0; c < 3; c++) begin
      $display("%s: %s %s send queue full for %0d clocks or more %0d times in %s", test_name, route[d],
               txq_name(TXQ_CHANNELS[c]), TXQ_FULL_CLOCKS, txq_spells[d][c], phase);
      if (txq_spells[d][c] < TXQ_MIN_SPELLS)
        fail($sformatf("%s: %s %s send queue expected full at least %0d times in %s, seen %0d", test_name, route[d],
                       txq_name(TXQ_CHANNELS[c]), TXQ_MIN_SPELLS, phase, txq_spells[d][c]));
      txq_spells[d][c] = 0;
    end
endtask

// nothing lost, completed or dropped without a link reset
task automatic txq_check_nothing_lost();
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] value;
    for (int c = 0; c < MC_COUNT; c++)
      if (env.sb.lost[c][d] != 0 || env.sb.completions[c][d] != 0)
        fail($sformatf("%s: %s %s expected nothing lost or completed, seen %0d lost and %0d completed", test_name,
                       route[d], model_chan_e'(c), env.sb.lost[c][d], env.sb.completions[c][d]));
    read_reg(d, RI_CNT_DROP, value);
    $display("%s: die %s REG_CNT_DROP %0d", test_name, dies[d], value);
    if (value != 0) fail($sformatf("%s: die %s REG_CNT_DROP expected 0, seen %0d", test_name, dies[d], value));
  end
endtask

task automatic txq_stop_traffic();
  for (int d = 0; d < DIES; d++) begin
    env.mgr[d].writes_left  = 0;
    env.mgr[d].reads_left   = 0;
    env.src[d].packets_left = 0;
  end
endtask

// saturated W, R and S with random stalls at the receiving ports, first in low-latency mode,
// then in deterministic mode from a retrain taken under that traffic
task automatic test_txq_stress();
  expect_clean = 1'b0;
  randomize_modules();
  for (int d = 0; d < DIES; d++) begin
    rd2d_random_workload workload = new(d);
    workload.min_beats = 1;
    workload.max_beats = 32;
    env.src[d].workload = workload;
    env.mgr[d].item.min_beats = 1;
    env.mgr[d].item.max_beats = 32;
  end
  bring_up();
  txq_start_watch();
  txq_stalling = 1'b1;
  for (int d = 0; d < DIES; d++) begin
    automatic int die = d;
    fork
      txq_stall_loop(die);
    join_none
  end
  traffic(100000, 100000, 100000);

  expect_within("stalled traffic in low-latency mode", 2 * TXQ_WINDOW);
  txq_watching = 1'b1;
  repeat (TXQ_WINDOW) @(posedge link_clk[0]);
  txq_watching = 1'b0;
  txq_check_spells("low-latency mode");

  det_mode(RATE_17G07);
  expect_within("stalled traffic in deterministic mode", 2 * TXQ_WINDOW);
  txq_watching = 1'b1;
  repeat (TXQ_WINDOW) @(posedge link_clk[0]);
  txq_watching = 1'b0;
  txq_check_spells("deterministic mode");

  txq_stalling = 1'b0;
  txq_stop_traffic();
  for (int d = 0; d < DIES; d++) txq_hold(d, 3, 1'b0);
  drain(400000);
  for (int d = 0; d < DIES; d++)
    for (int k = 0; k < 4; k++)
      $display("%s: die %s %s stalled %0d times short and %0d times long", test_name, dies[d], TXQ_STALL_KINDS[k],
               txq_stalls[d][k][0], txq_stalls[d][k][1]);
  txq_check_nothing_lost();
endtask

// flits into die that carry parts of two beats of one channel: a data slot after the last slot of
// a beat, or more data slots than one beat has
task automatic txq_count_pairs(int die);
  slot_tag_e data[3] = '{TAG_W_DATA, TAG_R_DATA, TAG_S_DATA};
  slot_tag_e last[3] = '{TAG_W_DATA_LAST, TAG_R_DATA_LAST, TAG_S_DATA_LAST};
  foreach (env.phy[die].launches[i]) begin
    flit_hdr_t hdr = env.phy[die].launches[i].content[HDR_W-1:0];
    if (env.phy[die].launches[i].kind != KIND_DATA) continue;
    for (int c = 0; c < 3; c++) begin
      int slots = 0;
      bit ended = 1'b0;
      bit pair = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (hdr.tags[s] == data[c] || hdr.tags[s] == last[c]) begin
          if (ended) pair = 1'b1;
          slots++;
        end
        if (hdr.tags[s] == last[c]) ended = 1'b1;
      end
      if (pair || slots > DATA_W / SLOT_W) txq_pairs[1-die][c]++;
    end
  end
  env.phy[die].launches.delete();
endtask

task automatic txq_pair_phase(string phase, int unsigned writes, int unsigned reads, model_chan_e paired);
  traffic(writes, reads, 100000);
  expect_within($sformatf("back-to-back single beats, %s", phase), 2 * TXQ_PAIR_WINDOW);
  repeat (TXQ_PAIR_WINDOW) @(posedge link_clk[0]);
  txq_stop_traffic();
  drain(200000);
  for (int d = 0; d < DIES; d++) begin
    txq_count_pairs(1 - d);
    for (int c = 0; c < 3; c++)
      $display("%s: %s %s flits with two beats of %s: %0d", test_name, route[d], phase, txq_name(TXQ_CHANNELS[c]),
               txq_pairs[d][c]);
    foreach (TXQ_CHANNELS[c])
      if ((TXQ_CHANNELS[c] == paired || TXQ_CHANNELS[c] == MC_S) && txq_pairs[d][c] == 0)
        fail($sformatf("%s: %s %s expected flits with two beats of %s, seen none", test_name, route[d], phase,
                       txq_name(TXQ_CHANNELS[c])));
    for (int c = 0; c < 3; c++) txq_pairs[d][c] = 0;
  end
endtask

// single W beats, single R beats and stream packets of one or two beats back to back, with
// one-clock stalls at the receiving ports
task automatic test_txq_pairs();
  randomize_modules();
  for (int d = 0; d < DIES; d++) begin
    rd2d_random_workload workload = new(d);
    workload.min_beats = 1;
    workload.max_beats = 2;
    env.src[d].workload = workload;
    env.mgr[d].item.min_beats = 1;
    env.mgr[d].item.max_beats = 1;
  end
  bring_up();
  for (int d = 0; d < DIES; d++) env.phy[d].launch_log = 1'b1;
  txq_blipping = 1'b1;
  for (int d = 0; d < DIES; d++) begin
    automatic int die = d;
    fork
      txq_blip_loop(die);
    join_none
  end
  txq_pair_phase("writes and stream", 100000, 0, MC_W);
  txq_pair_phase("reads and stream", 0, 100000, MC_R);
  txq_blipping = 1'b0;
  for (int d = 0; d < DIES; d++) txq_hold(d, 3, 1'b0);
  for (int d = 0; d < DIES; d++) begin
    env.phy[d].launch_log = 1'b0;
    $display("%s: die %s one-clock stalls %0d", test_name, dies[d], txq_blips[d]);
  end
  txq_check_nothing_lost();
endtask

task automatic run_txq_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "latency_channels": test_latency_channels();
    "txq_stress": test_txq_stress();
    "txq_pairs": test_txq_pairs();
    default: found = 1'b0;
  endcase
endtask
