class rd2d_ax_item;
  rand bit [ID_W-1:0] id;
  rand bit [LEN_W-1:0] len;
  rand bit [ADDR_W-1:0] addr;
  rand bit [3:0] qos;
  rand bit [3:0] region;
  rand bit [3:0] cache;
  rand bit [2:0] prot;
  int unsigned id_count = 16;
  int unsigned min_beats = 2;
  int unsigned max_beats = 32;

  constraint c_id {id < id_count;}
  constraint c_len {
    len + 1 >= min_beats;
    len + 1 <= max_beats;
  }
  // incr bursts of 128-byte beats stay inside a 4 KiB page
  constraint c_addr {
    addr[6:0] == 0;
    addr[63:40] == 0;
    {1'b0, addr[11:7]} + {1'b0, len[4:0]} < 32;
  }

  function ax_req_t request();
    ax_req_t req;
    req.addr = addr;
    req.id = id;
    req.len = len;
    req.size = 3'd7;
    req.burst = 2'b01;
    req.lock = 1'b0;
    req.cache = cache;
    req.prot = prot;
    req.qos = qos;
    req.region = region;
    return req;
  endfunction
endclass

// drives the subordinate port of one die
class rd2d_axi_manager;
  string name;
  int die;
  virtual rd2d_axi_if vif;
  rd2d_ax_item item;

  int unsigned writes_left = 0;
  int unsigned reads_left = 0;
  int unsigned valid_pct = 100;
  int unsigned ready_pct = 100;
  int unsigned partial_strb_pct = 10;
  int unsigned max_outstanding = MAX_OUTSTANDING;
  // BREADY held low while set, whatever ready_pct says
  bit hold_bready = 1'b0;
  // requests offered in this order in place of random ones, each counted in writes_left or reads_left
  ax_req_t aw_script[$];
  ax_req_t ar_script[$];

  int outstanding_w = 0;
  int outstanding_r = 0;
  int accepted_w = 0;
  int accepted_r = 0;
  int errors = 0;
  bit aw_busy = 1'b0;
  // the first W beat of a write may be presented with its AW, as AXI allows
  bit early_w = 1'b0;
  bit aw_w_early = 1'b0;
  bit w_busy = 1'b0;
  bit ar_busy = 1'b0;
  int unsigned w_bursts[$];
  int unsigned w_beat = 0;
  int unsigned beat_key = 0;

  // per-id bookkeeping for response checks
  int writes_by_id[int];
  int unsigned reads_by_id[int][$];
  int unsigned r_beat_by_id[int];

  function new(string name, int die, virtual rd2d_axi_if vif);
    this.name = name;
    this.die = die;
    this.vif = vif;
    item = new();
    beat_key = die << 24;
  endfunction

  // a fabric reset takes the agent down with the port, so nothing outstanding is answered
  function void forget();
    outstanding_w = 0;
    outstanding_r = 0;
    accepted_w = 0;
    accepted_r = 0;
    aw_busy = 1'b0;
    aw_w_early = 1'b0;
    w_busy = 1'b0;
    ar_busy = 1'b0;
    w_bursts.delete();
    w_beat = 0;
    writes_by_id.delete();
    reads_by_id.delete();
    r_beat_by_id.delete();
  endfunction

  function bit idle();
    return writes_left == 0 && reads_left == 0 && outstanding_w == 0 && outstanding_r == 0 && !aw_busy && !ar_busy &&
        !w_busy && w_bursts.size() == 0;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 10) $error("%s: %s at %0t", name, text, $time);
  endfunction

  task run();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.awvalid <= 1'b0;
        vif.wvalid  <= 1'b0;
        vif.arvalid <= 1'b0;
        forget();
        continue;
      end
      step();
    end
  endtask

  function void step();
    // handshakes of the cycle that just ended
    if (aw_busy && vif.awready) begin
      aw_busy = 1'b0;
      if (!aw_w_early) w_bursts.push_back(vif.aw.len);
      aw_w_early = 1'b0;
      accepted_w++;
      if (accepted_w > MAX_OUTSTANDING)
        fail($sformatf("write %0d accepted, expected at most %0d outstanding", accepted_w, MAX_OUTSTANDING));
    end
    if (w_busy && vif.wready) begin
      w_busy = 1'b0;
      if (aw_busy && aw_w_early && w_bursts.size() == 1) fail("W beat accepted before the AW of its write");
      if (w_beat == w_bursts[0]) begin
        void'(w_bursts.pop_front());
        w_beat = 0;
      end else w_beat++;
    end
    if (ar_busy && vif.arready) begin
      ar_busy = 1'b0;
      accepted_r++;
      if (accepted_r > MAX_OUTSTANDING)
        fail($sformatf("read %0d accepted, expected at most %0d outstanding", accepted_r, MAX_OUTSTANDING));
    end
    if (vif.bvalid && vif.bready) response_b(vif.b);
    if (vif.rvalid && vif.rready) response_r(vif.r);

    // new requests
    if (!aw_busy && writes_left > 0 && outstanding_w < max_outstanding && chance(valid_pct * 10)) begin
      ax_req_t req;
      if (aw_script.size() > 0) req = aw_script.pop_front();
      else begin
        if (!item.randomize()) fail("write request randomization failed");
        req = item.request();
      end
      vif.aw <= req;
      aw_busy = 1'b1;
      if (early_w) begin
        w_bursts.push_back(req.len);
        aw_w_early = 1'b1;
      end
      writes_left--;
      outstanding_w++;
      writes_by_id[req.id] = writes_by_id.exists(req.id) ? writes_by_id[req.id] + 1 : 1;
    end
    if (!w_busy && w_bursts.size() > 0 && chance(valid_pct * 10)) begin
      w_beat_t beat;
      beat.data = pattern_data(beat_key++);
      beat.strb = chance(partial_strb_pct * 10) ? {$urandom, $urandom, $urandom, $urandom} : '1;
      beat.last = w_beat == w_bursts[0];
      vif.w <= beat;
      w_busy = 1'b1;
    end
    if (!ar_busy && reads_left > 0 && outstanding_r < max_outstanding && chance(valid_pct * 10)) begin
      ax_req_t req;
      if (ar_script.size() > 0) req = ar_script.pop_front();
      else begin
        if (!item.randomize()) fail("read request randomization failed");
        req = item.request();
      end
      vif.ar <= req;
      ar_busy = 1'b1;
      reads_left--;
      outstanding_r++;
      reads_by_id[req.id].push_back(req.len);
    end

    vif.awvalid <= aw_busy;
    vif.wvalid  <= w_busy;
    vif.arvalid <= ar_busy;
    vif.bready  <= !hold_bready && chance(ready_pct * 10);
    vif.rready  <= chance(ready_pct * 10);
  endfunction

  function void response_b(b_rsp_t rsp);
    if (!writes_by_id.exists(rsp.id) || writes_by_id[rsp.id] == 0) begin
      fail($sformatf("B with id %0h, expected none for that id", rsp.id));
      return;
    end
    writes_by_id[rsp.id]--;
    outstanding_w--;
    accepted_w--;
  endfunction

  function void response_r(r_beat_t beat);
    int unsigned expected_len;
    if (!reads_by_id.exists(beat.id) || reads_by_id[beat.id].size() == 0) begin
      fail($sformatf("R beat with id %0h, expected none for that id", beat.id));
      return;
    end
    if (!r_beat_by_id.exists(beat.id)) r_beat_by_id[beat.id] = 0;
    expected_len = reads_by_id[beat.id][0];
    if (beat.last != (r_beat_by_id[beat.id] == expected_len))
      fail($sformatf(
           "R id %0h beat %0d of len %0d: expected RLAST %0b, seen %0b",
           beat.id,
           r_beat_by_id[beat.id],
           expected_len,
           r_beat_by_id[beat.id] == expected_len,
           beat.last
           ));
    if (beat.last) begin
      void'(reads_by_id[beat.id].pop_front());
      r_beat_by_id[beat.id] = 0;
      outstanding_r--;
      accepted_r--;
    end else r_beat_by_id[beat.id]++;
  endfunction
