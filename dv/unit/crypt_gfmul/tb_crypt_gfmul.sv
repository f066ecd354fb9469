module tb_crypt_gfmul;
  import rd2d_crypt_pkg::*;
  import rd2d_crypt_ref_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned CHAINS = 3;
  localparam int unsigned FULL_RATE_CHAINS = 300;
  localparam int unsigned GAP_CHAINS = 100;
  localparam int unsigned RESET_CHAINS = 100;
  localparam int unsigned MAX_AAD_BLOCKS = 12;
  localparam int unsigned IDENTITY_PRODUCTS = 200;
  localparam int unsigned RESET_AFTER = 200;

  // the polynomial 1 is the block's first bit
  localparam block_t ONE = block_t'(8'h80);

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic   i_rst_n;
  logic   in_valid;
  block_t in_a;
  block_t in_b;
  logic   out_valid;
  block_t out_product;

  rd2d_crypt_gfmul u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (in_valid),
      .i_a      (in_a),
      .i_b      (in_b),
      .o_valid  (out_valid),
      .o_product(out_product)
  );

  // one ghash per chain, each a tag of libcrypto's aes-256-gcm over an empty message
  typedef struct {
    block_t      hash_key;
    block_t      blocks[$];
    int unsigned next;
    block_t      digest;
    block_t      expected;
  } chain_t;

  chain_t      chains           [CHAINS];
  logic        in_flight        [CHAINS];
  int unsigned flight_chain     [     $];
  longint      flight_cycle     [     $];
  block_t      identity_expected[     $];
  longint      cycle;
  int unsigned chains_checked;
  int unsigned chains_started;
  int unsigned chains_wanted;
  int unsigned products;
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

  always @(posedge i_clk) cycle <= cycle + 1;

  function automatic block_t byte_swap(input logic [63:0] value);
    block_t block;
    block = '0;
    for (int k = 0; k < 8; k++) block[8*k+:8] = value[8*(7-k)+:8];
    return block;
  endfunction

  function automatic chain_t new_chain();
    chain_t chain;
    key_t key;
    logic [IV_W-1:0] iv;
    logic [8*AAD_MAX_BYTES-1:0] aad;
    bit [BLOCK_W-1:0] tag;
    block_t counter_block;
    int unsigned count;

    key = random_key();
    iv = IV_W'(random_key());
    count = $urandom_range(MAX_AAD_BLOCKS, 1);
    aad = '0;
    for (int n = 0; n < count; n++) begin
      chain.blocks.push_back(random_block());
      aad[BLOCK_W*n+:BLOCK_W] = chain.blocks[n];
    end
    chain.blocks.push_back(byte_swap(64'(BLOCK_W * count)));
    if (rd2d_aes256_gcm_tag(key, iv, aad, int'(count * BLOCK_BYTES), tag) != 0) begin
      $fatal(1, "libcrypto aes-256-gcm failed");
    end

    // the tag is the digest masked with the cipher of the first counter block
    counter_block = {8'h01, 24'h0, iv};
    chain.hash_key = encrypt(key, '0);
    chain.expected = tag ^ encrypt(key, counter_block);
    chain.digest = '0;
    chain.next = 0;
    return chain;
  endfunction

  // a product leaves two clocks after the edge that takes it
  task automatic retire();
    int unsigned c;
    if (!out_valid) return;
    if (flight_chain.size() == 0) begin
      $error("product without a multiplication");
      errors++;
      return;
    end
    c = flight_chain.pop_front();
    if (cycle - flight_cycle.pop_front() != GF_MUL_LATENCY) begin
      $error("product left after %0d clocks", cycle - flight_cycle[0]);
      errors++;
    end
    products++;
    if (c == CHAINS) begin
      if (out_product !== identity_expected.pop_front()) begin
        $error("product with one: got %032h", out_product);
        errors++;
      end
      return;
    end
    in_flight[c] = 1'b0;
    chains[c].digest = out_product;
    chains[c].next++;
    if (chains[c].next == chains[c].blocks.size()) begin
      if (chains[c].digest !== chains[c].expected) begin
        $error("chain %0d: ghash %032h, expected %032h from the gcm tag", chains_checked,
               chains[c].digest, chains[c].expected);
        errors++;
      end
      chains_checked++;
      if (chains_started < chains_wanted) begin
        chains[c] = new_chain();
        chains_started++;
      end
    end
  endtask

  function automatic logic chain_ready(input int unsigned c);
    return !in_flight[c] && chains[c].next < chains[c].blocks.size();
  endfunction

  // one multiplication by a ready chain, or none
  task automatic issue(input logic allow);
    int unsigned ready[$];
    int unsigned c;
    in_valid = 1'b0;
    in_a = random_block();
    in_b = random_block();
    for (int k = 0; k < CHAINS; k++) if (chain_ready(k)) ready.push_back(k);
    if (!allow || ready.size() == 0) return;
    c = ready[$urandom_range(ready.size()-1, 0)];
    in_valid = 1'b1;
    in_a = chains[c].digest ^ chains[c].blocks[chains[c].next];
    in_b = chains[c].hash_key;
    in_flight[c] = 1'b1;
    flight_chain.push_back(c);
    flight_cycle.push_back(cycle);
  endtask

  task automatic start_chains();
    for (int c = 0; c < CHAINS; c++) begin
      if (!chain_ready(c) && !in_flight[c] && chains_started < chains_wanted) begin
        chains[c] = new_chain();
        chains_started++;
      end
    end
  endtask

  // until every wanted chain is checked or the clocks run out
  task automatic run_chains(input int unsigned gap_percent, input int unsigned clocks);
    int unsigned idle;
    int unsigned spent;
    idle  = 0;
    spent = 0;
    start_chains();
    while (chains_checked < chains_wanted && spent < clocks) begin
      @(negedge i_clk);
      retire();
      issue($urandom_range(99, 0) >= gap_percent);
      idle += int'(!in_valid);
      spent++;
    end
    $display("%0d clocks, %0d without a multiplication", spent, idle);
  endtask

  initial begin
    i_rst_n = 1'b0;
    in_valid = 1'b0;
    in_a = '0;
    in_b = '0;
    cycle = 0;
    chains_checked = 0;
    chains_started = 0;
    chains_wanted = 0;
    products = 0;
    errors = 0;
    for (int c = 0; c < CHAINS; c++) begin
      in_flight[c]   = 1'b0;
      chains[c].next = 0;
    end
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;

    // products with one, back to back
    for (int n = 0; n < IDENTITY_PRODUCTS; n++) begin
      @(negedge i_clk);
      retire();
      in_valid = 1'b1;
      in_a = random_block();
      in_b = ONE;
      identity_expected.push_back(in_a);
      flight_chain.push_back(CHAINS);
      flight_cycle.push_back(cycle);
    end
    repeat (GF_MUL_LATENCY + 1) begin
      @(negedge i_clk);
      retire();
      in_valid = 1'b0;
    end

    // ghash chains, a multiplication on every clock and then with gaps
    chains_wanted += FULL_RATE_CHAINS;
    run_chains(0, WATCHDOG_CYCLES);
    chains_wanted += GAP_CHAINS;
    run_chains(30, WATCHDOG_CYCLES);

    // reset with products in flight: their chains start again
    chains_wanted += RESET_CHAINS;
    run_chains(0, RESET_AFTER);
    if (flight_chain.size() == 0) $fatal(1, "no product in flight at the reset");
    i_rst_n  = 1'b0;
    in_valid = 1'b0;
    while (flight_chain.size() != 0) begin
      int unsigned c;
      c = flight_chain.pop_front();
      void'(flight_cycle.pop_front());
      in_flight[c] = 1'b0;
      chains[c].digest = '0;
      chains[c].next = 0;
    end
    repeat (2) @(negedge i_clk);
    i_rst_n = 1'b1;
    run_chains(0, WATCHDOG_CYCLES);

    repeat (GF_MUL_LATENCY + 1) @(negedge i_clk);
    if (out_valid || flight_chain.size() != 0) begin
      $error("multiplier not empty at the end");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_crypt_gfmul failed: %0d errors", errors);
    $display("tb_crypt_gfmul passed: %0d ghash chains matched libcrypto's gcm tags, %0d products",
             chains_checked, products);
    $finish;
  end

endmodule
