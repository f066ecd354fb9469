module rd2d_lane_map_props
  import rd2d_pkg::*;
#(
    parameter int unsigned SETTLE = 4
) (
    input logic                              i_clk,
    input logic  [    LANES-1:0]             i_failed,
    input flit_t                             i_flit,
    input logic  [    LANES-1:0][WORD_W-1:0] i_noise,
    input logic  [LOG_LANES-1:0]             i_lane
);

  logic started_r = 1'b0;
  logic rst_n;
  logic [LANES-1:0] failed_r;
  logic [LOG_LANES-1:0] lane_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    failed_r  <= i_failed;
    lane_r    <= i_lane;
  end

  assign rst_n = started_r;

  // up to four failed lanes, fixed for the whole run
  always @(posedge i_clk) begin
    assume ($countones(i_failed) <= SPARE_LANES);
    if (started_r) begin
      assume (i_failed == failed_r);
    end
  end

  // one logical lane, held for the run, carries data and the others carry zero
  always @(posedge i_clk) begin
    assume ($countones(i_lane) == 1);
    if (started_r) begin
      assume (i_lane == lane_r);
    end
    for (int i = 0; i < LOG_LANES; i++) begin
      if (!i_lane[i]) begin
        assume (i_flit[WORD_W*i+:WORD_W] == '0);
      end
    end
  end

  // transmit and receive maps of one direction, joined by the lanes
  lane_map_t map;
  logic [LANES-1:0][WORD_W-1:0] tx_data;
  logic [LANES-1:0][WORD_W-1:0] rx_word;
  logic rx_valid;
  flit_t rx_flit;

  assign map = '{width: WIDTH_X64, failed: i_failed};

  // a failed lane delivers anything
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      rx_word[p] = i_failed[p] ? i_noise[p] : tx_data[p];
    end
  end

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
      .i_rx_word      (rx_word),
      .i_rx_phase     ('0),
      .o_rx_flit_valid(rx_valid),
      .o_rx_flit      (rx_flit)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // every flit comes back whole two clocks later
  flit_t flit_d1_r;
  flit_t flit_d2_r;
  logic [2:0] settle_r;

  always_ff @(posedge i_clk) begin
    flit_d1_r <= i_flit;
    flit_d2_r <= flit_d1_r;
    if (!rst_n) begin
      settle_r <= '0;
    end else if (32'(settle_r) < SETTLE) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (rst_n && 32'(settle_r) >= SETTLE) begin
      assert (rx_valid);
      assert (rx_flit == flit_d2_r);
    end
  end

endmodule
