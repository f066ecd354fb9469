module rd2d_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q,
    output logic [WIDTH-1:0] o_q_next
);

  // each bit is synchronized on its own; a bus must change one bit at a time
  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE}};
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = stage_r[STAGES-1];

  // the stage before the last, which o_q takes at the next clock unless the reset is low
  assign o_q_next = stage_r[STAGES-2];

  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "rd2d_sync needs at least two stages");
  end

endmodule
