module rd2d_proto_merge #(
    parameter int unsigned STACKS = 1,
    parameter bit          BEATS  = 1'b0,
    parameter int unsigned WIDTH  = 32
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_restart,
    input  logic [STACKS-1:0]            i_stack_valid,
    input  logic [STACKS-1:0][WIDTH-1:0] i_stack_data,
    output logic [STACKS-1:0]            o_stack_pop,
    output logic                         o_valid,
    output logic [ WIDTH-1:0]            o_data,
    input  logic                         i_pop,
    input  logic                         i_last
);

  // The other stack's entry waits even when it is ready, because each stack keeps
  // its own order and only the turn restores the order of the sending port.
  if (STACKS > 1) begin : g_turn
    logic turn;

    rd2d_proto_turn #(
        .BEATS(BEATS)
    ) u_turn (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_restart(i_restart),
        .i_step   (i_pop),
        .i_last   (i_last),
        .o_turn   (turn)
    );

    assign o_valid = i_stack_valid[turn];
    assign o_data = i_stack_data[turn];
    assign o_stack_pop = {i_pop && turn, i_pop && !turn};
  end else begin : g_single
    assign o_valid = i_stack_valid[0];
    assign o_data = i_stack_data[0];
    assign o_stack_pop = i_pop;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = i_restart ^ i_last;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // assertions
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_pop_one_stack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_stack_pop));

  if (STACKS > 1) begin : g_turn_checks
    a_turn_at_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |=> !g_turn.turn);
  end
`endif

endmodule
