module rd2d_bond_turns_sva #(
    parameter int unsigned WINDOW         = 14,
    parameter int unsigned INDEX_W        = 4,
    parameter int unsigned PROGRESS_BOUND = 2
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [        1:0] i_take,
    input logic [        1:0] i_deliver,
    input logic               i_retrain,
    input logic               i_out_ready,
    input logic               up,
    input logic               quiet,
    input logic               out_fire,
    input logic [INDEX_W-1:0] out_index,
    input logic               out_first,
    input logic [INDEX_W-1:0] expect_r,
    input logic [INDEX_W-1:0] ahead,
    input logic               open_r,
    input logic               deal_turn,
    input logic               merge_turn,
    input logic               held_in_order
);

  logic stuck;

  assign stuck = up && !quiet && !i_retrain && &i_take && &i_deliver && i_out_ready && !out_fire;

  // the same properties as the proof of the turns
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_fire |-> out_index == expect_r);

  a_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_fire |-> out_first == !open_r);

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ahead) <= WINDOW);

  a_turns_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up && quiet |-> deal_turn == merge_turn);

  a_held_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_in_order);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stuck [* PROGRESS_BOUND] |=> !stuck);

endmodule

bind rd2d_bond_turns_harness rd2d_bond_turns_sva #(
    .WINDOW (WINDOW),
    .INDEX_W(INDEX_W)
) u_bond_turns_sva (.*);
