typedef struct {
  int tag;
  bit [ID_W-1:0] id;
  int unsigned len;
  int unsigned delivered;
  realtime at;
} sb_txn_t;

typedef struct {
  int tag;
  realtime at;
} sb_request_t;

// an entry of one stack waiting for its merge decision, publish cycle in ps
typedef struct {
  int stack;
  model_chan_e chan;
  int group;
  longint publish;
  string key;
} sb_merge_entry_t;

class rd2d_scoreboard;
  rd2d_link_model model;
  int errors = 0;
  int error_prints = 0;

  // deliveries, completions and losses by sending die
  longint unsigned count[MC_COUNT][DIES];
  longint unsigned completions[MC_COUNT][DIES];
  longint unsigned lost[MC_COUNT][DIES];

  // latency of stream beats and write requests by sending die, in time units
  bit latency_on = 1'b0;
  realtime latency_max[DIES];
  realtime latency_min[DIES];
  int latency_samples[DIES];

  // latency of every delivery by channel and sending die, in time units
  bit channel_latency_on = 1'b0;
  realtime channel_latency[MC_COUNT][DIES][$];
  realtime channel_sent[MC_COUNT][DIES][$];

  // subordinate port of each die, in issue order
  sb_txn_t writes[DIES][$];
  sb_txn_t reads[DIES][$];
  bit loss[DIES] = '{1'b0, 1'b0};
  int b_left[DIES] = '{0, 0};
  int r_left[DIES] = '{0, 0};
  bit b_started[DIES] = '{1'b0, 1'b0};
  bit r_started[DIES] = '{1'b0, 1'b0};

  // manager port of each die: requests it issued, by id, and W beats still owed
  sb_request_t aw_issued[DIES][int][$];
  sb_request_t ar_issued[DIES][int][$];
  // reads the memory is answering, by id, since it may interleave the beats of different ids
  sb_request_t read_serving[DIES][int];
  int read_beat[DIES][int];
  int unsigned w_owed[DIES][$];
  realtime w_owed_at[DIES][$];
  bit w_zero[DIES] = '{1'b0, 1'b0};

  // Answers to requests from before a link reset that the model no longer holds, either given
  // after the reset was noted or dropped when the requester started its completions. A die
  // keeps sending them until its own link layer resets, and the partner must discard them.
  bit orphans_open[DIES] = '{1'b0, 1'b0};
  logic [MODEL_W-1:0] orphans[MC_COUNT][DIES][$];

  // stream input and output of each die
  int packet_serial[DIES] = '{0, 0};
  int dest_seq[DIES][int];
  int dest_last[DIES][int];
  bit packet_open[DIES] = '{1'b0, 1'b0};
  bit packet_drop[DIES] = '{1'b0, 1'b0};
  bit input_cut[DIES] = '{1'b0, 1'b0};
  bit out_open[DIES] = '{1'b0, 1'b0};
  s_beat_t out_beat[DIES];
  int out_packet[DIES];
  realtime out_at[DIES];
  int closes[DIES] = '{0, 0};

  // deterministic release, by receiving die: phy[d] logs the flits into die d
  rd2d_phy_model phy[DIES];
  bit bonded = 1'b0;
  bit det_on = 1'b0;
  int det_offset[DIES];
  bit det_small[DIES];
  int det_period_ps = LINK_PERIOD_PS[3];
  int det_phase_ps = 0;
  real det_fab_ps[DIES];
  int det_scanned[DIES] = '{0, 0};
  int det_expected[DIES] = '{-1, -1};
  int det_expected1[DIES] = '{-1, -1};
  bit det_accepted[DIES][$];
  int det_round_base[DIES] = '{0, 0};
  longint unsigned det_late[DIES] = '{0, 0};
  longint unsigned det_late_stack[DIES][2] = '{'{0, 0}, '{0, 0}};
  longint unsigned det_checked[DIES] = '{0, 0};
  longint unsigned det_replayed[DIES] = '{0, 0};
  longint unsigned det_unresolved[DIES] = '{0, 0};
  longint det_loop_seen[DIES][2][$];
  real det_latency[DIES][$];
  real det_release[DIES][$];
  bit det_taken[DIES][longint];

  // merge holds of the bonded build, by receiving die: commit and publish cycles in ps on the
  // receiver's link clock, and the groups of the merge turn, counted from the start of the log
  int det_d[DIES] = '{-1, -1};
  longint det_commit_last[DIES][2] = '{'{-1, -1}, '{-1, -1}};
  longint det_publish_last[DIES][2][MC_COUNT];
  longint det_publish_before[DIES][2][MC_COUNT];
  int det_beat_slots[DIES][2][MC_COUNT];
  logic [SLOT_W-1:0] det_beat_key[DIES][2][MC_COUNT];
  bit det_beat_last[DIES][2][MC_COUNT];
  int det_group[DIES][2][MC_COUNT];
  int det_group_beats[DIES][2][MC_COUNT];
  longint det_group_end[DIES][2][MC_COUNT][int];
  sb_merge_entry_t det_merge_wait[DIES][$];
  longint unsigned det_held_stack[DIES][2] = '{'{0, 0}, '{0, 0}};
  longint unsigned det_entries[DIES] = '{0, 0};
  bit det_held[DIES][string];

  // data of beats that must never reach a fabric port, by sending die
  bit forbidden[DIES][logic [DATA_W-1:0]];
  longint unsigned forbidden_seen = 0;

  // W beats of bursts accepted at each subordinate port
  int unsigned burst_len[DIES][$];
  realtime burst_at[DIES][$];
  int unsigned burst_beat[DIES] = '{0, 0};

  function new(rd2d_link_model model);
    this.model = model;
    foreach (count[c, d]) begin
      count[c][d] = 0;
      completions[c][d] = 0;
      lost[c][d] = 0;
    end
    for (int d = 0; d < DIES; d++) begin
      latency_max[d] = 0;
      latency_min[d] = 1.0e12;
      latency_samples[d] = 0;
    end
    det_merge_restart();
  endfunction

  function void fail(string text);
    errors++;
    if (error_prints < 20) $error("scoreboard: %s at %0t", text, $time);
    error_prints++;
  endfunction

  function string route(int source);
    return source == 0 ? "A->B" : "B->A";
  endfunction

  // fabric_die is a die whose fabric domain was reset with the link, or -1;
  // its ports and agents start empty and complete nothing
  function void link_reset(int fabric_die = -1);
    model.link_reset();
    for (int d = 0; d < DIES; d++) begin
      loss[d] = d != fabric_die;
      packet_drop[d] = packet_open[d];
      input_cut[d] = packet_open[d];
      orphans_open[d] = 1'b1;
    end
    if (fabric_die >= 0) forget(fabric_die);
  endfunction

  // die reset its link layer: nothing it took before can cross any more
  function void close_orphans(int die);
    orphans_open[die] = 1'b0;
    orphans[MC_B][die].delete();
    orphans[MC_R][die].delete();
  endfunction

  function bit take_orphan(model_chan_e chan, int source, logic [MODEL_W-1:0] payload, logic [MODEL_W-1:0] mask);
    for (int i = 0; i < orphans[chan][source].size(); i++)
    if ((orphans[chan][source][i] & mask) === (payload & mask)) begin
      orphans[chan][source].delete(i);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Responses still queued towards die from before the link reset were
  // dropped with it. Remove them so that a newer response with the same ID and
  // code cannot be paired with one of them.
  function void drop_responses(int die);
    int source = model.partner(die);
    lost[MC_B][source] += drop_answers(MC_B, source);
    lost[MC_R][source] += drop_answers(MC_R, source);
  endfunction

  function int drop_answers(model_chan_e chan, int source);
    if (orphans_open[source])
      for (int i = 0; i < model.q[chan][source].size(); i++)
      if (model.q[chan][source][i].at < model.reset_at)
        orphans[chan][source].push_back(model.q[chan][source][i].payload);
    return model.drop_before_reset(chan, source);
  endfunction

  function void forget(int die);
    drop_responses(die);
    close_orphans(die);
    writes[die].delete();
    reads[die].delete();
    loss[die] = 1'b0;
    b_left[die] = 0;
    r_left[die] = 0;
    b_started[die] = 1'b0;
    r_started[die] = 1'b0;
    aw_issued[die].delete();
    ar_issued[die].delete();
    read_serving[die].delete();
    read_beat[die].delete();
    w_owed[die].delete();
    w_owed_at[die].delete();
    w_zero[die] = 1'b0;
    packet_open[die] = 1'b0;
    packet_drop[die] = 1'b0;
    input_cut[die] = 1'b0;
    out_open[die] = 1'b0;
    burst_len[die].delete();
    burst_at[die].delete();
    burst_beat[die] = 0;
  endfunction

  // Completions are given at the loss, long before the new link is up, so by
  // then every request from before the reset must be answered or completing.
  function void link_up();
    model.link_up();
    for (int d = 0; d < DIES; d++) begin
      drop_responses(d);
      close_orphans(d);
      if (!loss[d]) continue;
      loss[d] = 1'b0;
      for (int i = 0; i < writes[d].size(); i++)
        if (writes[d][i].at < model.reset_at && !b_started[d])
          fail($sformatf("die %s: write id %0h from before the link reset neither answered nor completed at link-up",
                         die_name(d), writes[d][i].id));
      for (int i = 0; i < reads[d].size(); i++)
        if (reads[d][i].at < model.reset_at && !r_started[d])
          fail($sformatf("die %s: read id %0h from before the link reset neither answered nor completed at link-up",
                         die_name(d), reads[d][i].id));
      for (int i = 0; i < w_owed_at[d].size(); i++)
        if (w_owed_at[d][i] < model.reset_at && !w_zero[d])
          fail($sformatf("die %s manager port: W beats of a write from before the link reset not completed at link-up",
                         die_name(d)));
      if (out_open[d] && out_at[d] < model.reset_at)
        fail($sformatf("die %s stream output: packet to TDEST %0h left open over the link reset", die_name(d),
                       out_beat[d].dest));
    end
  endfunction

  // REG_CNT_DROP of die after a link reset: every packet closed at its output
  // and at most one packet open at its input while the link was down
  function void drop_bounds(int die, output int low, output int high);
    low  = closes[die];
    high = closes[die] + (input_cut[die] ? 1 : 0);
  endfunction

  // transfers entering the link at a port of die
  function void aw_in(int die, ax_req_t req);
    int tag = model.push(MC_AW, die, MODEL_W'(req));
    if (b_left[die] != 0) fail($sformatf("die %s: AW id %0h accepted while link-reset completions were owed",
                                         die_name(die), req.id));
    writes[die].push_back('{tag, req.id, req.len, 0, $realtime});
    burst_len[die].push_back(req.len);
    burst_at[die].push_back($realtime);
  endfunction

  // beats owed for a write from before the link reset are taken and dropped
  function void w_in(int die, w_beat_t beat);
    bit stale = burst_at[die].size() != 0 && burst_at[die][0] < model.reset_at;
    void'(model.push(MC_W, die, MODEL_W'(beat), stale));
    if (burst_len[die].size() != 0 && burst_beat[die] == burst_len[die][0]) begin
      void'(burst_len[die].pop_front());
      void'(burst_at[die].pop_front());
      burst_beat[die] = 0;
    end else burst_beat[die]++;
  endfunction

  function void ar_in(int die, ax_req_t req);
    int tag = model.push(MC_AR, die, MODEL_W'(req));
    if (r_left[die] != 0) fail($sformatf("die %s: AR id %0h accepted while link-reset completions were owed",
                                         die_name(die), req.id));
    reads[die].push_back('{tag, req.id, req.len, 0, $realtime});
  endfunction

  // The manager port drops every answer to a request from before a link reset
  // that the memory gives after it, so such answers are not queued.
  function void b_in(int die, b_rsp_t rsp);
    sb_request_t request;
    if (!aw_issued[die].exists(rsp.id) || aw_issued[die][rsp.id].size() == 0) begin
      fail($sformatf("die %s memory: B id %0h with no write issued at the manager port", die_name(die), rsp.id));
      return;
    end
    request = aw_issued[die][rsp.id].pop_front();
    if (model.epoch(request.at) != model.resets) begin
      lost[MC_B][die]++;
      if (orphans_open[die]) orphans[MC_B][die].push_back(MODEL_W'(rsp));
    end else void'(model.push(MC_B, die, MODEL_W'(rsp), 1'b0, request.tag));
  endfunction

  function void r_in(int die, r_beat_t beat);
    int id = int'(beat.id);
    if (!read_serving[die].exists(id)) begin
      if (!ar_issued[die].exists(id) || ar_issued[die][id].size() == 0) begin
        fail($sformatf("die %s memory: R id %0h with no read issued at the manager port", die_name(die), beat.id));
        return;
      end
      read_serving[die][id] = ar_issued[die][id].pop_front();
      read_beat[die][id] = 0;
    end
    if (model.epoch(read_serving[die][id].at) != model.resets) begin
      lost[MC_R][die]++;
      if (orphans_open[die]) orphans[MC_R][die].push_back(MODEL_W'(beat));
    end else void'(model.push(MC_R, die, MODEL_W'(beat), 1'b0, read_serving[die][id].tag, read_beat[die][id]));
    read_beat[die][id]++;
    if (beat.last) begin
      read_serving[die].delete(id);
      read_beat[die].delete(id);
    end
  endfunction

  function void s_in(int die, s_beat_t beat);
    int seq;
    if (!dest_seq[die].exists(beat.dest)) dest_seq[die][beat.dest] = 0;
    seq = dest_seq[die][beat.dest]++;
    void'(model.push(MC_S, die, MODEL_W'(beat), packet_drop[die], -1, seq, packet_serial[die]));
    if (model.reset_at >= 0.0 && model.cut_end > $realtime && !beat.last) input_cut[die] = 1'b1;
    if (beat.last) begin
      packet_drop[die] = 1'b0;
      packet_serial[die]++;
    end
    packet_open[die] = !beat.last;
  endfunction

  // the entry a delivery at die matches, taking the lost ones before it
  function bit deliver(model_chan_e chan, int die, logic [MODEL_W-1:0] payload, output model_entry_t entry);
    int source = model.partner(die);
    int index = model.match(chan, source, payload);
    if (index < 0) return 1'b0;
    if (chan inside {MC_W, MC_R, MC_S} && forbidden[source].exists(payload[DATA_W-1:0])) begin
      forbidden_seen++;
      fail($sformatf("%s %s beat from an epoch that failed its check delivered", route(source), chan.name()));
    end
    lost[chan][source] += index;
    entry = model.take(chan, source, index);
    count[chan][source]++;
    if (latency_on && (chan == MC_S || chan == MC_AW)) latency(source, entry.at);
    if (channel_latency_on) begin
      channel_latency[chan][source].push_back($realtime - entry.at);
      channel_sent[chan][source].push_back(entry.at);
    end
    return 1'b1;
  endfunction

  function void unexpected(model_chan_e chan, int die, string text);
    int source = model.partner(die);
    if (model.q[chan][source].size() == 0)
      fail($sformatf("%s %s delivered with none outstanding: %s", route(source), chan.name(), text));
    else
      fail($sformatf(
           "%s %s %0d: expected %0h, seen %s",
           route(source),
           chan.name(),
           count[chan][source],
           model.q[chan][source][0].payload,
           text
           ));
  endfunction

  function void latency(int source, realtime sent);
    realtime delta = $realtime - sent;
    if (delta > latency_max[source]) latency_max[source] = delta;
    if (delta < latency_min[source]) latency_min[source] = delta;
    latency_samples[source]++;
  endfunction

  // Flits into die are accepted as the receiver would take them: a good crc
  // and the expected sequence number. Every accepted REPLAY flit is late, and
  // so is every flit while OFFSET is too small.
  function void det_scan(int die);
    if (bonded) begin
      det_scan_bonded(die);
      return;
    end
    while (det_scanned[die] < phy[die].launches.size()) begin
      flit_launch_t flit = phy[die].launches[det_scanned[die]++];
      int expected = flit.stack == 0 ? det_expected[die] : det_expected1[die];
      bit accepted = !flit.corrupt && (expected < 0 || flit.seq == expected);
      det_accepted[die].push_back(accepted);
      if (!accepted) continue;
      if (flit.stack == 0) det_expected[die] = (flit.seq + 1) % 256;
      else det_expected1[die] = (flit.seq + 1) % 256;
      if (flit.kind == KIND_REPLAY || det_small[die]) begin
        det_late[die]++;
        det_late_stack[die][flit.stack]++;
      end
    end
  endfunction

  // The lockstep drop can drop a good flit with the expected number, so in the bonded build the
  // taken copy is found from the receiver's acks. It is the last copy launched at least one loop
  // (copy to covering ack) before the first ack that covers its number, not the next one, because
  // a replay started by a forced IDLE drop resends numbers already taken.
  function longint det_first_cover(int die, int stack, int seq, longint launch);
    int source = model.partner(die);
    int low = 0;
    int high = phy[source].ack_log[stack].size();
    int first = -1;
    while (low < high) begin
      int middle = (low + high) / 2;
      ack_seen_t entry = phy[source].ack_log[stack][middle];
      if (det_edge(die, entry.at, entry.x32) <= launch) low = middle + 1;
      else high = middle;
    end
    for (int k = low - 1; k >= 0; k--) begin
      if (mod(phy[source].ack_log[stack][k].ack - seq, 256) >= 128) break;
      first = k;
    end
    if (first < 0)
      for (int k = low; k < phy[source].ack_log[stack].size(); k++)
        if (mod(phy[source].ack_log[stack][k].ack - seq, 256) < 128) begin
          first = k;
          break;
        end
    if (first < 0) return -1;
    return det_edge(die, phy[source].ack_log[stack][first].at, phy[source].ack_log[stack][first].x32);
  endfunction

  // A copy with no other copy of its stack and number from one window before its covering ack
  // up to that ack measures the loop, launch to covering ack. Returns -1 while the copy is not
  // yet covered, or when it is not alone.
  function longint det_loop_sample(int die, int index);
    flit_launch_t flit = phy[die].launches[index];
    int source = model.partner(die);
    longint launch = det_launch(source, flit);
    longint covered_at = det_first_cover(die, flit.stack, flit.seq, launch);
    longint window = longint'(DET_COPY_WINDOW) * det_period_ps;
    if (covered_at < 0 || launch >= covered_at) return -1;
    for (int j = index - 1; j >= 0; j--) begin
      flit_launch_t other = phy[die].launches[j];
      if (det_launch(source, other) < covered_at - window) break;
      if (other.stack == flit.stack && other.seq == flit.seq) return -1;
    end
    for (int j = index + 1; j < phy[die].launches.size(); j++) begin
      flit_launch_t other = phy[die].launches[j];
      if (det_launch(source, other) >= covered_at) break;
      if (other.stack == flit.stack && other.seq == flit.seq) return -1;
    end
    return covered_at - launch;
  endfunction

  function void det_loop_push(int die, int stack, longint sample);
    det_loop_seen[die][stack].push_back(sample);
    if (det_loop_seen[die][stack].size() > DET_LOOP_SAMPLES) void'(det_loop_seen[die][stack].pop_front());
  endfunction

  // Acks of a stack on a shared module go out every second slot, so the loop varies by a clock
  // and the least of the last few is used. The first copies of a stack after the log starts may
  // all be resent, as when the lockstep drop forces them, so the first samples are then taken
  // from later lone copies, a full set of them, because one sample may be the longer loop.
  function int det_copy_taken(int die, int index);
    flit_launch_t flit = phy[die].launches[index];
    int source = model.partner(die);
    longint launch = det_launch(source, flit);
    longint covered_at = det_first_cover(die, flit.stack, flit.seq, launch);
    longint sample;
    longint loop;
    if (covered_at < 0) return -1;
    if (launch >= covered_at) return 0;

    if (det_loop_seen[die][flit.stack].size() == 0) begin
      longint seed[$];
      for (int j = index; j < phy[die].launches.size() && seed.size() < DET_LOOP_SAMPLES; j++) begin
        if (phy[die].launches[j].stack != flit.stack) continue;
        sample = det_loop_sample(die, j);
        if (sample >= 0) seed.push_back(sample);
      end
      if (seed.size() < DET_LOOP_SAMPLES) return -1;
      foreach (seed[k]) det_loop_push(die, flit.stack, seed[k]);
    end else begin
      sample = det_loop_sample(die, index);
      if (sample >= 0) det_loop_push(die, flit.stack, sample);
    end
    loop = det_loop_seen[die][flit.stack][0];
    for (int k = 1; k < det_loop_seen[die][flit.stack].size(); k++)
      if (det_loop_seen[die][flit.stack][k] < loop) loop = det_loop_seen[die][flit.stack][k];

    if (launch > covered_at - loop) return 0;
    for (int j = index + 1; j < phy[die].launches.size(); j++) begin
      flit_launch_t later = phy[die].launches[j];
      if (det_launch(source, later) > covered_at - loop) break;
      if (later.stack == flit.stack && later.seq == flit.seq) return 0;
    end
    return 1;
  endfunction

  function void det_scan_bonded(int die);
    while (det_scanned[die] < phy[die].launches.size()) begin
      flit_launch_t flit = phy[die].launches[det_scanned[die]];
      int taken = det_copy_taken(die, det_scanned[die]);
      if (taken < 0) break;
      det_scanned[die]++;
      det_accepted[die].push_back(taken == 1);
      if (taken == 1 && (flit.kind == KIND_REPLAY || det_small[die])) begin
        det_late[die]++;
        det_late_stack[die][flit.stack]++;
      end
      if (taken == 1) det_unpack(die, flit);
    end
    det_merge_resolve(die);
  endfunction

  // groups and publish cycles start again, as the turns and receive buffers do at a link reset
  function void det_merge_restart();
    for (int d = 0; d < DIES; d++) begin
      for (int s = 0; s < 2; s++) begin
        det_commit_last[d][s] = -1;
        for (int c = 0; c < MC_COUNT; c++) begin
          det_publish_last[d][s][c] = -1;
          det_publish_before[d][s][c] = -1;
          det_beat_slots[d][s][c] = 0;
          det_beat_last[d][s][c] = 1'b0;
          det_group[d][s][c] = 0;
          det_group_beats[d][s][c] = 0;
          det_group_end[d][s][c].delete();
        end
      end
      det_merge_wait[d].delete();
    end
  endfunction

  function string det_key(model_chan_e chan, logic [SLOT_W-1:0] value);
    return $sformatf("%s %h", chan.name(), value);
  endfunction

  // Commit cycle of a taken copy. An on-time DATA flit commits OFFSET link clocks after its
  // launch, and a late one 3 after its arrival at D, but never before the link clock after
  // the flit taken ahead of it on its stack.
  function longint det_commit(int die, flit_launch_t flit);
    int source = model.partner(die);
    longint period = det_period_ps;
    longint skew = source == 0 ? det_phase_ps : -det_phase_ps;
    longint launch = det_launch(source, flit) + skew;
    longint commit;
    if (flit.kind == KIND_REPLAY || det_small[die]) begin
      if (det_d[die] < 0)
        fail($sformatf("%s late flit seq %0d taken with no D known to the scoreboard", route(source), flit.seq));
      commit = launch + (det_d[die] + 3) * period;
      if (det_commit_last[die][flit.stack] + period > commit) commit = det_commit_last[die][flit.stack] + period;
    end else begin
      commit = launch + det_offset[die] * period;
    end
    det_commit_last[die][flit.stack] = commit;
    return commit;
  endfunction

  // The entries of a taken copy, in slot order. A W, R or S beat is complete with its eighth
  // data slot, which may come in a later flit of its stack.
  function void det_unpack(int die, flit_launch_t flit);
    flit_hdr_t hdr = flit.content[HDR_W-1:0];
    longint commit = det_commit(die, flit);
    int stack = flit.stack;
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_W-1:0] slot = flit.content[HDR_W+SLOT_W*s+:SLOT_W];
      ax_slot_t request = slot;
      b_slot_t responses = slot;
      case (hdr.tags[s])
        TAG_AW: det_entry_published(die, stack, MC_AW, det_key(MC_AW, SLOT_W'(request.req)), 1'b1, commit);
        TAG_AR: det_entry_published(die, stack, MC_AR, det_key(MC_AR, SLOT_W'(request.req)), 1'b1, commit);
        TAG_B:
        for (int k = 0; k < int'(responses.count) && k < B_PER_SLOT; k++)
          det_entry_published(die, stack, MC_B, det_key(MC_B, SLOT_W'(responses.rsp[k])), 1'b1, commit);
        TAG_W_DATA, TAG_W_DATA_LAST: det_beat_slot(die, stack, MC_W, slot, hdr.tags[s] == TAG_W_DATA_LAST, commit);
        TAG_R_DATA, TAG_R_DATA_LAST: det_beat_slot(die, stack, MC_R, slot, hdr.tags[s] == TAG_R_DATA_LAST, commit);
        TAG_S_DATA, TAG_S_DATA_LAST: det_beat_slot(die, stack, MC_S, slot, hdr.tags[s] == TAG_S_DATA_LAST, commit);
        default: ;
      endcase
    end
  endfunction

  function void det_beat_slot(int die, int stack, model_chan_e chan, logic [SLOT_W-1:0] slot, bit last, longint commit);
    if (det_beat_slots[die][stack][chan] == 0) begin
      det_beat_key[die][stack][chan]  = slot;
      det_beat_last[die][stack][chan] = 1'b0;
    end
    det_beat_last[die][stack][chan] |= last;
    if (++det_beat_slots[die][stack][chan] < BEAT_SLOTS) return;
    det_beat_slots[die][stack][chan] = 0;
    det_entry_published(die, stack, chan, det_key(chan, det_beat_key[die][stack][chan]),
                        det_beat_last[die][stack][chan], commit);
  endfunction

  // AW, AR and B are published one entry per link clock behind the commit pointer, and W, R
  // and S two. A group of AW, AR or B is one entry, and one of W, R or S ends after two beats
  // or a LAST beat.
  function void det_entry_published(int die, int stack, model_chan_e chan, string key, bit last, longint commit);
    longint publish = commit;
    int group = det_group[die][stack][chan];
    if (chan inside {MC_AW, MC_AR, MC_B}) begin
      if (det_publish_last[die][stack][chan] + det_period_ps > publish)
        publish = det_publish_last[die][stack][chan] + det_period_ps;
      last = 1'b1;
    end else if (det_publish_before[die][stack][chan] + det_period_ps > publish) begin
      publish = det_publish_before[die][stack][chan] + det_period_ps;
    end
    det_publish_before[die][stack][chan] = det_publish_last[die][stack][chan];
    det_publish_last[die][stack][chan]   = publish;
    det_merge_wait[die].push_back('{stack, chan, group, publish, key});
    det_entries[die]++;
    if (last || ++det_group_beats[die][stack][chan] == 2) begin
      det_group_end[die][stack][chan][group] = publish;
      det_group[die][stack][chan]++;
      det_group_beats[die][stack][chan] = 0;
    end
  endfunction

  // An entry is held when the group ahead of it in merge order, which is on the other stack,
  // ends with an entry published in a later link clock. Group 0 of stack 0 has none ahead.
  function void det_merge_resolve(int die);
    sb_merge_entry_t waiting[$];
    for (int i = 0; i < det_merge_wait[die].size(); i++) begin
      sb_merge_entry_t entry = det_merge_wait[die][i];
      int other = 1 - entry.stack;
      int ahead = entry.stack == 1 ? entry.group : entry.group - 1;
      bit held;
      if (ahead < 0) begin
        held = 1'b0;
      end else if (det_group_end[die][other][entry.chan].exists(ahead)) begin
        held = det_group_end[die][other][entry.chan][ahead] - entry.publish > det_period_ps / 2;
      end else begin
        waiting.push_back(entry);
        continue;
      end
      det_held[die][entry.key] = held;
      if (held) det_held_stack[die][entry.stack]++;
    end
    det_merge_wait[die] = waiting;
  endfunction

  // 1 when the merge held the entry, 0 when not, -1 while undecided or unknown
  function int det_held_of(int die, model_chan_e chan, logic [SLOT_W-1:0] value);
    string key = det_key(chan, value);
    det_scan(die);
    if (!det_held[die].exists(key)) return -1;
    return det_held[die][key];
  endfunction

  // entries whose merge decision waits on the other stack
  function int det_held_pending(int die);
    return det_merge_wait[die].size();
  endfunction

  // logged flits that the bonded scan has not yet resolved
  function int det_unscanned(int die);
    return phy[die].launches.size() - det_scanned[die];
  endfunction

  // sequence numbers expected by both stacks, after a link reset
  function void det_forget();
    for (int d = 0; d < DIES; d++) begin
      det_expected[d]  = -1;
      det_expected1[d] = -1;
    end
  endfunction

  // the link edge of the sending die on which a flit logged at time at drove its first word
  function longint det_launch(int die, flit_launch_t flit);
    return det_edge(die, flit.at, flit.x32);
  endfunction

  function longint det_edge(int die, realtime at, bit x32);
    longint period = det_period_ps;
    longint sample = longint'(at) - (x32 ? 2 : 1) * period;
    longint phase = (sample - (die == 0 ? 0 : det_phase_ps)) % period;
    if (phase <= 0) phase += period;
    return sample - phase;
  endfunction

  // Position of an AW, AR or B entry among the entries of its channel in one
  // logged flit, or -1 when the flit does not carry it. An entry matched once
  // is not matched again, so equal responses in one B slot take their turns.
  function int det_entry(int die, int index, string what, logic [SLOT_W-1:0] key);
    flit_hdr_t hdr = phy[die].launches[index].content[HDR_W-1:0];
    slot_tag_e tag = what == "AW" ? TAG_AW : what == "AR" ? TAG_AR : TAG_B;
    int position = 0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_W-1:0] slot = phy[die].launches[index].content[HDR_W+SLOT_W*s+:SLOT_W];
      ax_slot_t request = slot;
      b_slot_t responses = slot;
      if (what == "stream" || what == "R") begin
        if (slot == key[SLOT_W-1:0] && (what == "R" ? hdr.tags[s] inside {TAG_R_DATA, TAG_R_DATA_LAST} :
                                        hdr.tags[s] inside {TAG_S_DATA, TAG_S_DATA_LAST}))
          return 0;
        continue;
      end
      if (hdr.tags[s] != tag) continue;
      if (tag == TAG_B) begin
        for (int k = 0; k < int'(responses.count) && k < B_PER_SLOT; k++) begin
          if (responses.rsp[k] != key[$bits(b_rsp_t)-1:0] || det_taken[die].exists(longint'(index) * 64 + k)) continue;
          det_taken[die][longint'(index) * 64 + k] = 1'b1;
          return k;
        end
        return -1;
      end
      if (request.req == key[AX_REQ_W-1:0] && !det_taken[die].exists(longint'(index) * 64 + position)) begin
        det_taken[die][longint'(index) * 64 + position] = 1'b1;
        return position;
      end
      position++;
    end
    return -1;
  endfunction

  // A transfer handshaken at sent into an empty send queue travels in the first
  // DATA flit launched at least 5 link clocks later (7 at x32). That flit is
  // committed OFFSET link clocks after its launch, counted on the receiver's
  // aligned multiframe, and reaches the fabric 1 link clock plus 2 + p fabric
  // clocks later (0 < p <= 1), plus one fabric clock for a metastable sample.
  // The AW, AR and B crossings publish one entry per link clock, so entry k of
  // its channel in the flit is visible k link clocks after the commit cycle.
  //
  // In the bonded build the entry may travel on either stack, so the first such flit of each
  // stack is a candidate, and the one that holds the entry (matched by its first data slot
  // for a beat) is taken.
  function void det_check(int die, realtime sent, string what, logic [SLOT_W-1:0] key = '0);
    int source = model.partner(die);
    longint period = det_period_ps;
    longint skew = source == 0 ? det_phase_ps : -det_phase_ps;
    real fab = det_fab_ps[die];
    int position = 0;
    bit candidate[2] = '{1'b0, 1'b0};
    if (!det_on) return;
    det_scan(die);
    det_latency[source].push_back(($realtime - sent) / fab);
    for (int i = det_round_base[die]; i < phy[die].launches.size(); i++) begin
      flit_launch_t flit = phy[die].launches[i];
      longint launch;
      real commit, early, late;
      if (flit.kind != KIND_DATA) continue;
      launch = det_launch(source, flit);
      if (launch < longint'(sent) + (flit.x32 ? 7 : 5) * period) continue;
      if (bonded) begin
        if (candidate[flit.stack]) continue;
        candidate[flit.stack] = 1'b1;
        position = det_entry(die, i, what, key);
        if (position < 0) begin
          if (candidate[0] && candidate[1]) break;
          continue;
        end
      end
      if (bonded && i >= det_accepted[die].size()) begin
        int taken = det_copy_taken(die, i);
        if (taken < 0) begin
          det_unresolved[source]++;
          det_release[source].push_back(-1.0);
          return;
        end
        if (taken == 0) begin
          det_replayed[source]++;
          det_release[source].push_back(-1.0);
          return;
        end
      end else if (!det_accepted[die][i]) begin
        det_replayed[source]++;
        det_release[source].push_back(-1.0);
        return;
      end
      if (!bonded && (what == "AW" || what == "AR" || what == "B")) begin
        position = det_entry(die, i, what, key);
        if (position < 0) begin
          fail($sformatf("%s %s: handshaken at %0t, expected in DATA flit seq %0d launched at %0d ps, not found there",
                         route(source), what, sent, flit.seq, launch));
          return;
        end
      end
      commit = real'(launch + skew + (det_offset[die] + position) * period);
      early = commit + real'(period) + 2.00 * fab - 1.0;
      late = commit + real'(period) + 4.00 * fab + 1.0;
      det_checked[source]++;
      det_release[source].push_back(($realtime - commit - real'(period)) / fab);
      if (det_small[die]) return;
      if ($realtime < early || $realtime > late)
        fail($sformatf("%s %s: delivered %.2f fabric clocks after the commit cycle plus %0d link clocks, expected 2.00 to 4.00 (flit seq %0d launched at %0d ps, entry %0d of its channel, OFFSET %0d)",
                       route(source), what, ($realtime - commit - real'(period)) / fab, position + 1, flit.seq,
                       launch, position, det_offset[die]));
      return;
    end
    if (bonded && (candidate[0] || candidate[1]))
      fail($sformatf("%s %s: handshaken at %0t, expected in the first DATA flit of either stack, found in neither",
                     route(source), what, sent));
    else fail($sformatf("%s %s: no DATA flit launched for a transfer handshaken at %0t", route(source), what, sent));
  endfunction

  // manager port
  function void aw_out(int die, ax_req_t req);
    model_entry_t entry;
    if (!deliver(MC_AW, die, MODEL_W'(req), entry)) begin
      unexpected(MC_AW, die, $sformatf("id %0h addr %0h len %0d", req.id, req.addr, req.len));
      return;
    end
    aw_issued[die][req.id].push_back('{entry.tag, entry.at});
    det_check(die, entry.at, "AW", req);
    w_owed[die].push_back(req.len + 1);
    w_owed_at[die].push_back(entry.at);
  endfunction

  // After a link loss the bursts the port owes are finished with beats of
  // WSTRB and WDATA zero, and nothing else is presented until they are done.
  function void w_out(int die, w_beat_t beat);
    model_entry_t entry;
    string text = $sformatf("last %0b strb %0h data %0h...", beat.last, beat.strb, beat.data[63:0]);
    bit zero = beat.strb == '0 && beat.data == '0;
    if (w_owed[die].size() == 0) begin
      fail($sformatf("die %s manager port: W beat with no burst owed: %s", die_name(die), text));
      return;
    end
    if (zero && (w_zero[die] || loss[die])) begin
      w_zero[die] = 1'b1;
      completions[MC_W][model.partner(die)]++;
    end else if (w_zero[die]) begin
      fail($sformatf("die %s manager port: data beat while zero beats were owed: %s", die_name(die), text));
    end else if (!deliver(MC_W, die, MODEL_W'(beat), entry)) begin
      unexpected(MC_W, die, text);
    end
    if (--w_owed[die][0] == 0) begin
      void'(w_owed[die].pop_front());
      void'(w_owed_at[die].pop_front());
      if (w_owed[die].size() == 0) w_zero[die] = 1'b0;
    end
  endfunction

  function void ar_out(int die, ax_req_t req);
    model_entry_t entry;
    if (!deliver(MC_AR, die, MODEL_W'(req), entry)) begin
      unexpected(MC_AR, die, $sformatf("id %0h addr %0h len %0d", req.id, req.addr, req.len));
      return;
    end
    ar_issued[die][req.id].push_back('{entry.tag, entry.at});
    det_check(die, entry.at, "AR", req);
  endfunction

  // subordinate port
  function int oldest(sb_txn_t list[$], bit [ID_W-1:0] id);
    foreach (list[i]) if (list[i].id == id) return i;
    return -1;
  endfunction

  function void b_out(int die, b_rsp_t rsp);
    model_entry_t entry;
    string text = $sformatf("id %0h resp %0d", rsp.id, rsp.resp);
    int index;

    if (b_left[die] == 0 && deliver(MC_B, die, MODEL_W'(rsp), entry)) begin
      index = oldest(writes[die], rsp.id);
      if (index < 0 || writes[die][index].tag != entry.tag)
        fail($sformatf("die %s: B id %0h answers write %0d, expected the oldest write of that id (%0d)", die_name(die),
                       rsp.id, entry.tag, index < 0 ? -1 : writes[die][index].tag));
      if (index >= 0) writes[die].delete(index);
      det_check(die, entry.at, "B", AX_REQ_W'(rsp));
      return;
    end

    // completions, every outstanding write in issue order
    if (rsp.resp != RESP_SLVERR || writes[die].size() == 0 || !(loss[die] || b_left[die] != 0)) begin
      unexpected(MC_B, die, text);
      return;
    end
    if (b_left[die] == 0) begin
      b_left[die] = writes[die].size();
      b_started[die] = 1'b1;
      lost[MC_B][model.partner(die)] += drop_answers(MC_B, model.partner(die));
    end
    if (rsp.id != writes[die][0].id)
      fail($sformatf("die %s: link-reset completion B id %0h, expected id %0h of the oldest outstanding write",
                     die_name(die), rsp.id, writes[die][0].id));
    void'(writes[die].pop_front());
    b_left[die]--;
    completions[MC_B][model.partner(die)]++;
  endfunction

  function void r_out(int die, r_beat_t beat);
    model_entry_t entry;
    string text = $sformatf("id %0h resp %0d last %0b data %0h...", beat.id, beat.resp, beat.last, beat.data[63:0]);
    int index;

    if (r_left[die] == 0 && deliver(MC_R, die, MODEL_W'(beat), entry)) begin
      index = oldest(reads[die], beat.id);
      if (index < 0 || reads[die][index].tag != entry.tag || reads[die][index].delivered != entry.seq)
        fail($sformatf("die %s: R id %0h is beat %0d of read %0d, expected beat %0d of the oldest read of that id (%0d)",
                       die_name(die), beat.id, entry.seq, entry.tag, index < 0 ? -1 : reads[die][index].delivered,
                       index < 0 ? -1 : reads[die][index].tag));
      if (index >= 0 && ++reads[die][index].delivered > reads[die][index].len) reads[die].delete(index);
      if (entry.seq == 0) det_check(die, entry.at, "R", beat.data[SLOT_W-1:0]);
      return;
    end

    // completions, the undelivered beats of every outstanding read in issue order
    if (beat.resp != RESP_SLVERR || beat.data != '0 || reads[die].size() == 0 || !(loss[die] || r_left[die] != 0)) begin
      unexpected(MC_R, die, text);
      return;
    end
    if (r_left[die] == 0) begin
      r_left[die] = reads[die].size();
      r_started[die] = 1'b1;
      lost[MC_R][model.partner(die)] += drop_answers(MC_R, model.partner(die));
    end
    if (beat.id != reads[die][0].id || beat.last != (reads[die][0].delivered == reads[die][0].len))
      fail($sformatf(
           "die %s: link-reset completion R id %0h last %0b, expected id %0h beat %0d of len %0d of the oldest read",
           die_name(die),
           beat.id,
           beat.last,
           reads[die][0].id,
           reads[die][0].delivered,
           reads[die][0].len
           ));
    completions[MC_R][model.partner(die)]++;
    if (++reads[die][0].delivered > reads[die][0].len) begin
      void'(reads[die].pop_front());
      r_left[die]--;
    end
  endfunction

  // stream output, closing a packet left open by a link loss with one zero beat
  function void s_out(int die, s_beat_t beat);
    model_entry_t entry;
    int source = model.partner(die);
    string text = $sformatf("dest %0h user %0h last %0b data %0h...", beat.dest, beat.user, beat.last, beat.data[63:0]);

    if (deliver(MC_S, die, MODEL_W'(beat), entry)) begin
      if (out_open[die] && entry.packet != out_packet[die])
        fail($sformatf("%s stream: packet to TDEST %0h left open before a beat of the next packet: %s", route(source),
                       out_beat[die].dest, text));
      if (dest_last[die].exists(beat.dest) && entry.seq <= dest_last[die][beat.dest])
        fail($sformatf("%s stream: TDEST %0h beat %0d delivered after beat %0d", route(source), beat.dest, entry.seq,
                       dest_last[die][beat.dest]));
      dest_last[die][beat.dest] = entry.seq;
      out_open[die] = !beat.last;
      out_beat[die] = beat;
      out_packet[die] = entry.packet;
      out_at[die] = entry.at;
      det_check(die, entry.at, "stream", beat.data[SLOT_W-1:0]);
      return;
    end

    if (loss[die] && out_open[die] && beat.last && beat.data == '0) begin
      if (beat.dest != out_beat[die].dest || beat.user != out_beat[die].user)
        fail($sformatf("%s stream: closing beat expected dest %0h user %0h, seen %s", route(source),
                       out_beat[die].dest, out_beat[die].user, text));
      out_open[die] = 1'b0;
      closes[die]++;
      completions[MC_S][source]++;
      return;
    end
    unexpected(MC_S, die, text);
  endfunction

  // payload beats carried from die source to its partner
  function longint unsigned payload_beats(int source);
    return count[MC_W][source] + count[MC_R][source] + count[MC_S][source];
  endfunction

  function void final_check();
    if (!model.empty()) fail($sformatf("transfers never delivered: %s", model.pending()));
    for (int d = 0; d < DIES; d++) begin
      if (model.resets != 0 && (writes[d].size() != 0 || reads[d].size() != 0))
        fail($sformatf("die %s: %0d writes and %0d reads never answered", die_name(d), writes[d].size(),
                       reads[d].size()));
      if (w_owed[d].size() != 0)
        fail($sformatf("die %s manager port: %0d bursts with W beats still owed", die_name(d), w_owed[d].size()));
      if (out_open[d])
        fail($sformatf("die %s stream output: packet to TDEST %0h never closed", die_name(d), out_beat[d].dest));
    end
  endfunction
endclass
