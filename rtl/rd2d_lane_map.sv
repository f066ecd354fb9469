module rd2d_lane_map
  import rd2d_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  tx_mode_e                     i_tx_mode,
  input  lane_map_t                    i_tx_map,
  input  flit_t                        i_tx_flit,
  output logic                         o_tx_flit_en,
  output logic [LANES-1:0][WORD_W-1:0] o_phy_tx_data,
  output logic [WORD_W-1:0]            o_phy_tx_track,
  input  lane_map_t                    i_rx_map,
  input  logic [LANES-1:0][WORD_W-1:0] i_rx_word,
  input  logic [SLIP_W-1:0]            i_rx_phase,
  output logic                         o_rx_flit_valid,
  output flit_t                        o_rx_flit
);

  assign o_tx_flit_en = '0;
  assign o_phy_tx_data = '0;
  assign o_phy_tx_track = '0;
  assign o_rx_flit_valid = '0;
  assign o_rx_flit = '0;

endmodule
