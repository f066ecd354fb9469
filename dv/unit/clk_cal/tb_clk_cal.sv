module tb_clk_cal;
  import rd2d_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1500000;
  localparam int unsigned CAL_BUDGET = 3000;
  localparam logic [WORD_W-1:0] EVEN = 32'h5555_5555;
  localparam logic [WORD_W-1:0] ODD = 32'hAAAA_AAAA;

  typedef enum int {
    TRACK_NORMAL,
    TRACK_DEAD,
    TRACK_STUCK,
    TRACK_EARLY,
    TRACK_LATE,
    TRACK_ALTERNATE
  } track_mode_e;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic               i_rst_n;
  logic [ HYST_W-1:0] i_hyst;
  logic               i_start;
  logic               o_done;
  logic               o_fail;
  logic               i_track_enable;
  logic [ WORD_W-1:0] i_track_data;
  logic [ WORD_W-1:0] i_track_edge;
  logic [CCODE_W-1:0] o_ccode;
  logic               i_step_allow;
  logic               o_drift_step;
  logic               o_drift_dir;
  logic               o_drift_retrain;

  rd2d_clk_cal u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hyst         (i_hyst),
      .i_start        (i_start),
      .o_done         (o_done),
      .o_fail         (o_fail),
      .i_track_enable (i_track_enable),
      .i_track_data   (i_track_data),
      .i_track_edge   (i_track_edge),
      .o_ccode        (o_ccode),
      .i_step_allow   (i_step_allow),
      .o_drift_step   (o_drift_step),
      .o_drift_dir    (o_drift_dir),
      .o_drift_retrain(o_drift_retrain)
  );

  // track lane model
  track_mode_e mode;
  int phase;
  bit jitter;
  int allow_percent;
  int code_hist[PHY_CODE_LAT];
  int word_count;

  function automatic int wrap128(input int x);
    return ((x % 128) + 128) % 128;
  endfunction

  // signed distance of the clock code from the centre of the data bit
  function automatic int centre_error();
    int x;
    x = ((int'(o_ccode) - phase - 32) % 64 + 64) % 64;
    return x >= 32 ? x - 64 : x;
  endfunction

  always @(posedge i_clk) begin
    int applied;
    int x;
    for (int k = PHY_CODE_LAT - 1; k > 0; k--) code_hist[k] = code_hist[k-1];
    code_hist[0] = int'(o_ccode);
    applied = code_hist[PHY_CODE_LAT-1];
    x = applied - phase + (jitter ? $urandom_range(2, 0) - 1 : 0);
    word_count++;
    unique case (mode)
      TRACK_NORMAL: begin
        i_track_data <= wrap128(x) < 64 ? EVEN : ODD;
        i_track_edge <= wrap128(x + 32) < 64 ? EVEN : ODD;
      end
      TRACK_DEAD: begin
        i_track_data <= $urandom();
        i_track_edge <= $urandom();
      end
      TRACK_STUCK: begin
        i_track_data <= EVEN;
        i_track_edge <= EVEN;
      end
      // edge samples equal to their own data sample vote early
      TRACK_EARLY: begin
        i_track_data <= EVEN;
        i_track_edge <= EVEN;
      end
      // edge samples equal to the next data sample vote late
      TRACK_LATE: begin
        i_track_data <= EVEN;
        i_track_edge <= ODD;
      end
      TRACK_ALTERNATE: begin
        i_track_data <= EVEN;
        i_track_edge <= word_count % 2 == 0 ? EVEN : ODD;
      end
      default: ;
    endcase
    i_step_allow <= $urandom_range(99, 0) < allow_percent;
  end

  // checks on every cycle
  int errors;
  int steps;
  int last_step_cycle;
  int cycle;
  int min_step_gap;
  logic [CCODE_W-1:0] ccode_q;
  logic step_q;
  logic dir_q;

  // every clock code move while tracking is a drift step, which moves the lane codes in
  // the same clock, and the net moves since the sweep request a retrain at the limit
  int clock_steps;
  int net_moves;
  int retrain_steps = int'(DRIFT_RETRAIN_STEPS);
  bit retrain_expected;
  logic allow_q;

  always @(posedge i_clk) begin
    cycle++;
    if (i_rst_n) begin
      if (!(o_ccode - ccode_q inside {CCODE_W'(0), CCODE_W'(1), CCODE_W'(CCODES - 1)})) begin
        $error("clock code jumped from %0d to %0d", ccode_q, o_ccode);
        errors++;
      end
      if (i_track_enable && o_ccode != ccode_q) begin
        clock_steps++;
        if (!allow_q) begin
          $error("clock code moved outside an allow window");
          errors++;
        end
      end
      if (i_track_enable && (o_ccode != ccode_q) != step_q) begin
        $error("clock code move %0d to %0d and drift step %0d apart", ccode_q, o_ccode, step_q);
        errors++;
      end
      if (step_q && o_ccode != ccode_q + (dir_q ? CCODE_W'(1) : -CCODE_W'(1))) begin
        $error("drift step direction %0d, clock code %0d to %0d", dir_q, ccode_q, o_ccode);
        errors++;
      end
      if (o_drift_retrain !== retrain_expected) begin
        $error("retrain request %0d after %0d net moves, expected %0d", o_drift_retrain, net_moves,
               retrain_expected);
        errors++;
      end
      if (o_drift_step && !retrain_expected) net_moves += o_drift_dir ? 1 : -1;
      if (net_moves >= retrain_steps || net_moves <= -retrain_steps) retrain_expected = 1'b1;
      if (i_start) begin
        net_moves = 0;
        retrain_expected = 1'b0;
      end
      if (o_drift_step && !i_step_allow) begin
        $error("drift step while not allowed");
        errors++;
      end
      if (o_drift_step) begin
        steps++;
        if (cycle - last_step_cycle < min_step_gap) min_step_gap = cycle - last_step_cycle;
        last_step_cycle = cycle;
      end
    end
    ccode_q <= o_ccode;
    step_q  <= o_drift_step;
    dir_q   <= o_drift_dir;
    allow_q <= i_step_allow;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "watchdog expired");
  end

  task automatic reset_dut();
    i_rst_n = 1'b0;
    i_start = 1'b0;
    i_track_enable <= 1'b0;
    i_hyst <= 8'd8;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);
  endtask

  task automatic calibrate(output int cycles, output bit failed);
    cycles = 0;
    i_start <= 1'b1;
    @(posedge i_clk);
    i_start <= 1'b0;
    do begin
      @(posedge i_clk);
      cycles++;
      if (cycles > 2 * CAL_BUDGET) $fatal(1, "calibration did not finish");
    end while (!o_done);
    failed = o_fail;
    @(posedge i_clk);
    if (o_fail !== failed) begin
      $error("fail flag not held after done");
      errors++;
    end
  endtask

  int worst_cycles;
  track_mode_e track_limit[2] = '{TRACK_EARLY, TRACK_LATE};


  task automatic check_phase(input int start_phase, input bit with_jitter);
    int cycles;
    bit failed;
    mode   = TRACK_NORMAL;
    phase  = start_phase;
    jitter = with_jitter;
    calibrate(cycles, failed);
    if (cycles > worst_cycles) worst_cycles = cycles;
    if (failed) begin
      $error("phase %0d jitter %0d: calibration failed", start_phase, with_jitter);
      errors++;
    end else if (centre_error() > 1 || centre_error() < -1) begin
      $error("phase %0d jitter %0d: code %0d is %0d steps from the centre", start_phase,
             with_jitter, o_ccode, centre_error());
      errors++;
    end
    if (cycles > CAL_BUDGET) begin
      $error("calibration took %0d cycles", cycles);
      errors++;
    end
  endtask

  // steps of the track phase follow by the tracker
  task automatic check_drift(input int direction, input int moves, input int interval);
    int worst;
    worst = 0;
    for (int m = 0; m < moves; m++) begin
      repeat (interval) begin
        @(posedge i_clk);
        if (centre_error() > worst) worst = centre_error();
        if (-centre_error() > worst) worst = -centre_error();
      end
      phase = phase + direction;
    end
    repeat (interval) @(posedge i_clk);
    if (worst > 2) begin
      $error("tracker fell %0d steps behind drift", worst);
      errors++;
    end
    $display("drift %0d x %0d: worst centre error %0d, %0d steps", direction, moves, worst, steps);
  endtask

  initial begin
    int cycles;
    bit failed;
    int phases [8] = '{0, 1, 17, 31, 32, 63, 64, 127};
    errors = 0;
    worst_cycles = 0;
    allow_percent = 100;
    mode = TRACK_NORMAL;
    jitter = 1'b0;
    phase = 0;
    cycle = 0;
    reset_dut();

    // edge finding
    foreach (phases[k]) begin
      check_phase(phases[k], 1'b0);
      check_phase(phases[k] + 5, 1'b1);
    end
    for (int k = 0; k < 6; k++) check_phase($urandom_range(127, 0), 1'b1);
    $display("calibration: worst %0d link cycles", worst_cycles);

    // no clean edge
    mode = TRACK_DEAD;
    calibrate(cycles, failed);
    if (!failed) begin
      $error("dead track lane passed calibration");
      errors++;
    end
    mode = TRACK_STUCK;
    calibrate(cycles, failed);
    if (!failed) begin
      $error("stuck track lane passed calibration");
      errors++;
    end

    // drift of one step per 10,000 cycles both ways, random step windows
    allow_percent = 50;
    i_hyst <= 8'd8;
    check_phase(40, 1'b1);
    i_track_enable <= 1'b1;
    check_drift(1, 30, 10000);
    check_drift(-1, 40, 10000);
    allow_percent = 10;
    check_drift(1, 10, 10000);
    i_track_enable <= 1'b0;

    // balanced votes never pass the hysteresis
    check_phase(10, 1'b0);
    mode = TRACK_ALTERNATE;
    i_hyst <= 8'd1;
    repeat (8) @(posedge i_clk);
    steps = 0;
    i_track_enable <= 1'b1;
    repeat (3000) @(posedge i_clk);
    if (steps != 0) begin
      $error("%0d steps from balanced votes", steps);
      errors++;
    end
    i_track_enable <= 1'b0;

    // steady early votes step after more than the hysteresis in votes, and the
    // leak of one vote every second word stretches that to about twice as many words
    for (int h = 0; h < 20; h += 7) begin
      check_phase(10, 1'b0);
      mode = TRACK_EARLY;
      allow_percent = 100;
      i_hyst <= 8'(h);
      steps = 0;
      min_step_gap = 1000000;
      last_step_cycle = cycle;
      i_track_enable <= 1'b1;
      repeat (2000) @(posedge i_clk);
      i_track_enable <= 1'b0;
      if (min_step_gap < h + 1 || steps < 2000 / (2 * (h + 1) + 16)) begin
        $error("hysteresis %0d: %0d steps, shortest gap %0d", h, steps, min_step_gap);
        errors++;
      end else begin
        $display("hysteresis %0d: %0d steps, shortest gap %0d cycles", h, steps, min_step_gap);
      end
      if (!o_drift_dir) begin
        $error("early votes stepped down");
        errors++;
      end
    end

    // a pending step waits for the allow window
    check_phase(10, 1'b0);
    mode = TRACK_EARLY;
    allow_percent = 0;
    i_hyst <= 8'd2;
    steps = 0;
    clock_steps = 0;
    i_track_enable <= 1'b1;
    repeat (500) @(posedge i_clk);
    if (steps != 0 || clock_steps != 0) begin
      $error("stepped without an allow window");
      errors++;
    end
    allow_percent = 100;
    repeat (3) @(posedge i_clk);
    allow_percent = 0;
    repeat (200) @(posedge i_clk);
    if (clock_steps != 1) begin
      $error("%0d clock steps from one short allow window", clock_steps);
      errors++;
    end
    i_track_enable <= 1'b0;

    // net moves up to the retrain limit both ways, cleared when calibration starts
    foreach (track_limit[k]) begin
      int waited;
      check_phase(10, 1'b0);
      mode = track_limit[k];
      allow_percent = 100;
      i_hyst <= 8'd0;
      i_track_enable <= 1'b1;
      waited = 0;
      while (!o_drift_retrain && waited < 40 * retrain_steps) begin
        @(posedge i_clk);
        waited++;
      end
      repeat (200) @(posedge i_clk);
      i_track_enable <= 1'b0;
      if (!o_drift_retrain) begin
        $error("no retrain request after %0d net moves", net_moves);
        errors++;
      end
      $display("retrain request after %0d net moves in %0d cycles", net_moves, waited);
      check_phase(10, 1'b0);
      if (o_drift_retrain) begin
        $error("retrain request held after calibration started again");
        errors++;
      end
    end

    if (errors != 0) $fatal(1, "tb_clk_cal: %0d errors", errors);
    $display("tb_clk_cal: 1 passed, 0 failed");
    $finish;
  end

endmodule
