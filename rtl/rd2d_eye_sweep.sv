module rd2d_eye_sweep
  import rd2d_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [15:0]                   i_dwell,
  input  logic [7:0]                    i_settle,
  input  logic [EYE_W-1:0]              i_min_eye,
  input  logic                          i_start,
  output logic                          o_done,
  input  logic [LANES-1:0][WORD_W-1:0]  i_rx_data,
  input  logic                          i_drift_step,
  input  logic                          i_drift_dir,
  output logic [LANES-1:0][DCODE_W-1:0] o_dcode,
  output logic [LANES-1:0]              o_lane_fail,
  output logic [LANES-1:0][EYE_W-1:0]   o_window
);

  assign o_done = '0;
  assign o_dcode = '0;
  assign o_lane_fail = '0;
  assign o_window = '0;

endmodule
