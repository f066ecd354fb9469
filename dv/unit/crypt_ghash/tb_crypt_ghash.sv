module tb_crypt_ghash;
  import rd2d_crypt_pkg::*;
  import rd2d_crypt_ref_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SLOTS = 15;
  localparam int unsigned BLOCKS = SLOTS + 1;
  localparam int unsigned EPOCH_FLITS = 32;
  localparam int unsigned LATENCY = 8;
  localparam int unsigned GCM_EPOCHS = 300;
  localparam int unsigned BACK_TO_BACK_EPOCHS = 300;
  localparam int unsigned GAPPED_EPOCHS = 300;
  localparam int unsigned RESETS = 30;

  localparam block_t ONE = block_t'(8'h80);

  typedef block_t [BLOCKS-1:0] powers_t;
  typedef block_t [SLOTS-1:0] slots_t;

  typedef struct {
    block_t      ghash;
    int unsigned due;
  } expected_t;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic                i_rst_n;
  logic                valid;
  logic                start;
  logic                last;
  logic    [SLOTS-1:0] mask;
  block_t              header;
  slots_t              slots;
  powers_t             powers;
  logic                ghash_valid;
  block_t              ghash;

  rd2d_crypt_ghash #(
      .SLOTS      (SLOTS),
      .EPOCH_FLITS(EPOCH_FLITS)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid),
      .i_start (start),
      .i_end   (last),
      .i_mask  (mask),
      .i_header(header),
      .i_slots (slots),
      .i_powers(powers),
      .o_valid (ghash_valid),
      .o_ghash (ghash)
  );

  int unsigned now;
  always @(posedge i_clk) now <= now + 1;

  expected_t   pending         [$];
  int unsigned checked;
  int unsigned pushed;
  int unsigned lost;
  int unsigned resets_done;
  int unsigned errors;
  int unsigned empty_masks;
  int unsigned full_masks;
  int unsigned long_epochs;
  int unsigned adjacent_epochs;
  int unsigned bare_flits;
  logic        reset_seen;

  initial begin
    int unsigned cycles;
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge i_clk);
      cycles++;
    end
    $fatal(1, "watchdog expired");
  end

  // outputs, read at the falling edge
  task automatic tick();
    expected_t expected;
    @(negedge i_clk);
    if (reset_seen) begin
      if (ghash_valid !== 1'b0) begin
        $error("ghash valid %b after a reset edge", ghash_valid);
        errors++;
      end
    end else if (ghash_valid === 1'b1) begin
      if (pending.size() == 0) begin
        $error("ghash %032h with no epoch pending", ghash);
        errors++;
      end else begin
        expected = pending.pop_front();
        if (expected.due != now) begin
          $error("ghash at clock %0d, expected at %0d", now, expected.due);
          errors++;
        end
        if (ghash !== expected.ghash) begin
          $error("ghash %032h, expected %032h", ghash, expected.ghash);
          errors++;
        end
        checked++;
      end
    end else if (ghash_valid !== 1'b0) begin
      $error("ghash valid %b", ghash_valid);
      errors++;
    end else if (pending.size() != 0 && pending[0].due <= now) begin
      $error("no ghash at clock %0d", now);
      errors++;
      void'(pending.pop_front());
    end
    reset_seen = !i_rst_n;
  endtask

  function automatic slots_t random_slots();
    slots_t value;
    for (int s = 0; s < SLOTS; s++) value[s] = random_block();
    return value;
  endfunction

  function automatic powers_t random_powers();
    powers_t value;
    for (int k = 0; k < BLOCKS; k++) value[k] = random_block();
    return value;
  endfunction

  function automatic block_t multiply(input block_t x, input block_t y);
    bit [BLOCK_W-1:0] product;
    void'(rd2d_gcm_multiply(x, y, product));
    return product;
  endfunction

  function automatic powers_t powers_of(input block_t hash_key);
    powers_t value;
    value[0] = hash_key;
    for (int k = 1; k < BLOCKS; k++) value[k] = multiply(value[k-1], hash_key);
    return value;
  endfunction

  function automatic block_t length_block(input int unsigned flits, input int unsigned blocks);
    bit [63:0] header_bits;
    bit [63:0] cipher_bits;
    block_t    value;
    header_bits = 64'(flits) * BLOCK_W;
    cipher_bits = 64'(blocks) * BLOCK_W;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8]    = header_bits[56-8*i+:8];
      value[64+8*i+:8] = cipher_bits[56-8*i+:8];
    end
    return value;
  endfunction

  function automatic logic [SLOTS-1:0] random_mask();
    int unsigned pick;
    logic [SLOTS-1:0] value;
    pick = $urandom_range(9, 0);
    if (pick == 0) return '0;
    if (pick == 1) return '1;
    value = SLOTS'($urandom());
    if (pick < 4) value = value & SLOTS'($urandom());
    if (pick > 7) value = value | SLOTS'($urandom());
    return value;
  endfunction

  // gap and bare-flit inputs carry noise, which the unit must not take
  task automatic drive_idle();
    valid  = 1'b0;
    start  = 1'b0;
    last   = 1'b0;
    mask   = SLOTS'($urandom());
    header = random_block();
    slots  = random_slots();
    powers = random_powers();
    tick();
  endtask

  task automatic push(input block_t value);
    expected_t expected;
    expected.ghash = value;
    expected.due   = now + LATENCY;
    pending.push_back(expected);
    pushed++;
  endtask

  // One-flit epochs, each against an AES-256-GCM tag with the header as AAD
  // and the stream's slots 0 to n-1 as plaintext. The model is checked on
  // the same epoch.
  task automatic gcm_epoch();
    key_t key;
    bit [IV_W-1:0] iv;
    block_t hash_key;
    block_t j0;
    block_t tag;
    block_t model;
    block_t head;
    bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] plain;
    bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] cipher;
    bit [GHASH_MAX_BLOCKS*BLOCK_W-1:0] chain;
    bit [BLOCK_W-1:0] tag_bits;
    bit [BLOCK_W-1:0] model_bits;
    int unsigned n;

    key = random_key();
    head = random_block();
    iv = head[IV_W-1:0];
    head = random_block();
    n = $urandom_range(3, 0) == 0 ? ($urandom_range(1, 0) == 0 ? 0 : SLOTS) :
        $urandom_range(SLOTS, 0);
    for (int s = 0; s < GCM_MAX_BLOCKS; s++) plain[BLOCK_W*s+:BLOCK_W] = random_block();
    if (rd2d_aes256_gcm_encrypt(key, iv, head, plain, int'(n), cipher, tag_bits) != 0) begin
      $fatal(1, "libcrypto aes-256-gcm failed");
    end
    tag = tag_bits;
    hash_key = encrypt(key, '0);
    j0 = {8'h01, 24'h0, iv};

    chain = '0;
    chain[0+:BLOCK_W] = head;
    for (int s = 0; s < n; s++) chain[BLOCK_W*(s+1)+:BLOCK_W] = cipher[BLOCK_W*s+:BLOCK_W];
    chain[BLOCK_W*(n+1)+:BLOCK_W] = length_block(1, n);
    void'(rd2d_ghash(hash_key, chain, int'(n + 2), model_bits));
    model = model_bits;
    if ((model ^ encrypt(key, j0)) !== tag) begin
      $error("model ghash %032h does not give the tag %032h", model, tag);
      errors++;
    end

    valid  = 1'b1;
    start  = 1'b1;
    last   = 1'b1;
    mask   = SLOTS'((1 << n) - 1);
    header = head;
    slots  = random_slots();
    for (int s = 0; s < n; s++) slots[s] = cipher[BLOCK_W*s+:BLOCK_W];
    powers = powers_of(hash_key);
    push(tag ^ encrypt(key, j0));
    tick();
  endtask

  // An epoch of random flits against the model. Flits in which the stream is
  // not secure, gaps, and a reset after abort_at flits are drawn on request.
  task automatic epoch(input int unsigned flits, input bit gaps, input int unsigned abort_at);
    powers_t keys;
    block_t hash_key;
    bit [GHASH_MAX_BLOCKS*BLOCK_W-1:0] chain;
    bit [BLOCK_W-1:0] model_bits;
    int unsigned count;
    int unsigned secure_flits;
    int unsigned cipher_blocks;
    logic secure;

    hash_key = random_block();
    keys = powers_of(hash_key);
    chain = '0;
    count = 0;
    secure_flits = 0;
    cipher_blocks = 0;
    if (flits == EPOCH_FLITS) long_epochs++;

    for (int f = 0; f < flits; f++) begin
      if (f == abort_at) begin
        i_rst_n = 1'b0;
        lost += pending.size();
        pending.delete();
        resets_done++;
        repeat ($urandom_range(3, 1)) drive_idle();
        i_rst_n = 1'b1;
        return;
      end
      if (gaps && f > 0) begin
        while ($urandom_range(2, 0) == 0) drive_idle();
      end
      secure = $urandom_range(9, 0) != 0;
      valid  = secure;
      start  = f == 0;
      last   = f == flits - 1;
      mask   = random_mask();
      header = random_block();
      slots  = random_slots();
      powers = keys;
      if (secure) begin
        if (mask == '0) empty_masks++;
        if (mask == '1) full_masks++;
        chain[BLOCK_W*count+:BLOCK_W] = header;
        count++;
        secure_flits++;
        for (int s = 0; s < SLOTS; s++) begin
          if (mask[s]) begin
            chain[BLOCK_W*count+:BLOCK_W] = slots[s];
            count++;
            cipher_blocks++;
          end
        end
      end else begin
        bare_flits++;
        mask = SLOTS'($urandom());
        if (!start && !last) powers = random_powers();
      end
      if (last) begin
        chain[BLOCK_W*count+:BLOCK_W] = length_block(secure_flits, cipher_blocks);
        count++;
        void'(rd2d_ghash(hash_key, chain, int'(count), model_bits));
        push(model_bits);
      end
      tick();
    end
  endtask

  task automatic between(input bit adjacent);
    if (adjacent) begin
      adjacent_epochs++;
    end else begin
      repeat ($urandom_range(3, 1)) drive_idle();
    end
  endtask

  initial begin
    i_rst_n = 1'b0;
    reset_seen = 1'b1;
    checked = 0;
    pushed = 0;
    lost = 0;
    resets_done = 0;
    errors = 0;
    empty_masks = 0;
    full_masks = 0;
    long_epochs = 0;
    adjacent_epochs = 0;
    bare_flits = 0;
    repeat (3) drive_idle();
    i_rst_n = 1'b1;
    drive_idle();

    for (int n = 0; n < GCM_EPOCHS; n++) begin
      gcm_epoch();
      between($urandom_range(2, 0) != 0);
    end

    for (int n = 0; n < BACK_TO_BACK_EPOCHS; n++) begin
      epoch(n % 8 == 0 ? EPOCH_FLITS : $urandom_range(EPOCH_FLITS, 1), 1'b0, EPOCH_FLITS);
      between($urandom_range(3, 0) != 0);
    end

    for (int n = 0; n < GAPPED_EPOCHS; n++) begin
      epoch($urandom_range(EPOCH_FLITS, 1), 1'b1, EPOCH_FLITS);
      between($urandom_range(1, 0) != 0);
    end

    // reset part way through an epoch, sometimes with results in flight
    for (int n = 0; n < RESETS; n++) begin
      int unsigned flits;
      flits = $urandom_range(EPOCH_FLITS, 2);
      epoch(flits, n % 2 == 1, $urandom_range(flits - 1, n % 3 == 0 ? 0 : 1));
      epoch($urandom_range(EPOCH_FLITS, 1), 1'b0, EPOCH_FLITS);
      between(1'b1);
      epoch($urandom_range(EPOCH_FLITS, 1), 1'b1, EPOCH_FLITS);
      between(1'b0);
    end

    repeat (LATENCY + 2) drive_idle();

    if (pending.size() != 0 || checked + lost != pushed) begin
      $error("%0d epochs ended, %0d checked and %0d lost to a reset", pushed, checked, lost);
      errors++;
    end
    if (empty_masks == 0 || full_masks == 0 || long_epochs == 0 || adjacent_epochs == 0
        || bare_flits == 0 || resets_done != RESETS) begin
      $error("cases missed: %0d empty, %0d full, %0d long, %0d adjacent, %0d bare, %0d resets",
             empty_masks, full_masks, long_epochs, adjacent_epochs, bare_flits, resets_done);
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_crypt_ghash failed: %0d errors", errors);
    $display(
        "tb_crypt_ghash passed: %0d epochs matched (%0d against libcrypto), %0d resets, %0d lost",
        checked, GCM_EPOCHS, resets_done, lost);
    $finish;
  end

endmodule
