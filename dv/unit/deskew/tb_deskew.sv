module tb_deskew;
  import rd2d_pkg::*;
  import rd2d_seed_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned DESKEW_BUDGET = 2100;
  localparam int PHY_LAT_WORDS = 2;
`ifdef DESKEW_BOND
  localparam int unsigned NUM_LANES = 2 * LANES;
`else
  localparam int unsigned NUM_LANES = LANES;
`endif

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic                             i_rst_n;
  logic                             i_start;
  logic                             o_done;
  logic [NUM_LANES-1:0]             i_lane_exclude;
  logic [NUM_LANES-1:0]             o_lane_fail;
  logic [NUM_LANES-1:0][WORD_W-1:0] i_rx_data;
  logic [NUM_LANES-1:0][WORD_W-1:0] o_word;
  logic [   SLIP_W-1:0]             o_phase;

  rd2d_deskew #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .o_done        (o_done),
      .i_lane_exclude(i_lane_exclude),
      .o_lane_fail   (o_lane_fail),
      .i_rx_data     (i_rx_data),
      .o_word        (o_word),
      .o_phase       (o_phase)
  );

  // transmitter and phy model, one word per lane per cycle, each module with its own crossed pair
  logic [WORD_W-1:0] pattern[NUM_LANES][DESKEW_PERIOD];
  logic [WORD_W-1:0] tx_hist[NUM_LANES][$];
  int delay[NUM_LANES];
  int skew[NUM_LANES];
  bit dead[NUM_LANES];
  int cross_a[2];
  int cross_b[2];
  int cycle;
  int pattern_start;
  int pattern_stop;

  function automatic void make_patterns();
    for (int l = 0; l < NUM_LANES; l++) begin
      bit b[DESKEW_PERIOD * WORD_W];
      for (int n = 0; n < DESKEW_PERIOD * WORD_W; n++) begin
        b[n] = n < PRBS_W ? LANE_SEED[l%LANES][n] : b[n-PRBS_TAP] ^ b[n-PRBS_W];
        pattern[l][n/WORD_W][n%WORD_W] = b[n];
      end
      if (pattern[l][0] != LANE_HEAD[l%LANES]) $fatal(1, "lane %0d head differs from its seed", l);
    end
  endfunction

  // posedge k of the clock ends link cycle k - 1 and starts cycle k
  function automatic int now_cycle();
    return int'(($time - 5) / 10);
  endfunction

  function automatic bit tx_bit(int lane, int index);
    if (index < 0) return 1'b0;
    return tx_hist[lane][index/WORD_W][index%WORD_W];
  endfunction

  function automatic int partner(int lane);
    for (int m = 0; m < 2; m++) begin
      if (lane == cross_a[m]) return cross_b[m];
      if (lane == cross_b[m]) return cross_a[m];
    end
    return lane;
  endfunction

  always @(posedge i_clk) begin
    logic [NUM_LANES-1:0][WORD_W-1:0] rx;
    cycle = now_cycle();
    for (int l = 0; l < NUM_LANES; l++) begin
      if (cycle >= pattern_start && cycle < pattern_stop) begin
        tx_hist[l].push_back(pattern[l][(cycle-pattern_start)%DESKEW_PERIOD]);
      end else begin
        tx_hist[l].push_back($urandom());
      end
      if (tx_hist[l].size() != cycle + 1) $fatal(1, "model lost a cycle");
      for (int k = 0; k < WORD_W; k++) begin
        rx[l][k] = tx_bit(l, WORD_W * cycle + k - delay[l]);
      end
      if (dead[l]) rx[l] = $urandom();
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      i_rx_data[l] <= rx[partner(l)];
    end
  end

  // output check against the transmitted words
  int errors;
  int word_errors;
  bit checking;
  int latency;
  bit expect_fail [NUM_LANES];

  always @(posedge i_clk) begin
    int n;
    int w;
    logic [WORD_W-1:0] expected;
    if (checking) begin
      n = now_cycle() - 1;
      w = n - latency;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (expect_fail[l] || i_lane_exclude[l]) continue;
        expected = tx_hist[l][w];
        if (o_word[l] != expected) begin
          if (word_errors < 10) begin
            $error("cycle %0d lane %0d word %h, expected tx word %0d %h", n, l, o_word[l], w,
                   expected);
          end
          word_errors++;
        end
      end
      if (w >= pattern_start && o_phase != SLIP_W'(w - pattern_start)) begin
        if (word_errors < 10) $error("cycle %0d phase %0d for tx word %0d", n, o_phase, w);
        word_errors++;
      end
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "watchdog expired");
  end

  task automatic reset_dut();
    i_rst_n = 1'b0;
    i_start = 1'b0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);
  endtask

  bit done_seen;

  always @(posedge i_clk) begin
    if (o_done) done_seen = 1'b1;
  end

  // the pattern runs while the deskew correlates, then data follows
  task automatic run_deskew(input string name, output int cycles);
    int max_arrival;
    checking = 1'b0;
    pattern_start = now_cycle() + 5;
    pattern_stop = 1 << 30;
    repeat (5 + 24) @(posedge i_clk);
    i_start <= 1'b1;
    @(posedge i_clk);
    i_start <= 1'b0;
    done_seen = 1'b0;
    cycles = 1;
    while (!done_seen) begin
      @(posedge i_clk);
      cycles++;
      if (cycles > 2 * DESKEW_BUDGET) $fatal(1, "%s: deskew did not finish", name);
    end
    pattern_stop = now_cycle() + 40;

    // expected latency: one guard word after the latest lane's last bit
    max_arrival  = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (o_lane_fail[l] != expect_fail[l] && !i_lane_exclude[l]) begin
        $error("%s: lane %0d fail %0d", name, l, o_lane_fail[l]);
        errors++;
      end
      if (i_lane_exclude[l] && o_lane_fail[l]) begin
        $error("%s: excluded lane %0d reported", name, l);
        errors++;
      end
      if (!expect_fail[l] && !i_lane_exclude[l] && (delay[l] + WORD_W - 1) / WORD_W > max_arrival)
        max_arrival = (delay[l] + WORD_W - 1) / WORD_W;
    end
    latency = max_arrival + 1;
    @(posedge i_clk);
    checking = 1'b1;
    $display("%s: %0d link cycles, latency %0d words, %0d past the latest lane's word", name,
             cycles, latency, latency - max_arrival);
    if (cycles > DESKEW_BUDGET) begin
      $error("%s: deskew took %0d link cycles", name, cycles);
      errors++;
    end
  endtask

  task automatic settle_check(input int length);
    repeat (length) @(posedge i_clk);
    if (word_errors != 0) begin
      errors += word_errors;
      word_errors = 0;
    end
  endtask

  function automatic void set_delays();
    for (int l = 0; l < NUM_LANES; l++) delay[l] = WORD_W * PHY_LAT_WORDS + skew[l];
  endfunction

  function automatic void clear_faults();
    for (int l = 0; l < NUM_LANES; l++) begin
      dead[l] = 1'b0;
      expect_fail[l] = 1'b0;
    end
    cross_a = '{-1, -1};
    cross_b = '{-1, -1};
    i_lane_exclude = '0;
  endfunction

  // random skews with the corners, every slip, a crossed pair, dead and excluded lanes
  task automatic set_lanes(input bit corners);
    for (int l = 0; l < NUM_LANES; l++) begin
      skew[l] = $urandom_range(SKEW_MAX_BITS, 0);
      dead[l] = 1'b0;
      expect_fail[l] = 1'b0;
    end
    if (corners) begin
      skew[0] = SKEW_MAX_BITS;
      skew[1] = 0;
      for (int l = 2; l < 2 + WORD_W; l++) begin
        skew[l] = (l - 2) + WORD_W * $urandom_range(SKEW_MAX_WORDS - 1, 0);
      end
    end
    set_delays();

    cross_a = '{40, -1};
    cross_b = '{41, -1};
    expect_fail[40] = 1'b1;
    expect_fail[41] = 1'b1;
    dead[50] = 1'b1;
    expect_fail[50] = 1'b1;
    dead[51] = 1'b1;
    i_lane_exclude = '0;
    i_lane_exclude[51] = 1'b1;
    i_lane_exclude[52] = 1'b1;

    // the same faults on other lanes of module 1, and its own slip corners
    if (NUM_LANES > LANES) begin
      if (corners) begin
        for (int l = LANES + 34; l < LANES + 34 + WORD_W; l++) begin
          skew[l] = (l - LANES - 34) + WORD_W * $urandom_range(SKEW_MAX_WORDS - 1, 0);
        end
        set_delays();
      end
      cross_a[1] = LANES + 5;
      cross_b[1] = LANES + 6;
      expect_fail[LANES+5] = 1'b1;
      expect_fail[LANES+6] = 1'b1;
      dead[LANES+20] = 1'b1;
      expect_fail[LANES+20] = 1'b1;
      dead[LANES+21] = 1'b1;
      i_lane_exclude[LANES+21] = 1'b1;
      i_lane_exclude[LANES+67] = 1'b1;
    end
  endtask

  // one module at the skew limit and the other at zero
  task automatic set_module_late(input int late);
    for (int l = 0; l < NUM_LANES; l++) begin
      skew[l] = l / LANES == late ? SKEW_MAX_BITS : 0;
    end
    set_delays();
  endtask

  // every lane near one end of the range, the ends mixed over both modules
  task automatic set_split_ends();
    for (int l = 0; l < NUM_LANES; l++) begin
      skew[l] = $urandom_range(1) ? $urandom_range(SKEW_MAX_BITS, SKEW_MAX_BITS - WORD_W + 1) :
          $urandom_range(WORD_W - 1, 0);
    end
    set_delays();
  endtask

  // a module whose clock calibration failed: every lane dead and left out
  task automatic set_module_out(input int out);
    for (int l = out * LANES; l < (out + 1) * LANES; l++) begin
      dead[l] = 1'b1;
      expect_fail[l] = 1'b0;
      i_lane_exclude[l] = 1'b1;
    end
    for (int m = 0; m < 2; m++) begin
      if (cross_a[m] / LANES == out) begin
        cross_a[m] = -1;
        cross_b[m] = -1;
      end
    end
  endtask

  task automatic run_bond(output int cycles);
    clear_faults();
    set_module_late(1);
    run_deskew("module 1 late", cycles);
    settle_check(300);

    set_lanes(1'b0);
    set_module_late(0);
    run_deskew("module 0 late", cycles);
    settle_check(300);

    set_lanes(1'b1);
    set_split_ends();
    run_deskew("split ends", cycles);
    settle_check(300);

    for (int out = 0; out < 2; out++) begin
      set_lanes(1'b1);
      set_module_out(out);
      run_deskew($sformatf("module %0d out", out), cycles);
      settle_check(300);
    end

    clear_faults();
    set_module_late(1);
    run_deskew("module 1 late again", cycles);
    settle_check(300);
  endtask

  initial begin
    int cycles;
    errors = 0;
    word_errors = 0;
    checking = 1'b0;
    cycle = 0;
    pattern_start = 1 << 30;
    pattern_stop = 1 << 30;
    make_patterns();

    set_lanes(1'b1);
    reset_dut();
    run_deskew("skew", cycles);
    settle_check(300);

    // a second training from the aligned state, every lane at one skew
    set_lanes(1'b0);
    for (int l = 0; l < NUM_LANES; l++) skew[l] = 100;
    set_delays();
    run_deskew("equal", cycles);
    settle_check(300);

    // the latest lane word-aligned, every other lane spread below it
    set_lanes(1'b0);
    for (int l = 0; l < NUM_LANES; l++) begin
      skew[l] = l == 7 ? WORD_W * SKEW_MAX_WORDS : $urandom_range(WORD_W * SKEW_MAX_WORDS - 1, 0);
    end
    set_delays();
    run_deskew("aligned latest", cycles);
    settle_check(300);

    if (NUM_LANES > LANES) run_bond(cycles);

    // random skews from the trained state
    set_lanes(1'b1);
    run_deskew("retrain", cycles);
    settle_check(300);

    checking = 1'b0;
    if (errors != 0) $fatal(1, "tb_deskew: %0d errors", errors);
    $display("tb_deskew: 1 passed, 0 failed");
    $finish;
  end

endmodule
