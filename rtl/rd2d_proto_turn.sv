module rd2d_proto_turn #(
    parameter bit BEATS = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_restart,
    input  logic i_step,
    input  logic i_last,
    output logic o_turn
);

  // An entry channel changes stack after every entry. A beat channel changes after two
  // beats or after a beat with LAST, so a 256-byte unit stays on one stack.
  logic turn_r;
  logic second_r;
  logic change;

  assign change = !BEATS || i_last || second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      turn_r   <= 1'b0;
      second_r <= 1'b0;
    end else if (i_step) begin
      turn_r   <= turn_r ^ change;
      second_r <= !change;
    end
  end

  assign o_turn = turn_r;

  // assertions
`ifndef SYNTHESIS
  a_entry_channel_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) BEATS || !second_r);
  a_turn_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$past(i_step) && !$past(i_restart) && $past(i_rst_n) |-> $stable(turn_r));
`endif

endmodule
