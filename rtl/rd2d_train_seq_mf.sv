module rd2d_train_seq_mf
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_ref_pulse,
    input  logic            i_realign,
    output logic [MF_W-1:0] o_mf_cnt,
    output logic            o_deskew_go
);

  logic [MF_W-1:0] mf_cnt_r;
  logic            aligned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mf_cnt_r <= '0;
    end else if (i_ref_pulse) begin
      mf_cnt_r <= '0;
    end else begin
      mf_cnt_r <= mf_cnt_r + 1'b1;
    end
  end

  // The first pulse after a reset or a new link clock can move the count by any amount,
  // which would break the parity between the x32 word count and the counter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_realign) begin
      aligned_r <= 1'b0;
    end else if (i_ref_pulse) begin
      aligned_r <= 1'b1;
    end
  end

  assign o_mf_cnt = mf_cnt_r;

  // At x32 a flit starts on an even transmit word count only, so the deskew pattern, which
  // zeroes that count two cycles from here, starts when the multiframe count there is even.
  // Two stacks sharing an x32 module take turns every four words, so the bonded build starts
  // it where the count there is a multiple of four, which puts each stack's slots on fixed counts.
  localparam logic [1:0] GO_MASK = MODULES > 1 ? 2'b11 : 2'b01;

  assign o_deskew_go = aligned_r && (mf_cnt_r[1:0] & GO_MASK) == (2'b10 & GO_MASK) && !i_ref_pulse;

`ifndef SYNTHESIS
  a_pulse_on_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_pulse && aligned_r |-> mf_cnt_r == '1);
`endif

endmodule
