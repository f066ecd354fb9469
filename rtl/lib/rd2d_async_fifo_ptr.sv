module rd2d_async_fifo_ptr #(
    parameter int unsigned PTR_W = 4,
    parameter bit CHASE = 1'b0
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_clear,
    input  logic [PTR_W-1:0] i_src_ptr,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic [PTR_W-1:0] o_dst_ptr,
    output logic [PTR_W-1:0] o_dst_gray,
    output logic [PTR_W-1:0] o_dst_gray_next
);

  logic [PTR_W-1:0] pub_r;
  logic [PTR_W-1:0] pub_nxt;
  logic [PTR_W-1:0] gray_r;
  logic [PTR_W-1:0] gray_sync;

  if (CHASE) begin : g_chase
    assign pub_nxt = (i_src_ptr != pub_r) ? pub_r + 1'b1 : pub_r;
  end else begin : g_follow
    assign pub_nxt = i_src_ptr;
  end

  // cleared through the reset handshake, not by the raw reset
  always_ff @(posedge i_src_clk) begin
    if (i_src_clear) begin
      pub_r  <= '0;
      gray_r <= '0;
    end else begin
      pub_r  <= pub_nxt;
      gray_r <= pub_nxt ^ (pub_nxt >> 1);
    end
  end

  rd2d_sync #(
      .WIDTH(PTR_W)
  ) u_sync (
      .i_clk   (i_dst_clk),
      .i_rst_n (i_dst_rst_n),
      .i_d     (gray_r),
      .o_q     (gray_sync),
      .o_q_next(o_dst_gray_next)
  );

  assign o_dst_gray = gray_sync;

  // gray to binary
  always_comb begin
    logic acc;
    acc = 1'b0;
    for (int i = PTR_W - 1; i >= 0; i--) begin
      acc = acc ^ gray_sync[i];
      o_dst_ptr[i] = acc;
    end
  end

  // assertions
`ifndef SYNTHESIS
  // The flag starts at zero rather than at the first reset, because a reset driven
  // by a register keeps its random start value up to the first clock edge.
  bit seen_clear_r;

  initial seen_clear_r = 1'b0;

  always @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      seen_clear_r <= 1'b0;
    end else if (i_src_clear) begin
      seen_clear_r <= 1'b1;
    end
  end

  a_gray_step :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
    seen_clear_r && !i_src_clear |=> $countones(
      gray_r ^ $past(gray_r)
  ) <= 1);

  if (!CHASE) begin : g_step_check
    a_follow_step :
    assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
      seen_clear_r && !i_src_clear |-> PTR_W'(i_src_ptr - pub_r) <= PTR_W'(1));
  end
`endif

endmodule
