module tb_crypt_key
  import rd2d_crypt_pkg::*;
  import rd2d_crypt_ref_pkg::*;
#(
    parameter int unsigned STACKS = 2
);

  localparam int unsigned POWERS = HASH_POWERS;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned COMMIT_CLOCKS = 256;
  localparam int unsigned RESET_EVERY = 4000;

  // the polynomial 1 is the block's first bit
  localparam block_t ONE = block_t'(8'h80);

  typedef block_t [POWERS-1:0] powers_t;
  typedef logic [SIDES-1:0][STREAMS-1:0][SETS-1:0] set_flags_t;
  typedef logic [STACKS-1:0][STREAMS-1:0] stack_bits_t;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic                                                         i_rst_n;
  logic                                                         wr_valid;
  logic                                                         wr_ready;
  logic                                                         wr_side;
  stream_t                                                      wr_stream;
  logic                                                         wr_set;
  key_t                                                         wr_key;
  fixed_t                                                       wr_fixed;
  logic        [STREAMS-1:0]                                    switch_req;
  logic        [STREAMS-1:0]                                    invalidate;
  stack_bits_t                                                  tx_switch;
  stack_bits_t                                                  tx_switch_pending;
  stack_bits_t                                                  tx_set;
  stack_bits_t                                                  rx_switch;
  stack_bits_t                                                  rx_retire;
  stack_bits_t                                                  rx_exchange;
  stack_bits_t                                                  rx_exchange_set;
  stack_bits_t                                                  rx_exchange_valid;
  stack_bits_t                                                  rx_set;
  stack_bits_t                                                  rx_keep;
  schedule_t   [  SIDES-1:0][STREAMS-1:0][SETS-1:0]             schedule;
  block_t      [  SIDES-1:0][STREAMS-1:0][SETS-1:0][POWERS-1:0] powers;
  fixed_t      [  SIDES-1:0][STREAMS-1:0][SETS-1:0]             fixed;
  set_flags_t                                                   key_valid;
  logic        [STREAMS-1:0]                                    switch_pending;
  logic                                                         key_refused;

  rd2d_crypt_key #(
      .STACKS(STACKS),
      .POWERS(POWERS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_valid         (wr_valid),
      .o_wr_ready         (wr_ready),
      .i_wr_side          (wr_side),
      .i_wr_stream        (wr_stream),
      .i_wr_set           (wr_set),
      .i_wr_key           (wr_key),
      .i_wr_fixed         (wr_fixed),
      .i_switch_req       (switch_req),
      .i_invalidate       (invalidate),
      .i_tx_switch        (tx_switch),
      .o_tx_switch_pending(tx_switch_pending),
      .o_tx_set           (tx_set),
      .i_rx_switch        (rx_switch),
      .i_rx_retire        (rx_retire),
      .i_rx_exchange      (rx_exchange),
      .i_rx_exchange_set  (rx_exchange_set),
      .i_rx_exchange_valid(rx_exchange_valid),
      .o_rx_set           (rx_set),
      .o_rx_keep          (rx_keep),
      .o_schedule         (schedule),
      .o_powers           (powers),
      .o_fixed            (fixed),
      .o_key_valid        (key_valid),
      .o_switch_pending   (switch_pending),
      .o_key_refused      (key_refused)
  );

  // model of the key sets
  set_flags_t model_valid;
  stack_bits_t model_pending;
  stack_bits_t model_tx_set;
  stack_bits_t model_rx_set;
  stack_bits_t model_keep;
  logic model_refused;
  key_t model_key[SIDES][STREAMS][SETS];
  fixed_t model_fixed[SIDES][STREAMS][SETS];
  schedule_t expected_schedule[SIDES][STREAMS][SETS];
  powers_t expected_powers[SIDES][STREAMS][SETS];

  // commit in flight
  logic busy;
  logic checking;
  logic cancel;
  logic taken;
  int unsigned busy_clocks;
  logic target_side;
  stream_t target_stream;
  logic target_set;
  key_t target_key;
  fixed_t target_fixed;
  schedule_t target_schedule;
  powers_t target_powers;

  int unsigned errors;
  int unsigned published;
  int unsigned refused_writes;
  int unsigned cancelled;
  int unsigned requests_taken;
  int unsigned requests_refused;
  int unsigned tx_switches;
  int unsigned tx_left;
  int unsigned rx_switches;
  int unsigned rx_retired;
  int unsigned exchanges;
  int unsigned integrity_failures;
  int unsigned resets;
  int unsigned commit_clocks;
  int unsigned waited_commits;
  int unsigned written[SIDES][STREAMS];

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

  function automatic void model_reset();
    model_valid   = '0;
    model_pending = '0;
    model_tx_set  = '0;
    model_rx_set  = '0;
    model_keep    = '0;
    model_refused = 1'b0;
    busy          = 1'b0;
    checking      = 1'b0;
    cancel        = 1'b0;
    taken         = 1'b0;
  endfunction

  // One clock of events against the model. A set is left by a stack when the
  // stack switches away from it or retires it, and becomes invalid when no
  // stack has it active or kept once every event of the clock is applied.
  function automatic void model_clock(output set_flags_t invalidated);
    stack_bits_t tx_next;
    stack_bits_t rx_next;
    stack_bits_t keep_next;
    stack_bits_t pending_next;
    logic [STREAMS-1:0][SETS-1:0] tx_leaving;
    logic [STREAMS-1:0][SETS-1:0] rx_leaving;
    logic [STREAMS-1:0] rx_lost;
    logic refused;
    invalidated = '0;
    tx_leaving = '0;
    rx_leaving = '0;
    rx_lost = '0;
    refused = 1'b0;
    tx_next = model_tx_set;
    rx_next = model_rx_set;
    keep_next = model_keep;
    pending_next = model_pending;

    for (int n = 0; n < STREAMS; n++) begin
      logic idle;
      idle = !model_tx_set[0][n];
      for (int m = 0; m < STACKS; m++) begin
        if (tx_switch[m][n]) begin
          tx_leaving[n][model_tx_set[m][n]] = 1'b1;
          tx_next[m][n] = !model_tx_set[m][n];
          pending_next[m][n] = 1'b0;
          tx_switches++;
        end
      end
      if (switch_req[n] && model_pending[0][n] == 1'b0 && model_pending[STACKS-1][n] == 1'b0) begin
        if (!model_valid[SIDE_TX][n][idle]) begin
          refused = 1'b1;
          requests_refused++;
        end else if (!invalidate[n]) begin
          for (int m = 0; m < STACKS; m++) pending_next[m][n] = 1'b1;
          requests_taken++;
        end
      end

      for (int m = 0; m < STACKS; m++) begin
        if (rx_exchange[m][n]) begin
          if (!rx_exchange_valid[m][n]) begin
            rx_lost[n] = 1'b1;
          end else if (rx_exchange_set[m][n] != model_rx_set[m][n] || model_keep[m][n]) begin
            rx_leaving[n][!rx_exchange_set[m][n]] = 1'b1;
          end
          rx_next[m][n]   = rx_exchange_set[m][n];
          keep_next[m][n] = 1'b0;
          exchanges++;
        end else if (rx_switch[m][n]) begin
          rx_next[m][n]   = !model_rx_set[m][n];
          keep_next[m][n] = 1'b1;
          rx_switches++;
        end else if (rx_retire[m][n]) begin
          rx_leaving[n][!model_rx_set[m][n]] = 1'b1;
          keep_next[m][n] = 1'b0;
          rx_retired++;
        end
      end

      if (invalidate[n]) begin
        for (int m = 0; m < STACKS; m++) keep_next[m][n] = 1'b0;
        integrity_failures++;
      end
    end

    for (int n = 0; n < STREAMS; n++) begin
      for (int s = 0; s < SETS; s++) begin
        logic tx_used;
        logic rx_used;
        tx_used = 1'b0;
        rx_used = 1'b0;
        for (int m = 0; m < STACKS; m++) begin
          tx_used |= tx_next[m][n] == s[0];
          rx_used |= rx_next[m][n] == s[0] || keep_next[m][n];
        end
        invalidated[SIDE_TX][n][s] = invalidate[n] || (tx_leaving[n][s] && !tx_used);
        invalidated[SIDE_RX][n][s] = invalidate[n] || rx_lost[n] || (rx_leaving[n][s] && !rx_used);
        if (tx_leaving[n][s] && !tx_used) tx_left++;
      end
    end

    model_valid   = model_valid & ~invalidated;
    model_tx_set  = tx_next;
    model_rx_set  = rx_next;
    model_keep    = keep_next;
    model_pending = pending_next;
    model_refused = refused;
  endfunction

  task automatic check_set(input int d, input int n, input int s, input string what);
    if (schedule[d][n][s] !== expected_schedule[d][n][s]) begin
      $error("%s: side %0d stream %0d set %0d schedule differs from libcrypto", what, d, n, s);
      errors++;
    end
    for (int k = 0; k < POWERS; k++) begin
      if (powers[d][n][s][k] !== expected_powers[d][n][s][k]) begin
        $error("%s: side %0d stream %0d set %0d H^%0d %032h, expected %032h", what, d, n, s, k + 1,
               powers[d][n][s][k], expected_powers[d][n][s][k]);
        errors++;
      end
    end
    if (fixed[d][n][s] !== model_fixed[d][n][s]) begin
      $error("%s: side %0d stream %0d set %0d fixed field %08h, expected %08h", what, d, n, s,
             fixed[d][n][s], model_fixed[d][n][s]);
      errors++;
    end
  endtask

  task automatic check_state();
    if (key_valid !== model_valid) begin
      $error("key-valid flags %04h, expected %04h", key_valid, model_valid);
      errors++;
    end
    if (tx_set !== model_tx_set || rx_set !== model_rx_set || rx_keep !== model_keep) begin
      $error("sets tx %02h rx %02h keep %02h, expected %02h %02h %02h", tx_set, rx_set, rx_keep,
             model_tx_set, model_rx_set, model_keep);
      errors++;
    end
    if (tx_switch_pending !== model_pending
        || switch_pending !== (model_pending[0] | model_pending[STACKS-1])) begin
      $error("switch pending %02h, expected %02h", tx_switch_pending, model_pending);
      errors++;
    end
    if (key_refused !== model_refused) begin
      $error("refused %0b, expected %0b", key_refused, model_refused);
      errors++;
    end
    if (wr_ready !== !busy) begin
      $error("ready %0b while a commit is %0s", wr_ready, busy ? "in flight" : "not in flight");
      errors++;
    end
  endtask

  function automatic void idle_inputs();
    switch_req        = '0;
    invalidate        = '0;
    tx_switch         = '0;
    rx_switch         = '0;
    rx_retire         = '0;
    rx_exchange       = '0;
    rx_exchange_set   = '0;
    rx_exchange_valid = '0;
  endfunction

  // Events are rare enough that most commits land, and an integrity failure is
  // aimed at the stream being expanded now and then.
  function automatic void draw_events();
    idle_inputs();
    for (int n = 0; n < STREAMS; n++) begin
      if ($urandom_range(59, 0) == 0) switch_req[n] = 1'b1;
      if ($urandom_range(
              1999, 0
          ) == 0 || (busy && n == int'(target_stream) && $urandom_range(
              2999, 0
          ) == 0)) begin
        invalidate[n] = 1'b1;
      end
      for (int m = 0; m < STACKS; m++) begin
        if (model_pending[m][n] && $urandom_range(19, 0) == 0) tx_switch[m][n] = 1'b1;
        case ($urandom_range(
            399, 0
        ))
          0, 1, 2, 3, 4, 5, 6, 7: begin
            if (!model_keep[m][n]) rx_switch[m][n] = 1'b1;
          end
          8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19: begin
            if (model_keep[m][n]) rx_retire[m][n] = 1'b1;
          end
          20, 21: begin
            rx_exchange[m][n]       = 1'b1;
            rx_exchange_set[m][n]   = 1'($urandom_range(1, 0));
            rx_exchange_valid[m][n] = $urandom_range(4, 0) != 0;
          end
          default: ;
        endcase
      end
    end
  endfunction

  function automatic void draw_commit();
    wr_valid  = 1'b1;
    wr_side   = 1'($urandom_range(1, 0));
    wr_stream = stream_t'($urandom_range(STREAMS - 1, 0));
    wr_set    = 1'($urandom_range(1, 0));
    wr_key    = random_key();
    wr_fixed  = fixed_t'($urandom());
  endfunction

  initial begin
    set_flags_t  invalidated;
    int unsigned next_reset;
    i_rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_side = 1'b0;
    wr_stream = '0;
    wr_set = 1'b0;
    wr_key = '0;
    wr_fixed = '0;
    idle_inputs();
    model_reset();
    errors = 0;
    published = 0;
    refused_writes = 0;
    cancelled = 0;
    requests_taken = 0;
    requests_refused = 0;
    tx_switches = 0;
    tx_left = 0;
    rx_switches = 0;
    rx_retired = 0;
    exchanges = 0;
    integrity_failures = 0;
    resets = 0;
    commit_clocks = 0;
    waited_commits = 0;
    foreach (written[d, n]) written[d][n] = 0;
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;
    next_reset = RESET_EVERY;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // publish seen at the last edge
      if (busy && wr_ready) begin
        if (!cancel) begin
          model_valid[target_side][target_stream][target_set] = 1'b1;
          model_key[target_side][target_stream][target_set] = target_key;
          model_fixed[target_side][target_stream][target_set] = target_fixed;
          expected_schedule[target_side][target_stream][target_set] = target_schedule;
          expected_powers[target_side][target_stream][target_set] = target_powers;
          published++;
          written[target_side][target_stream]++;
        end else begin
          cancelled++;
        end
        if (busy_clocks - 1 > COMMIT_CLOCKS) begin
          $error("flag up %0d clocks after the commit, more than %0d", busy_clocks - 1,
                 COMMIT_CLOCKS);
          errors++;
        end
        commit_clocks = busy_clocks - 1;
        busy = 1'b0;
        if (!cancel) check_set(target_side, target_stream, target_set, "publish");
      end
      check_state();
      if (busy) busy_clocks++;

      // reset of the link domain, at times in the middle of a commit
      if (cycle == next_reset) begin
        i_rst_n  = 1'b0;
        wr_valid = 1'b0;
        idle_inputs();
        @(negedge i_clk);
        model_reset();
        i_rst_n = 1'b1;
        resets++;
        next_reset = cycle + RESET_EVERY / 2 + $urandom_range(RESET_EVERY, 0);
        continue;
      end

      // commits, offered while one is in flight so that they wait for ready
      if (taken) wr_valid = 1'b0;
      taken = 1'b0;
      if (!wr_valid && $urandom_range(3, 0) == 0) begin
        draw_commit();
        if (busy) waited_commits++;
      end
      draw_events();

      // a commit is taken at one edge and checked against its flag at the next
      if (busy) begin
        logic refused;
        refused  = checking && model_valid[target_side][target_stream][target_set];
        checking = 1'b0;
        model_clock(invalidated);
        if (refused) begin
          model_refused = 1'b1;
          refused_writes++;
          busy = 1'b0;
        end else if (invalidated[target_side][target_stream][target_set]) begin
          cancel = 1'b1;
        end
      end else begin
        model_clock(invalidated);
        if (wr_valid) begin
          taken           = 1'b1;
          busy            = 1'b1;
          checking        = 1'b1;
          cancel          = 1'b0;
          busy_clocks     = 1;
          target_side     = wr_side;
          target_stream   = wr_stream;
          target_set      = wr_set;
          target_key      = wr_key;
          target_fixed    = wr_fixed;
          target_schedule = key_schedule(wr_key);
          target_powers   = reference_powers(wr_key);
        end
      end
      @(negedge i_clk);
    end

    // every valid set against libcrypto at the end
    wr_valid = 1'b0;
    idle_inputs();
    if (checking && model_valid[target_side][target_stream][target_set]) cancel = 1'b1;
    while (busy) begin
      @(negedge i_clk);
      if (wr_ready) begin
        busy = 1'b0;
        if (!cancel) begin
          model_valid[target_side][target_stream][target_set] = 1'b1;
          model_fixed[target_side][target_stream][target_set] = target_fixed;
          expected_schedule[target_side][target_stream][target_set] = target_schedule;
          expected_powers[target_side][target_stream][target_set] = target_powers;
          published++;
        end
      end
    end
    @(negedge i_clk);
    model_refused = 1'b0;
    check_state();
    foreach (written[d, n]) begin
      for (int s = 0; s < SETS; s++) begin
        if (model_valid[d][n][s]) check_set(d, n, s, "end");
      end
      if (written[d][n] == 0) begin
        $error("side %0d stream %0d never written", d, n);
        errors++;
      end
    end

    if (refused_writes == 0 || cancelled == 0 || requests_taken == 0 || requests_refused == 0
        || tx_left == 0 || rx_retired == 0 || exchanges == 0 || integrity_failures == 0
        || resets == 0 || waited_commits == 0) begin
      $error("a case was not reached");
      errors++;
    end

    $display("commits %0d published, %0d refused, %0d cancelled, %0d offered while busy",
             published, refused_writes, cancelled, waited_commits);
    $display("switch requests %0d taken, %0d refused; tx switches %0d, sets left %0d",
             requests_taken, requests_refused, tx_switches, tx_left);
    $display("rx switches %0d, retired %0d, exchanges %0d; integrity failures %0d; resets %0d",
             rx_switches, rx_retired, exchanges, integrity_failures, resets);
    $display("last set published %0d clocks after its commit was taken", commit_clocks);
    if (errors != 0) $fatal(1, "tb_crypt_key failed: %0d errors", errors);
    $display("tb_crypt_key passed: %0d key sets expanded, schedules and H powers matched libcrypto",
             published);
    $finish;
  end

endmodule
