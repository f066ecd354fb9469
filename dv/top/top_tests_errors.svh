// error paths, resets and corner cases

import "DPI-C" function int rd2d_reg_const(input string name);

typedef struct {
  logic [ID_W-1:0] id;
  int unsigned beats;
} issued_t;

// issue order at each subordinate port, against which link-loss completions are checked
issued_t writes_issued[DIES][$];
issued_t reads_issued[DIES][$];
bit only_slverr[DIES] = '{1'b0, 1'b0};
bit guard_on[DIES] = '{1'b0, 1'b0};
// a module variable, because a process forked from a task reads it after the task has moved on
bit link_in_reset[DIES] = '{1'b0, 1'b0};
// an outbound stream packet left open by a link loss is drained, so its beats may still be taken
bit stream_open[DIES] = '{1'b0, 1'b0};
string guard_what[DIES];
int unsigned slverr_b[DIES] = '{0, 0};
int unsigned slverr_r[DIES] = '{0, 0};

function automatic int header_value(string name);
  int value = rd2d_reg_const(name);
  if (value < 0) $fatal(1, "%s: constant RD2D_%s expected in the register header, seen none", test_name, name);
  return value;
endfunction

function automatic int unsigned field_value(logic [31:0] value, int shift, int width);
  return int'((value >> shift) & ((32'h1 << width) - 1));
endfunction

function automatic int unsigned rate_of(logic [31:0] status);
  return field_value(status, rd2d_reg_map::field[RF_STATUS_RATE], 2);
endfunction

function automatic int unsigned rx_width_of(logic [31:0] status);
  return field_value(status, rd2d_reg_map::field[RF_STATUS_RX_WIDTH], 2);
endfunction

function automatic int unsigned tx_width_of(logic [31:0] status);
  return field_value(status, rd2d_reg_map::field[RF_STATUS_TX_WIDTH], 2);
endfunction

// completion order checks

function automatic void check_b(int die, b_rsp_t rsp);
  int index = -1;
  for (int i = 0; i < writes_issued[die].size(); i++)
  if (writes_issued[die][i].id == rsp.id) begin
    index = i;
    break;
  end
  if (index < 0) return;
  if (rsp.resp == RESP_SLVERR) begin
    slverr_b[die]++;
    if (index != 0)
      fail($sformatf(
           "%s: die %s B SLVERR id %0h expected in write issue order, seen %0d older writes outstanding (oldest id %0h) at %0t",
           test_name,
           dies[die],
           rsp.id,
           index,
           writes_issued[die][0].id,
           $time
           ));
  end else if (only_slverr[die])
    fail($sformatf(
         "%s: die %s B expected SLVERR in TS_FAILED, seen resp %0d id %0h at %0t",
         test_name,
         dies[die],
         rsp.resp,
         rsp.id,
         $time
         ));
  writes_issued[die].delete(index);
endfunction

