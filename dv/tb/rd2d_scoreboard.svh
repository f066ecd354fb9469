class rd2d_scoreboard;
  rd2d_link_model model;
  int errors = 0;
  int error_prints = 0;

  // deliveries by sending die
  longint unsigned count[MC_COUNT][DIES];
  longint unsigned completions[MC_COUNT][DIES];
  longint unsigned lost[MC_COUNT][DIES];

  // latency of stream beats and write requests by sending die, in time units
  bit latency_on = 1'b0;
  realtime latency_max[DIES];
  realtime latency_min[DIES];
  int latency_samples[DIES];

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
  endfunction

  function void fail(string text);
    errors++;
    if (error_prints < 20) $error("scoreboard: %s at %0t", text, $time);
    error_prints++;
  endfunction

  // W beats and stream beats that the subordinate port drops after a link reset
  int unsigned burst_len[DIES][$];
  realtime burst_at[DIES][$];
  int unsigned burst_beat[DIES] = '{0, 0};
  bit packet_open[DIES] = '{1'b0, 1'b0};
  bit packet_drop[DIES] = '{1'b0, 1'b0};

  // fabric_die is a die whose fabric domain was reset with the link, or -1
  function void link_reset(int fabric_die = -1);
    model.link_reset();
    for (int d = 0; d < DIES; d++) packet_drop[d] = packet_open[d];
    if (fabric_die >= 0) begin
      packet_drop[fabric_die] = 1'b0;
      packet_open[fabric_die] = 1'b0;
      burst_len[fabric_die].delete();
      burst_at[fabric_die].delete();
      burst_beat[fabric_die] = 0;
    end
  endfunction

  // transfers entering the link at a port of die
  function void aw_in(int die, ax_req_t req);
    model.push(MC_AW, die, MODEL_W'(req));
    burst_len[die].push_back(req.len);
    burst_at[die].push_back($realtime);
  endfunction

  function void w_in(int die, w_beat_t beat);
    bit stale = burst_at[die].size() != 0 && burst_at[die][0] < model.reset_at;
    model.push(MC_W, die, MODEL_W'(beat), stale);
    if (burst_len[die].size() != 0 && burst_beat[die] == burst_len[die][0]) begin
      void'(burst_len[die].pop_front());
      void'(burst_at[die].pop_front());
      burst_beat[die] = 0;
    end else burst_beat[die]++;
  endfunction

  function void ar_in(int die, ax_req_t req);
    model.push(MC_AR, die, MODEL_W'(req));
  endfunction

  function void b_in(int die, b_rsp_t rsp, bit stale);
    model.push(MC_B, die, MODEL_W'(rsp), stale);
  endfunction

  function void r_in(int die, r_beat_t beat, bit stale);
    model.push(MC_R, die, MODEL_W'(beat), stale);
  endfunction

  function void s_in(int die, s_beat_t beat);
    model.push(MC_S, die, MODEL_W'(beat), packet_drop[die]);
    if (beat.last) packet_drop[die] = 1'b0;
    packet_open[die] = !beat.last;
  endfunction

  // a delivery at die of a transfer its partner accepted
  function void deliver(model_chan_e chan, int die, logic [MODEL_W-1:0] payload, bit completion, string text);
    int source = model.partner(die);
    int index = model.match(chan, source, payload);
    string route = source == 0 ? "A->B" : "B->A";

    if (index < 0 && model.cut[chan][source] && completion) begin
      completions[chan][source]++;
      return;
    end
    if (index < 0) begin
      if (model.q[chan][source].size() == 0)
        fail($sformatf("%s %s delivered with none outstanding: %s", route, chan.name(), text));
      else
        fail($sformatf(
             "%s %s %0d: expected %0h, seen %s",
             route,
             chan.name(),
             count[chan][source],
             model.q[chan][source][0].payload,
             text
             ));
      if (model.q[chan][source].size() != 0) void'(model.q[chan][source].pop_front());
      return;
    end
    for (int i = 0; i < index; i++) begin
      if (!model.old(model.q[chan][source][0]))
        fail($sformatf("%s %s: a transfer accepted after the link reset was skipped", route, chan.name()));
      void'(model.q[chan][source].pop_front());
      lost[chan][source]++;
    end
    if (!model.old(model.q[chan][source][0])) model.cut[chan][source] = 1'b0;
    if (latency_on && (chan == MC_S || chan == MC_AW)) latency(source, model.q[chan][source][0].at);
    void'(model.q[chan][source].pop_front());
    count[chan][source]++;
  endfunction

  function void latency(int source, realtime sent);
    realtime delta = $realtime - sent;
    if (delta > latency_max[source]) latency_max[source] = delta;
    if (delta < latency_min[source]) latency_min[source] = delta;
    latency_samples[source]++;
  endfunction

  function void aw_out(int die, ax_req_t req);
    deliver(MC_AW, die, MODEL_W'(req), 1'b0, $sformatf("id %0h addr %0h len %0d (%0h)", req.id, req.addr, req.len, req
            ));
  endfunction

  // zero-strobe beats close a burst the manager port had opened before a link reset
  function void w_out(int die, w_beat_t beat);
    deliver(MC_W, die, MODEL_W'(beat), beat.strb == '0 && beat.data == '0, $sformatf(
            "last %0b strb %0h data %0h...", beat.last, beat.strb, beat.data[63:0]));
  endfunction

  function void ar_out(int die, ax_req_t req);
    deliver(MC_AR, die, MODEL_W'(req), 1'b0, $sformatf("id %0h addr %0h len %0d", req.id, req.addr, req.len));
  endfunction

  function void b_out(int die, b_rsp_t rsp);
    deliver(MC_B, die, MODEL_W'(rsp), rsp.resp == RESP_SLVERR, $sformatf("id %0h resp %0d", rsp.id, rsp.resp));
  endfunction

  function void r_out(int die, r_beat_t beat);
    deliver(MC_R, die, MODEL_W'(beat), beat.resp == RESP_SLVERR && beat.data == '0, $sformatf(
            "id %0h resp %0d last %0b data %0h...", beat.id, beat.resp, beat.last, beat.data[63:0]));
  endfunction

  // an extra zero beat with TLAST closes a packet left open by a link reset
  function void s_out(int die, s_beat_t beat);
    deliver(MC_S, die, MODEL_W'(beat), beat.last && beat.data == '0, $sformatf(
            "dest %0h user %0h last %0b data %0h...", beat.dest, beat.user, beat.last, beat.data[63:0]));
  endfunction

  // payload beats carried from die source to its partner
  function longint unsigned payload_beats(int source);
    return count[MC_W][source] + count[MC_R][source] + count[MC_S][source];
  endfunction

  function void final_check();
    if (!model.empty()) fail($sformatf("transfers never delivered: %s", model.pending()));
  endfunction
endclass
