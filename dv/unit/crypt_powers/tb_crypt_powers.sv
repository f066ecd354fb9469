module tb_crypt_powers;
  import rd2d_crypt_pkg::*;
  import rd2d_crypt_ref_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned POWERS = 16;
  localparam int unsigned BUSY_CLOCKS = 2 * POWERS - 1;
  localparam int unsigned KEYS = 40;
  localparam int unsigned RESETS = 10;

  // the polynomial 1 is the block's first bit
  localparam block_t ONE = block_t'(8'h80);

  typedef block_t [POWERS-1:0] powers_t;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic    i_rst_n;
  logic    start;
  block_t  hash_key;
  logic    busy;
  logic    done;
  powers_t powers;

  rd2d_crypt_powers #(
      .POWERS(POWERS)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (start),
      .i_hash_key(hash_key),
      .o_busy    (busy),
      .o_done    (done),
      .o_powers  (powers)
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

  // Two gcm tags under one key and iv, over m blocks of aad that differ only in
  // a first block of one, differ by H^(m+1).
  function automatic powers_t reference_powers(input key_t key);
    powers_t expected;
    logic [IV_W-1:0] iv;
    logic [8*AAD_MAX_BYTES-1:0] aad;
    bit [BLOCK_W-1:0] tag_one;
    bit [BLOCK_W-1:0] tag_zero;
    iv = IV_W'(random_key());
    expected[0] = encrypt(key, '0);
    for (int m = 1; m < POWERS; m++) begin
      aad = '0;
      if (rd2d_aes256_gcm_tag(key, iv, aad, int'(m * BLOCK_BYTES), tag_zero) != 0) begin
        $fatal(1, "libcrypto aes-256-gcm failed");
      end
      aad[BLOCK_W-1:0] = ONE;
      if (rd2d_aes256_gcm_tag(key, iv, aad, int'(m * BLOCK_BYTES), tag_one) != 0) begin
        $fatal(1, "libcrypto aes-256-gcm failed");
      end
      expected[m] = tag_one ^ tag_zero;
    end
    return expected;
  endfunction

  task automatic run(input key_t key);
    powers_t expected;
    int unsigned clocks;
    expected = reference_powers(key);
    start    = 1'b1;
    hash_key = expected[0];
    @(negedge i_clk);
    clocks = 0;
    while (busy) begin
      start    = $urandom_range(3, 0) == 0;
      hash_key = random_block();
      clocks++;
      @(negedge i_clk);
    end
    start = 1'b0;
    if (clocks != BUSY_CLOCKS || !done) begin
      $error("busy for %0d clocks and done %0b, expected %0d clocks and done", clocks, done,
             BUSY_CLOCKS);
      errors++;
    end
    for (int k = 0; k < POWERS; k++) begin
      if (powers[k] !== expected[k]) begin
        $error("H^%0d: %032h, expected %032h", k + 1, powers[k], expected[k]);
        errors++;
      end
    end
    checked++;
  endtask

  initial begin
    i_rst_n  = 1'b0;
    start    = 1'b0;
    hash_key = '0;
    checked  = 0;
    errors   = 0;
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;
    @(negedge i_clk);

    for (int n = 0; n < KEYS; n++) begin
      run(random_key());
      if ($urandom_range(1, 0) == 0) repeat ($urandom_range(3, 1)) @(negedge i_clk);
    end

    // reset part way through, and a full run after it
    for (int n = 0; n < RESETS; n++) begin
      start    = 1'b1;
      hash_key = random_block();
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
      run(random_key());
    end

    if (errors != 0) $fatal(1, "tb_crypt_powers failed: %0d errors", errors);
    $display("tb_crypt_powers passed: H^1 to H^%0d of %0d hash keys matched libcrypto", POWERS,
             checked);
    $finish;
  end

endmodule