function automatic void check_r(int die, r_beat_t beat);
  int index = -1;
  for (int i = 0; i < reads_issued[die].size(); i++)
  if (reads_issued[die][i].id == beat.id) begin
    index = i;
    break;
  end
  if (index < 0) return;
  if (beat.resp == RESP_SLVERR) begin
    slverr_r[die]++;
    if (index != 0)
      fail($sformatf(
           "%s: die %s R SLVERR id %0h expected in read issue order, seen %0d older reads outstanding (oldest id %0h) at %0t",
           test_name,
           dies[die],
           beat.id,
           index,
           reads_issued[die][0].id,
           $time
           ));
    if (beat.data != '0)
      fail($sformatf("%s: die %s R SLVERR id %0h expected RDATA zero at %0t", test_name, dies[die], beat.id, $time));
  end else if (only_slverr[die])
    fail($sformatf(
         "%s: die %s R expected SLVERR in TS_FAILED, seen resp %0d id %0h at %0t",
         test_name,
         dies[die],
         beat.resp,
         beat.id,
         $time
         ));
  if (reads_issued[die][index].beats > 0) reads_issued[die][index].beats--;
  if (beat.last) reads_issued[die].delete(index);
endfunction

// The watcher checks the edges that the port monitor sampled. Under Verilator its own samples
// at the fabric clock recorded requests that the monitor did not see.
task automatic watch_port(int die);
  edge_sample_t sample;
  issued_t issued;

  env.mon[die].edges.delete();
  env.mon[die].keep_edges = 1'b1;
  forever begin
    die_edges("fab", die);
    while (env.mon[die].edges.size() > 0) begin
      sample = env.mon[die].edges.pop_front();
      if (sample.rst_n !== 1'b1) begin
        writes_issued[die].delete();
        reads_issued[die].delete();
        stream_open[die] = 1'b0;
        continue;
      end
      if (guard_on[die] && (sample.aw_fire || sample.ar_fire || (sample.s_fire && !stream_open[die])))
        fail($sformatf(
             "%s: die %s no AW, AR or beat of a new stream packet accepted %s, seen awready %b arready %b tready %b at %0t",
             test_name,
             dies[die],
             guard_what[die],
             sample.awready,
             sample.arready,
             sample.tready,
             $time
             ));
      if (sample.s_fire) stream_open[die] = !sample.t.last;
      if (sample.aw_fire) begin
        issued.id = sample.aw.id;
        issued.beats = 0;
        writes_issued[die].push_back(issued);
      end
      if (sample.ar_fire) begin
        issued.id = sample.ar.id;
        issued.beats = sample.ar.len + 1;
        reads_issued[die].push_back(issued);
      end
      if (sample.b_fire) check_b(die, sample.b);
      if (sample.r_fire) check_r(die, sample.r);
    end
  end
endtask

task automatic watch_ports();
  for (int d = 0; d < DIES; d++) begin
    automatic int die = d;
    fork
      watch_port(die);
    join_none
  end
endtask

// helpers

task automatic retrain_from(int die, string why);
  env.apb[die].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  expect_within($sformatf("die %s to leave TS_ACTIVE after REG_CTRL.RETRAIN (%s)", dies[die], why), 20000);
  env.wait_not_active(die);
endtask

task automatic wait_link_up(string what);
  expect_within(what, 2 * LINKUP_LIMIT);
  env.progress_watch = 1'b1;
  env.wait_active();
  env.progress_watch = 1'b0;
endtask

task automatic set_rate(rate_e rate);
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] value;
    read_reg(d, RI_CFG_LINK, value);
    value[rd2d_reg_map::field[RF_CFG_LINK_RATE]+:2] = rate;
    env.apb[d].write(RI_CFG_LINK, value);
  end
endtask

task automatic read_fail_lanes(int die, bit transmit, output logic [LANES-1:0] lanes);
  logic [31:0] value;
  lanes = '0;
  for (int i = 0; i < 3; i++) begin
    read_reg(die, transmit ? RI_TX_FAIL0 : RI_RX_FAIL0, value, 4 * i);
    for (int b = 0; b < 32; b++) if (32 * i + b < LANES) lanes[32*i+b] = value[b];
  end
endtask

task automatic stop_traffic();
  for (int d = 0; d < DIES; d++) begin
    env.mgr[d].writes_left  = 0;
    env.mgr[d].reads_left   = 0;
    env.src[d].packets_left = 0;
  end
endtask

task automatic saturate_items(int unsigned min_beats);
  for (int d = 0; d < DIES; d++) begin
    rd2d_random_workload workload = new(d);
    workload.min_beats = min_beats;
    env.src[d].workload = workload;
    env.mgr[d].item.min_beats = min_beats;
    env.mgr[d].partial_strb_pct = 0;
  end
  env.set_backpressure(100, 100);
endtask

task automatic clear_irqs();
  for (int d = 0; d < DIES; d++) begin
    env.apb[d].write(RI_IRQ_STATUS, header_value("IRQ_ALL"));
    env.apb[d].write(RI_IRQ_ENABLE, header_value("IRQ_ALL"));
  end
endtask

task automatic expect_irq(int die, string cause);
  logic [31:0] value;
  read_reg(die, RI_IRQ_STATUS, value);
  if ((value & header_value({"IRQ_", cause})) == 0)
    fail($sformatf("%s: die %s REG_IRQ_STATUS.%s expected set, seen %08h", test_name, dies[die], cause, value));
endtask

task automatic grab_apb(int die);
  while (env.apb[die].busy) die_edges("sb", die);
  env.apb[die].busy = 1'b1;
endtask

// One APB access driven by hand, its setup phase in the cycle after the current edge. An access with
// another one right behind it passes last = 0 and keeps PSEL high, so that PSEL gets one write per time
// step. Verilator 5.052 with --timing commits two writes from one process in the order of their
// statements in the code, so a clear here and a set at the top of the next call could leave PSEL low.
task automatic apb_raw(int die, bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata, string what,
                       output logic [31:0] rdata, input bit last = 1'b1);
  virtual rd2d_apb_if bus = env.apb[die].vif;
  bus.psel <= 1'b1;
  bus.penable <= 1'b0;
  bus.pwrite <= write;
  bus.paddr <= addr;
  bus.pwdata <= wdata;
  bus.pstrb <= write ? 4'hF : 4'h0;
  die_edges("sb", die);
  bus.penable <= 1'b1;
  die_edges("sb", die);
  rdata = bus.prdata;
  if (bus.psel !== 1'b1 || bus.penable !== 1'b1)
    fail($sformatf("%s: die %s APB %s of %03h %s expected PSEL and PENABLE high at its access edge, seen %b and %b",
                   test_name, dies[die], write ? "write" : "read", addr, what, bus.psel, bus.penable));
  if (bus.pready !== 1'b1 || bus.pslverr !== 1'b0)
    fail($sformatf(
         "%s: die %s APB %s of %03h %s expected PREADY with no wait state and OKAY, seen PREADY %b PSLVERR %b",
         test_name,
         dies[die],
         write ? "write" : "read",
         addr,
         what,
         bus.pready,
         bus.pslverr
         ));
  if (last) bus.psel <= 1'b0;
  bus.penable <= 1'b0;
endtask

// a read in the first sideband cycle after a reset, then a write and a read right behind it
task automatic apb_first_access(int die, string what, logic [31:0] offset);
  logic [31:0] value;
  apb_raw(die, 1'b0, rd2d_reg_map::addr[RI_CFG_OFFSET], '0, {"in the first cycle after the ", what}, value, 1'b0);
  if (value != offset)
    fail($sformatf(
         "%s: die %s REG_CFG_OFFSET in the first cycle after the %s expected %0h, seen %0h",
         test_name,
         dies[die],
         what,
         offset,
         value
         ));
  apb_raw(die, 1'b1, rd2d_reg_map::addr[RI_CFG_OFFSET], 32'h66, {"right after the ", what}, value, 1'b0);
  apb_raw(die, 1'b0, rd2d_reg_map::addr[RI_ID], '0, {"right after the ", what}, value);
  if (value != rd2d_id_value())
    fail($sformatf(
         "%s: die %s REG_ID right after the %s expected %08h, seen %08h",
         test_name,
         dies[die],
         what,
         rd2d_id_value(),
         value
         ));
endtask

// ready and valid outputs at the first fabric edge after a reset, with AW, W, AR and a stream beat presented
function automatic void check_first_fabric_cycle(int die, bit every_output, string what);
  virtual rd2d_axi_if  s_axi = env.mgr[die].vif;
  virtual rd2d_axi_if  m_axi = env.mem[die].vif;
  virtual rd2d_axis_if s_axis = env.src[die].vif;
  virtual rd2d_axis_if m_axis = env.sink[die].vif;
  if (s_axi.awvalid !== 1'b1 || s_axi.wvalid !== 1'b1 || s_axi.arvalid !== 1'b1 || s_axis.tvalid !== 1'b1)
    fail($sformatf(
         "%s: die %s probe after the %s expected AW, W, AR and a stream beat presented, seen awvalid %b wvalid %b arvalid %b tvalid %b",
         test_name,
         dies[die],
         what,
         s_axi.awvalid,
         s_axi.wvalid,
         s_axi.arvalid,
         s_axis.tvalid
         ));
  if (s_axi.awready !== 1'b0 || s_axi.arready !== 1'b0 || s_axis.tready !== 1'b0)
    fail($sformatf(
         "%s: die %s first fabric cycle after the %s expected awready, arready and tready low, seen %b %b %b",
         test_name,
         dies[die],
         what,
         s_axi.awready,
         s_axi.arready,
         s_axis.tready
         ));
  if (every_output && (s_axi.wready !== 1'b0 || s_axi.bvalid !== 1'b0 || s_axi.rvalid !== 1'b0 ||
      m_axi.awvalid !== 1'b0 || m_axi.wvalid !== 1'b0 || m_axi.arvalid !== 1'b0 || m_axi.bready !== 1'b0 ||
      m_axi.rready !== 1'b0 || m_axis.tvalid !== 1'b0))
    fail($sformatf(
         "%s: die %s first fabric cycle after the %s expected every ready and valid output low, seen wready %b bvalid %b rvalid %b m_axi awvalid %b wvalid %b arvalid %b bready %b rready %b m_axis tvalid %b",
         test_name,
         dies[die],
         what,
         s_axi.wready,
         s_axi.bvalid,
         s_axi.rvalid,
         m_axi.awvalid,
         m_axi.wvalid,
         m_axi.arvalid,
         m_axi.bready,
         m_axi.rready,
         m_axis.tvalid
         ));
endfunction

// corner cases

// one lane at 8 words plus 31 bits beside a lane at zero, at every rate in turn
task automatic test_skew_rates();
  rate_e rates[4] = '{RATE_17G07, RATE_12G8, RATE_8G53, RATE_4G27};
  int corner[DIES] = '{10, 40};
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.phy_cfg[d].corner_skew(corner[d]);
  end
  use_random_streams();
  bring_up();
  foreach (rates[i]) begin
    if (i > 0) begin
      set_rate(rates[i]);
      retrain_from(0, "new rate");
      wait_link_up($sformatf("both dies in TS_ACTIVE at rate %0d", rates[i]));
    end
    for (int d = 0; d < DIES; d++) begin
      logic [31:0] status;
      logic [LANES-1:0] failed;
      read_reg(d, RI_STATUS, status);
      read_fail_lanes(d, 1'b0, failed);
      if (rate_of(status) != rates[i] || rx_width_of(status) != WIDTH_X64 || failed != '0)
        fail($sformatf(
             "%s: die %s expected rate %0d, x64 and no failed lane, seen rate %0d width %0d failed %017h",
             test_name,
             dies[d],
             rates[i],
             rate_of(
                 status
             ),
             rx_width_of(
                 status
             ),
             failed
             ));
      for (int l = corner[d]; l <= corner[d] + 1; l++) begin
        logic [31:0] lane;
        read_reg(d, RI_LANE_BASE, lane, 4 * l);
        if (lane[rd2d_reg_map::field[RF_LANE_FAIL_SWEEP]] || lane[rd2d_reg_map::field[RF_LANE_FAIL_CORR]])
          fail($sformatf(
               "%s: die %s lane %0d (skew %0d bits) expected to pass at rate %0d, seen REG_LANE %08h",
               test_name,
               dies[d],
               l,
               env.phy_cfg[d].skew[l],
               rates[i],
               lane
               ));
      end
    end
    $display("%s: rate %0d up with lanes %0d and %0d at %0d and 0 bits of skew", test_name, rates[i], corner[0],
             corner[1], SKEW_MAX_BITS);
    traffic(30, 30, 30);
    drain(400000);
  end
endtask

// crossed lanes pass the sweep, fail correlation and go to the spares, the same map on both dies
task automatic test_corr_repair();
  int crossed[DIES][2] = '{'{20, 21}, '{63, 64}};
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.phy_cfg[d].cross_a = crossed[d][0];
    env.phy_cfg[d].cross_b = crossed[d][1];
  end
  bring_up();
  for (int d = 0; d < DIES; d++) begin
    logic [LANES-1:0] expected = '0;
    logic [LANES-1:0] received;
    logic [LANES-1:0] sent;
    logic [31:0] status;
    logic [31:0] partner;
    expected[crossed[d][0]] = 1'b1;
    expected[crossed[d][1]] = 1'b1;
    read_fail_lanes(d, 1'b0, received);
    read_fail_lanes(1 - d, 1'b1, sent);
    $display("%s: into die %s lanes %0d and %0d crossed, receive map %017h, partner transmit map %017h", test_name,
             dies[d], crossed[d][0], crossed[d][1], received, sent);
    if (received != expected || sent != expected)
      fail($sformatf(
           "%s: die %s receive map and die %s transmit map expected %017h, seen %017h and %017h",
           test_name,
           dies[d],
           dies[1-d],
           expected,
           received,
           sent
           ));
    for (int l = 0; l < LANES; l++) begin
      logic [31:0] lane;
      if (received[l] === expected[l]) continue;
      read_reg(d, RI_LANE_BASE, lane, 4 * l);
      $display("%s: into die %s lane %0d REG_LANE %08h, model skew %0d bits, eye centre %0d width %0d", test_name,
               dies[d], l, lane, env.phy_cfg[d].skew[l], env.phy_cfg[d].centre[l], env.phy_cfg[d].width[l]);
    end
    for (int i = 0; i < 2; i++) begin
      logic [31:0] lane;
      read_reg(d, RI_LANE_BASE, lane, 4 * crossed[d][i]);
      if (lane[rd2d_reg_map::field[RF_LANE_FAIL_SWEEP]] !== 1'b0 || lane[rd2d_reg_map::field[RF_LANE_FAIL_CORR]] !== 1'b1)
        fail($sformatf(
             "%s: die %s crossed lane %0d expected to pass the sweep and fail correlation, seen REG_LANE %08h",
             test_name,
             dies[d],
             crossed[d][i],
             lane
             ));
    end
    read_reg(d, RI_STATUS, status);
    read_reg(1 - d, RI_STATUS, partner);
    if (rx_width_of(status) != WIDTH_X64 || tx_width_of(partner) != WIDTH_X64)
      fail($sformatf(
           "%s: into die %s width expected x64 on both dies, seen receive %0d and transmit %0d",
           test_name,
           dies[d],
           rx_width_of(
               status
           ),
           tx_width_of(
               partner
           )
           ));
  end
  use_random_streams();
  traffic(60, 60, 60);
  drain(400000);
endtask

// a replay from die A loses its third flit, and die B's NAK for it is lost too
task automatic test_nak_replay_ack();
  int rounds = 8;
  logic [31:0] replays[2];
  logic [31:0] expiries[2];
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.set_backpressure(100, 100);
  use_random_streams();
  bring_up();
  read_reg(0, RI_CNT_REPLAY, replays[0]);
  read_reg(0, RI_CNT_TIMER, expiries[0]);
  traffic(100000, 100000, 100000);
  repeat (2000) @(posedge link_clk[0]);
  for (int r = 0; r < rounds; r++) begin
    longint unsigned naks = env.phy[0].naks;
    expect_within($sformatf("round %0d of lost flits and acks to pass", r), 20000);

    // a lost DATA flit starts a replay
    env.phy_cfg[1].corrupt_kind  = KIND_DATA;
    env.phy_cfg[1].corrupt_skip  = 0;
    env.phy_cfg[1].corrupt_flits = 1;
    while (env.phy[0].naks == naks) @(posedge link_clk[1]);

    // in the replay: a flit with the ack is lost, then the third REPLAY flit
    env.phy_cfg[0].corrupt_kind = -1;
    env.phy_cfg[0].corrupt_nak_only = 1'b0;
    env.phy_cfg[0].corrupt_flits = 1;
    env.phy_cfg[1].corrupt_kind = KIND_REPLAY;
    env.phy_cfg[1].corrupt_skip = 2;
    env.phy_cfg[1].corrupt_flits = 1;
    while (env.phy_cfg[1].corrupt_flits != 0) @(posedge link_clk[1]);

    // and the NAK die B sends for it
    env.phy_cfg[0].corrupt_nak_only = 1'b1;
    env.phy_cfg[0].corrupt_flits = 1;
    while (env.phy_cfg[0].corrupt_flits != 0) @(posedge link_clk[0]);
    env.phy_cfg[0].corrupt_nak_only = 1'b0;
    repeat (3000) @(posedge link_clk[0]);
  end
  stop_traffic();
  drain(400000);
  read_reg(0, RI_CNT_REPLAY, replays[1]);
  read_reg(0, RI_CNT_TIMER, expiries[1]);
  $display("%s: %0d rounds, die A replays %0d, timer expiries %0d, flits corrupted A->B %0d B->A %0d", test_name,
           rounds, replays[1] - replays[0], expiries[1] - expiries[0], env.phy[1].corrupted, env.phy[0].corrupted);
  if (env.phy[1].corrupted != 2 * rounds || env.phy[0].corrupted != 2 * rounds)
    fail($sformatf(
         "%s: %0d flits corrupted each way expected, seen %0d A->B and %0d B->A",
         test_name,
         2 * rounds,
         env.phy[1].corrupted,
         env.phy[0].corrupted
         ));
  // each lost NAK leaves the replay timer to recover
  if (expiries[1] - expiries[0] < rounds || replays[1] - replays[0] < 2 * rounds)
    fail($sformatf(
         "%s: die A expected at least %0d timer expiries and %0d replays, seen %0d and %0d",
         test_name,
         rounds,
         2 * rounds,
         expiries[1] - expiries[0],
         replays[1] - replays[0]
         ));
endtask

// link-domain reset of die B with both directions saturated
task automatic test_partner_reset_sat();
  logic [31:0] value;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
    env.mgr[d].max_outstanding = 96;
  end
  saturate_items(16);
  bring_up();
  watch_ports();
  clear_irqs();
  traffic(100000, 100000, 100000);
  repeat (3000) @(posedge link_clk[0]);

  @(posedge link_clk[1]);
  env.sb.link_reset();
  for (int d = 0; d < DIES; d++) env.phy[d].last_data_seq = -1;
  link_rst_n[1] <= 1'b0;
  repeat (20) @(posedge sb_clk[1]);
  @(posedge link_clk[1]);
  link_rst_n[1] <= 1'b1;
  expect_within("die A to leave TS_ACTIVE after die B's link-domain reset", 20000);
  env.wait_not_active(0);
  wait_link_up("both dies back in TS_ACTIVE after die B's link-domain reset");
  env.sb.link_up();
  repeat (5000) @(posedge link_clk[0]);
  stop_traffic();
  drain(600000);

  for (int d = 0; d < DIES; d++) begin
    expect_irq(d, "LINK_DOWN");
    $display("%s: die %s link-loss completions B %0d R beats %0d, lost at the reset aw %0d w %0d ar %0d s %0d",
             test_name, dies[d], slverr_b[d], slverr_r[d], env.sb.lost[MC_AW][d], env.sb.lost[MC_W][d],
             env.sb.lost[MC_AR][d], env.sb.lost[MC_S][d]);
    if (slverr_b[d] == 0 || slverr_r[d] == 0)
      fail($sformatf(
           "%s: die %s SLVERR completions of writes and reads expected with the port saturated, seen %0d B and %0d R",
           test_name,
           dies[d],
           slverr_b[d],
           slverr_r[d]
           ));
  end
  read_reg(1, RI_CNT_RETRAIN, value);
  if (value != 0)
    fail($sformatf("%s: die B REG_CNT_RETRAIN expected 0 after its link-domain reset, seen %0d", test_name, value));
endtask

// every rate in turn and back, each retrain started with unacknowledged flits both ways
task automatic test_rate_replay();
  rate_e rates[6] = '{RATE_12G8, RATE_8G53, RATE_4G27, RATE_8G53, RATE_12G8, RATE_17G07};
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  saturate_items(32);
  bring_up();
  traffic(100000, 100000, 100000);
  foreach (rates[i]) begin
    logic [31:0] replays[DIES];
    longint unsigned corrupted[DIES];
    set_rate(rates[i]);
    repeat (2000) @(posedge link_clk[0]);

    // no flit gets through from here on, so no ack does either
    for (int d = 0; d < DIES; d++) begin
      corrupted[d] = env.phy[d].corrupted;
      env.phy_cfg[d].corrupt_kind = -1;
      env.phy_cfg[d].corrupt_skip = 0;
      env.phy_cfg[d].corrupt_flits = 32'hFFFF_FFFF;
    end
    repeat (200) @(posedge link_clk[0]);
    retrain_from(0, "new rate");
    expect_within("die B to leave TS_ACTIVE", 20000);
    env.wait_not_active(1);
    for (int d = 0; d < DIES; d++) begin
      env.phy_cfg[d].corrupt_flits = 0;
      if (env.phy[d].corrupted == corrupted[d])
        fail($sformatf("%s: flits into die %s expected lost before the retrain, seen none", test_name, dies[d]));
      read_reg(d, RI_CNT_REPLAY, replays[d]);
    end
    wait_link_up($sformatf("both dies in TS_ACTIVE at rate %0d", rates[i]));

    // The resume replay is counted a few link clocks after TS_ACTIVE is entered,
    // so the mirror that showed TS_ACTIVE may not carry it yet. Wait out one
    // more mirror before reading the count.
    repeat (20) @(posedge link_clk[0]);
    for (int d = 0; d < DIES; d++) repeat (16) @(posedge sb_clk[d]);

    for (int d = 0; d < DIES; d++) begin
      logic [31:0] status;
      logic [31:0] count;
      read_reg(d, RI_STATUS, status);
      read_reg(d, RI_CNT_REPLAY, count);
      $display("%s: die %s at rate %0d, replays at resume %0d", test_name, dies[d], rate_of(status),
               count - replays[d]);
      if (rate_of(status) != rates[i])
        fail($sformatf("%s: die %s rate expected %0d, seen %0d", test_name, dies[d], rates[i], rate_of(status)));
      if (count == replays[d])
        fail($sformatf(
             "%s: die %s expected to replay its unacknowledged flits on resume at rate %0d, REG_CNT_REPLAY stayed %0d",
             test_name,
             dies[d],
             rates[i],
             count
             ));
    end
  end
  repeat (3000) @(posedge link_clk[0]);
  stop_traffic();
  drain(800000);
endtask

// error paths

// flit errors at x32, random at 1e-3 and in bursts long enough to need the replay timer
task automatic test_x32_errors(bit forced);
  logic [31:0] crc[DIES][2];
  logic [31:0] replays[DIES][2];
  logic [31:0] expiries[DIES][2];
  longint unsigned injected[DIES];
  int unsigned expected_rx[DIES];
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  if (!forced) begin
    for (int l = 3; l < 20; l += 4) env.phy_cfg[1].dead[l] = 1'b1;
    for (int l = 35; l < 52; l += 4) env.phy_cfg[0].dead[l] = 1'b1;
  end
  expected_rx[0] = WIDTH_X32_LO;
  expected_rx[1] = forced ? WIDTH_X32_LO : WIDTH_X32_HI;
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up();
  if (forced) begin
    logic [31:0] value;
    read_reg(1, RI_CFG_LINK, value);
    env.apb[1].write(RI_CFG_LINK, value | (32'h1 << rd2d_reg_map::field[RF_CFG_LINK_FORCE_X32]));
    retrain_from(1, "FORCE_X32");
    wait_link_up("both dies in TS_ACTIVE at x32");
  end
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] status;
    logic [31:0] partner;
    read_reg(d, RI_STATUS, status);
    read_reg(1 - d, RI_STATUS, partner);
    if (rx_width_of(status) != expected_rx[d] || tx_width_of(partner) != expected_rx[d])
      fail($sformatf(
           "%s: into die %s width expected %0d on both dies, seen receive %0d and transmit %0d",
           test_name,
           dies[d],
           expected_rx[d],
           rx_width_of(
               status
           ),
           tx_width_of(
               partner
           )
           ));
    injected[d] = env.phy[d].injected;
    read_reg(d, RI_CNT_CRC, crc[d][0]);
    read_reg(d, RI_CNT_REPLAY, replays[d][0]);
    read_reg(d, RI_CNT_TIMER, expiries[d][0]);
  end

  for (int d = 0; d < DIES; d++) env.phy[d].flit_threshold = rate_threshold(1.0e-3);
  traffic(250, 250, 250);
  for (int b = 0; b < 4; b++) begin
    repeat (4000) @(posedge link_clk[0]);
    env.phy_cfg[b%2].corrupt_kind  = -1;
    env.phy_cfg[b%2].corrupt_flits = 48;
  end
  drain(600000);
  for (int d = 0; d < DIES; d++) env.phy[d].flit_threshold = 0;
  repeat (200) @(posedge link_clk[0]);

  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_CNT_CRC, crc[d][1]);
    read_reg(d, RI_CNT_REPLAY, replays[d][1]);
    read_reg(d, RI_CNT_TIMER, expiries[d][1]);
  end

  // errors are counted at the receiver, replays and expiries at the sender
  for (int d = 0; d < DIES; d++) begin
    longint unsigned hit = env.phy[d].injected - injected[d];
    int sender = 1 - d;
    $display(
        "%s: into die %s %0d flits corrupted, REG_CNT_CRC +%0d, die %s replays +%0d and timer expiries +%0d, REPLAY flits seen %0d",
        test_name, dies[d], hit, crc[d][1] - crc[d][0], dies[sender], replays[sender][1] - replays[sender][0],
        expiries[sender][1] - expiries[sender][0], env.phy[d].kind_count[KIND_REPLAY]);
    if (hit < 96)
      fail($sformatf("%s: at least 96 corrupted flits into die %s expected, seen %0d", test_name, dies[d], hit));
    if (longint'(crc[d][1] - crc[d][0]) != hit)
      fail($sformatf(
           "%s: die %s REG_CNT_CRC expected to count each of the %0d corrupted flits once, seen +%0d",
           test_name,
           dies[d],
           hit,
           crc[d][1] - crc[d][0]
           ));
    if (replays[sender][1] == replays[sender][0] || expiries[sender][1] == expiries[sender][0])
      fail($sformatf(
           "%s: die %s expected replays and replay timer expiries after lost flits, seen +%0d and +%0d",
           test_name,
           dies[sender],
           replays[sender][1] - replays[sender][0],
           expiries[sender][1] - expiries[sender][0]
           ));
  end
endtask

// training fails until its attempts are spent, with traffic outstanding, then recovers on request
task automatic test_failed(bit lanes);
  int dead_lanes[5] = '{2, 9, 17, 33, 50};
  logic [31:0] drops[DIES];
  int unsigned answered_b[DIES];
  int unsigned answered_r[DIES];
  int failed_shift = header_value("STATUS_FAILED_SHIFT");
  int packets = 12;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
  end
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up();
  watch_ports();
  clear_irqs();
  // two attempts, with a short step timeout for the silent sideband, captured at the retrain
  for (int d = 0; d < DIES; d++)
    env.apb[d].write(RI_CFG_TRAIN, (32'd2 << header_value("CFG_TRAIN_ATTEMPTS_SHIFT"
                     )) | ((lanes ? 32'd2048 : 32'd32) << header_value("CFG_TRAIN_STEP_TIMEOUT_SHIFT")));
  traffic(300, 300, 300);
  repeat (3000) @(posedge link_clk[0]);

  env.sb.link_reset();
  if (lanes) begin
    foreach (dead_lanes[i]) env.phy_cfg[1].dead[dead_lanes[i]] = 1'b1;
  end else begin
    g_die[0].u_sb.drop_per_mille = 1000;
    g_die[0].u_sb.drop_frame = 1'b1;
    g_die[1].u_sb.drop_per_mille = 1000;
    g_die[1].u_sb.drop_frame = 1'b1;
  end
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  expect_within("both dies in TS_FAILED", lanes ? 4 * LINKUP_LIMIT : 100000);
  while (env.status[0][failed_shift] !== 1'b1 || env.status[1][failed_shift] !== 1'b1) @(posedge sb_clk[0]);
  for (int d = 0; d < DIES; d++) only_slverr[d] = 1'b1;
  $display("%s: both dies in TS_FAILED at link cycle %0d", test_name, env.link_cycle());

  for (int d = 0; d < DIES; d++) begin
    logic [31:0] status;
    read_reg(d, RI_STATUS, status);
    if (field_value(
            status, rd2d_reg_map::field[RF_STATUS_STATE], 5
        ) != TS_FAILED || status[rd2d_reg_map::field[RF_STATUS_ACTIVE]] !== 1'b0)
      fail($sformatf("%s: die %s REG_STATUS expected TS_FAILED, seen %08h", test_name, dies[d], status));
    expect_irq(d, "FAILED");
    if (env.apb[d].vif.irq !== 1'b1)
      fail($sformatf(
           "%s: die %s o_irq expected high with FAILED enabled, seen %b", test_name, dies[d], env.apb[d].vif.irq));
  end

  // what was outstanding completes, then the ports answer on their own
  drain(200000);
  settle_drop_count();
  for (int d = 0; d < DIES; d++) begin
    $display("%s: die %s link-loss completions B %0d R beats %0d", test_name, dies[d], slverr_b[d], slverr_r[d]);
    read_reg(d, RI_CNT_DROP, drops[d]);
    answered_b[d] = slverr_b[d];
    answered_r[d] = slverr_r[d];
  end
  traffic(20, 20, packets);
  drain(200000);
  settle_drop_count();
  for (int d = 0; d < DIES; d++) begin
    logic [31:0] value;
    read_reg(d, RI_CNT_DROP, value);
    if (value - drops[d] != packets)
      fail($sformatf(
           "%s: die %s REG_CNT_DROP expected +%0d for the packets sent in TS_FAILED, seen +%0d",
           test_name,
           dies[d],
           packets,
           value - drops[d]
           ));
    if (slverr_b[d] - answered_b[d] != 20 || slverr_r[d] - answered_r[d] < 20)
      fail($sformatf(
           "%s: die %s 20 writes and 20 reads expected answered SLVERR in TS_FAILED, seen %0d B and %0d R beats",
           test_name,
           dies[d],
           slverr_b[d] - answered_b[d],
           slverr_r[d] - answered_r[d]
           ));
    only_slverr[d] = 1'b0;
  end

  // the fault clears and software asks for a retrain
  for (int d = 0; d < DIES; d++) env.apb[d].write(RI_CFG_TRAIN, header_value("CFG_TRAIN_RESET"));
  for (int d = 0; d < DIES; d++) env.phy[d].last_data_seq = -1;
  if (lanes) begin
    foreach (dead_lanes[i]) env.phy_cfg[1].dead[dead_lanes[i]] = 1'b0;
  end else begin
    g_die[0].u_sb.drop_per_mille = 0;
    g_die[0].u_sb.drop_frame = 1'b0;
    g_die[1].u_sb.drop_per_mille = 0;
    g_die[1].u_sb.drop_frame = 1'b0;
  end
  env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
  wait_link_up("both dies in TS_ACTIVE after a retrain request in TS_FAILED");
  env.sb.link_up();
  traffic(60, 60, 60);
  drain(400000);
endtask

// each domain reset alone on one die, mid-traffic, with every port tried in the first cycle after it
task automatic test_reset_alone(string domain, int die);
  logic [31:0] retrains[DIES];
  logic [31:0] value;
  int partner = 1 - die;
  string what = {domain, "-domain reset"};
  realtime released;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.mem[d].error_pct = 0;
    env.mgr[d].max_outstanding = 96;
  end
  env.set_backpressure(90, 80);
  env.mgr[die].valid_pct = 100;
  env.src[die].valid_pct = 100;
  env.mgr[die].early_w   = 1'b1;
  use_random_streams();
  bring_up();
  watch_ports();
  clear_irqs();
  for (int d = 0; d < DIES; d++) read_reg(d, RI_CNT_RETRAIN, retrains[d]);
  env.apb[die].write(RI_CFG_OFFSET, 32'h55);
  traffic(400, 400, 400);
  repeat (3000) @(posedge link_clk[0]);
  env.poll_on = 1'b0;
  grab_apb(die);

  if (domain == "link") begin
    die_edges("link", die);
    env.sb.link_reset();
    for (int d = 0; d < DIES; d++) env.phy[d].last_data_seq = -1;
    link_rst_n[die] <= 1'b0;
    $display("%s: %s of die %s asserted at %0t", test_name, what, dies[die], $time);
    // the port may still take what it was offered in the 2 or 3 clocks before it sees the reset
    die_edges("fab", die, 4);
    guard_what[die] = "while the link domain is in reset";
    guard_on[die] = 1'b1;
    link_in_reset[die] = 1'b1;
    fork
      while (link_in_reset[die]) begin
        die_edges("link", die);
        if (link_in_reset[die] && (env.phy[die].vif.cal_req !== 1'b0 || env.phy[partner].vif.tx_track !== 32'h5555_5555))
          fail($sformatf(
               "%s: die %s o_phy_cal_req low and the track pattern expected in a link-domain reset, seen %b and %08h",
               test_name,
               dies[die],
               env.phy[die].vif.cal_req,
               env.phy[partner].vif.tx_track
               ));
      end
    join_none
    die_edges("sb", die, 20);
    die_edges("link", die);
    link_in_reset[die] = 1'b0;
    link_rst_n[die] <= 1'b1;
    $display("%s: %s of die %s released at %0t", test_name, what, dies[die], $time);
    fork
      begin
        die_edges("fab", die);
        guard_what[die] = "in the first 5 fabric cycles after the link-domain reset";
        check_first_fabric_cycle(die, 1'b0, what);
        die_edges("fab", die, 4);
        guard_on[die] = 1'b0;
      end
      begin
        die_edges("sb", die);
        apb_first_access(die, what, 32'h55);
      end
    join
  end else if (domain == "fabric") begin
    assert_fabric_reset(die);
    $display("%s: %s of die %s taking effect at %0t", test_name, what, dies[die], $time);
    die_edges("sb", die, 20);
    die_edges("fab", die);
    fab_rst_n[die] <= 1'b1;
    $display("%s: %s of die %s released at %0t", test_name, what, dies[die], $time);
    // the agents present their next requests so that the port sees them in its first cycle
    #1;
    env.mgr[die].step();
    env.src[die].step();
    guard_what[die] = "in the first 5 fabric cycles after the fabric-domain reset";
    guard_on[die]   = 1'b1;
    fork
      begin
        die_edges("fab", die);
        check_first_fabric_cycle(die, 1'b1, what);
        die_edges("fab", die, 4);
        guard_on[die] = 1'b0;
      end
      begin
        die_edges("sb", die);
        apb_first_access(die, what, 32'h55);
      end
    join
  end else begin
    // the partner's remote access to this die is cut by the reset
    env.apb[partner].write(RI_RMT_ADDR, 32'(rd2d_reg_map::addr[RI_ID]));
    env.apb[partner].write(RI_RMT_CTRL, 32'h1 << rd2d_reg_map::field[RF_RMT_CTRL_START]);
    die_edges("sb", die, 40);
    die_edges("sb", die);
    sb_rst_n[die] <= 1'b0;
    $display("%s: %s of die %s asserted at %0t", test_name, what, dies[die], $time);
    die_edges("sb", die, 2);
    for (int i = 2; i < 20; i++) begin
      if (env.apb[die].vif.pready !== 1'b0)
        fail($sformatf(
             "%s: die %s PREADY expected low in a sideband-domain reset, seen %b",
             test_name,
             dies[die],
             env.apb[die].vif.pready
             ));
      die_edges("sb", die);
    end
    sb_rst_n[die] <= 1'b1;
    released = $realtime;
    $display("%s: %s of die %s released at %0t", test_name, what, dies[die], $time);
    apb_first_access(die, what, header_value("CFG_OFFSET_RESET"));
    wait_sb_up(die, released);
  end
  env.apb[die].busy = 1'b0;
  env.poll_on = 1'b1;

  read_reg(die, RI_CFG_OFFSET, value);
  if (value != 32'h66)
    fail($sformatf(
         "%s: die %s REG_CFG_OFFSET expected 66 from the write in the first cycle after the %s, seen %0h",
         test_name,
         dies[die],
         what,
         value
         ));

  if (domain == "sideband") begin
    string names[4] = '{"CFG_LINK", "CFG_REPLAY", "CFG_TRAIN", "CFG_SB"};
    reg_index_e index[4] = '{RI_CFG_LINK, RI_CFG_REPLAY, RI_CFG_TRAIN, RI_CFG_SB};
    foreach (names[i]) begin
      read_reg(die, index[i], value);
      if (value != header_value({names[i], "_RESET"}))
        fail($sformatf(
             "%s: die %s REG_%s expected its reset value %08h after the %s, seen %08h",
             test_name,
             dies[die],
             names[i],
             header_value(
                 {names[i], "_RESET"}
             ),
             what,
             value
             ));
    end
    read_reg(die, RI_IRQ_ENABLE, value);
    if (value != 0 || env.apb[die].vif.irq !== 1'b0)
      fail($sformatf(
           "%s: die %s REG_IRQ_ENABLE 0 and o_irq low expected after the %s, seen %08h and %b",
           test_name,
           dies[die],
           what,
           value,
           env.apb[die].vif.irq
           ));
    repeat (4000) @(posedge link_clk[0]);
    read_reg(die, RI_IRQ_STATUS, value);
    if (value != 0)
      fail($sformatf(
           "%s: die %s REG_IRQ_STATUS expected 0 with no new cause after the %s, seen %08h",
           test_name,
           dies[die],
           what,
           value
           ));
    expect_within($sformatf("die %s's remote access to end", dies[partner]), 100000);
    do read_reg(partner, RI_RMT_STATUS, value); while (value[rd2d_reg_map::field[RF_RMT_STATUS_BUSY]] === 1'b1);
    if (value[rd2d_reg_map::field[RF_RMT_STATUS_ERROR]] !== 1'b1 || value[rd2d_reg_map::field[RF_RMT_STATUS_DONE]] !== 1'b0)
      fail($sformatf(
           "%s: die %s remote access in progress across the %s of die %s expected to end with ERROR, seen status %0h",
           test_name,
           dies[partner],
           what,
           dies[die],
           value
           ));
    for (int d = 0; d < DIES; d++) begin
      logic [31:0] status;
      logic [31:0] count;
      read_reg(d, RI_STATUS, status);
      read_reg(d, RI_CNT_RETRAIN, count);
      if (status[rd2d_reg_map::field[RF_STATUS_ACTIVE]] !== 1'b1 || count != retrains[d])
        fail($sformatf(
             "%s: die %s expected to stay in TS_ACTIVE with no retrain across the %s of die %s, seen status %08h, REG_CNT_RETRAIN %0d to %0d",
             test_name,
             dies[d],
             what,
             dies[die],
             status,
             retrains[d],
             count
             ));
    end
    drain(400000);
    return;
  end

  expect_within($sformatf("die %s to leave TS_ACTIVE after the %s of die %s", dies[partner], what, dies[die]), 20000);
  env.wait_not_active(partner);
  wait_link_up($sformatf("both dies back in TS_ACTIVE after the %s of die %s", what, dies[die]));
  env.sb.link_up();
  traffic(50, 50, 50);
  drain(600000);
  for (int d = 0; d < DIES; d++) begin
    expect_irq(d, "LINK_DOWN");
    expect_irq(d, "LINK_UP");
    $display("%s: die %s link-loss completions B %0d R beats %0d, lost aw %0d w %0d ar %0d s %0d", test_name, dies[d],
             slverr_b[d], slverr_r[d], env.sb.lost[MC_AW][d], env.sb.lost[MC_W][d], env.sb.lost[MC_AR][d],
             env.sb.lost[MC_S][d]);
  end
  read_reg(die, RI_CNT_RETRAIN, value);
  if (domain == "link" && value != 0)
    fail($sformatf("%s: die %s REG_CNT_RETRAIN expected cleared by its %s, seen %0d", test_name, dies[die], what, value
         ));
  if (domain == "fabric" && value != retrains[die])
    fail($sformatf(
         "%s: die %s restart after its %s expected not counted as a retrain, REG_CNT_RETRAIN %0d to %0d",
         test_name,
         dies[die],
         what,
         retrains[die],
         value
         ));
endtask

// every flit into die A is lost until die A retrains on its replay timer
task automatic test_timer_retrain();
  logic [31:0] expiries[2];
  logic [31:0] retrains[2];
  longint unsigned start;
  longint unsigned took;
  int timer = 512;
  int limit = 4;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up();
  // die B makes no timer request of its own, so die A's count alone decides the retrain
  env.apb[1].write(RI_CFG_REPLAY, 32'(timer) << header_value("CFG_REPLAY_TIMER_SHIFT"));
  env.apb[0].write(RI_CFG_REPLAY, (32'(timer) << header_value("CFG_REPLAY_TIMER_SHIFT")) | (32'(limit) << header_value(
                   "CFG_REPLAY_TIMER_RETRAIN_SHIFT")));
  retrain_from(0, "replay settings");
  wait_link_up("both dies in TS_ACTIVE with the replay settings");
  traffic(300, 300, 300);
  repeat (2000) @(posedge link_clk[0]);
  read_reg(0, RI_CNT_TIMER, expiries[0]);
  read_reg(0, RI_CNT_RETRAIN, retrains[0]);

  start = env.link_cycle();
  env.phy_cfg[0].corrupt_kind = -1;
  env.phy_cfg[0].corrupt_skip = 0;
  env.phy_cfg[0].corrupt_flits = 32'hFFFF_FFFF;
  expect_within("die A to retrain after its replay timer expiries", limit * timer + 20000);
  env.wait_not_active(0);
  took = env.link_cycle() - start;
  expect_within("die B to leave TS_ACTIVE", 20000);
  env.wait_not_active(1);
  env.phy_cfg[0].corrupt_flits = 0;
  wait_link_up("both dies back in TS_ACTIVE after the timer retrain");
  read_reg(0, RI_CNT_TIMER, expiries[1]);
  read_reg(0, RI_CNT_RETRAIN, retrains[1]);
  $display("%s: die A left TS_ACTIVE %0d link cycles after the first lost flit, %0d expiries, %0d retrains", test_name,
           took, expiries[1] - expiries[0], retrains[1] - retrains[0]);
  if (expiries[1] - expiries[0] != limit || retrains[1] - retrains[0] != 1)
    fail($sformatf(
         "%s: die A expected %0d replay timer expiries and one retrain, seen %0d and %0d",
         test_name,
         limit,
         expiries[1] - expiries[0],
         retrains[1] - retrains[0]
         ));
  if (took < limit * timer || took > limit * timer + 2000)
    fail($sformatf(
         "%s: die A expected to leave TS_ACTIVE %0d to %0d link cycles after the acks stopped, seen %0d",
         test_name,
         limit * timer,
         limit * timer + 2000,
         took
         ));
  drain(600000);
endtask

// a remote access whose answers are lost times out, its request is retransmitted until answered
task automatic test_sb_retx_limit();
  int timeout = 256;
  logic [31:0] status;
  logic [31:0] rdata;
  logic [31:0] retx[2];
  int unsigned frames[2];
  realtime started;
  int elapsed;
  int busy_shift = rd2d_reg_map::field[RF_RMT_STATUS_BUSY];
  logic [31:0] start = 32'h1 << rd2d_reg_map::field[RF_RMT_CTRL_START];
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.set_backpressure(90, 80);
  use_random_streams();
  bring_up();
  clear_irqs();
  traffic(150, 150, 150);
  env.apb[0].write(RI_CFG_SB, 32'(timeout) << header_value("CFG_SB_TIMEOUT_SHIFT"));
  env.apb[1].write(RI_CFG_OFFSET, 32'h77);
  read_reg(0, RI_CNT_SB_RETX, retx[0]);
  frames[0] = sideband_frames(1);

  // nothing from die B reaches die A
  g_die[0].u_sb.drop_per_mille = 1000;
  g_die[0].u_sb.drop_frame = 1'b1;
  env.apb[0].write(RI_RMT_ADDR, 32'(rd2d_reg_map::addr[RI_CFG_OFFSET]));
  env.apb[0].write(RI_RMT_CTRL, start);
  started = $realtime;
  expect_within("the remote access to time out", 40000);
  do read_reg(0, RI_RMT_STATUS, status); while (status[busy_shift] === 1'b1);
  elapsed = int'(($realtime - started) / real'(SB_PERIOD_PS[0]));
  read_reg(0, RI_CNT_SB_RETX, retx[1]);
  frames[1] = sideband_frames(1);
  $display(
      "%s: remote access ended after %0d sideband clocks with status %0h, %0d retransmissions counted, %0d frames sent",
      test_name, elapsed, status, retx[1] - retx[0], frames[1] - frames[0]);
  if (status[rd2d_reg_map::field[RF_RMT_STATUS_TIMEOUT]] !== 1'b1 || status[rd2d_reg_map::field[RF_RMT_STATUS_DONE]] !== 1'b0 ||
      status[rd2d_reg_map::field[RF_RMT_STATUS_ERROR]] !== 1'b0)
    fail($sformatf("%s: REG_RMT_STATUS expected TIMEOUT alone, seen %0h", test_name, status));
  if (elapsed < 16 * timeout || elapsed > 16 * timeout + 16)
    fail($sformatf(
         "%s: TIMEOUT expected %0d sideband clocks after the start, seen %0d", test_name, 16 * timeout, elapsed));
  if (retx[1] == retx[0] || int'(retx[1] - retx[0]) < int'(frames[1] - frames[0]) - 2 ||
      int'(retx[1] - retx[0]) > int'(frames[1] - frames[0]))
    fail($sformatf(
         "%s: REG_CNT_SB_RETX expected one less than the %0d request frames sent, seen +%0d",
         test_name,
         frames[1] - frames[0],
         retx[1] - retx[0]
         ));
  expect_irq(0, "REMOTE_DONE");
  if (env.apb[0].vif.irq !== 1'b1)
    fail($sformatf("%s: die A o_irq expected high after REMOTE_DONE, seen %b", test_name, env.apb[0].vif.irq));

  // a new access waits behind the request that is still being retransmitted
  env.apb[0].write(RI_RMT_ADDR, 32'(rd2d_reg_map::addr[RI_ID]));
  env.apb[0].write(RI_RMT_CTRL, start);
  repeat (2 * timeout) @(posedge sb_clk[0]);
  read_reg(0, RI_RMT_STATUS, status);
  if (status[busy_shift] !== 1'b1)
    fail($sformatf("%s: second remote access expected BUSY behind the unanswered request, seen %0h", test_name, status
         ));

  g_die[0].u_sb.drop_per_mille = 0;
  g_die[0].u_sb.drop_frame = 1'b0;
  expect_within("the second remote access to be answered", 40000);
  do read_reg(0, RI_RMT_STATUS, status); while (status[busy_shift] === 1'b1);
  read_reg(0, RI_RMT_RDATA, rdata);
  if (status[rd2d_reg_map::field[RF_RMT_STATUS_DONE]] !== 1'b1 || rdata != rd2d_id_value())
    fail($sformatf(
         "%s: second remote access expected DONE with REG_ID %08h (the late answer discarded), seen status %0h data %08h",
         test_name,
         rd2d_id_value(),
         status,
         rdata
         ));
  drain(400000);
  for (int d = 0; d < DIES; d++) begin
    read_reg(d, RI_STATUS, status);
    if (status[rd2d_reg_map::field[RF_STATUS_ACTIVE]] !== 1'b1)
      fail($sformatf("%s: die %s expected to stay in TS_ACTIVE, seen status %08h", test_name, dies[d], status));
  end
endtask

task automatic run_errors_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "skew_rates": test_skew_rates();
    "corr_repair": test_corr_repair();
    "nak_replay_ack": test_nak_replay_ack();
    "partner_reset_sat": test_partner_reset_sat();
    "rate_replay": test_rate_replay();
    "x32_errors_degrade": test_x32_errors(1'b0);
    "x32_errors_forced": test_x32_errors(1'b1);
    "failed_sideband": test_failed(1'b0);
    "failed_lanes": test_failed(1'b1);
    "reset_link_a": test_reset_alone("link", 0);
    "reset_link_b": test_reset_alone("link", 1);
    "reset_fabric_a": test_reset_alone("fabric", 0);
    "reset_fabric_b": test_reset_alone("fabric", 1);
    "reset_sideband_a": test_reset_alone("sideband", 0);
    "reset_sideband_b": test_reset_alone("sideband", 1);
    "timer_retrain": test_timer_retrain();
    "sb_retx_limit": test_sb_retx_limit();
    default: found = 1'b0;
  endcase
endtask
