module rd2d_flit_rx_release
  import rd2d_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // deterministic release is not built yet, so the mode and offset are unused
    input  logic                               i_lat_det,
    input  logic [OFFSET_W-1:0]                i_offset,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               i_accept,
    input  logic [  NUM_CH-1:0][RXB_PTR_W-1:0] i_end_wp,
    output logic [  NUM_CH-1:0][RXB_PTR_W-1:0] o_commit,
    output logic                               o_offset_small,
    output logic                               o_ev_late
);

  logic [NUM_CH-1:0][RXB_PTR_W-1:0] commit_r;

  // low-latency release, commit in the cycle after accept
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      commit_r <= '0;
    end else if (i_accept) begin
      commit_r <= i_end_wp;
    end
  end

  assign o_commit = commit_r;
  assign o_offset_small = 1'b0;
  assign o_ev_late = 1'b0;

endmodule
