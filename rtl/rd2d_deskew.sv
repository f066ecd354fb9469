module rd2d_deskew
  import rd2d_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_start,
  output logic                          o_done,
  input  logic [LANES-1:0]              i_lane_exclude,
  output logic [LANES-1:0]              o_lane_fail,
  input  logic [LANES-1:0][WORD_W-1:0]  i_rx_data,
  input  logic [LANES-1:0][DCODE_W-1:0] i_dcode,
  input  logic                          i_drift_step,
  input  logic                          i_drift_dir,
  output logic [LANES-1:0][WORD_W-1:0]  o_word,
  output logic [SLIP_W-1:0]             o_phase,
  output logic                          o_headroom_low
);

  assign o_done = '0;
  assign o_lane_fail = '0;
  assign o_word = '0;
  assign o_phase = '0;
  assign o_headroom_low = '0;

endmodule
