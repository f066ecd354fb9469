// outstanding limit of die A's subordinate port while the partner's fabric holds the answers of some IDs

// A request may wait this many fabric clocks with fewer than MAX_OUTSTANDING of its class outstanding, for
// a full send queue or a wait for credit, before its ready counts as held low by the limit.
localparam int OUT_STALL_CLOCKS = 64;
// memory clocks of die B for which the answers of the held ID are kept back
localparam int OUT_HOLD_CLOCKS = 60000;
// link clocks from the first offer in which every request must be taken and every unheld one answered
localparam int OUT_OTHERS_LIMIT = 10000;
localparam int OUT_OTHER_IDS = 15;
localparam string OUT_CLASS[2] = '{"write", "read"};
localparam string OUT_READY[2] = '{"AWREADY", "ARREADY"};

task automatic run_outstanding_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "outstanding_held": test_outstanding_held();
    "outstanding_random": test_outstanding_random();
    default: found = 1'b0;
  endcase
endtask

// class 0 is writes (AW to B), class 1 reads (AR to the last R beat)
bit out_watch_on = 1'b0;
bit out_held[int];
int out_count[2] = '{0, 0};
int out_most[2] = '{0, 0};
int out_taken[2] = '{0, 0};
int out_done_other[2] = '{0, 0};
int out_done_held[2] = '{0, 0};
longint unsigned out_held_cycle[2] = '{0, 0};
int out_wait[2] = '{0, 0};
int out_wait_count[2] = '{0, 0};
int out_wait_last[2] = '{0, 0};
longint unsigned out_wait_start[2] = '{0, 0};
realtime out_wait_time[2] = '{0.0, 0.0};
int out_longest[2] = '{0, 0};
int out_longest_count[2] = '{0, 0};
int out_longest_last[2] = '{0, 0};
longint unsigned out_longest_start[2] = '{0, 0};
int out_spells[2] = '{0, 0};
bit out_link_lost = 1'b0;
b_rsp_t out_held_b[$];
r_beat_t out_held_r[$];
// open reads by ID in the order taken, whose data the partner's memory derives from the address and beat
logic [ADDR_W-1:0] out_read_addr[int][$];
int unsigned out_read_len[int][$];
int unsigned out_read_beat[int];
int out_order_errors = 0;

// A wait ends when ready rises, when the class reaches the limit or when the link goes down. Those past the
// tolerance are failures, reported with their length.
function automatic void out_close_wait(int kind);
  if (out_wait[kind] > OUT_STALL_CLOCKS) begin
    out_spells[kind]++;
    if (out_spells[kind] <= 4)
      fail($sformatf("%s: die A %s expected high within %0d fabric clocks while fewer than %0d %ss are outstanding, seen low for %0d fabric clocks from link cycle %0d (%0t) with %0d outstanding at the start and %0d at the end",
                     test_name, OUT_READY[kind], OUT_STALL_CLOCKS, MAX_OUTSTANDING, OUT_CLASS[kind],
                     out_wait[kind], out_wait_start[kind], out_wait_time[kind], out_wait_count[kind],
                     out_wait_last[kind]));
  end
  if (out_wait[kind] > out_longest[kind]) begin
    out_longest[kind] = out_wait[kind];
    out_longest_count[kind] = out_wait_count[kind];
    out_longest_last[kind] = out_wait_last[kind];
    out_longest_start[kind] = out_wait_start[kind];
  end
  out_wait[kind] = 0;
endfunction

function automatic void out_request(int kind, bit valid, bit ready, bit up);
  if (valid && !ready && up && out_count[kind] < MAX_OUTSTANDING) begin
    if (out_wait[kind] == 0) begin
      out_wait_start[kind] = env.link_cycle();
      out_wait_time[kind] = $realtime;
      out_wait_count[kind] = out_count[kind];
    end
    out_wait[kind]++;
    out_wait_last[kind] = out_count[kind];
  end else out_close_wait(kind);
endfunction

