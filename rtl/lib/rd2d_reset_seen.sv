module rd2d_reset_seen (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_seen
);

`ifndef SYNTHESIS
  // The flag takes its start value from an initial block, not from the reset, because it
  // marks the first clock edge at which the reset is low. A reset driven by a register
  // keeps its random start value up to that edge.
  bit seen_r;

  initial seen_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b1;
    end
  end

  assign o_seen = seen_r;
`endif

endmodule
