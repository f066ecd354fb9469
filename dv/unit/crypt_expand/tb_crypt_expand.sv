module tb_crypt_expand;
  import rd2d_crypt_pkg::*;
  import rd2d_crypt_ref_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned KEYS = 200;
  localparam int unsigned RESETS = 20;
  localparam int unsigned BUSY_CLOCKS = ROUNDS;

  // FIPS-197 appendix A.3, round key 2
  localparam key_t FIPS_KEY = 256'h1f1e1d1c1b1a191817161514131211100f0e0d0c0b0a09080706050403020100;
  localparam block_t FIPS_ROUND_KEY_2 = 128'h9cc072a593ce7fa998c476a19fc273a5;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic      i_rst_n;
  logic      start;
  key_t      key;
  logic      busy;
  logic      done;
  schedule_t schedule;
  block_t    hash_key;

  rd2d_crypt_expand u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (start),
      .i_key     (key),
      .o_busy    (busy),
      .o_done    (done),
      .o_schedule(schedule),
      .o_hash_key(hash_key)
  );

  int unsigned checked;
  int unsigned errors;

  initial begin
    int unsigned cycles;
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge i_clk);
      cycles++;
    end
    $fatal(1, "watchdog expired");
  end

  task automatic check(input key_t expanded, input string what);
    schedule_t expected;
    expected = key_schedule(expanded);
    for (int r = 0; r < ROUND_KEYS; r++) begin
      if (schedule[r] !== expected[r]) begin
        $error("%s: round key %0d %032h, expected %032h", what, r, schedule[r], expected[r]);
        errors++;
      end
    end
    if (hash_key !== encrypt(expanded, '0)) begin
      $error("%s: hash key %032h, expected %032h", what, hash_key, encrypt(expanded, '0));
      errors++;
    end
    checked++;
  endtask

  // one expansion, with other keys offered while it runs, which must be ignored
  task automatic expand(input key_t next_key);
    int unsigned clocks;
    start = 1'b1;
    key   = next_key;
    @(negedge i_clk);
    if (!busy) begin
      $error("start not taken");
      errors++;
    end
    clocks = 0;
    while (busy) begin
      start = $urandom_range(3, 0) == 0;
      key   = random_key();
      clocks++;
      @(negedge i_clk);
    end
    if (clocks != BUSY_CLOCKS) begin
      $error("busy for %0d clocks, expected %0d", clocks, BUSY_CLOCKS);
      errors++;
    end
    if (!done) begin
      $error("no done after busy");
      errors++;
    end
    check(next_key, "expansion");
  endtask

  initial begin
    schedule_t fips_schedule;
    i_rst_n = 1'b0;
    start   = 1'b0;
    key     = '0;
    checked = 0;
    errors  = 0;
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;
    @(negedge i_clk);
    if (busy || done) $fatal(1, "busy or done out of reset");

    // known answer
    fips_schedule = key_schedule(FIPS_KEY);
    if (fips_schedule[2] !== FIPS_ROUND_KEY_2) $fatal(1, "reference misses FIPS-197 A.3");
    expand(FIPS_KEY);
    start = 1'b0;
    @(negedge i_clk);
    if (done) begin
      $error("done for more than one clock");
      errors++;
    end

    // random keys, each started on the clock that the last one is done
    for (int n = 0; n < KEYS; n++) begin
      expand(random_key());
      if ($urandom_range(1, 0) == 0) begin
        start = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge i_clk);
      end
    end

    // reset part way through, and a full expansion after it
    for (int n = 0; n < RESETS; n++) begin
      start = 1'b1;
      key   = random_key();
      @(negedge i_clk);
      start = 1'b0;
      repeat ($urandom_range(BUSY_CLOCKS - 1, 0)) @(negedge i_clk);
      i_rst_n = 1'b0;
      @(negedge i_clk);
      i_rst_n = 1'b1;
      if (busy || done) begin
        $error("busy or done after a reset");
        errors++;
      end
      expand(random_key());
    end

    if (errors != 0) $fatal(1, "tb_crypt_expand failed: %0d errors", errors);
    $display("tb_crypt_expand passed: %0d schedules and hash keys checked against libcrypto",
             checked);
    $finish;
  end

endmodule