// Every read has its own address here, so the data of an R beat tells which read it answers, and that must
// be the oldest open read of its ID.
function automatic void out_read_beat_seen(r_beat_t beat);
  int id = int'(beat.id);
  logic [DATA_W-1:0] expected;
  if (!out_read_addr.exists(id) || out_read_addr[id].size() == 0) begin
    fail($sformatf("%s: R beat of ID %02h at die A with no read of that ID open", test_name, beat.id));
    return;
  end
  if (!out_read_beat.exists(id)) out_read_beat[id] = 0;
  expected = pattern_data(int'(out_read_addr[id][0][31:0]) + out_read_beat[id] * BEAT_BYTES + env.mem[1].die);
  if (beat.data != expected || beat.last != (out_read_beat[id] == out_read_len[id][0])) begin
    out_order_errors++;
    if (out_order_errors <= 4)
      fail($sformatf("%s: R beat of ID %02h at die A expected beat %0d of the oldest open read of that ID (address %0h, data %0h..., last %0b), seen data %0h... last %0b",
                     test_name, beat.id, out_read_beat[id], out_read_addr[id][0], expected[63:0],
                     out_read_beat[id] == out_read_len[id][0], beat.data[63:0], beat.last));
  end
  if (beat.last) begin
    void'(out_read_addr[id].pop_front());
    void'(out_read_len[id].pop_front());
    out_read_beat[id] = 0;
  end else out_read_beat[id]++;
endfunction

function automatic void out_complete(int kind, int id);
  out_count[kind]--;
  if (out_count[kind] < 0) fail($sformatf("%s: die A %s completed with none outstanding", test_name, OUT_CLASS[kind]));
  if (out_held.exists(id)) begin
    out_done_held[kind]++;
    out_held_cycle[kind] = env.link_cycle();
  end else out_done_other[kind]++;
endfunction

// outstanding writes and reads at die A's subordinate port, counted from its handshakes
task automatic watch_outstanding();
  virtual rd2d_axi_if port = env.mgr[0].vif;
  fork
    while (out_watch_on) begin
      bit up;
      die_edges("fab", 0);
      if (port.rst_n !== 1'b1) continue;
      up = env.active[0] && env.active[1];
      if (!up) out_link_lost = 1'b1;

      // waits of the cycle just ended, against the count it had
      out_request(0, port.awvalid === 1'b1, port.awready === 1'b1, up);
      out_request(1, port.arvalid === 1'b1, port.arready === 1'b1, up);

      // handshakes
      if (port.awvalid === 1'b1 && port.awready === 1'b1) begin
        out_count[0]++;
        out_taken[0]++;
      end
      if (port.arvalid === 1'b1 && port.arready === 1'b1) begin
        out_count[1]++;
        out_taken[1]++;
        out_read_addr[int'(port.ar.id)].push_back(port.ar.addr);
        out_read_len[int'(port.ar.id)].push_back(port.ar.len);
      end
      if (port.bvalid === 1'b1 && port.bready === 1'b1) begin
        if (out_held.exists(int'(port.b.id))) out_held_b.push_back(port.b);
        out_complete(0, int'(port.b.id));
      end
      if (port.rvalid === 1'b1 && port.rready === 1'b1) begin
        if (out_held.exists(int'(port.r.id))) out_held_r.push_back(port.r);
        out_read_beat_seen(port.r);
        if (port.r.last) out_complete(1, int'(port.r.id));
      end

      for (int kind = 0; kind < 2; kind++) begin
        if (out_count[kind] > out_most[kind]) out_most[kind] = out_count[kind];
        if (out_count[kind] == MAX_OUTSTANDING + 1)
          fail($sformatf("%s: die A expected at most %0d %ss outstanding, seen %0d at link cycle %0d", test_name,
                         MAX_OUTSTANDING, OUT_CLASS[kind], out_count[kind], env.link_cycle()));
      end
    end
  join_none
endtask

task automatic out_stop();
  out_watch_on = 1'b0;
  for (int kind = 0; kind < 2; kind++) out_close_wait(kind);
  for (int kind = 0; kind < 2; kind++)
    $display("%s: die A %ss taken %0d, at most %0d outstanding, longest wait of %s below the limit %0d fabric clocks from link cycle %0d with %0d outstanding at the start and %0d at the end, waits past %0d clocks %0d",
             test_name, OUT_CLASS[kind], out_taken[kind], out_most[kind], OUT_READY[kind], out_longest[kind],
             out_longest_start[kind], out_longest_count[kind], out_longest_last[kind], OUT_STALL_CLOCKS,
             out_spells[kind]);
  if (out_link_lost) fail($sformatf("%s: the link expected up throughout, seen it down", test_name));
endtask

function automatic ax_req_t out_single(bit [ID_W-1:0] id, logic [ADDR_W-1:0] addr);
  ax_req_t req = '0;
  req.id = id;
  req.addr = addr;
  req.len = '0;
  req.size = 3'd7;
  req.burst = 2'b01;
  return req;
endfunction

// The read and the write of ID held go first, then 126 of each over other IDs. Die B's memory answers
// every request at once except those two, whose R and B it keeps for OUT_HOLD_CLOCKS of its clocks.
task automatic test_outstanding_held();
  int total = 2 * MAX_OUTSTANDING;
  bit [ID_W-1:0] held = ID_W'($urandom);
  ax_req_t held_ar = out_single(held, 64'h0010_0000);
  ax_req_t held_aw = out_single(held, 64'h0020_0000);
  longint unsigned offer_cycle;
  longint unsigned others_cycle;
  longint unsigned release_cycle;
  logic [DATA_W-1:0] held_data;

  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.mem[1].error_pct = 0;
  env.mem[1].reorder = 1;
  env.mgr[0].max_outstanding = total;
  bring_up();

  // the exact sequence of requests
  env.mgr[0].ar_script.push_back(held_ar);
  env.mgr[0].aw_script.push_back(held_aw);
  for (int i = 1; i < total; i++) begin
    bit [ID_W-1:0] id = held + ID_W'(1 + (i - 1) % OUT_OTHER_IDS);
    env.mgr[0].ar_script.push_back(out_single(id, held_ar.addr + ADDR_W'(128 * i)));
    env.mgr[0].aw_script.push_back(out_single(id, held_aw.addr + ADDR_W'(128 * i)));
  end
  out_held[int'(held)] = 1'b1;
  env.mem[1].hold_until[int'(held)] = env.mem[1].clocks + OUT_HOLD_CLOCKS;
  out_watch_on = 1'b1;
  watch_outstanding();
  offer_cycle = env.link_cycle();
  $display("%s: ID %02h held at die B's memory for %0d of its clocks from link cycle %0d, %0d reads and %0d writes offered",
           test_name, held, OUT_HOLD_CLOCKS, offer_cycle, total, total);
  env.mgr[0].reads_left += total;
  die_edges("fab", 0);
  env.mgr[0].writes_left += total;

  // every request taken and every unheld one answered, long before the hold ends
  expect_within("the requests of the other IDs answered", OUT_HOLD_CLOCKS + 20000);
  while (env.link_cycle() < offer_cycle + OUT_OTHERS_LIMIT &&
         (out_taken[0] < total || out_taken[1] < total || out_done_other[0] < total - 1 ||
          out_done_other[1] < total - 1))
    @(posedge link_clk[0]);
  others_cycle = env.link_cycle();
  $display("%s: at link cycle %0d, %0d link clocks after the offer: writes taken %0d and answered %0d, reads taken %0d and answered %0d, held write and read answered %0d and %0d",
           test_name, others_cycle, others_cycle - offer_cycle, out_taken[0], out_done_other[0], out_taken[1],
           out_done_other[1], out_done_held[0], out_done_held[1]);
  for (int kind = 0; kind < 2; kind++)
    if (out_taken[kind] != total || out_done_other[kind] != total - 1 || out_done_held[kind] != 0)
      fail($sformatf("%s: within %0d link clocks of the offer, %0d %ss expected taken, %0d of other IDs answered and the held one open, seen %0d taken, %0d answered and the held one answered %0d times",
                     test_name, OUT_OTHERS_LIMIT, total, OUT_CLASS[kind], total - 1, out_taken[kind],
                     out_done_other[kind], out_done_held[kind]));

  // the held pair, answered once the hold ends
  while (env.mem[1].clocks < env.mem[1].hold_until[int'(held)]) @(posedge link_clk[0]);
  release_cycle = env.link_cycle();
  drain(40000);
  out_stop();
  held_data = pattern_data(int'(held_ar.addr[31:0]) + env.mem[1].die);
  $display("%s: hold ended at link cycle %0d, held write answered at %0d, held read at %0d", test_name,
           release_cycle, out_held_cycle[0], out_held_cycle[1]);
  if (out_held_b.size() != 1 || out_held_b[0].resp != RESP_OKAY)
    fail($sformatf("%s: one B of the held ID %02h with OKAY expected, seen %0d, the first with resp %0d", test_name,
                   held, out_held_b.size(), out_held_b.size() > 0 ? out_held_b[0].resp : -1));
  if (out_held_r.size() != 1 || out_held_r[0].resp != RESP_OKAY || !out_held_r[0].last ||
      out_held_r[0].data != held_data)
    fail($sformatf("%s: one R beat of the held ID %02h expected, OKAY and last, with data %0h..., seen %0d beats, the first %s",
                   test_name, held, held_data[63:0], out_held_r.size(), out_held_r.size() == 0 ? "none" :
                   $sformatf("resp %0d last %0b data %0h...", out_held_r[0].resp, out_held_r[0].last,
                             out_held_r[0].data[63:0])));
  for (int kind = 0; kind < 2; kind++)
    if (out_done_held[kind] == 1 && out_held_cycle[kind] < release_cycle)
      fail($sformatf("%s: held %s expected answered after the hold ended at link cycle %0d, seen at %0d", test_name,
                     OUT_CLASS[kind], release_cycle, out_held_cycle[kind]));
endtask

// Random traffic of bursts of 1 to 16 beats over 16 IDs with random BREADY and RREADY, in rounds in which
// die B's memory holds the answers of three IDs for a random time each.
task automatic test_outstanding_random();
  int rounds = 4;
  for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
  env.mgr[0].item.min_beats = 1;
  env.mgr[0].item.max_beats = 16;
  env.mgr[0].item.id_count = 16;
  env.mgr[0].max_outstanding = 2 * MAX_OUTSTANDING;
  env.mgr[0].ready_pct = 70;
  env.mgr[0].valid_pct = 90;
  env.mem[1].reorder = 1;
  bring_up();
  out_watch_on = 1'b1;
  watch_outstanding();
  env.mgr[0].reads_left = 100000;
  env.mgr[0].writes_left = 100000;

  expect_within("the rounds of held IDs", rounds * 20000);
  for (int round = 0; round < rounds; round++) begin
    int ids[$];
    longint unsigned last = 0;
    for (int i = 0; i < 16; i++) ids.push_back(i);
    ids.shuffle();
    env.mem[1].hold_until.delete();
    for (int k = 0; k < 3; k++) begin
      longint unsigned ends = env.mem[1].clocks + $urandom_range(12000, 2000);
      env.mem[1].hold_until[ids[k]] = ends;
      if (ends > last) last = ends;
    end
    $display("%s: round %0d from link cycle %0d holds IDs %0h, %0h and %0h for %0d, %0d and %0d memory clocks",
             test_name, round, env.link_cycle(), ids[0], ids[1], ids[2],
             env.mem[1].hold_until[ids[0]] - env.mem[1].clocks, env.mem[1].hold_until[ids[1]] - env.mem[1].clocks,
             env.mem[1].hold_until[ids[2]] - env.mem[1].clocks);
    while (env.mem[1].clocks < last + 500) @(posedge link_clk[0]);
  end
  env.mem[1].hold_until.delete();
  env.mgr[0].reads_left = 0;
  env.mgr[0].writes_left = 0;
  drain(100000);
  out_stop();
endtask
