module tb_lane_map;
  import rd2d_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned PERIOD_WORDS = DESKEW_PERIOD;

  logic i_clk;
  logic i_rst_n;

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  tx_mode_e                           tx_mode;
  lane_map_t                          tx_map;
  flit_t                              tx_flit;
  logic                               tx_flit_en;
  logic                               tx_slot;
  logic      [ LANES-1:0][WORD_W-1:0] phy_tx_data;
  logic      [WORD_W-1:0]             phy_tx_track;
  logic      [ LANES-1:0][WORD_W-1:0] rx_word;
  logic      [SLIP_W-1:0]             rx_phase;
  logic                               rx_flit_valid;
  logic                               rx_slot;
  flit_t                              rx_flit;

  rd2d_lane_map u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tx_mode      (tx_mode),
      .i_tx_map       (tx_map),
      .i_tx_flit      (tx_flit),
      .o_tx_flit_en   (tx_flit_en),
      .o_tx_slot      (tx_slot),
      .o_phy_tx_data  (phy_tx_data),
      .o_phy_tx_track (phy_tx_track),
      .i_rx_map       (tx_map),
      .i_rx_word      (rx_word),
      .i_rx_phase     (rx_phase),
      .o_rx_flit_valid(rx_flit_valid),
      .o_rx_slot      (rx_slot),
      .o_rx_flit      (rx_flit)
  );

  // loopback, the word count of each word travels with it
  assign rx_word = phy_tx_data;

  // reference sequences, bit-serial from the seeds
  logic [LANES-1:0][PERIOD_WORDS-1:0][WORD_W-1:0] deskew_words;

  initial begin
    logic [PERIOD_WORDS*WORD_W-1:0] bits;
    for (int l = 0; l < LANES; l++) begin
      bits = '0;
      for (int n = 0; n < PERIOD_WORDS * WORD_W; n++) begin
        bits[n] = n < PRBS_W ? rd2d_seed_pkg::LANE_SEED[l][n] : bits[n-PRBS_TAP] ^ bits[n-PRBS_W];
      end
      deskew_words[l] = bits;
    end
  end

  function automatic logic [WORD_W-1:0] prbs_follow(input logic [WORD_W-1:0] previous);
    logic [2*WORD_W-1:0] bits;
    bits = {WORD_W'(0), previous};
    for (int n = WORD_W; n < 2 * WORD_W; n++) bits[n] = bits[n-PRBS_TAP] ^ bits[n-PRBS_W];
    return bits[2*WORD_W-1:WORD_W];
  endfunction

  // physical lane of each logical lane, or -1
  function automatic int phys_of(input lane_map_t map, input int logical);
    int good;
    good = 0;
    unique case (map.width)
      WIDTH_X32_LO: return logical < HALF_LANES ? logical : -1;
      WIDTH_X32_HI: return logical < HALF_LANES ? logical + HALF_LANES : -1;
      WIDTH_X64: begin
        for (int p = 0; p < LANES; p++) begin
          if (!map.failed[p]) begin
            if (good == logical) return p;
            good++;
          end
        end
        return -1;
      end
      default: return -1;
    endcase
  endfunction

  // scoreboard state
  int unsigned                         cycle;
  int unsigned                         errors;
  int unsigned                         checked_words;
  int unsigned                         checked_flits;
  int unsigned                         checked_slots       [2];
  int unsigned                         settle;
  logic        [      4:0]             word_cnt;
  tx_mode_e                            mode_seen;
  logic        [LANES-1:0][WORD_W-1:0] last_words;
  logic                                last_known;
  flit_t                               flit_hist           [4];
  logic                                slot_hist           [4];
  logic        [LANES-1:0]             carries_flit;
  logic        [LANES-1:0][WORD_W-1:0] expected_flit_words;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  assign rx_phase = word_cnt;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle      <= 0;
      word_cnt   <= '0;
      mode_seen  <= TXM_PRBS;
      last_known <= 1'b0;
      settle     <= 4;
    end else begin
      cycle <= cycle + 1;

      // lane words of the current cycle
      carries_flit        = '0;
      expected_flit_words = '0;
      if (mode_seen == TXM_FLIT) begin
        for (int i = 0; i < LOG_LANES; i++) begin
          int p;
          p = phys_of(tx_map, i);
          if (p >= 0) begin
            carries_flit[p] = 1'b1;
            if (tx_map.width == WIDTH_X64) expected_flit_words[p] = flit_hist[1][32*i+:32];
            else expected_flit_words[p] = flit_hist[1][(word_cnt[0]?HALF_FLIT_W : 0)+32*i+:32];
          end
        end
      end

      if (settle == 0) begin
        for (int p = 0; p < LANES; p++) begin
          if (carries_flit[p]) begin
            if (phy_tx_data[p] !== expected_flit_words[p])
              fail($sformatf(
                   "lane %0d flit word %08h, expected %08h",
                   p,
                   phy_tx_data[p],
                   expected_flit_words[p]
                   ));
          end else if (mode_seen == TXM_DESKEW) begin
            if (phy_tx_data[p] !== deskew_words[p][word_cnt])
              fail($sformatf(
                   "lane %0d deskew word %0d is %08h, expected %08h",
                   p,
                   word_cnt,
                   phy_tx_data[p],
                   deskew_words[p][word_cnt]
                   ));
          end else if (last_known && phy_tx_data[p] !== prbs_follow(last_words[p])) begin
            fail($sformatf("lane %0d breaks its prbs sequence", p));
          end
          checked_words++;
        end

        // the stack of the flit on the lanes follows from the count of its first word
        if (mode_seen == TXM_FLIT && tx_map.width != WIDTH_NONE) begin
          if (slot_hist[1] !== (tx_map.width == WIDTH_X64 ? word_cnt[0] : word_cnt[1])) begin
            fail($sformatf("flit sent at count %0d in slot %0d", word_cnt, slot_hist[1]));
          end else begin
            checked_slots[slot_hist[1]]++;
          end
        end

        if (phy_tx_track !== 32'h5555_5555) fail("track lane is not 1010");
        if (tx_flit_en !== (tx_map.width inside {WIDTH_X32_LO, WIDTH_X32_HI} ? !word_cnt[0] : 1'b1))
          fail("flit enable out of step with the word count");

        // the receive map returns the flit two cycles after it was presented
        if (mode_seen == TXM_FLIT && tx_map.width != WIDTH_NONE) begin
          if (rx_flit_valid !== (tx_map.width == WIDTH_X64 ? 1'b1 : !word_cnt[0])) begin
            fail("receive flit valid out of step");
          end else if (rx_flit_valid && rx_flit !== flit_hist[2]) begin
            fail("receive flit differs from the one sent");
          end else if (rx_flit_valid && rx_slot !== slot_hist[2]) begin
            fail($sformatf("flit sent in slot %0d received in slot %0d", slot_hist[2], rx_slot));
          end else if (rx_flit_valid) begin
            checked_flits++;
          end
        end
      end else begin
        settle <= settle - 1;
      end

      // the first word after reset starts each lane's sequence
      if (!last_known && mode_seen == TXM_PRBS && cycle == 0) begin
        for (int p = 0; p < LANES; p++) begin
          if (phy_tx_data[p] !== deskew_words[p][0] || phy_tx_data[p] !== rd2d_seed_pkg::LANE_HEAD[p]) begin
            fail($sformatf("lane %0d does not start from its seed", p));
          end
        end
      end

      last_words <= phy_tx_data;
      last_known <= mode_seen != TXM_DESKEW || tx_mode != TXM_DESKEW;
      if (tx_mode == TXM_DESKEW && mode_seen != TXM_DESKEW) begin
        word_cnt <= '0;
      end else begin
        word_cnt <= word_cnt + 5'd1;
      end
      mode_seen <= tx_mode;

      // flits advance the way the send pipeline does
      flit_hist[1] <= tx_flit;
      flit_hist[2] <= flit_hist[1];
      slot_hist[1] <= tx_slot;
      slot_hist[2] <= slot_hist[1];
      if (tx_flit_en) begin
        for (int w = 0; w < FLIT_W / 32; w++) tx_flit[32*w+:32] <= $urandom();
      end
    end
  end

  initial begin
    int unsigned n;
    n = 0;
    while (n < WATCHDOG_CYCLES) begin
      @(posedge i_clk);
      n++;
    end
    $fatal(1, "watchdog expired");
  end

  task automatic set_mode(input tx_mode_e mode, input lane_map_t map, input int unsigned cycles);
    @(negedge i_clk);
    tx_mode = mode;
    tx_map  = map;
    settle  = 4;
    repeat (cycles) @(negedge i_clk);
  endtask

  function automatic lane_map_t random_map(input width_e width, input int unsigned failures);
    lane_map_t map;
    int unsigned placed;
    int p;
    map.width  = width;
    map.failed = '0;
    placed     = 0;
    while (placed < failures) begin
      unique case (width)
        WIDTH_X32_LO: p = $urandom_range(LANES - 1, HALF_LANES);
        WIDTH_X32_HI: p = $urandom_range(HALF_LANES - 1, 0);
        default:      p = $urandom_range(LANES - 1, 0);
      endcase
      if (!map.failed[p]) begin
        map.failed[p] = 1'b1;
        placed++;
      end
    end
    return map;
  endfunction

  initial begin
    lane_map_t map;
    errors        = 0;
    checked_words = 0;
    checked_flits = 0;
    checked_slots = '{0, 0};
    i_rst_n       = 1'b0;
    tx_mode       = TXM_PRBS;
    tx_map        = '{width: WIDTH_X64, failed: '0};
    tx_flit       = '0;
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;

    set_mode(TXM_PRBS, tx_map, 100);
    set_mode(TXM_DESKEW, tx_map, 3 * PERIOD_WORDS + 5);
    set_mode(TXM_PRBS, tx_map, 40);
    set_mode(TXM_DESKEW, tx_map, PERIOD_WORDS + 7);

    // x64 with each number of spare lanes used
    for (int f = 0; f <= SPARE_LANES; f++) begin
      repeat (4) begin
        map = random_map(WIDTH_X64, f);
        set_mode(TXM_DESKEW, map, 9);
        set_mode(TXM_FLIT, map, 60);
      end
    end

    // reset in the middle of flit traffic, back to flits at once
    @(negedge i_clk);
    i_rst_n = 1'b0;
    repeat (2) @(negedge i_clk);
    tx_mode = TXM_PRBS;
    i_rst_n = 1'b1;
    set_mode(TXM_DESKEW, map, 5);
    set_mode(TXM_FLIT, map, 40);

    // the spares at the top and the first lanes failed
    map = '{width: WIDTH_X64, failed: {4'b1111, 64'h0}};
    set_mode(TXM_FLIT, map, 20);
    map = '{width: WIDTH_X64, failed: {4'b0000, 60'h0, 4'b1111}};
    set_mode(TXM_FLIT, map, 20);

    // both x32 halves, with failures in the other half
    for (int f = 0; f <= 6; f += 2) begin
      map = random_map(WIDTH_X32_LO, f);
      set_mode(TXM_DESKEW, map, 2 * PERIOD_WORDS + 3);
      set_mode(TXM_FLIT, map, 81);
      map = random_map(WIDTH_X32_HI, f);
      set_mode(TXM_DESKEW, map, PERIOD_WORDS + 8);
      set_mode(TXM_FLIT, map, 80);
    end

    set_mode(TXM_PRBS, '{width: WIDTH_NONE, failed: '0}, 50);
    set_mode(TXM_FLIT, '{width: WIDTH_NONE, failed: '0}, 50);

    if (checked_flits < 1000) fail($sformatf("only %0d flits checked", checked_flits));
    if (checked_slots[0] < 500 || checked_slots[1] < 500) begin
      fail($sformatf(
           "only %0d and %0d lane cycles of each slot checked", checked_slots[0], checked_slots[1]
           ));
    end
    if (errors != 0) $fatal(1, "tb_lane_map failed: %0d errors", errors);
    $display("tb_lane_map passed: %0d lane words, %0d round-trip flits and %0d + %0d slots checked",
             checked_words, checked_flits, checked_slots[0], checked_slots[1]);
    $finish;
  end

endmodule
