module rd2d_lane_map
  import rd2d_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  tx_mode_e                           i_tx_mode,
    input  lane_map_t                          i_tx_map,
    input  flit_t                              i_tx_flit,
    output logic                               o_tx_flit_en,
    output logic                               o_tx_slot,
    output logic      [ LANES-1:0][WORD_W-1:0] o_phy_tx_data,
    output logic      [WORD_W-1:0]             o_phy_tx_track,
    input  lane_map_t                          i_rx_map,
    input  logic      [ LANES-1:0][WORD_W-1:0] i_rx_word,
    input  logic      [SLIP_W-1:0]             i_rx_phase,
    output logic                               o_rx_flit_valid,
    output logic                               o_rx_slot,
    output flit_t                              o_rx_flit
);

  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned PRBS_EXT = PRBS_W + WORD_W;
  localparam logic [WORD_W-1:0] TRACK_WORD = 32'h5555_5555;

  typedef logic [LOG_LANES-1:0][WORD_W-1:0] flit_words_t;
  typedef logic [HALF_LANES-1:0][WORD_W-1:0] half_words_t;

  // one word of the sequence from a 23-bit window, and the window for the word after it
  function automatic logic [PRBS_EXT-1:0] prbs_extend(input logic [PRBS_W-1:0] window);
    logic [PRBS_EXT-1:0] bits;
    bits = PRBS_EXT'(window);
    for (int n = PRBS_W; n < PRBS_EXT; n++) begin
      bits[n] = bits[n-PRBS_TAP] ^ bits[n-PRBS_W];
    end
    return bits;
  endfunction

  typedef logic [LANES-1:0][SHIFT_W-1:0] lane_counts_t;

  // The prefix count of failed lanes is split across the first decode register.
  // Spans below WINDOW_SPAN are summed from the input map and the rest from the
  // registered window counts, so a map change still takes three cycles.
  localparam int unsigned WINDOW_SPAN = 16;

  function automatic logic [SHIFT_W-1:0] add_saturated(input logic [SHIFT_W-1:0] left,
                                                       input logic [SHIFT_W-1:0] right);
    int unsigned sum;
    sum = int'(left) + int'(right);
    return SHIFT_W'(sum > SPARE_LANES + 1 ? SPARE_LANES + 1 : sum);
  endfunction

  // failed lanes among the WINDOW_SPAN lanes ending at each lane
  function automatic lane_counts_t failed_window(input logic [LANES-1:0] failed);
    lane_counts_t count;
    for (int p = 0; p < LANES; p++) begin
      count[p] = SHIFT_W'(failed[p]);
    end
    for (int span = 1; span < WINDOW_SPAN; span *= 2) begin
      for (int p = LANES - 1; p >= span; p--) begin
        count[p] = add_saturated(count[p], count[p-span]);
      end
    end
    return count;
  endfunction

  // failed lanes below each lane, saturating past the spares
  function automatic lane_counts_t failed_below(input lane_counts_t window);
    lane_counts_t count;
    lane_counts_t below;
    count = window;
    for (int span = WINDOW_SPAN; span < LANES; span *= 2) begin
      for (int p = LANES - 1; p >= span; p--) begin
        count[p] = add_saturated(count[p], count[p-span]);
      end
    end
    below[0] = '0;
    for (int p = 1; p < LANES; p++) begin
      below[p] = count[p-1];
    end
    return below;
  endfunction

  // repair decode in two register stages
  lane_map_t                                 tx_map_r;
  lane_map_t                                 rx_map_r;
  lane_counts_t                              tx_window_r;
  lane_counts_t                              rx_window_r;
  lane_counts_t                              tx_below;
  lane_counts_t                              rx_below;
  width_e                                    tx_width_r;
  logic         [    LANES-1:0]              tx_use_r;
  logic         [    LANES-1:0][SHIFT_W-1:0] tx_shift_r;
  width_e                                    rx_width_r;
  logic         [LOG_LANES-1:0][SHIFT_W-1:0] rx_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_map_r <= '{width: WIDTH_NONE, failed: '0};
      rx_map_r <= '{width: WIDTH_NONE, failed: '0};
      tx_window_r <= '0;
      rx_window_r <= '0;
    end else begin
      tx_map_r <= i_tx_map;
      rx_map_r <= i_rx_map;
      tx_window_r <= failed_window(i_tx_map.failed);
      rx_window_r <= failed_window(i_rx_map.failed);
    end
  end

  assign tx_below = failed_below(tx_window_r);
  assign rx_below = failed_below(rx_window_r);

  // logical lane i travels on the i-th good physical lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_width_r <= WIDTH_NONE;
      tx_use_r   <= '0;
      tx_shift_r <= '0;
      rx_width_r <= WIDTH_NONE;
      rx_shift_r <= '0;
    end else begin
      tx_width_r <= tx_map_r.width;
      rx_width_r <= rx_map_r.width;

      for (int p = 0; p < LANES; p++) begin
        tx_shift_r[p] <= tx_below[p];
        unique case (tx_map_r.width)
          WIDTH_X64:
          tx_use_r[p] <= !tx_map_r.failed[p] && tx_below[p] <= SHIFT_W'(SPARE_LANES)
              && p - int'(tx_below[p]) < LOG_LANES;
          WIDTH_X32_LO: tx_use_r[p] <= p < HALF_LANES;
          WIDTH_X32_HI: tx_use_r[p] <= p >= HALF_LANES && p < LOG_LANES;
          default: tx_use_r[p] <= 1'b0;
        endcase
      end

      for (int i = 0; i < LOG_LANES; i++) begin
        rx_shift_r[i] <= '0;
        for (int k = 0; k <= SPARE_LANES; k++) begin
          if (!rx_map_r.failed[i+k] && rx_below[i+k] == SHIFT_W'(k)) begin
            rx_shift_r[i] <= SHIFT_W'(k);
          end
        end
      end
    end
  end

  // transmit word counter, zero on the first deskew word
  tx_mode_e              mode_r;
  logic     [SLIP_W-1:0] word_cnt_r;
  logic     [SLIP_W-1:0] word_cnt_nxt;
  logic                  deskew_start;

  assign deskew_start = i_tx_mode == TXM_DESKEW && mode_r != TXM_DESKEW;
  assign word_cnt_nxt = deskew_start ? '0 : word_cnt_r + SLIP_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r     <= TXM_PRBS;
      word_cnt_r <= '0;
    end else begin
      mode_r     <= i_tx_mode;
      word_cnt_r <= word_cnt_nxt;
    end
  end

  // A flit loaded at count c goes out from count c + 1, with an x32 flit's first half on an
  // even count, so its stack is bit 0 of that count at x64 and bit 1 at x32. The enable and
  // the stack are taken one clock early from the next count, so that the crossbar and the
  // link stacks see them straight from flops.
  logic tx_halves_nxt;
  logic tx_flit_en_r;
  logic tx_slot_r;

  assign tx_halves_nxt = tx_map_r.width inside {WIDTH_X32_LO, WIDTH_X32_HI};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_flit_en_r <= 1'b1;
      tx_slot_r    <= 1'b1;
    end else begin
      tx_flit_en_r <= tx_halves_nxt ? !word_cnt_nxt[0] : 1'b1;
      tx_slot_r    <= tx_halves_nxt ? word_cnt_nxt[1] ^ word_cnt_nxt[0] : !word_cnt_nxt[0];
    end
  end

  assign o_tx_flit_en = tx_flit_en_r;
  assign o_tx_slot = tx_slot_r;

  // per-lane prbs
  logic [LANES-1:0][PRBS_W-1:0] prbs_r;
  logic [LANES-1:0][WORD_W-1:0] prbs_word;
  logic [LANES-1:0][PRBS_W-1:0] prbs_nxt;

  logic reseed;

  assign reseed = i_tx_mode == TXM_DESKEW && word_cnt_nxt == '0;

  // The seed's extension is a constant, so the mode picks between two finished words.
  always_comb begin
    logic [PRBS_EXT-1:0] seed_bits;
    logic [PRBS_EXT-1:0] run_bits;
    logic [PRBS_EXT-1:0] bits;
    for (int p = 0; p < LANES; p++) begin
      seed_bits = prbs_extend(rd2d_seed_pkg::LANE_SEED[p]);
      run_bits = prbs_extend(prbs_r[p]);
      bits = reseed ? seed_bits : run_bits;
      prbs_word[p] = bits[WORD_W-1:0];
      prbs_nxt[p] = bits[PRBS_EXT-1:WORD_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prbs_r <= rd2d_seed_pkg::LANE_SEED;
    end else begin
      prbs_r <= prbs_nxt;
    end
  end

  // transmit lane words
  flit_words_t                         tx_words;
  half_words_t                         tx_half;
  logic        [LANES-1:0][WORD_W-1:0] tx_data_nxt;

  assign tx_words = i_tx_flit;
  // Halves are sent only in flit mode, where the count never restarts, so the next count's
  // parity is the present one inverted and the mode stays off the half select.
  assign tx_half  = word_cnt_r[0] ? tx_words[HALF_LANES-1:0] : tx_words[LOG_LANES-1:HALF_LANES];

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      tx_data_nxt[p] = prbs_word[p];
      if (i_tx_mode == TXM_FLIT && tx_use_r[p]) begin
        unique case (tx_width_r)
          WIDTH_X32_LO: tx_data_nxt[p] = tx_half[p%HALF_LANES];
          WIDTH_X32_HI: tx_data_nxt[p] = tx_half[p%HALF_LANES];
          default: begin
            for (int k = 0; k <= SPARE_LANES; k++) begin
              if (p >= k && p - k < LOG_LANES && tx_shift_r[p] == SHIFT_W'(k)) begin
                tx_data_nxt[p] = tx_words[p-k];
              end
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_phy_tx_data <= tx_data_nxt;
  end

  assign o_phy_tx_track = TRACK_WORD;

  // receive lane words
  flit_words_t rx_words;
  half_words_t rx_half;
  half_words_t first_half_r;
  logic        second_half;

  always_comb begin
    for (int i = 0; i < LOG_LANES; i++) begin
      rx_words[i] = '0;
      for (int k = 0; k <= SPARE_LANES; k++) begin
        if (rx_shift_r[i] == SHIFT_W'(k)) begin
          rx_words[i] = i_rx_word[i+k];
        end
      end
    end
    for (int i = 0; i < HALF_LANES; i++) begin
      rx_half[i] = rx_width_r == WIDTH_X32_HI ? i_rx_word[i+HALF_LANES] : i_rx_word[i];
    end
  end

  // only the low two bits of the receive word count matter here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLIP_W-1:0] rx_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx_phase    = i_rx_phase;
  assign second_half = rx_phase[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rx_flit_valid <= 1'b0;
      o_rx_slot       <= 1'b0;
    end else begin
      unique case (rx_width_r)
        WIDTH_X64: begin
          o_rx_flit_valid <= 1'b1;
          o_rx_slot       <= rx_phase[0];
        end
        WIDTH_X32_LO, WIDTH_X32_HI: begin
          o_rx_flit_valid <= second_half;
          o_rx_slot       <= rx_phase[1];
        end
        default: begin
          o_rx_flit_valid <= 1'b0;
          o_rx_slot       <= 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (rx_width_r == WIDTH_X64) begin
      o_rx_flit <= rx_words;
    end else if (second_half) begin
      o_rx_flit <= {rx_half, first_half_r};
    end
    if (!second_half) begin
      first_half_r <= rx_half;
    end
  end

`ifndef SYNTHESIS
  function automatic int unsigned failures(input logic [LANES-1:0] failed);
    int unsigned count;
    count = 0;
    for (int p = 0; p < LANES; p++) count += int'(failed[p]);
    return count;
  endfunction

  // every logical lane lands on exactly one good physical lane and no physical lane takes two
  function automatic logic tx_bijection(input logic [LANES-1:0] use_lane, input lane_counts_t shift,
                                        input logic [LANES-1:0] failed);
    logic [LOG_LANES-1:0] seen;
    int logical;
    seen = '0;
    for (int p = 0; p < LANES; p++) begin
      logical = p - int'(shift[p]);
      if (use_lane[p]) begin
        if (failed[p] || logical < 0 || logical >= LOG_LANES || seen[logical]) return 1'b0;
        seen[logical] = 1'b1;
      end
    end
    return &seen;
  endfunction

  function automatic logic rx_bijection(input logic [LOG_LANES-1:0][SHIFT_W-1:0] shift,
                                        input logic [LANES-1:0] failed);
    logic [LANES-1:0] taken;
    logic [LANE_IDX_W-1:0] physical;
    taken = '0;
    for (int i = 0; i < LOG_LANES; i++) begin
      physical = LANE_IDX_W'(i) + LANE_IDX_W'(shift[i]);
      if (failed[physical] || taken[physical]) return 1'b0;
      taken[physical] = 1'b1;
    end
    return 1'b1;
  endfunction

  // the decode is checked against the map it was made from, once that map has held for a cycle
  lane_map_t tx_map_q;
  lane_map_t rx_map_q;
  logic      tx_settled;
  logic      rx_settled;
  logic      tx_x64_ok;

  always_ff @(posedge i_clk) begin
    tx_map_q <= tx_map_r;
    rx_map_q <= rx_map_r;
  end

  assign tx_settled = tx_width_r == WIDTH_X64 && tx_map_q == tx_map_r && failures(
      tx_map_r.failed
  ) <= SPARE_LANES;
  assign rx_settled = rx_width_r == WIDTH_X64 && rx_map_q == rx_map_r && failures(
      rx_map_r.failed
  ) <= SPARE_LANES;
  assign tx_x64_ok = failures(i_tx_map.failed) <= SPARE_LANES;

  a_tx_map_bijection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_settled |-> tx_bijection(
      tx_use_r, tx_shift_r, tx_map_r.failed
  ));
  a_rx_map_bijection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_settled |-> rx_bijection(
      rx_shift_r, rx_map_r.failed
  ));
  a_tx_x64_repairable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_mode == TXM_FLIT && i_tx_map.width == WIDTH_X64 |-> tx_x64_ok);
  a_tx_x32_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_mode == TXM_FLIT && i_tx_map.width == WIDTH_X32_LO |-> i_tx_map.failed[HALF_LANES-1:0] == '0);
  a_tx_x32_hi_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_mode == TXM_FLIT && i_tx_map.width == WIDTH_X32_HI |-> i_tx_map.failed[LOG_LANES-1:HALF_LANES] == '0);

  logic tx_halves;

  assign tx_halves = tx_width_r inside {WIDTH_X32_LO, WIDTH_X32_HI};

  a_tx_flit_en_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_flit_en == (tx_halves ? !word_cnt_r[0] : 1'b1));
  a_tx_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_slot == (tx_halves ? word_cnt_r[1] ^ word_cnt_r[0] : !word_cnt_r[0]));

  // Stacks alternate flit by flit while the count runs on at one width. The reset is also
  // sampled in the first clock, because a reset released just after that edge still holds the
  // count but no longer disables the check.
  logic tx_runs;

  assign tx_runs = !deskew_start && tx_map_r.width == tx_width_r;

  a_tx_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !o_tx_flit_en && tx_runs |=> o_tx_slot == $past(
      o_tx_slot
  ));
  a_tx_slot_turns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_tx_flit_en && tx_runs |=> o_tx_slot != $past(
      o_tx_slot
  ));

  logic   [SLIP_W-1:0] rx_phase_q;
  width_e              rx_width_q;
  logic                rx_runs_r;
  logic                rx_last_slot_r;
  logic                rx_last_known_r;

  always_ff @(posedge i_clk) begin
    rx_phase_q <= rx_phase;
    rx_width_q <= rx_width_r;
    rx_runs_r  <= rx_phase == rx_phase_q + SLIP_W'(1) && rx_width_r == rx_width_q;
    if (!i_rst_n) begin
      rx_last_known_r <= 1'b0;
    end else if (o_rx_flit_valid) begin
      rx_last_known_r <= 1'b1;
      rx_last_slot_r  <= o_rx_slot;
    end else if (!rx_runs_r) begin
      rx_last_known_r <= 1'b0;
    end
  end

  a_rx_slot_turns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rx_flit_valid && rx_runs_r && rx_last_known_r |-> o_rx_slot != rx_last_slot_r);
`endif

endmodule
