module rd2d_proto_deal #(
    parameter int unsigned STACKS = 1,
    parameter bit          BEATS  = 1'b0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_restart,
    input  logic              i_push,
    input  logic              i_last,
    output logic              o_ready,
    input  logic [STACKS-1:0] i_stack_ready,
    output logic [STACKS-1:0] o_stack_push
);

  // The entry is offered to every queue and only the turn's queue takes it, so the
  // data needs no select.
  if (STACKS > 1) begin : g_turn
    logic turn;

    rd2d_proto_turn #(
        .BEATS(BEATS)
    ) u_turn (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_restart(i_restart),
        .i_step   (i_push),
        .i_last   (i_last),
        .o_turn   (turn)
    );

    assign o_ready = i_stack_ready[turn];
    assign o_stack_push = {i_push && turn, i_push && !turn};
  end else begin : g_single
    assign o_ready = i_stack_ready[0];
    assign o_stack_push = i_push;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = i_restart ^ i_last;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // assertions
`ifndef SYNTHESIS
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_ready);
  a_push_one_stack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_stack_push));

  if (STACKS > 1) begin : g_turn_checks
    a_turn_at_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |=> !g_turn.turn);
  end
`endif

endmodule
