module rd2d_lane_map_props
  import rd2d_pkg::*;
#(
    parameter int unsigned SETTLE   = 3,
    parameter bit          CHECK_TX = 1'b1,
    parameter bit          CHECK_RX = 1'b1
) (
    input logic                          i_clk,
    input logic  [LANES-1:0]             i_failed,
    input flit_t                         i_flit,
    input logic  [LANES-1:0][WORD_W-1:0] i_rx_word
);

  typedef logic [LOG_LANES-1:0][WORD_W-1:0] flit_words_t;

  logic started_r = 1'b0;
  logic rst_n;
  logic [LANES-1:0] failed_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    failed_r  <= i_failed;
  end

  assign rst_n = started_r;

  // up to four failed lanes, fixed for the run
  always_comb begin
    assume ($countones(i_failed) <= SPARE_LANES);
    if (started_r) begin
      assume (i_failed == failed_r);
    end
  end

  // The transmit side stands for one die and the receive side for its partner. Both
  // take the map that training exchanged, as each die does. The lanes between them are
  // left free, since each direction is checked against the map on its own.
  lane_map_t map;
  logic [LANES-1:0][WORD_W-1:0] tx_data;
  logic rx_valid;
  flit_t rx_flit;

  assign map = '{width: WIDTH_X64, failed: i_failed};

  /* verilator lint_off PINCONNECTEMPTY */
  rd2d_lane_map u_map (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_tx_mode      (TXM_FLIT),
      .i_tx_map       (map),
      .i_tx_flit      (i_flit),
      .o_tx_flit_en   (),
      .o_phy_tx_data  (tx_data),
      .o_phy_tx_track (),
      .i_rx_map       (map),
      .i_rx_word      (i_rx_word),
      .i_rx_phase     ('0),
      .o_rx_flit_valid(rx_valid),
      .o_rx_flit      (rx_flit)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // reference: logical lane i travels on the i-th good physical lane
  logic [LANES-1:0][LANE_IDX_W-1:0] rank;

  always_comb begin
    logic [LANE_IDX_W-1:0] good;
    good = '0;
    for (int p = 0; p < LANES; p++) begin
      rank[p] = good;
      good = good + LANE_IDX_W'(!i_failed[p]);
    end
  end

  // last cycle's flit and lane words
  flit_words_t flit_words;
  flit_words_t flit_d1_r;
  flit_words_t rx_words;
  logic [LANES-1:0][WORD_W-1:0] rx_word_d1_r;
  logic [1:0] settle_r;

  assign flit_words = i_flit;
  assign rx_words   = rx_flit;

  always_ff @(posedge i_clk) begin
    flit_d1_r    <= flit_words;
    rx_word_d1_r <= i_rx_word;
    if (!rst_n) begin
      settle_r <= '0;
    end else if (32'(settle_r) < SETTLE) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  // The transmit decode matches the reference, so it is a bijection from the 64 logical
  // lanes onto the first 64 good lanes. The receive decode takes each logical lane from
  // the lane that the transmit decode drives with it, so both dies use the same map.
  // Each lane word then follows its decode one clock later.
  logic settled;

  assign settled = rst_n && 32'(settle_r) >= SETTLE;

  if (CHECK_TX) begin : g_tx
    always_comb begin
      if (settled) begin
        for (int p = 0; p < LANES; p++) begin
          assert (u_map.tx_use_r[p] == (!i_failed[p] && 32'(rank[p]) < LOG_LANES));
          if (u_map.tx_use_r[p]) begin
            assert (32'(p) - 32'(u_map.tx_shift_r[p]) == 32'(rank[p]));
            assert (tx_data[p] == flit_d1_r[p-u_map.tx_shift_r[p]]);
          end
        end
      end
    end
  end

  if (CHECK_RX) begin : g_rx
    always_comb begin
      if (settled) begin
        for (int i = 0; i < LOG_LANES; i++) begin
          assert (!i_failed[i+u_map.rx_shift_r[i]]);
          assert (32'(rank[i+u_map.rx_shift_r[i]]) == i);
          assert (rx_words[i] == rx_word_d1_r[i+u_map.rx_shift_r[i]]);
        end
        assert (rx_valid);
      end
    end
  end

endmodule