endclass

// memory subordinate at the manager port of one die
class rd2d_axi_memory;
  string name;
  int die;
  virtual rd2d_axi_if vif;

  int unsigned ready_pct = 100;
  int unsigned valid_pct = 100;
  int unsigned error_pct = 3;
  int unsigned reorder = 1;
  // fabric clocks from the AR handshake to the first edge that can take the read's first R beat
  int unsigned read_delay_min = 1;
  int unsigned read_delay_max = 1;
  // R and B of each id listed here wait until the memory's clock count reaches its entry, while
  // other ids pass them as reorder allows
  longint unsigned hold_until[int];
  // Reads of different ids are open together and each R beat comes from one of them at random,
  // as AXI allows. A read opens once its delay has run out and no older read of its id is left.
  bit interleave = 1'b0;
  // in the interleave mode, each R beat comes from the read opened last
  bit newest_first = 1'b0;

  rd2d_scoreboard sb;

  ax_req_t writes[$];
  int unsigned w_beats = 0;
  b_rsp_t b_pending[$];
  ax_req_t reads[$];
  longint unsigned read_due[$];
  longint unsigned clocks = 0;
  bit b_busy = 1'b0;
  bit r_busy = 1'b0;
  bit r_open = 1'b0;
  b_rsp_t b_current;
  r_beat_t r_current;
  ax_req_t r_req;
  int unsigned r_beat = 0;
  bit [1:0] r_resp;
  int errors = 0;
  longint unsigned w_total = 0;

  // open reads of the interleave mode
  ax_req_t open_reads[$];
  int unsigned open_beats[$];
  bit [1:0] open_resps[$];
  int r_slot = 0;

  function new(string name, int die, virtual rd2d_axi_if vif);
    this.name = name;
    this.die  = die;
    this.vif  = vif;
  endfunction

  function void forget();
    writes.delete();
    w_beats = 0;
    b_pending.delete();
    reads.delete();
    read_due.delete();
    b_busy = 1'b0;
    r_busy = 1'b0;
    r_open = 1'b0;
    open_reads.delete();
    open_beats.delete();
    open_resps.delete();
  endfunction

  function bit idle();
    return writes.size() == 0 && b_pending.size() == 0 && reads.size() == 0 && !b_busy && !r_busy && !r_open &&
        open_reads.size() == 0;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 10) $error("%s: %s at %0t", name, text, $time);
  endfunction

  task run();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.rvalid  <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.bvalid <= 1'b0;
        vif.rvalid <= 1'b0;
        forget();
        continue;
      end
      step();
    end
  endtask

  function bit held(bit [ID_W-1:0] id);
    return hold_until.exists(int'(id)) && clocks < hold_until[int'(id)];
  endfunction

  // the oldest read of a random id among those waiting whose delay has run out, or -1
  function int pick_read();
    int candidates[$];
    bit [ID_W-1:0] seen[$];
    if (!reorder) return read_due[0] <= clocks && !held(reads[0].id) ? 0 : -1;
    foreach (reads[i]) begin
      bit older = 1'b0;
      foreach (seen[k]) if (seen[k] == reads[i].id) older = 1'b1;
      if (!older) begin
        if (read_due[i] <= clocks && !held(reads[i].id)) candidates.push_back(i);
        seen.push_back(reads[i].id);
      end
      if (seen.size() >= 8) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  function int pick_b();
    int candidates[$];
    bit [ID_W-1:0] seen[$];
    foreach (b_pending[i]) begin
      bit older = 1'b0;
      foreach (seen[k]) if (seen[k] == b_pending[i].id) older = 1'b1;
      if (!older) begin
        if (!held(b_pending[i].id)) candidates.push_back(i);
        seen.push_back(b_pending[i].id);
      end
      if (candidates.size() >= 8) break;
    end
    if (!reorder) return held(b_pending[0].id) ? -1 : 0;
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  function void open_due();
    bit [ID_W-1:0] blocked[$];
    foreach (open_reads[i]) blocked.push_back(open_reads[i].id);
    for (int i = 0; i < reads.size();) begin
      bit wait_id = 1'b0;
      foreach (blocked[k]) if (blocked[k] == reads[i].id) wait_id = 1'b1;
      blocked.push_back(reads[i].id);
      if (!wait_id && read_due[i] <= clocks && !held(reads[i].id)) begin
        open_reads.push_back(reads[i]);
        open_beats.push_back(0);
        open_resps.push_back(chance(error_pct * 10) ? RESP_SLVERR : RESP_OKAY);
        reads.delete(i);
        read_due.delete(i);
      end else i++;
    end
  endfunction

  function r_beat_t read_beat(ax_req_t req, int unsigned index, bit [1:0] resp);
    r_beat_t beat;
    beat.id   = req.id;
    beat.resp = resp;
    beat.last = index == req.len;
    beat.data = pattern_data(int'(req.addr[31:0]) + index * BEAT_BYTES + die);
    return beat;
  endfunction

  function void step();
    clocks++;
    if (vif.awvalid && vif.awready) writes.push_back(vif.aw);
    if (vif.wvalid && vif.wready) begin
      w_total++;
      if (writes.size() == 0) fail("W beat presented before its AW handshake");
      else begin
        bit expect_last = w_beats == writes[0].len;
        if (vif.w.last != expect_last)
          fail($sformatf(
               "W beat %0d of id %0h len %0d: expected WLAST %0b, seen %0b",
               w_beats,
               writes[0].id,
               writes[0].len,
               expect_last,
               vif.w.last
               ));
        if (vif.w.last || expect_last) begin
          b_rsp_t rsp;
          rsp.id   = writes[0].id;
          rsp.resp = chance(error_pct * 10) ? RESP_SLVERR : RESP_OKAY;
          b_pending.push_back(rsp);
          void'(writes.pop_front());
          w_beats = 0;
        end else w_beats++;
      end
    end
    if (vif.arvalid && vif.arready) begin
      int unsigned delay = read_delay_max > read_delay_min ? $urandom_range(read_delay_max, read_delay_min) :
          read_delay_min;
      reads.push_back(vif.ar);
      read_due.push_back(clocks + delay - 1);
    end
    if (b_busy && vif.bready) begin
      b_busy = 1'b0;
      sb.b_in(die, b_current);
    end
    if (r_busy && vif.rready) begin
      r_busy = 1'b0;
      sb.r_in(die, r_current);
      if (interleave) begin
        if (r_current.last) begin
          open_reads.delete(r_slot);
          open_beats.delete(r_slot);
          open_resps.delete(r_slot);
        end else open_beats[r_slot]++;
      end else if (r_beat == r_req.len) r_open = 1'b0;
      else r_beat++;
    end

    if (!b_busy && b_pending.size() > 0 && chance(valid_pct * 10)) begin
      int index = pick_b();
      if (index >= 0) begin
        b_current = b_pending[index];
        vif.b <= b_current;
        b_pending.delete(index);
        b_busy = 1'b1;
      end
    end
    if (interleave) open_due();
    else if (!r_open && reads.size() > 0) begin
      int index = pick_read();
      if (index >= 0) begin
        r_req = reads[index];
        reads.delete(index);
        read_due.delete(index);
        r_open = 1'b1;
        r_beat = 0;
        r_resp = chance(error_pct * 10) ? RESP_SLVERR : RESP_OKAY;
      end
    end
    if (interleave && open_reads.size() > 0 && !r_busy && chance(valid_pct * 10)) begin
      r_slot = newest_first ? open_reads.size() - 1 : $urandom % open_reads.size();
      r_current = read_beat(open_reads[r_slot], open_beats[r_slot], open_resps[r_slot]);
      vif.r <= r_current;
      r_busy = 1'b1;
    end
    if (r_open && !r_busy && chance(valid_pct * 10)) begin
      r_current = read_beat(r_req, r_beat, r_resp);
      vif.r <= r_current;
      r_busy = 1'b1;
    end

    vif.bvalid  <= b_busy;
    vif.rvalid  <= r_busy;
    vif.awready <= chance(ready_pct * 10);
    vif.wready  <= chance(ready_pct * 10);
    vif.arready <= chance(ready_pct * 10);
  endfunction
endclass

// one edge of the manager port, as the port monitor sampled it
typedef struct {
  logic rst_n;
  bit aw_fire;
  bit ar_fire;
  bit b_fire;
  bit r_fire;
  bit s_fire;
  logic awready;
  logic arready;
  logic tready;
  ax_req_t aw;
  ax_req_t ar;
  b_rsp_t b;
  r_beat_t r;
  s_beat_t t;
} edge_sample_t;

// every handshake at both AXI ports and the stream ports of one die, except
// the memory's own answers, which it reports itself
class rd2d_port_monitor;
  int die;
  virtual rd2d_axi_if s_axi;
  virtual rd2d_axi_if m_axi;
  virtual rd2d_axis_if s_axis;
  virtual rd2d_axis_if m_axis;
  rd2d_scoreboard sb;

  // manager-port edges kept for the error tests' order checks
  bit keep_edges = 1'b0;
  edge_sample_t edges[$];

  // Requests of each class at the subordinate port (0 for AW, 1 for AR), counted from its
  // handshakes: outstanding now and at most, and the fabric clocks in which one waited with
  // ready low, in all and with fewer than the limit outstanding, and the sum of the outstanding
  // count over the latter. The count of a clock is that before its edge's handshakes.
  longint unsigned clocks = 0;
  int unsigned outstanding[2] = '{0, 0};
  int unsigned outstanding_peak[2] = '{0, 0};
  longint unsigned waited[2] = '{0, 0};
  longint unsigned waited_below[2] = '{0, 0};
  longint unsigned waited_depth[2] = '{0, 0};

  function new(int die, virtual rd2d_axi_if s_axi, virtual rd2d_axi_if m_axi, virtual rd2d_axis_if s_axis,
               virtual rd2d_axis_if m_axis, rd2d_scoreboard sb);
    this.die = die;
    this.s_axi = s_axi;
    this.m_axi = m_axi;
    this.s_axis = s_axis;
    this.m_axis = m_axis;
    this.sb = sb;
  endfunction

  task run();
    forever begin
      @(posedge s_axi.clk);
      // the edge that samples the fabric reset resets both the port and the agents, so neither takes its handshake
      if (s_axi.rst_n !== 1'b1) begin
        outstanding = '{0, 0};
        continue;
      end
      count_requests();
      if (s_axi.awvalid === 1'b1 && s_axi.awready === 1'b1) sb.aw_in(die, s_axi.aw);
      if (s_axi.wvalid === 1'b1 && s_axi.wready === 1'b1) sb.w_in(die, s_axi.w);
      if (s_axi.arvalid === 1'b1 && s_axi.arready === 1'b1) sb.ar_in(die, s_axi.ar);
      if (s_axi.bvalid === 1'b1 && s_axi.bready === 1'b1) sb.b_out(die, s_axi.b);
      if (s_axi.rvalid === 1'b1 && s_axi.rready === 1'b1) sb.r_out(die, s_axi.r);
      if (m_axi.awvalid === 1'b1 && m_axi.awready === 1'b1) sb.aw_out(die, m_axi.aw);
      if (m_axi.wvalid === 1'b1 && m_axi.wready === 1'b1) sb.w_out(die, m_axi.w);
      if (m_axi.arvalid === 1'b1 && m_axi.arready === 1'b1) sb.ar_out(die, m_axi.ar);
      if (s_axis.tvalid === 1'b1 && s_axis.tready === 1'b1) sb.s_in(die, s_axis.t);
      if (m_axis.tvalid === 1'b1 && m_axis.tready === 1'b1) sb.s_out(die, m_axis.t);
      if (keep_edges) keep_edge();
    end
  endtask

  function void count_requests();
    clocks++;
    for (int c = 0; c < 2; c++) begin
      bit valid = c == 0 ? s_axi.awvalid === 1'b1 : s_axi.arvalid === 1'b1;
      bit ready = c == 0 ? s_axi.awready === 1'b1 : s_axi.arready === 1'b1;
      bit done = c == 0 ? s_axi.bvalid === 1'b1 && s_axi.bready === 1'b1 :
          s_axi.rvalid === 1'b1 && s_axi.rready === 1'b1 && s_axi.r.last === 1'b1;
      if (valid && !ready) begin
        waited[c]++;
        if (outstanding[c] < MAX_OUTSTANDING) begin
          waited_below[c]++;
          waited_depth[c] += outstanding[c];
        end
      end

      // a request taken at the edge of a completion counts before the completion, as the agents count it
      if (valid && ready) begin
        outstanding[c]++;
        if (outstanding[c] > outstanding_peak[c]) outstanding_peak[c] = outstanding[c];
      end
      if (done && outstanding[c] > 0) outstanding[c]--;
    end
  endfunction

  function void keep_edge();
    edge_sample_t sample;
    sample.rst_n = s_axi.rst_n;
    sample.aw_fire = s_axi.awvalid === 1'b1 && s_axi.awready === 1'b1;
    sample.ar_fire = s_axi.arvalid === 1'b1 && s_axi.arready === 1'b1;
    sample.b_fire = s_axi.bvalid === 1'b1 && s_axi.bready === 1'b1;
    sample.r_fire = s_axi.rvalid === 1'b1 && s_axi.rready === 1'b1;
    sample.s_fire = s_axis.tvalid === 1'b1 && s_axis.tready === 1'b1;
    sample.awready = s_axi.awready;
    sample.arready = s_axi.arready;
    sample.tready = s_axis.tready;
    sample.aw = s_axi.aw;
    sample.ar = s_axi.ar;
    sample.b = s_axi.b;
    sample.r = s_axi.r;
    sample.t = s_axis.t;
    edges.push_back(sample);
  endfunction
endclass
