module tb_eye_sweep;
  import rd2d_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned BUDGET_CYCLES = 33900;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic                          i_rst_n;
  logic [     15:0]              i_dwell;
  logic [      7:0]              i_settle;
  logic [EYE_W-1:0]              i_min_eye;
  logic                          i_start;
  logic                          o_done;
  logic [LANES-1:0][ WORD_W-1:0] i_rx_data;
  logic                          i_drift_step;
  logic                          i_drift_dir;
  logic [LANES-1:0][DCODE_W-1:0] o_dcode;
  logic [LANES-1:0]              o_lane_fail;
  logic [LANES-1:0][  EYE_W-1:0] o_window;

  rd2d_eye_sweep u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dwell     (i_dwell),
      .i_settle    (i_settle),
      .i_min_eye   (i_min_eye),
      .i_start     (i_start),
      .o_done      (o_done),
      .i_rx_data   (i_rx_data),
      .i_drift_step(i_drift_step),
      .i_drift_dir (i_drift_dir),
      .o_dcode     (o_dcode),
      .o_lane_fail (o_lane_fail),
      .o_window    (o_window)
  );

  // behavioural receive lanes
  class eye_lane;
    int centre;
    int width;
    bit dead;
    bit skip;
    int edge_error_percent;
    logic [PRBS_W-1:0] state;
    int offset;
    localparam int RECENT = 4;
    bit [RECENT-1:0] recent;
    int applied[PHY_CODE_LAT];
    int inject_word[$];
    int inject_bit[$];
    bit started;
    int unwrapped;
    int last_code;

    function new(int lane);
      state = PRBS_W'(lane * 40503 + 77) | 1;
      offset = 0;
      dead = 0;
      skip = 0;
      edge_error_percent = 0;
      started = 0;
    endfunction

    function bit next_bit();
      bit b;
      b = state[PRBS_W-PRBS_TAP] ^ state[0];
      state = {b, state[PRBS_W-1:1]};
      return state[0];
    endfunction

    static function int wrap64(int x);
      return ((x % 64) + 64) % 64;
    endfunction

    static function int floor64(int x);
      return x >= 0 ? x / 64 : -((63 - x) / 64);
    endfunction

    // the retiming stage takes the code's value nearest the unwrapped centre on a jump
    function void recentre(int code, int centre_now);
      unwrapped = centre_now + wrap64(code - centre_now + 32) - 32;
    endfunction

    // one received word at the code driven PHY_CODE_LAT cycles ago
    function logic [WORD_W-1:0] word(int code, int drift, bit jitter, int cycle);
      int centre_now;
      int c;
      int d;
      int move;
      int slip_offset;
      int effective;
      bit in_window;
      bit at_edge;
      logic [WORD_W-1:0] w;
      for (int k = PHY_CODE_LAT - 1; k > 0; k--) applied[k] = applied[k-1];
      applied[0] = code;
      d = applied[PHY_CODE_LAT-1];

      // one-step moves keep the stream in place, the stream moves by a bit only
      // when the code passes half a UI from the centre
      centre_now = centre + drift;
      c = wrap64(centre_now);
      move = wrap64(d - last_code + 32) - 32;
      if (!started || move > 1 || move < -1) recentre(d, centre_now);
      else unwrapped += move;
      started = 1;
      last_code = d;
      slip_offset = -floor64(centre_now - unwrapped + 31);

      effective = d + (jitter ? $urandom_range(2, 0) - 1 : 0);
      in_window = wrap64(effective - (c - width / 2)) < width;
      at_edge = wrap64(effective - (c - width / 2)) == 0 ||
          wrap64(effective - (c - width / 2)) == width - 1;

      // a later stream repeats the newest bits, an earlier one skips bits
      if (offset - slip_offset > RECENT) $fatal(1, "model slipped too far");
      for (int k = 0; k < offset - slip_offset; k++) w[k] = recent[RECENT-(offset-slip_offset)+k];
      for (int k = 0; k < slip_offset - offset; k++) void'(next_bit());
      for (int k = offset > slip_offset ? offset - slip_offset : 0; k < WORD_W; k++) begin
        w[k] = next_bit();
      end
      for (int k = 0; k < RECENT; k++) recent[k] = w[WORD_W-RECENT+k];
      offset = slip_offset;

      if (dead || !in_window) begin
        w = $urandom();
      end else if (at_edge && $urandom_range(99, 0) < edge_error_percent) begin
        w ^= WORD_W'(1) << $urandom_range(WORD_W - 1, 0);
      end
      foreach (inject_word[k]) if (cycle == inject_word[k]) w[inject_bit[k]] ^= 1'b1;
      return w;
    endfunction
  endclass

  eye_lane lanes[LANES];
  int drift;
  bit jitter;
  int cycle;
  int errors;

  // probe lane for the dwell window: a code first driven in cycle V is
  // counted on the words of cycles V + PHY_CODE_LAT + settle onwards
  localparam int unsigned PROBE = 11;
  bit probe;
  int probe_steps;
  logic [DCODE_W-1:0] probe_code_q;

  always @(posedge i_clk) begin
    int first;
    cycle++;
    if (probe && o_dcode[PROBE] != probe_code_q) begin
      first = cycle - 1 + PHY_CODE_LAT + int'(i_settle);
      probe_steps++;
      if (int'(o_dcode[PROBE]) == lanes[PROBE].centre) begin
        lanes[PROBE].inject_word.push_back(first + int'(i_dwell) - 1);
        lanes[PROBE].inject_bit.push_back(WORD_W - 1);
      end else if (probe_steps % 2 == 0) begin
        lanes[PROBE].inject_word.push_back(first - 1);
        lanes[PROBE].inject_bit.push_back(0);
      end else begin
        lanes[PROBE].inject_word.push_back(first + int'(i_dwell));
        lanes[PROBE].inject_bit.push_back($urandom_range(WORD_W - 1, 0));
      end
    end
    probe_code_q <= o_dcode[PROBE];
    for (int l = 0; l < LANES; l++) begin
      i_rx_data[l] <= lanes[l].word(int'(o_dcode[l]), drift, jitter, cycle);
    end
  end

  // every cycle: one step at most, and lanes move together while sweeping
  logic [LANES-1:0][DCODE_W-1:0] code_q;
  bit sweeping;
  bit started;
  int step_cycles[$];
  int last_step;

  always @(posedge i_clk) begin
    if (started) begin
      for (int l = 0; l < LANES; l++) begin
        if (!(o_dcode[l] - code_q[l] inside {DCODE_W'(0), DCODE_W'(1), DCODE_W'(DCODES - 1)})) begin
          $error("lane %0d code jumped from %0d to %0d", l, code_q[l], o_dcode[l]);
          errors++;
        end
        if (sweeping && o_dcode[l] - code_q[l] != o_dcode[0] - code_q[0]) begin
          $error("lane %0d left the common sweep", l);
          errors++;
        end
      end
      if (sweeping && o_dcode[0] != code_q[0]) begin
        step_cycles.push_back(cycle - last_step);
        last_step = cycle;
      end
    end
    code_q  <= o_dcode;
    started <= i_rst_n;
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

  task automatic set_lanes(input int seed_shift);
    for (int l = 0; l < LANES; l++) begin
      lanes[l].centre = $urandom_range(63, 0);
      lanes[l].width = $urandom_range(40, 14);
      lanes[l].dead = 1'b0;
      lanes[l].skip = 1'b0;
      lanes[l].edge_error_percent = 0;
      lanes[l].inject_word.delete();
      lanes[l].inject_bit.delete();
    end
    // windows across the wrap, the minimum width and one below it
    lanes[1].centre = 0;
    lanes[1].width  = 30;
    lanes[2].centre = 62;
    lanes[2].width  = 17;
    lanes[3].centre = 5;
    lanes[3].width  = 14;
    lanes[4].centre = 40;
    lanes[4].width  = 40;
    lanes[5].centre = 20;
    lanes[5].width  = int'(i_min_eye);
    lanes[6].centre = 33;
    lanes[6].width  = int'(i_min_eye) - 1;
    lanes[7].dead   = 1'b1;
    lanes[8].centre = 63;
    lanes[8].width  = 14;
    lanes[9].centre = 31;
    lanes[9].width  = 40;
    if (seed_shift != 0) lanes[10].centre = seed_shift;
  endtask

  // drift_every: eye moves by one step that often, and the tracker answers a few cycles later
  task automatic sweep(input int drift_every, input int drift_dir, output int cycles);
    int since;
    int pending[$];
    cycles = 0;
    since  = 0;
    step_cycles.delete();
    last_step = cycle;
    sweeping  = 1'b1;
    i_start <= 1'b1;
    @(posedge i_clk);
    i_start <= 1'b0;
    do begin
      @(posedge i_clk);
      cycles++;
      since++;
      i_drift_step <= 1'b0;
      if (drift_every != 0 && since == drift_every) begin
        since = 0;
        drift += drift_dir;
        pending.push_back(cycle + 5);
      end
      if (pending.size() != 0 && pending[0] == cycle) begin
        void'(pending.pop_front());
        i_drift_step <= 1'b1;
        i_drift_dir  <= drift_dir > 0;
      end
      if (u_dut.state_r == u_dut.EYE_LOAD) sweeping = 1'b0;
    end while (!o_done);
    sweeping = 1'b0;
    i_drift_step <= 1'b0;
    @(posedge i_clk);
  endtask

  // one tracker step in the first dwell while the eyes stay put, as when the
  // tracker corrects the clock calibration
  task automatic sweep_corrected(input int at, input bit up, output int cycles);
    cycles   = 0;
    sweeping = 1'b1;
    i_start <= 1'b1;
    @(posedge i_clk);
    i_start <= 1'b0;
    do begin
      @(posedge i_clk);
      cycles++;
      i_drift_step <= cycles == at;
      i_drift_dir  <= up;
      if (u_dut.state_r == u_dut.EYE_LOAD) sweeping = 1'b0;
    end while (!o_done);
    sweeping = 1'b0;
    i_drift_step <= 1'b0;
    @(posedge i_clk);
  endtask

  // after the sweep every code takes each drift step in the same clock
  task automatic follow_drift(input string name, input int steps);
    logic [LANES-1:0][DCODE_W-1:0] codes_before;
    int misses;
    misses = 0;
    for (int n = 0; n < steps; n++) begin
      bit up;
      up = 1'($urandom_range(1, 0));
      @(negedge i_clk);
      codes_before = o_dcode;
      @(posedge i_clk);
      i_drift_step <= 1'b1;
      i_drift_dir  <= up;
      drift += up ? 1 : -1;
      @(posedge i_clk);
      i_drift_step <= 1'b0;
      @(negedge i_clk);
      for (int l = 0; l < LANES; l++) begin
        if (o_dcode[l] != codes_before[l] + (up ? DCODE_W'(1) : -DCODE_W'(1))) misses++;
      end
      repeat ($urandom_range(3, 0)) @(posedge i_clk);
    end
    if (misses != 0) begin
      $error("%s: %0d lane codes off the drift step", name, misses);
      errors++;
    end
  endtask

  // compare every lane with its model eye
  // grow is the steps a window may gain when a drift step lands in a dwell
  // and that code is measured against the moved eye
  task automatic check_lanes(input string name, input int shrink, input bit exact_width,
                             input int grow = 0);
    int exact;
    int expected_fail;
    int measured;
    int centre_now;
    int error;
    exact = 0;
    for (int l = 0; l < LANES; l++) begin
      measured = int'(o_window[l]);
      if (lanes[l].skip) continue;
      if (lanes[l].dead) begin
        if (!o_lane_fail[l]) begin
          $error("%s: dead lane %0d passed with window %0d", name, l, measured);
          errors++;
        end
        continue;
      end
      if (exact_width ? measured != lanes[l].width - shrink :
          measured > lanes[l].width + grow || measured < lanes[l].width - shrink) begin
        $error("%s: lane %0d window %0d, model width %0d", name, l, measured, lanes[l].width);
        errors++;
      end
      expected_fail = measured < int'(i_min_eye);
      if (o_lane_fail[l] != expected_fail) begin
        $error("%s: lane %0d fail %0d with window %0d", name, l, o_lane_fail[l], measured);
        errors++;
      end
      centre_now = eye_lane::wrap64(lanes[l].centre + drift);
      error = eye_lane::wrap64(int'(o_dcode[l]) - centre_now + 32) - 32;
      if (error > 1 || error < -1) begin
        $error("%s: lane %0d code %0d, model centre %0d", name, l, o_dcode[l], centre_now);
        errors++;
      end
      if (error == 0) exact++;
    end
    $display("%s: %0d of %0d live lanes at the exact centre", name, exact, LANES - 1);
  endtask

  task automatic check_spacing(input string name, input int expected);
    foreach (step_cycles[k]) begin
      if (k > 0 && k < 63 && step_cycles[k] != expected) begin
        $error("%s: sweep step %0d after %0d cycles, expected %0d", name, k, step_cycles[k],
               expected);
        errors++;
        break;
      end
    end
  endtask

  initial begin
    int cycles;
    int probe_dwells[2] = '{37, 4};
    int correction_at[3] = '{20, 68, 72};
    errors = 0;
    drift = 0;
    jitter = 1'b0;
    cycle = 0;
    probe = 1'b0;
    sweeping = 1'b0;
    for (int l = 0; l < LANES; l++) lanes[l] = new(l);
    i_dwell   = 16'd64;
    i_settle  = 8'd4;
    i_min_eye = EYE_W'(12);
    reset_dut();

    // clean eyes, widths 14 to 40, wrapping windows, minimum width
    set_lanes(0);
    sweep(0, 0, cycles);
    check_lanes("clean", 0, 1'b1);
    check_spacing("clean", 4 + 64);

    // a tracker step in the first dwell, before and after its early step
    foreach (correction_at[k]) begin
      set_lanes(0);
      sweep_corrected(correction_at[k], k % 2 == 0, cycles);
      check_lanes("correction", 0, 1'b1);
    end

    // again from the trained codes, with jitter and error bursts at the edges
    jitter = 1'b1;
    for (int l = 0; l < LANES; l++) lanes[l].edge_error_percent = 100;
    i_settle = 8'd0;
    sweep(0, 0, cycles);
    check_lanes("jitter", 4, 1'b1);
    check_spacing("jitter", 1 + 64);
    jitter = 1'b0;

    // dwell boundaries: an error just before and just after each counted
    // window is ignored, one in the last counted word at the centre code is
    // not; the short dwell takes the path without the early step
    foreach (probe_dwells[d]) begin
      int dwell;
      dwell = probe_dwells[d];
      set_lanes(0);
      lanes[PROBE].centre = 16;
      lanes[PROBE].width = 40;
      lanes[PROBE].skip = 1'b1;
      i_dwell = 16'(dwell);
      i_settle = 8'd3;
      probe = 1'b1;
      probe_steps = 0;
      sweep(0, 0, cycles);
      probe = 1'b0;
      lanes[PROBE].inject_word.delete();
      lanes[PROBE].inject_bit.delete();
      check_lanes("dwell", 0, 1'b1);
      if (o_window[PROBE] != 20) begin
        $error("dwell: probe lane window %0d, expected 20", o_window[PROBE]);
        errors++;
      end
      if (dwell > PHY_CODE_LAT) check_spacing("dwell", 3 + dwell);
    end

    // drift during the sweep, both directions
    i_dwell  = 16'd64;
    i_settle = 8'd4;
    set_lanes(0);
    sweep(700, 1, cycles);
    check_lanes("drift up", 2, 1'b0, 1);
    sweep(450, -1, cycles);
    check_lanes("drift down", 2, 1'b0, 1);
    follow_drift("follow", 40);
    check_lanes("follow", 2, 1'b0, 1);

    // default dwell and settle for the link-up budget
    i_dwell   = LINK_CFG_DEFAULT.dwell;
    i_settle  = LINK_CFG_DEFAULT.settle;
    i_min_eye = LINK_CFG_DEFAULT.min_eye;
    set_lanes(0);
    sweep(0, 0, cycles);
    check_lanes("default", 0, 1'b1);
    $display("sweep at dwell %0d, settle %0d: %0d link cycles", i_dwell, i_settle, cycles);
    if (cycles > BUDGET_CYCLES) begin
      $error("sweep took %0d link cycles", cycles);
      errors++;
    end

    if (errors != 0) $fatal(1, "tb_eye_sweep: %0d errors", errors);
    $display("tb_eye_sweep: 1 passed, 0 failed");
    $finish;
  end

endmodule
