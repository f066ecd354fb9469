// send side of the W, R and S channels

localparam int TXQ_REPEATS = 20;
// link cycles from one offer at a fixed phase to the next, even so that the x32 flit phase repeats
localparam int TXQ_SLOT = 64;
localparam model_chan_e TXQ_CHANNELS[3] = '{MC_W, MC_R, MC_S};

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
  repeat (2000) @(posedge link_clk[0]);
  txq_measure_channels(LATENCY_LIMIT, "");
  force_x32_retrain();
  repeat (2000) @(posedge link_clk[0]);
  txq_measure_channels(LATENCY_LIMIT_HALF_RATE, " at x32");
endtask

task automatic run_txq_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "latency_channels": test_latency_channels();
    default: found = 1'b0;
  endcase
endtask
