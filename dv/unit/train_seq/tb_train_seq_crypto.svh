  // crypto messages and decisions of each die
  bit crypto_watch = 0;
  fail_payload_t crypt_fails[2][$];
  int crypt_sent[2];
  int ctr_sent[2];
  int ctr_failure_sent[2][CRYPT_STREAMS];
  int exchanges[2];
  int exchange_failures[2];
  int changes[2];
  int drains[2];
  int held_events[2];
  int crypto_errors;
  int caps_fresh[2];
  logic [1:0][MAX_MODULES-1:0][CRYPT_STREAMS-1:0] low_sent;
  ctr_payload_t ctr_last[2][MAX_MODULES][CRYPT_STREAMS][2];

  for (genvar die = 0; die < 2; die++) begin : g_crypto_watch
    localparam int unsigned M = DIE_MODULES[die];
    logic tx_valid_d;
    logic [CRYPT_STREAMS-1:0][1:0] key_valid_d;

    // A message is built from the inputs of the clock before it is offered, and the flags may
    // change while it waits for the sideband, so its key flag is checked when it is offered.
    always @(posedge link_clk[die]) begin
      tx_valid_d  <= msg_tx_valid[die];
      key_valid_d <= tx_key_valid[die];
      if (crypto_watch && link_rst_n[die] && msg_tx_valid[die] && !tx_valid_d
          && msg_tx[die].code == SBM_CTR) begin
        ctr_payload_t ctr;
        ctr = tx_payload[die].ctr;
        if (ctr.valid != key_valid_d[ctr.stream][ctr.set]
            && ctr.valid != tx_key_valid[die][ctr.stream][ctr.set]) begin
          crypto_errors++;
          $error("die %0d builds SBM_CTR %0h with a key flag of %b", die, ctr,
                 tx_key_valid[die][ctr.stream]);
        end
      end
    end

    always @(posedge link_clk[die]) begin
      if (crypto_watch && link_rst_n[die]) begin
        if (msg_tx_valid[die] && seq_tx_ready[die]) begin
          unique case (msg_tx[die].code)
            SBM_CAPS: begin
              low_sent[die] <= '0;
              if (tx_payload[die].caps.fresh) caps_fresh[die]++;
            end
            SBM_FAIL: crypt_fails[die].push_back(tx_payload[die].fail);
            SBM_CRYPT: begin
              crypt_sent[die]++;
              if (DIE_CRYPTO[1-die] == 0) begin
                crypto_errors++;
                $error("die %0d sends SBM_CRYPT to a partner without the crypto build", die);
              end
              if (tx_payload[die].crypt.secure != crypt_cfg_pending[die].secure) begin
                crypto_errors++;
                $error("die %0d announces SECURE %b, its setting is %b", die,
                       tx_payload[die].crypt.secure, crypt_cfg_pending[die].secure);
              end
            end
            SBM_CTR: begin
              ctr_payload_t ctr;
              ctr = tx_payload[die].ctr;
              ctr_sent[die]++;
              if (ctr.failure) ctr_failure_sent[die][ctr.stream]++;
              if (DIE_CRYPTO[1-die] == 0 || ctr.link_stack >= M) begin
                crypto_errors++;
                $error("die %0d sends SBM_CTR %0h that no partner stack takes", die, ctr);
              end else begin
                if (ctr.count != tx_ctr[die][ctr.link_stack][ctr.stream][32*ctr.half+:32]
                    || ctr.set != tx_set[die][ctr.link_stack][ctr.stream]) begin
                  crypto_errors++;
                  $error("die %0d sends SBM_CTR %0h, counter %0h set %b", die, ctr,
                         tx_ctr[die][ctr.link_stack][ctr.stream],
                         tx_set[die][ctr.link_stack][ctr.stream]);
                end
                ctr_last[die][ctr.link_stack][ctr.stream][ctr.half] = ctr;
                if (!ctr.half) begin
                  low_sent[die][ctr.link_stack][ctr.stream] <= 1'b1;
                end else if (!low_sent[die][ctr.link_stack][ctr.stream]) begin
                  crypto_errors++;
                  $error("die %0d sends the high half of stream %0d first", die, ctr.stream);
                end
              end
            end
            default: begin
            end
          endcase
        end

        // An exchange gives what the partner sent last for the stream. The receive side of the
        // key engine drops the sets of a stream that the partner has lost, and every set of a
        // stream that failed its integrity check.
        for (int m = 0; m < M; m++) begin
          crypt_exchange_t ex;
          ctr_payload_t low;
          ctr_payload_t high;
          ex = exchange[die][m];
          if (ex.valid) begin
            low  = ctr_last[1-die][m][ex.stream][0];
            high = ctr_last[1-die][m][ex.stream][1];
            exchanges[die]++;
            if (ex.failure) exchange_failures[die]++;
            if (ex.link_stack != 1'(m) || ex.ctr != {high.count, low.count} || ex.set != high.set
                || ex.key_valid != high.valid || ex.failure != high.failure) begin
              crypto_errors++;
              $error("die %0d stack %0d exchange %0h, partner sent %0h and %0h", die, m, ex, low,
                     high);
            end
            if (ex.failure) begin
              tx_key_valid[die][ex.stream] = '0;
              rx_key_valid[die][ex.stream] = '0;
            end else if (!ex.key_valid) begin
              rx_key_valid[die][ex.stream] = '0;
            end
          end
        end

        if (crypt_change_valid[die][M-1:0] != '0) begin
          changes[die]++;
          if (crypt_change_valid[die][M-1:0] != '1) begin
            crypto_errors++;
            $error("die %0d announces a change to stacks %b only", die, crypt_change_valid[die]);
          end
          if (crypt_change_secure[die] != crypt_cfg_pending[die].secure) begin
            crypto_errors++;
            $error("die %0d announces SECURE %b, expected %b", die, crypt_change_secure[die],
                   crypt_cfg_pending[die].secure);
          end
          for (int m = 0; m < M; m++) begin
            if (crypt_change_seq[die][m] != next_seq[1-die][m]) begin
              crypto_errors++;
              $error("die %0d stack %0d change at %0h, partner announced %0h", die, m,
                     crypt_change_seq[die][m], next_seq[1-die][m]);
            end
          end
        end
        if (crypt_drain[die]) drains[die]++;
        if (crypt_ev_set_held[die]) held_events[die]++;
      end
    end
  end

  task automatic crypto_reset();
    sb_rst_n   = '0;
    link_rst_n = '0;
    repeat (20) @(posedge sb_clk[0]);
    sb_rst_n   = '1;
    link_rst_n = '1;
  endtask

  task automatic set_secure(input stream_mask_t secure0, input stream_mask_t secure1);
    crypt_cfg_pending[0].secure = secure0;
    crypt_cfg_pending[1].secure = secure1;
  endtask

  task automatic crypt_retrain(input int die);
    @(posedge link_clk[die]);
    sw_retrain[die] = 1'b1;
    @(posedge link_clk[die]);
    sw_retrain[die] = 1'b0;
    wait (active != 2'b11);
  endtask

  // both dies must leave TS_ACTIVE first and never come back to it
  task automatic wait_failed(input string what, input int limit_cycles);
    for (int cycle = 0; active != 2'b00; cycle++) begin
      @(posedge link_clk[0]);
      if (cycle > limit_cycles) $fatal(1, "%s: a die stays in TS_ACTIVE", what);
    end
    for (int cycle = 0; failed != 2'b11; cycle++) begin
      @(posedge link_clk[0]);
      if (active != 2'b00) $fatal(1, "%s: a die reached TS_ACTIVE", what);
      if (cycle > limit_cycles)
        $fatal(1, "%s: TS_FAILED not reached, states %s %s", what, state[0].name(),
               state[1].name());
    end
    repeat (200) @(posedge link_clk[0]);
  endtask

  task automatic expect_use(input string what, input stream_mask_t secure, input logic bypass,
                            input logic held);
    for (int die = 0; die < 2; die++) begin
      if (crypt_cfg[die].secure != secure || crypt_bypass[die] != bypass
          || crypt_set_held[die] != held)
        $error("%s: die %0d uses SECURE %b, bypass %b, held %b, expected %b %b %b", what, die,
               crypt_cfg[die].secure, crypt_bypass[die], crypt_set_held[die], secure, bypass,
               held);
    end
  endtask

  // every non-final SBM_FAIL of a die carries reason 7 with the given crypto reason
  task automatic expect_fails(input string what, input int die, input crypt_fail_e reason);
    int crypto_fails;
    crypto_fails = 0;
    for (int index = 0; index < crypt_fails[die].size(); index++) begin
      fail_payload_t fail;
      fail = crypt_fails[die][index];
      if (fail.last) begin
        if (fail.reason != FAIL_NONE || fail.crypt_reason != CRYPT_FAIL_NONE)
          $error("%s: die %0d final SBM_FAIL with reason %0d/%0d", what, die, fail.reason,
                 fail.crypt_reason);
      end else if (fail.reason != FAIL_CRYPTO || fail.crypt_reason != reason) begin
        $error("%s: die %0d SBM_FAIL reason %0d/%0d, expected 7/%0d", what, die, fail.reason,
               fail.crypt_reason, reason);
      end else begin
        crypto_fails++;
      end
    end
    if (crypto_fails == 0) $error("%s: die %0d sent no SBM_FAIL with reason 7/%0d", what, die, reason);
  endtask

  task automatic crypto_test();
    string mode;
    int exchanges_before[2];
    int changes_before[2];
    int drains_before[2];
    int resets_before[2];

    void'($value$plusargs("crypto=%s", mode));
    attempts_fail = 1;
    crypto_errors = 0;
    crypt_sent = '{0, 0};
    ctr_sent = '{0, 0};
    exchanges = '{0, 0};
    exchange_failures = '{0, 0};
    changes = '{0, 0};
    drains = '{0, 0};
    held_events = '{0, 0};
    caps_fresh = '{0, 0};
    low_sent = '0;
    for (int die = 0; die < 2; die++) begin
      for (int n = 0; n < CRYPT_STREAMS; n++) ctr_failure_sent[die][n] = 0;
    end

    // counters with distinct halves, active sets that differ between the dies, every key loaded
    for (int die = 0; die < 2; die++) begin
      for (int m = 0; m < MAX_MODULES; m++) begin
        for (int n = 0; n < CRYPT_STREAMS; n++) begin
          tx_ctr[die][m][n] = {8'hC0 + 8'(die), 8'(m), 16'(n), 32'h1000_0001 * (n + 1)};
        end
      end
    end
    for (int m = 0; m < MAX_MODULES; m++) begin
      tx_set[0][m] = 4'b0010;
      tx_set[1][m] = 4'b0100 ^ 4'(m);
    end
    tx_key_valid = '1;
    rx_key_valid = '1;
    for (int m = 0; m < MAX_MODULES; m++) begin
      next_seq[0][m] = 8'h37 + 8'(m);
      next_seq[1][m] = 8'hA5 + 8'(m);
    end
    set_secure('0, '0);
    crypto_watch = 1;
    crypto_reset();

    unique case (mode)
      // agreement, bypass, held settings, a change by sequence number and an integrity failure
      "flow": begin
        wait_active("no secure stream", 300000);
        expect_use("no secure stream", '0, 1'b1, 1'b0);
        if (exchanges[0] != MAX_MODULES * CRYPT_STREAMS
            || exchanges[1] != MAX_MODULES * CRYPT_STREAMS)
          $error("link-layer init: %0d and %0d exchanges, expected %0d each", exchanges[0],
                 exchanges[1], MAX_MODULES * CRYPT_STREAMS);
        if (crypt_sent[0] != 1 || ctr_sent[0] != 2 * MAX_MODULES * CRYPT_STREAMS)
          $error("link-layer init: die 0 sent %0d SBM_CRYPT and %0d SBM_CTR", crypt_sent[0],
                 ctr_sent[0]);

        // a stream made secure while bypassed is held, and no counter is exchanged
        exchanges_before = exchanges;
        set_secure(4'b0101, 4'b0101);
        crypt_retrain(0);
        wait_active("secure while bypassed", 300000);
        expect_use("secure while bypassed", '0, 1'b1, 1'b1);
        if (held_events[0] != 1 || held_events[1] != 1)
          $error("SET_HELD events %0d and %0d, expected one each", held_events[0],
                 held_events[1]);
        if (exchanges != exchanges_before) $error("a retrain exchanged counters");
        if (changes[0] != 0 || drains[0] != 0) $error("a held setting was announced");

        // the next link-layer init takes the setting and leaves the bypass
        exchanges_before = exchanges;
        resets_before = link_resets;
        @(posedge link_clk[0]);
        fab_reset[0] = 1'b1;
        @(posedge link_clk[0]);
        fab_reset[0] = 1'b0;
        wait (!active[0]);
        wait_active("link-layer init", 300000);
        expect_use("link-layer init", 4'b0101, 1'b0, 1'b0);
        if (exchanges[0] != exchanges_before[0] + MAX_MODULES * CRYPT_STREAMS
            || exchanges[1] != exchanges_before[1] + MAX_MODULES * CRYPT_STREAMS)
          $error("second link-layer init: exchanges %0d and %0d", exchanges[0], exchanges[1]);
        if (link_resets[0] == resets_before[0] || link_resets[1] == resets_before[1])
          $error("link-layer init without a link reset");
        if (changes[0] != 0 || drains[0] != 0) $error("link-layer init announced a change");

        // a change at a retrain applies from the partner's announced number, after a drain
        changes_before = changes;
        drains_before = drains;
        set_secure(4'b0001, 4'b0001);
        crypt_match_pending[0] = '{mask3: '0, value3: '1, mask2: 8'hF0, value2: 8'h30};
        crypt_retrain(1);
        wait_active("change", 300000);
        expect_use("change", 4'b0001, 1'b0, 1'b0);
        for (int die = 0; die < 2; die++) begin
          if (changes[die] != changes_before[die] + 1 || drains[die] != drains_before[die] + 1)
            $error("change: die %0d announced %0d changes and %0d drains", die,
                   changes[die] - changes_before[die], drains[die] - drains_before[die]);
        end
        if (crypt_match[0] != crypt_match_pending[0]) $error("change: matchers not taken");

        // a new epoch length on die 0 alone drains its send side and announces nothing
        changes_before = changes;
        drains_before = drains;
        crypt_cfg_pending[0].epoch = 6'd3;
        crypt_retrain(1);
        wait_active("epoch length", 300000);
        expect_use("epoch length", 4'b0001, 1'b0, 1'b0);
        if (crypt_cfg[0].epoch != 6'd3) $error("epoch length: not taken");
        if (changes != changes_before) $error("epoch length: a change was announced");
        if (drains[0] != drains_before[0] + 1 || drains[1] != drains_before[1])
          $error("epoch length: drains %0d and %0d, expected one on die 0",
                 drains[0] - drains_before[0], drains[1] - drains_before[1]);

        // SECURE fields that differ at a retrain keep the last agreed settings
        changes_before = changes;
        set_secure(4'b0001, 4'b0011);
        crypt_retrain(0);
        wait_active("differing retrain", 300000);
        expect_use("differing retrain", 4'b0001, 1'b0, 1'b1);
        if (changes != changes_before) $error("differing retrain announced a change");
        if (held_events[0] != 2 || held_events[1] != 2)
          $error("SET_HELD events %0d and %0d, expected two each", held_events[0],
                 held_events[1]);

        // An integrity failure on die 0 resets both link layers and trains fresh. Both dies
        // lose the stream's keys, so every attempt fails until fresh keys are loaded.
        set_secure(4'b0001, 4'b0001);
        resets_before = link_resets;
        caps_fresh = '{0, 0};
        for (int die = 0; die < 2; die++) crypt_fails[die].delete();
        @(posedge link_clk[0]);
        integrity[0] = 1'b1;
        integrity_stream[0] = 4'b0001;
        tx_key_valid[0][0] = '0;
        rx_key_valid[0][0] = '0;
        @(posedge link_clk[0]);
        integrity[0] = 1'b0;
        integrity_stream[0] = '0;
        repeat (2) @(posedge link_clk[0]);
        if (active[0]) $error("integrity failure left die 0 active");
        if (!ll_ctrl[0].link_reset) $error("integrity failure kept the link layer of die 0");
        wait_failed("integrity failure", 2000000);
        if (link_resets[1] == resets_before[1]) $error("partner kept its link layer");
        if (caps_fresh[0] == 0) $error("die 0 did not say fresh after the integrity failure");
        if (exchange_failures[1] == 0) $error("die 1 took no exchange with the failure bit");
        if (ctr_failure_sent[0][0] != 2 * MAX_MODULES)
          $error("die 0 sent the failure bit in %0d messages, expected the %0d of one exchange",
                 ctr_failure_sent[0][0], 2 * MAX_MODULES);
        if (tx_key_valid[1][0] != '0 || rx_key_valid[1][0] != '0)
          $error("die 1 kept keys of the failed stream");
        expect_fails("integrity failure", 0, CRYPT_FAIL_KEY);
        expect_fails("integrity failure", 1, CRYPT_FAIL_KEY);

        // fresh keys on both dies bring the link back without the failure bit
        exchange_failures = '{0, 0};
        tx_key_valid = '1;
        rx_key_valid = '1;
        crypt_retrain(0);
        wait_active("fresh keys", 300000);
        expect_use("fresh keys", 4'b0001, 1'b0, 1'b0);
        if (exchange_failures[0] != 0 || exchange_failures[1] != 0)
          $error("failure bit sent again after the first exchange");
      end

      // SECURE fields that differ at link-layer init fail every attempt
      "mismatch": begin
        set_secure(4'b0001, 4'b0011);
        crypto_reset();
        wait_failed("settings differ", 2000000);
        expect_fails("settings differ", 0, CRYPT_FAIL_SETTINGS);
        expect_fails("settings differ", 1, CRYPT_FAIL_SETTINGS);
        expect_use("settings differ", '0, 1'b1, 1'b0);
      end

      // a receive set that the partner names is not valid, then an active transmit set
      "no_key": begin
        set_secure(4'b0010, 4'b0010);
        rx_key_valid[1][1][tx_set[0][0][1]] = 1'b0;
        crypto_reset();
        wait_failed("no receive key", 2000000);
        expect_fails("no receive key", 1, CRYPT_FAIL_KEY);

        for (int die = 0; die < 2; die++) crypt_fails[die].delete();
        rx_key_valid = '1;
        tx_key_valid[0][1][tx_set[0][0][1]] = 1'b0;
        crypt_retrain(0);
        wait_failed("no transmit key", 2000000);
        expect_fails("no transmit key", 0, CRYPT_FAIL_KEY);

        // a key on a clear stream does not matter
        rx_key_valid = '1;
        tx_key_valid = '1;
        tx_key_valid[0][3] = '0;
        crypt_retrain(0);
        wait_active("clear stream without a key", 300000);
        expect_use("clear stream without a key", 4'b0010, 1'b0, 1'b0);
      end

      // die 1 is of a build without the crypto units and clears bit 35 of its map
      "other_build": begin
        set_secure(4'b0001, 4'b0001);
        crypto_reset();
        wait_failed("partner without the crypto build", 2000000);
        expect_fails("partner without the crypto build", 0, CRYPT_FAIL_BUILD);
        if (crypt_sent[0] != 0 || ctr_sent[0] != 0)
          $error("die 0 sent %0d SBM_CRYPT and %0d SBM_CTR", crypt_sent[0], ctr_sent[0]);
      end

      default: $fatal(1, "unknown crypto test %s", mode);
    endcase

    if (crypto_errors != 0) $error("crypto message errors %0d", crypto_errors);
    if (barrier_errors != 0) $error("barriers passed early %0d", barrier_errors);
    $display("tb_train_seq: PASS crypto %s, exchanges %0d/%0d, frame drops %0d", mode,
             exchanges[0], exchanges[1], drops);
  endtask
