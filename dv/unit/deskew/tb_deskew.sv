module tb_deskew;
  import rd2d_pkg::*;
  import rd2d_seed_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned DESKEW_BUDGET = 2100;
  localparam int PHY_LAT_WORDS = 2;
  localparam int COMP_MAX = DESKEW_FIFO_WORDS * WORD_W + WORD_W - 1;
  localparam int HEADROOM_BITS = 4;
  localparam int QUIET_CYCLES = 24;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic                           i_rst_n;
  logic                           i_start;
  logic                           o_done;
  logic [ LANES-1:0]              i_lane_exclude;
  logic [ LANES-1:0]              o_lane_fail;
  logic [ LANES-1:0][ WORD_W-1:0] i_rx_data;
  logic [ LANES-1:0][DCODE_W-1:0] i_dcode;
  logic                           i_drift_step;
  logic                           i_drift_dir;
  logic [ LANES-1:0][ WORD_W-1:0] o_word;
  logic [SLIP_W-1:0]              o_phase;
  logic                           o_headroom_low;

  rd2d_deskew u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .o_done        (o_done),
      .i_lane_exclude(i_lane_exclude),
      .o_lane_fail   (o_lane_fail),
      .i_rx_data     (i_rx_data),
      .i_dcode       (i_dcode),
      .i_drift_step  (i_drift_step),
      .i_drift_dir   (i_drift_dir),
      .o_word        (o_word),
      .o_phase       (o_phase),
      .o_headroom_low(o_headroom_low)
  );

  // transmitter and phy model, one word per lane per cycle
  logic [WORD_W-1:0] pattern[LANES][DESKEW_PERIOD];
  logic [WORD_W-1:0] tx_hist[LANES][$];
  int delay[LANES];
  int skew[LANES];
  int code[LANES];
  int change_word[LANES][$];
  int change_delta[LANES][$];
  int lost_bit[LANES][$];
  bit dead[LANES];
  int cross_a;
  int cross_b;
  int cycle;
  int pattern_start;
  int pattern_stop;
  int last_event;

  function automatic void make_patterns();
    for (int l = 0; l < LANES; l++) begin
      bit b[DESKEW_PERIOD * WORD_W];
      for (int n = 0; n < DESKEW_PERIOD * WORD_W; n++) begin
        b[n] = n < PRBS_W ? LANE_SEED[l][n] : b[n-PRBS_TAP] ^ b[n-PRBS_W];
        pattern[l][n/WORD_W][n%WORD_W] = b[n];
      end
      if (pattern[l][0] != LANE_HEAD[l]) $fatal(1, "lane %0d head differs from its seed", l);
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

  // compensation the lane needs for a common output latency
  function automatic int comp_of(int lane, int latency);
    return WORD_W * latency - delay[lane] - 1;
  endfunction

  always @(posedge i_clk) begin
    logic [LANES-1:0][WORD_W-1:0] rx;
    cycle = now_cycle();
    for (int l = 0; l < LANES; l++) begin
      if (cycle >= pattern_start && cycle < pattern_stop) begin
        tx_hist[l].push_back(pattern[l][(cycle-pattern_start)%DESKEW_PERIOD]);
      end else begin
        tx_hist[l].push_back($urandom());
      end
      if (tx_hist[l].size() != cycle + 1) $fatal(1, "model lost a cycle");
      while (change_word[l].size() != 0 && change_word[l][0] == cycle) begin
        if (change_delta[l][0] < 0) lost_bit[l].push_back(WORD_W * cycle - delay[l]);
        delay[l] += change_delta[l][0];
        void'(change_word[l].pop_front());
        void'(change_delta[l].pop_front());
      end
      for (int k = 0; k < WORD_W; k++) begin
        rx[l][k] = tx_bit(l, WORD_W * cycle + k - delay[l]);
      end
      if (dead[l]) rx[l] = $urandom();
    end
    for (int l = 0; l < LANES; l++) begin
      i_rx_data[l] <= l == cross_a ? rx[cross_b] : l == cross_b ? rx[cross_a] : rx[l];
    end
  end

  // drift steps: the eye sweep moves every code in the second cycle after the step
  task automatic drift_step(input bit up);
    logic [LANES-1:0][DCODE_W-1:0] next_codes;
    i_drift_step <= 1'b1;
    i_drift_dir  <= up;
    @(posedge i_clk);
    i_drift_step <= 1'b0;
    @(posedge i_clk);
    for (int l = 0; l < LANES; l++) begin
      int next;
      next = (code[l] + (up ? 1 : 63)) % 64;
      if (up && code[l] == 63 || !up && code[l] == 0) begin
        change_word[l].push_back(now_cycle() + PHY_CODE_LAT);
        change_delta[l].push_back(up ? 1 : -1);
        last_event = now_cycle() + PHY_CODE_LAT;
      end
      code[l] = next;
      next_codes[l] = DCODE_W'(next);
    end
    i_dcode <= next_codes;
    @(posedge i_clk);
  endtask

  // output check against the transmitted words
  int errors;
  int word_errors;
  bit checking;
  int latency;
  bit expect_fail [LANES];

  always @(posedge i_clk) begin
    int n;
    int w;
    logic [WORD_W-1:0] expected;
    logic [WORD_W-1:0] mask;
    int comp;
    bit low;
    if (checking) begin
      n   = now_cycle() - 1;
      w   = n - latency;
      low = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (expect_fail[l] || i_lane_exclude[l]) continue;
        expected = tx_hist[l][w];
        mask = '1;
        while (lost_bit[l].size() != 0 && lost_bit[l][0] / WORD_W < w - 4)
        void'(lost_bit[l].pop_front());
        foreach (lost_bit[l][k]) begin
          if (lost_bit[l][k] / WORD_W == w) mask[lost_bit[l][k]%WORD_W] = 1'b0;
        end
        if ((o_word[l] & mask) != (expected & mask)) begin
          if (word_errors < 10) begin
            $error("cycle %0d lane %0d word %h, expected tx word %0d %h", n, l, o_word[l], w,
                   expected);
          end
          word_errors++;
        end
        comp = comp_of(l, latency);
        if (comp <= HEADROOM_BITS || comp >= COMP_MAX - HEADROOM_BITS) low = 1'b1;
      end
      if (w >= pattern_start && o_phase != SLIP_W'(w - pattern_start)) begin
        if (word_errors < 10) $error("cycle %0d phase %0d for tx word %0d", n, o_phase, w);
        word_errors++;
      end
      if (n > last_event + QUIET_CYCLES && o_headroom_low != low) begin
        if (word_errors < 10)
          $error("cycle %0d headroom low %0d, expected %0d", n, o_headroom_low, low);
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
    i_drift_step = 1'b0;
    i_drift_dir = 1'b0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);
  endtask

  // done is a pulse and may come while a drift step is being driven
  bit done_seen;

  always @(posedge i_clk) begin
    if (o_done) done_seen = 1'b1;
  end

  // the pattern runs while the deskew correlates, then data follows
  task automatic run_deskew(input string name, input int dither_every, output int cycles);
    int max_arrival;
    int dither;
    checking = 1'b0;
    pattern_start = now_cycle() + 5;
    pattern_stop = 1 << 30;
    repeat (5 + 24) @(posedge i_clk);
    i_start <= 1'b1;
    @(posedge i_clk);
    i_start <= 1'b0;
    done_seen = 1'b0;
    cycles = 1;
    dither = 0;
    while (!done_seen) begin
      if (dither_every != 0 && cycles % dither_every == 0) begin
        drift_step(dither % 2 == 0);
        dither++;
        cycles += 3;
      end else begin
        @(posedge i_clk);
        cycles++;
      end
      if (cycles > 2 * DESKEW_BUDGET) $fatal(1, "%s: deskew did not finish", name);
    end
    pattern_stop = now_cycle() + 40;

    // expected latency: one guard word after the latest lane's last bit
    max_arrival  = 0;
    for (int l = 0; l < LANES; l++) begin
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
    last_event = now_cycle();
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

  initial begin
    int cycles;
    int steps;
    errors = 0;
    word_errors = 0;
    checking = 1'b0;
    cycle = 0;
    last_event = 0;
    pattern_start = 1 << 30;
    pattern_stop = 1 << 30;
    make_patterns();

    // skew corners and every slip
    for (int l = 0; l < LANES; l++) begin
      skew[l] = $urandom_range(SKEW_MAX_BITS, 0);
      dead[l] = 1'b0;
      expect_fail[l] = 1'b0;
      code[l] = $urandom_range(DCODES - 1, 0);
    end
    skew[0] = SKEW_MAX_BITS;
    skew[1] = 0;
    for (int l = 2; l < 2 + WORD_W; l++) begin
      skew[l] = (l - 2) + WORD_W * $urandom_range(SKEW_MAX_WORDS - 1, 0);
    end
    for (int l = 0; l < LANES; l++) delay[l] = WORD_W * PHY_LAT_WORDS + skew[l];

    // crossed pair, dead lanes, excluded lanes
    cross_a = 40;
    cross_b = 41;
    expect_fail[40] = 1'b1;
    expect_fail[41] = 1'b1;
    dead[50] = 1'b1;
    expect_fail[50] = 1'b1;
    dead[51] = 1'b1;
    i_lane_exclude = '0;
    i_lane_exclude[51] = 1'b1;
    i_lane_exclude[52] = 1'b1;

    // lanes sitting on the code wrap, away from a word boundary
    for (int l = 60; l < 64; l++) begin
      code[l]  = 63;
      skew[l]  = 16 + WORD_W * (l - 60);
      delay[l] = WORD_W * PHY_LAT_WORDS + skew[l];
    end
    for (int l = 0; l < LANES; l++) i_dcode[l] = DCODE_W'(code[l]);

    reset_dut();
    run_deskew("skew", 0, cycles);
    settle_check(300);

    // wrap crossings both ways after training, every lane crossing at least once
    for (steps = 0; steps < 70; steps++) begin
      drift_step(1'b1);
      repeat ($urandom_range(12, 0)) @(posedge i_clk);
    end
    settle_check(40);
    for (steps = 0; steps < 140; steps++) begin
      drift_step(1'b0);
      repeat ($urandom_range(12, 0)) @(posedge i_clk);
    end
    settle_check(40);
    for (steps = 0; steps < 20; steps++) begin
      drift_step(steps % 2 == 0);
      repeat (3) @(posedge i_clk);
    end
    settle_check(40);
    $display("crossings: %0d words checked wrong", errors);

    // retrain with the wrap lanes dithering while the scan runs
    for (int l = 60; l < 64; l++) code[l] = 63;
    begin
      logic [LANES-1:0][DCODE_W-1:0] codes;
      for (int l = 0; l < LANES; l++) codes[l] = DCODE_W'(code[l]);
      i_dcode <= codes;
    end
    foreach (lost_bit[l]) lost_bit[l].delete();
    run_deskew("dither", 36, cycles);
    settle_check(300);

    // headroom: every lane drifts later until the latest is about to run out
    begin
      int low_seen;
      int latest_comp;
      low_seen = 0;
      for (steps = 0; steps < 64 * 40; steps++) begin
        latest_comp = COMP_MAX;
        for (int l = 0; l < LANES; l++) begin
          if (!expect_fail[l] && !i_lane_exclude[l] && comp_of(l, latency) < latest_comp)
            latest_comp = comp_of(l, latency);
        end
        if (latest_comp <= 1) break;
        drift_step(1'b1);
        if (latest_comp <= HEADROOM_BITS + 2) repeat (QUIET_CYCLES + 4) @(posedge i_clk);
        if (o_headroom_low) low_seen++;
      end
      settle_check(40);
      if (low_seen == 0) begin
        $error("headroom low never asserted");
        errors++;
      end
      $display("headroom later: low after %0d of %0d steps", steps - low_seen, steps);

      // and earlier until the earliest is about to run out
      low_seen = 0;
      for (steps = 0; steps < 64 * 100; steps++) begin
        latest_comp = 0;
        for (int l = 0; l < LANES; l++) begin
          if (!expect_fail[l] && !i_lane_exclude[l] && comp_of(l, latency) > latest_comp)
            latest_comp = comp_of(l, latency);
        end
        if (latest_comp >= COMP_MAX - 1) break;
        drift_step(1'b0);
        if (latest_comp >= COMP_MAX - HEADROOM_BITS - 2) repeat (QUIET_CYCLES + 4) @(posedge i_clk);
        if (o_headroom_low) low_seen++;
      end
      settle_check(40);
      if (low_seen == 0) begin
        $error("headroom low never asserted going earlier");
        errors++;
      end
      $display("headroom earlier: %0d steps", steps);
    end

    checking = 1'b0;
    if (errors != 0) $fatal(1, "tb_deskew: %0d errors", errors);
    $display("tb_deskew: 1 passed, 0 failed");
    $finish;
  end

endmodule
