module tb_flit_rx_release;
  import rd2d_pkg::*;

  localparam int unsigned CHECK_CYCLES = 3;
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned MAX_WAIT = 255 - CHECK_CYCLES;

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
  ptr_vec_t o_commit;
  logic o_offset_small;
  logic o_ev_late;

  rd2d_flit_rx_release u_dut (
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
      .i_crypt_on    (1'b0),
      .i_written     (1'b0),
      .i_checked_seq ('0),
      .o_commit      (o_commit),
      .o_offset_small(o_offset_small),
      .o_ev_late     (o_ev_late)
  );

  // reference model, in clock edges: a commit due at edge k shows after that edge
  typedef struct {
    longint   due;
    ptr_vec_t end_wp;
  } held_t;

  held_t held[$];
  longint edge_count = 0;
  longint last_due = -1;
  ptr_vec_t expect_commit = '0;
  logic expect_small = 1'b0;
  int unsigned late_expected = 0;
  int unsigned late_seen = 0;
  int unsigned accepted = 0;
  int unsigned max_held = 0;
  int unsigned errors = 0;

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  always @(posedge i_clk) begin
    edge_count++;
    if (!i_rst_n || i_clear) begin
      held.delete();
      last_due = -1;
      expect_commit = '0;
    end else if (i_accept) begin
      held_t entry;
      int wait_cycles;
      bit late;
      wait_cycles = int'(i_offset) - int'(i_latency) - int'(CHECK_CYCLES);
      accepted++;
      if (!i_lat_det) begin
        entry.due = edge_count;
      end else begin
        late = i_replay || wait_cycles < 0;
        entry.due = late ? max2(edge_count, last_due + 1) : edge_count + wait_cycles;
        if (late) late_expected++;
      end
      entry.end_wp = i_end_wp;
      last_due = entry.due;
      held.push_back(entry);
    end
    while (held.size() != 0 && held[0].due <= edge_count) begin
      expect_commit = held[0].end_wp;
      void'(held.pop_front());
    end
    if (held.size() > max_held) max_held = held.size();

    if (!i_rst_n || !i_rx_enable) begin
      expect_small = 1'b0;
    end else if (i_marker_seen) begin
      expect_small = i_lat_det && int'(i_offset) < int'(i_latency) + int'(CHECK_CYCLES);
    end
  end

  // outputs are checked between edges
  always @(negedge i_clk) begin
    if (i_rst_n) begin
      if (o_commit !== expect_commit) begin
        $error("edge %0d: commit %h, expected %h", edge_count, o_commit, expect_commit);
        errors++;
      end
      if (o_offset_small !== expect_small) begin
        $error("edge %0d: offset_small %b, expected %b", edge_count, o_offset_small, expect_small);
        errors++;
      end
      if (o_ev_late === 1'b1) late_seen++;
    end
  end

  // stimulus, driven between edges
  ptr_vec_t next_wp = '0;

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge i_clk);
      i_accept = 1'b0;
      i_replay = 1'b0;
      i_marker_seen = 1'b0;
      i_clear = 1'b0;
    end
  endtask

  task automatic accept_one(bit replay);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      next_wp[ch] = next_wp[ch] + RXB_PTR_W'($urandom_range(2));
    end
    next_wp[0] = next_wp[0] + 1'b1;
    i_accept   = 1'b1;
    i_replay   = replay;
    i_end_wp   = next_wp;
  endtask

  task automatic traffic(int cycles, int accept_pct, int replay_pct);
    repeat (cycles) begin
      @(negedge i_clk);
      i_accept = 1'b0;
      i_replay = 1'b0;
      i_marker_seen = 1'b0;
      if ($urandom_range(99) < accept_pct) accept_one($urandom_range(99) < replay_pct);
    end
  endtask

  // settings change only at a retrain, and a training outlasts every held flit
  task automatic retrain(bit lat_det, int offset, int latency);
    @(negedge i_clk);
    i_accept = 1'b0;
    i_rx_enable = 1'b0;
    i_lat_det = lat_det;
    i_offset = OFFSET_W'(offset);
    idle(QUEUE_DEPTH + 20);
    @(negedge i_clk);
    i_rx_enable = 1'b1;
    i_latency = MF_W'(latency);
    i_marker_seen = 1'b1;
    idle(4);
  endtask

  int unsigned held_at_mode_change = 0;
  int unsigned held_at_clear = 0;
  int unsigned late_at_small = 0;
  int unsigned max_held_full = 0;

  initial begin
    i_rst_n = 1'b0;
    i_clear = 1'b0;
    i_rx_enable = 1'b0;
    i_lat_det = 1'b1;
    i_offset = OFFSET_W'(64);
    i_latency = '0;
    i_marker_seen = 1'b0;
    i_accept = 1'b0;
    i_replay = 1'b0;
    i_end_wp = '0;
    repeat (8) @(negedge i_clk);
    i_rst_n = 1'b1;

    // random traffic with replays
    retrain(1'b1, $urandom_range(40, 120), $urandom_range(10, 36));
    traffic(3000, 80, 10);

    // the shortest waits, where a flit can skip the queue
    for (int wait_cycles = 0; wait_cycles < 5; wait_cycles++) begin
      int latency = $urandom_range(5, 60);
      retrain(1'b1, latency + CHECK_CYCLES + wait_cycles, latency);
      traffic(400, 90, 15);
    end

    // offset below D plus the check pipeline
    retrain(1'b1, $urandom_range(0, 20), $urandom_range(21, 60));
    late_at_small = late_expected;
    traffic(1000, 70, 5);
    late_at_small = late_expected - late_at_small;

    // queue full at the largest offset
    retrain(1'b1, 255, 0);
    max_held = 0;
    traffic(800, 100, 0);
    max_held_full = max_held;
    traffic(400, 90, 20);

    // mode change at retrain with flits still held
    retrain(1'b1, 200, $urandom_range(5, 30));
    traffic(300, 100, 0);
    held_at_mode_change = held.size();
    retrain(1'b0, $urandom_range(0, 255), $urandom_range(5, 30));
    traffic(1000, 80, 10);
    retrain(1'b1, $urandom_range(60, 180), $urandom_range(5, 50));
    traffic(1000, 80, 10);

    // link reset with flits held
    retrain(1'b1, $urandom_range(200, 255), $urandom_range(5, 30));
    traffic(300, 100, 0);
    held_at_clear = held.size();
    @(negedge i_clk);
    i_accept = 1'b0;
    i_clear  = 1'b1;
    repeat (16) @(negedge i_clk);
    i_clear = 1'b0;
    retrain(1'b1, $urandom_range(40, 255), $urandom_range(5, 36));
    traffic(1500, 60, 15);

    // drain
    idle(QUEUE_DEPTH + 20);

    if (held.size() != 0) begin
      $error("%0d flits never committed", held.size());
      errors++;
    end
    if (late_seen != late_expected) begin
      $error("late count %0d, expected %0d", late_seen, late_expected);
      errors++;
    end
    if (max_held_full < MAX_WAIT || held_at_mode_change < 100 || held_at_clear < 100
        || late_at_small < 100) begin
      $error("a directed case did not occur: full %0d, mode change %0d, clear %0d, late %0d",
             max_held_full, held_at_mode_change, held_at_clear, late_at_small);
      errors++;
    end
    $display(
        "tb_flit_rx_release: %0s, %0d edges, %0d accepted, %0d late, %0d held at most at offset 255, %0d held at mode change, %0d at link reset, %0d errors",
        errors == 0 ? "PASS" : "FAIL", edge_count, accepted, late_expected, max_held_full,
        held_at_mode_change, held_at_clear, errors);
    if (errors != 0) $fatal(1, "tb_flit_rx_release failed");
    $finish;
  end

endmodule
