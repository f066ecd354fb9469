module rd2d_clk_cal
  import rd2d_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [7:0]         i_hyst,
  input  logic               i_start,
  output logic               o_done,
  output logic               o_fail,
  input  logic               i_track_enable,
  input  logic [WORD_W-1:0]  i_track_data,
  input  logic [WORD_W-1:0]  i_track_edge,
  output logic [CCODE_W-1:0] o_ccode,
  input  logic               i_step_allow,
  output logic               o_drift_step,
  output logic               o_drift_dir
);

  assign o_done = '0;
  assign o_fail = '0;
  assign o_ccode = '0;
  assign o_drift_step = '0;
  assign o_drift_dir = '0;

endmodule
