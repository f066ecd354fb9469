module tb_flit_rx_release_crypto;
  import rd2d_pkg::*;

  localparam int unsigned CHECK_CYCLES = 3;
  localparam int unsigned SHORTEST_WAIT = 3;
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned EPOCH_LONGEST = 8;
  localparam int unsigned EPOCH_IDLE_END = 24;
  localparam int unsigned LONG_CHECK = 700;

  typedef logic [NUM_CH-1:0][RXB_PTR_W-1:0] ptr_vec_t;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // dut ports
  logic i_rst_n;
  logic i_clear;
  logic i_rx_enable;
  logic i_lat_det;
  logic [OFFSET_W-1:0] i_offset;
  logic [MF_W-1:0] i_latency;
  logic i_marker_seen;
  logic i_accept;
  logic i_replay;
  ptr_vec_t i_end_wp;
  logic i_written;
  logic [SEQ_W-1:0] i_checked_seq;
  ptr_vec_t o_commit;
  logic o_offset_small;
  logic o_ev_late;

  rd2d_flit_rx_release #(
      .CRYPTO(1)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_rx_enable   (i_rx_enable),
      .i_lat_det     (i_lat_det),
      .i_offset      (i_offset),
      .i_latency     (i_latency),
      .i_marker_seen (i_marker_seen),
      .i_accept      (i_accept),
      .i_replay      (i_replay),
      .i_end_wp      (i_end_wp),
      .i_crypt_on    (1'b1),
      .i_written     (i_written),
      .i_checked_seq (i_checked_seq),
      .o_commit      (o_commit),
      .o_offset_small(o_offset_small),
      .o_ev_late     (o_ev_late)
  );

  // Reference model in clock edges. A flit commits at the last of its commit cycle
  // (deterministic mode), its write, its check and the edge after the commit before it.
  typedef struct {
    longint   on_time;
    bit       late;
    longint   written;
    longint   checked;
    ptr_vec_t end_wp;
  } flit_rec_t;

  typedef struct {
    longint at;
    longint count;
  } check_t;

  flit_rec_t held[$];
  check_t check_q[$];
  longint write_q[$];
  ptr_vec_t end_q[$];
  longint edge_count = 0;
  longint accepted = 0;
  longint written = 0;
  longint committed = 0;
  longint checked = 0;
  longint last_commit = -1000;
  longint last_accept = 0;
  ptr_vec_t expect_commit = '0;
  ptr_vec_t next_wp = '0;
  bit expect_late = 1'b0;
  int unsigned plain_delay;
  int unsigned epoch_left = 1;
  int unsigned epoch_count = 0;
  int unsigned long_wait = 0;
  int unsigned accept_pct = 0;
  int unsigned replay_pct = 0;
  int unsigned errors = 0;
  int unsigned late_expected = 0;
  int unsigned late_seen = 0;
  int unsigned on_time_seen = 0;
  int unsigned max_held = 0;
  int unsigned held_at_clear = 0;
  int unsigned by_check = 0;
  int unsigned by_write = 0;
  int unsigned by_order = 0;

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic void reset_model();
    held.delete();
    check_q.delete();
    write_q.delete();
    end_q.delete();
    accepted = 0;
    written = 0;
    committed = 0;
    checked = 0;
    last_commit = -1000;
    expect_commit = '0;
    next_wp = '0;
    epoch_left = 1;
    epoch_count = 0;
  endfunction

  // the check of an epoch comes after a random wait, never ahead of the one before it
  function automatic void end_epoch();
    check_t c;
    longint wait_cycles;
    case ($urandom_range(
        9
    ))
      0: wait_cycles = longint'($urandom_range(200, 100));
      1, 2, 3: wait_cycles = 0;
      default: wait_cycles = longint'($urandom_range(plain_delay + 12, 0));
    endcase
    if (long_wait != 0) begin
      wait_cycles = long_wait;
      long_wait   = 0;
    end
    c.at = edge_count + wait_cycles;
    if (check_q.size() != 0) c.at = max2(c.at, check_q[check_q.size()-1].at);
    c.count = accepted;
    check_q.push_back(c);
    epoch_count = 0;
    epoch_left  = $urandom_range(EPOCH_LONGEST, 1);
  endfunction

  always @(posedge i_clk) begin
    edge_count++;
    expect_late = 1'b0;
    if (!i_rst_n || i_clear) begin
      if (held.size() > held_at_clear && i_clear) held_at_clear = held.size();
      reset_model();
    end else begin
      // check pointer seen at this edge
      for (longint n = checked; n < longint'(committed) + held.size(); n++) begin
        if (SEQ_W'(n) == i_checked_seq) break;
        held[n-committed].checked = edge_count;
        checked = n + 1;
      end

      if (i_written) begin
        held[written-committed].written = edge_count;
        written++;
      end

      if (i_accept) begin
        flit_rec_t rec;
        int wait_cycles;
        wait_cycles = int'(i_offset) - int'(i_latency) - int'(CHECK_CYCLES);
        rec.late = !i_lat_det || i_replay || wait_cycles < int'(SHORTEST_WAIT);
        rec.on_time = rec.late ? 0 : edge_count + wait_cycles;
        rec.written = -1;
        rec.checked = -1;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          next_wp[ch] = next_wp[ch] + RXB_PTR_W'($urandom_range(2));
        end
        rec.end_wp = next_wp;
        held.push_back(rec);
        write_q.push_back(edge_count + plain_delay);
        end_q.push_back(next_wp);
        accepted++;
        last_accept = edge_count;
        epoch_count++;
        epoch_left--;
        if (epoch_left == 0) end_epoch();
      end else if (epoch_count != 0 && edge_count - last_accept > EPOCH_IDLE_END) begin
        end_epoch();
      end

      // commit of the oldest flit
      if (held.size() != 0 && held[0].written >= 0 && held[0].checked >= 0) begin
        longint due;
        due = max2(max2(held[0].on_time, held[0].written), max2(held[0].checked, last_commit + 1));
        if (due < edge_count) begin
          $error("edge %0d: flit %0d due at edge %0d was not modelled in time", edge_count,
                 committed, due);
          errors++;
        end
        if (due <= edge_count) begin
          if (due > held[0].on_time) begin
            if (due == held[0].checked && due > held[0].written && due > last_commit + 1)
              by_check++;
            if (due == held[0].written && due > held[0].checked && due > last_commit + 1)
              by_write++;
            if (due == last_commit + 1 && due > held[0].checked && due > held[0].written)
              by_order++;
          end
          expect_late = i_lat_det && (held[0].late || due != held[0].on_time);
          if (expect_late) late_expected++;
          else if (i_lat_det) on_time_seen++;
          expect_commit = held[0].end_wp;
          last_commit   = edge_count;
          committed++;
          void'(held.pop_front());
        end
      end
      if (held.size() > max_held) max_held = held.size();
    end
  end

  // outputs are checked between edges
  always @(negedge i_clk) begin
    if (i_rst_n) begin
      if (o_commit !== expect_commit) begin
        $error("edge %0d: commit %h, expected %h", edge_count, o_commit, expect_commit);
        errors++;
      end
      if (o_ev_late !== expect_late) begin
        $error("edge %0d: late event %b, expected %b", edge_count, o_ev_late, expect_late);
        errors++;
      end
      if (o_ev_late === 1'b1) late_seen++;
    end
  end

  // stimulus for the next edge, driven between edges
  always @(negedge i_clk) begin
    i_accept  = 1'b0;
    i_replay  = 1'b0;
    i_written = 1'b0;
    if (i_rst_n && !i_clear) begin
      while (check_q.size() != 0 && check_q[0].at <= edge_count) begin
        i_checked_seq = SEQ_W'(check_q[0].count);
        void'(check_q.pop_front());
      end
      if (write_q.size() != 0 && write_q[0] == edge_count + 1) begin
        i_written = 1'b1;
        i_end_wp  = end_q.pop_front();
        void'(write_q.pop_front());
      end
      if (i_rx_enable && $urandom_range(99) < accept_pct) begin
        i_accept = 1'b1;
        i_replay = $urandom_range(99) < replay_pct;
      end
    end else begin
      i_checked_seq = '0;
    end
  end

  task automatic traffic(int cycles, int accept_in, int replay_in);
    accept_pct = accept_in;
    replay_pct = replay_in;
    repeat (cycles) @(negedge i_clk);
    accept_pct = 0;
  endtask

  // settings change only at a retrain, which outlasts every flit in the window
  task automatic retrain(bit lat_det, int offset, int latency);
    accept_pct = 0;
    @(negedge i_clk);
    i_rx_enable = 1'b0;
    i_lat_det = lat_det;
    i_offset = OFFSET_W'(offset);
    repeat (QUEUE_DEPTH + 1000) @(negedge i_clk);
    i_rx_enable = 1'b1;
    i_latency = MF_W'(latency);
    i_marker_seen = 1'b1;
    @(negedge i_clk);
    i_marker_seen = 1'b0;
    repeat (4) @(negedge i_clk);
  endtask

  int unsigned max_held_full = 0;
  int unsigned late_at_long = 0;

  initial begin
    plain_delay = $urandom_range(22, 3);
    i_rst_n = 1'b0;
    i_clear = 1'b0;
    i_rx_enable = 1'b0;
    i_lat_det = 1'b1;
    i_offset = OFFSET_W'(64);
    i_latency = '0;
    i_marker_seen = 1'b0;
    i_accept = 1'b0;
    i_replay = 1'b0;
    i_written = 1'b0;
    i_end_wp = '0;
    i_checked_seq = '0;
    repeat (8) @(negedge i_clk);
    i_rst_n = 1'b1;

    // deterministic mode with replays
    retrain(1'b1, $urandom_range(60, 120), $urandom_range(10, 36));
    traffic(4000, 80, 10);

    // the shortest waits, which the crypto path never meets
    for (int wait_cycles = 0; wait_cycles < 6; wait_cycles++) begin
      int latency = $urandom_range(5, 60);
      retrain(1'b1, latency + CHECK_CYCLES + wait_cycles, latency);
      traffic(500, 90, 10);
    end

    // one epoch checked long after its flits' commit cycles
    retrain(1'b1, $urandom_range(60, 120), $urandom_range(10, 36));
    late_at_long = late_expected;
    long_wait = LONG_CHECK;
    traffic(1500, 20, 0);
    late_at_long = late_expected - late_at_long;

    // nearly full queue at the largest offset
    retrain(1'b1, 255, 0);
    max_held = 0;
    traffic(1000, 100, 0);
    max_held_full = max_held;

    // low-latency mode
    retrain(1'b0, $urandom_range(0, 255), $urandom_range(5, 30));
    traffic(3000, 80, 10);

    // link reset with flits held
    retrain(1'b1, $urandom_range(150, 220), $urandom_range(5, 30));
    traffic(400, 100, 0);
    @(negedge i_clk);
    i_clear = 1'b1;
    repeat (16) @(negedge i_clk);
    i_clear = 1'b0;
    retrain(1'b1, $urandom_range(40, 200), $urandom_range(5, 36));
    traffic(2000, 70, 10);

    // drain
    repeat (QUEUE_DEPTH + 1000) @(negedge i_clk);

    if (held.size() != 0) begin
      $error("%0d flits never committed", held.size());
      errors++;
    end
    if (late_seen != late_expected) begin
      $error("late count %0d, expected %0d", late_seen, late_expected);
      errors++;
    end
    if (max_held_full < 240 || held_at_clear < 100 || late_at_long < 20 || on_time_seen == 0 ||
        by_check == 0 || by_write == 0 || by_order == 0) begin
      $error(
          "a directed case did not occur: full %0d, clear %0d, late at the long check %0d, on time %0d, held by check %0d, by write %0d, by order %0d",
          max_held_full, held_at_clear, late_at_long, on_time_seen, by_check, by_write, by_order);
      errors++;
    end
    $display(
        "tb_flit_rx_release_crypto: %0s, %0d edges, plaintext %0d edges after the accept, %0d committed since the last clear, %0d on time, %0d late (%0d at the long check), %0d held at most at offset 255, %0d at link reset, held by check %0d, by write %0d, by order %0d, %0d errors",
        errors == 0 ? "PASS" : "FAIL", edge_count, plain_delay, committed, on_time_seen,
        late_expected, late_at_long, max_held_full, held_at_clear, by_check, by_write, by_order,
        errors);
    if (errors != 0) $fatal(1, "tb_flit_rx_release_crypto failed");
    $finish;
  end

endmodule
