module rd2d_proto_hold #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready
);

  // A stalled entry moves into the hold register at the first stalled edge, so the
  // output keeps valid and data even when the source is reset underneath it.
  logic             hold_valid_r;
  logic [WIDTH-1:0] hold_data_r;

  assign o_pop   = i_valid && !hold_valid_r;
  assign o_valid = hold_valid_r || i_valid;
  assign o_data  = hold_valid_r ? hold_data_r : i_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else if (hold_valid_r) begin
      hold_valid_r <= !i_ready;
    end else begin
      hold_valid_r <= i_valid && !i_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold_valid_r && i_valid && !i_ready) begin
      hold_data_r <= i_data;
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid);
  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> $stable(o_data));
`endif

endmodule
