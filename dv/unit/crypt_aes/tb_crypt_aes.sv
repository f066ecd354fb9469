module tb_crypt_aes;
  import rd2d_crypt_pkg::*;
  import rd2d_crypt_ref_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned STREAM_BLOCKS = 3000;
  localparam int unsigned GAP_BLOCKS = 1000;
  localparam int unsigned KEY_PAIRS = 4;
  localparam int unsigned RESET_AFTER = 500;
  localparam int unsigned RESET_CYCLES = 3;

  // FIPS-197 appendix C.3
  localparam key_t FIPS_KEY = 256'h1f1e1d1c1b1a191817161514131211100f0e0d0c0b0a09080706050403020100;
  localparam block_t FIPS_PLAIN = 128'hffeeddccbbaa99887766554433221100;
  localparam block_t FIPS_CIPHER = 128'h8960494b9049fceabf456751cab7a28e;

  typedef struct {
    logic   key_sel;
    block_t block;
    longint cycle;
  } expect_t;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic                      i_rst_n;
  schedule_t [SCHEDULES-1:0] schedules;
  logic                      in_valid;
  logic                      in_key_sel;
  block_t                    in_block;
  logic                      out_valid;
  logic                      out_key_sel;
  block_t                    out_block;

  rd2d_crypt_aes u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_schedules(schedules),
      .i_valid    (in_valid),
      .i_key_sel  (in_key_sel),
      .i_block    (in_block),
      .o_valid    (out_valid),
      .o_key_sel  (out_key_sel),
      .o_block    (out_block)
  );

  key_t        keys             [SCHEDULES];
  expect_t     expected         [        $];
  longint      cycle;
  int unsigned checked;
  int unsigned errors;
  int unsigned late_after_reset;

  always @(posedge i_clk) cycle <= cycle + 1;

  // scoreboard
  always @(posedge i_clk) begin
    if (i_rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("output block without an input block");
        errors++;
      end else begin
        expect_t head;
        head = expected.pop_front();
        if (out_block !== head.block || out_key_sel !== head.key_sel) begin
          $error("block %0d: got %032h key %0d, expected %032h key %0d", checked, out_block,
                 out_key_sel, head.block, head.key_sel);
          errors++;
        end
        if (cycle - head.cycle != AES_LATENCY) begin
          $error("block %0d left after %0d clocks", checked, cycle - head.cycle);
          errors++;
        end
        checked++;
      end
    end
  end

  initial begin
    int unsigned cycles;
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge i_clk);
      cycles++;
    end
    $fatal(1, "watchdog expired");
  end

  task automatic load_keys();
    for (int k = 0; k < SCHEDULES; k++) begin
      keys[k] = random_key();
      schedules[k] = key_schedule(keys[k]);
    end
  endtask

  // one block at the next edge, in the clock after the previous one
  task automatic send(input logic key_sel, input block_t block);
    expect_t entry;
    in_valid = 1'b1;
    in_key_sel = key_sel;
    in_block = block;
    entry.key_sel = key_sel;
    entry.block = encrypt(keys[key_sel], block);
    entry.cycle = cycle;
    expected.push_back(entry);
    @(negedge i_clk);
    in_valid   = 1'b0;
    in_key_sel = 1'($urandom());
    in_block   = random_block();
  endtask

  task automatic idle(input int unsigned clocks);
    repeat (clocks) @(negedge i_clk);
  endtask

  task automatic drain();
    idle(AES_LATENCY + 2);
    if (expected.size() != 0) begin
      $error("%0d blocks still expected after the pipeline drained", expected.size());
      errors++;
      expected.delete();
    end
  endtask

  initial begin
    i_rst_n    = 1'b0;
    in_valid   = 1'b0;
    in_key_sel = 1'b0;
    in_block   = '0;
    cycle      = 0;
    checked    = 0;
    errors     = 0;
    idle(3);
    i_rst_n = 1'b1;
    idle(2);

    // known answer, through the reference and the pipeline
    if (encrypt(FIPS_KEY, FIPS_PLAIN) !== FIPS_CIPHER) $fatal(1, "reference misses FIPS-197 C.3");
    keys[0] = FIPS_KEY;
    keys[1] = random_key();
    schedules[0] = key_schedule(keys[0]);
    schedules[1] = key_schedule(keys[1]);
    send(1'b0, FIPS_PLAIN);
    drain();

    // back-to-back blocks, the schedule chosen at random every clock
    for (int pair = 0; pair < KEY_PAIRS; pair++) begin
      load_keys();
      for (int n = 0; n < STREAM_BLOCKS / KEY_PAIRS; n++) begin
        send(1'($urandom()), random_block());
      end
      drain();
    end

    // gaps and runs of one schedule
    load_keys();
    for (int n = 0; n < GAP_BLOCKS; n++) begin
      if ($urandom_range(3, 0) == 0) idle($urandom_range(4, 1));
      send(n / 16 % 2 == 1, random_block());
    end
    drain();

    // reset with a full pipeline, and the stream again at once
    load_keys();
    for (int n = 0; n < RESET_AFTER; n++) send(1'($urandom()), random_block());
    i_rst_n = 1'b0;
    expected.delete();
    idle(RESET_CYCLES);
    i_rst_n = 1'b1;
    for (int n = 0; n < RESET_AFTER; n++) send(1'($urandom()), random_block());
    drain();

    if (errors != 0) $fatal(1, "tb_crypt_aes failed: %0d errors", errors);
    $display("tb_crypt_aes passed: %0d blocks checked against libcrypto", checked);
    $finish;
  end

endmodule
