module rd2d_lane_map_sva
  import rd2d_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input tx_mode_e                              i_tx_mode,
    input lane_map_t                             i_tx_map,
    input flit_t                                 i_tx_flit,
    input logic      [    LANES-1:0][WORD_W-1:0] o_phy_tx_data,
    input lane_map_t                             i_rx_map,
    input logic      [    LANES-1:0][WORD_W-1:0] i_rx_word,
    input logic                                  o_rx_flit_valid,
    input flit_t                                 o_rx_flit,
    input logic      [    LANES-1:0]             tx_use_r,
    input logic      [    LANES-1:0][       2:0] tx_shift_r,
    input logic      [LOG_LANES-1:0][       2:0] rx_shift_r
);

  localparam int unsigned STEADY_CYCLES = 3;

  typedef logic [LOG_LANES-1:0][WORD_W-1:0] flit_words_t;

  function automatic int unsigned failures(input logic [LANES-1:0] failed);
    int unsigned count;
    count = 0;
    for (int p = 0; p < LANES; p++) count += int'(failed[p]);
    return count;
  endfunction

  // logical lane i travels on the i-th good physical lane
  function automatic logic [LANES-1:0][LANE_IDX_W-1:0] good_rank(input logic [LANES-1:0] failed);
    logic [LANES-1:0][LANE_IDX_W-1:0] rank;
    int unsigned good;
    good = 0;
    for (int p = 0; p < LANES; p++) begin
      rank[p] = LANE_IDX_W'(good);
      good += int'(!failed[p]);
    end
    return rank;
  endfunction

  // a map counts once it has held for a few clocks, because the decode is registered
  lane_map_t tx_map_q[STEADY_CYCLES];
  lane_map_t rx_map_q[STEADY_CYCLES];
  logic [STEADY_CYCLES-1:0] tx_flit_q;
  logic [STEADY_CYCLES-1:0] run_q;
  logic tx_steady;
  logic rx_steady;

  always_ff @(posedge i_clk) begin
    tx_map_q[0]  <= i_tx_map;
    rx_map_q[0]  <= i_rx_map;
    tx_flit_q[0] <= i_tx_mode == TXM_FLIT;
    run_q[0]     <= i_rst_n;
    for (int k = 1; k < STEADY_CYCLES; k++) begin
      tx_map_q[k]  <= tx_map_q[k-1];
      rx_map_q[k]  <= rx_map_q[k-1];
      tx_flit_q[k] <= tx_flit_q[k-1];
      run_q[k]     <= run_q[k-1];
    end
  end

  always_comb begin
    tx_steady = i_tx_map.width == WIDTH_X64 && failures(i_tx_map.failed) <= SPARE_LANES &&
        i_tx_mode == TXM_FLIT;
    rx_steady = i_rx_map.width == WIDTH_X64 && failures(i_rx_map.failed) <= SPARE_LANES;
    for (int k = 0; k < STEADY_CYCLES; k++) begin
      tx_steady = tx_steady && tx_map_q[k] == i_tx_map && tx_flit_q[k] && run_q[k];
      rx_steady = rx_steady && rx_map_q[k] == i_rx_map && run_q[k];
    end
  end

  // expected lane words, one clock ahead of the registered outputs
  logic [LANES-1:0][LANE_IDX_W-1:0] tx_rank;
  logic [LANES-1:0][LANE_IDX_W-1:0] rx_rank;
  logic [LANES-1:0] tx_used;
  logic [LANES-1:0][WORD_W-1:0] tx_expect;
  flit_words_t tx_words;
  flit_words_t rx_expect;
  logic [LANES-1:0] tx_used_r;
  logic [LANES-1:0][WORD_W-1:0] tx_expect_r;
  flit_words_t rx_expect_r;
  logic tx_steady_r;
  logic rx_steady_r;

  assign tx_words = i_tx_flit;
  assign tx_rank  = good_rank(i_tx_map.failed);
  assign rx_rank  = good_rank(i_rx_map.failed);

  always_comb begin
    rx_expect = '0;
    for (int p = 0; p < LANES; p++) begin
      tx_used[p]   = !i_tx_map.failed[p] && 32'(tx_rank[p]) < LOG_LANES;
      tx_expect[p] = tx_used[p] ? tx_words[tx_rank[p][5:0]] : '0;
      if (!i_rx_map.failed[p] && 32'(rx_rank[p]) < LOG_LANES) begin
        rx_expect[rx_rank[p][5:0]] = i_rx_word[p];
      end
    end
  end

  logic [LANES-1:0][LANE_IDX_W-1:0] tx_rank_r;
  logic [LANES-1:0][LANE_IDX_W-1:0] rx_rank_r;
  logic [LANES-1:0] rx_failed_r;

  always_ff @(posedge i_clk) begin
    tx_rank_r   <= tx_rank;
    rx_rank_r   <= rx_rank;
    rx_failed_r <= i_rx_map.failed;
    tx_steady_r <= tx_steady;
    rx_steady_r <= rx_steady;
    tx_used_r   <= tx_used;
    tx_expect_r <= tx_expect;
    rx_expect_r <= rx_expect;
  end

  for (genvar p = 0; p < LANES; p++) begin : g_lane
    a_tx_good_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tx_steady_r && tx_used_r[p] |-> o_phy_tx_data[p] == tx_expect_r[p]);
  end

  // decode against the reference, the same property as the lane-map proof
  for (genvar p = 0; p < LANES; p++) begin : g_tx_decode
    a_tx_decode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tx_steady_r |-> tx_use_r[p] == tx_used_r[p] &&
        (!tx_used_r[p] || p - int'(tx_shift_r[p]) == int'(tx_rank_r[p])));
  end

  for (genvar i = 0; i < LOG_LANES; i++) begin : g_rx_decode
    a_rx_decode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rx_steady_r |-> !rx_failed_r[i+int'(rx_shift_r[i])] &&
        int'(rx_rank_r[i+int'(rx_shift_r[i])]) == i);
  end

  a_tx_all_logical_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_steady |-> $countones(
      tx_used
  ) == LOG_LANES);
  a_rx_inverse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_steady_r |-> o_rx_flit_valid && flit_words_t'(o_rx_flit) == rx_expect_r);

endmodule

bind rd2d_lane_map rd2d_lane_map_sva u_lane_map_sva (.*);
