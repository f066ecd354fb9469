// stream input across a link loss

// A status read that shows TS_ACTIVE may follow the previous read of the same die by a whole poll, and a read
// shows the link domain 16 sideband clocks plus 16 link clocks late. The checked window ends this much before
// the first read that shows the link up again, so that no beat taken after the true link-up is counted in it.
localparam int LOSS_POLL_SB_CLOCKS = 48;
localparam int LOSS_MIRROR_LINK_CLOCKS = 20;
// the fabric side sees a reset of its own link domain through a synchronizer
localparam int LOSS_GRACE_FAB_CLOCKS = 4;

typedef struct {
  logic [DATA_W-1:0] data;
  bit first;
  realtime at;
} loss_beat_t;

loss_beat_t loss_taken[$];
realtime loss_delivered[logic [DATA_W-1:0]];
bit loss_watch_on = 1'b0;

// every beat taken at die A's stream input and delivered at die B's stream output
task automatic watch_stream_loss();
  bit first = 1'b1;
  fork
    forever begin
      die_edges("fab", 0);
      if (env.src[0].vif.rst_n !== 1'b1) begin
        first = 1'b1;
        continue;
      end
      if (env.src[0].vif.tvalid === 1'b1 && env.src[0].vif.tready === 1'b1) begin
        if (loss_watch_on) loss_taken.push_back('{env.src[0].vif.t.data, first, $realtime});
        first = env.src[0].vif.t.last;
      end
    end
    forever begin
      die_edges("fab", 1);
      if (loss_watch_on && env.sink[1].vif.tvalid === 1'b1 && env.sink[1].vif.tready === 1'b1)
        loss_delivered[env.sink[1].vif.t.data] = $realtime;
    end
  join_none
endtask

// first status poll of die A that shows a state of the new training from link-layer init on
task automatic wait_link_layer_init(output realtime seen);
  forever begin
    logic [4:0] state;
    @(posedge sb_clk[0]);
    state = env.status[0][rd2d_reg_map::field[RF_STATUS_STATE]+:5];
    if (state == TS_LL_INIT || state == TS_MARKER || env.active[0]) break;
  end
  seen = $realtime;
endtask

// Two-beat packets offered at die A's stream input in every fabric clock, and at a packet boundary a link-domain
// reset of die A, or of die B (a restart of the partner). From die A's link loss until its link is up again no
// first beat of a packet may be taken, and nothing taken from the reset to the new link-up may cross.
task automatic test_stream_link_loss(int reset_die);
  rd2d_random_workload workload = new(0);
  realtime reset_at;
  realtime loss_at;
  realtime window_start;
  realtime window_end;
  realtime seen_up;
  int firsts = 0;
  int crossed = 0;
  int window_beats = 0;
  int early = 0;
  int early_crossed = 0;
  int late = 0;
  int late_crossed = 0;
  logic [31:0] value;

  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) for (int m = 0; m < MODULES; m++) env.mod_cfg[d][m].randomize_lanes();
  workload.min_beats = 2;
  workload.max_beats = 2;
  env.src[0].workload = workload;
  bring_up();
  watch_stream_loss();
  loss_watch_on = 1'b1;
  env.src[0].packets_left = 1000000;
  expect_within("stream traffic before the link loss", 20000);
  repeat (3000) @(posedge link_clk[0]);

  // packet boundary: a TLAST beat taken at die A
  do die_edges("fab", 0); while (!(env.src[0].vif.tvalid === 1'b1 && env.src[0].vif.tready === 1'b1 &&
                                    env.src[0].vif.t.last === 1'b1));
  die_edges("link", reset_die);
  env.sb.link_reset();
  forget_sequences();
  reset_at = $realtime;
  link_rst_n[reset_die] <= 1'b0;
  die_edges("sb", reset_die, 20);
  die_edges("link", reset_die);
  link_rst_n[reset_die] <= 1'b1;
  $display("%s: link-domain reset of die %s from %0t to %0t, link cycle %0d", test_name, dies[reset_die], reset_at,
           $realtime, env.link_cycle());

  // Die A's link loss is its own reset, or its link reset in the training that die B's fresh capabilities start,
  // which is under way by the time a status read shows link-layer init.
  if (reset_die == 0) begin
    window_start = reset_at + LOSS_GRACE_FAB_CLOCKS * fabric_period_ps(0);
    expect_within("die B to leave TS_ACTIVE after the link-domain reset of die A", 20000);
    env.wait_not_active(1);
  end else begin
    expect_within("die A to leave TS_ACTIVE after the link-domain reset of die B", 20000);
    env.wait_not_active(0);
    expect_within("die A in link-layer init of the training after die B's reset", 2 * LINKUP_LIMIT);
    wait_link_layer_init(window_start);
  end
  wait_link_up($sformatf("both dies back in TS_ACTIVE after the link-domain reset of die %s", dies[reset_die]));
  env.sb.link_up();
  seen_up = $realtime;
  window_end = seen_up - LOSS_POLL_SB_CLOCKS * real'(SB_PERIOD_PS[0]) - LOSS_MIRROR_LINK_CLOCKS * link_period_ps();
  $display("%s: die A link loss seen from %0t, link up seen at %0t, first beats checked from %0t to %0t", test_name,
           reset_die == 0 ? reset_at : window_start, seen_up, window_start, window_end);
  if (window_end <= window_start)
    fail($sformatf("%s: die A's link loss expected to leave a window to check before the link-up, seen none",
                   test_name));

  expect_within("stream traffic after the link-up", 20000);
  repeat (3000) @(posedge link_clk[0]);
  stop_traffic();
  drain(200000);
  repeat (200) @(posedge link_clk[0]);
  loss_watch_on = 1'b0;

  // Before the link loss: a prefix. From the loss to the link-up: nothing. After the link-up: everything. A beat
  // taken between the end of the window and the read that showed the link up may go either way.
  loss_at = reset_die == 0 ? reset_at : window_start;
  foreach (loss_taken[i]) begin
    bit delivered = loss_delivered.exists(loss_taken[i].data);
    if (loss_taken[i].at < loss_at) begin
      early++;
      if (delivered) early_crossed++;
    end else if (loss_taken[i].at <= window_end) begin
      window_beats++;
      if (delivered) crossed++;
      if (loss_taken[i].first && loss_taken[i].at >= window_start) begin
        if (firsts < 4)
          $display("%s: die A took the first beat of a packet at %0t, in its link loss", test_name, loss_taken[i].at);
        firsts++;
      end
    end else if (loss_taken[i].at > seen_up) begin
      late++;
      if (delivered) late_crossed++;
    end
  end
  $display("%s: die A stream input took %0d beats before its link loss (%0d delivered), %0d from the loss to the link-up (%0d delivered) and %0d after it (%0d delivered)",
           test_name, early, early_crossed, window_beats, crossed, late, late_crossed);
  $display("%s: die A took %0d first beats of packets in its link loss, requirement none", test_name, firsts);
  if (firsts != 0)
    fail($sformatf("%s: die A stream input expected to take no first beat of a packet from its link loss until the link is up, seen %0d",
                   test_name, firsts));
  if (crossed != 0)
    fail($sformatf("%s: beats taken at die A from its link loss to the new link-up expected never delivered, seen %0d of %0d",
                   test_name, crossed, window_beats));
  foreach (loss_taken[i])
    if (loss_taken[i].at < loss_at && !loss_delivered.exists(loss_taken[i].data)) begin
      for (int k = i + 1; k < loss_taken.size() && loss_taken[k].at < loss_at; k++)
        if (loss_delivered.exists(loss_taken[k].data)) begin
          fail($sformatf("%s: beats taken at die A before its link loss expected delivered as a prefix, seen one taken at %0t lost and one taken at %0t delivered",
                         test_name, loss_taken[i].at, loss_taken[k].at));
          break;
        end
      break;
    end
  if (late == 0 || late_crossed != late)
    fail($sformatf("%s: every beat taken at die A after the link-up expected delivered, seen %0d of %0d", test_name,
                   late_crossed, late));

  // die A keeps its counter only when it kept its link domain
  settle_drop_count();
  check_drop_count(1 - reset_die);
  read_reg(reset_die, RI_CNT_DROP, value);
  $display("%s: die %s REG_CNT_DROP %0d after its own reset", test_name, dies[reset_die], value);
endtask

task automatic run_link_loss_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "stream_link_loss": test_stream_link_loss(0);
    "stream_partner_restart": test_stream_link_loss(1);
    default: found = 1'b0;
  endcase
endtask
