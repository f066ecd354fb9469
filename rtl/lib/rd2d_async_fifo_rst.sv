module rd2d_async_fifo_rst (
    input  logic i_a_clk,
    input  logic i_a_rst_n,
    output logic o_a_up,
    output logic o_a_clear,
    input  logic i_b_clk,
    input  logic i_b_rst_n,
    output logic o_b_up,
    output logic o_b_up_next,
    output logic o_b_clear
);

  // each side raises req from its own reset and drops it once the peer echoes it
  logic a_req_r;
  logic a_echo_r;
  logic a_ack_seen;
  logic a_peer_req_seen;
  logic b_req_r;
  logic b_echo_r;
  logic b_ack_seen;
  logic b_peer_req_seen;
  logic b_ack_next;
  logic b_peer_req_next;

  // side a
  rd2d_sync #(
      .WIDTH(2)
  ) u_a_sync (
      .i_clk   (i_a_clk),
      .i_rst_n (i_a_rst_n),
      .i_d     ({b_echo_r, b_req_r}),
      .o_q     ({a_ack_seen, a_peer_req_seen}),
      .o_q_next()
  );

  always_ff @(posedge i_a_clk) begin
    if (!i_a_rst_n) begin
      a_req_r  <= 1'b1;
      a_echo_r <= 1'b0;
    end else begin
      if (a_req_r && a_ack_seen) begin
        a_req_r <= 1'b0;
      end
      a_echo_r <= a_peer_req_seen;
    end
  end

  assign o_a_up = !a_req_r && !a_ack_seen && !a_peer_req_seen && !a_echo_r;

  // Pointers clear only while the peer is known to be held, so the peer never samples
  // a Gray pointer that jumps to zero.
  assign o_a_clear = (a_req_r && a_ack_seen) || a_peer_req_seen;

  // side b
  rd2d_sync #(
      .WIDTH(2)
  ) u_b_sync (
      .i_clk   (i_b_clk),
      .i_rst_n (i_b_rst_n),
      .i_d     ({a_echo_r, a_req_r}),
      .o_q     ({b_ack_seen, b_peer_req_seen}),
      .o_q_next({b_ack_next, b_peer_req_next})
  );

  always_ff @(posedge i_b_clk) begin
    if (!i_b_rst_n) begin
      b_req_r  <= 1'b1;
      b_echo_r <= 1'b0;
    end else begin
      if (b_req_r && b_ack_seen) begin
        b_req_r <= 1'b0;
      end
      b_echo_r <= b_peer_req_seen;
    end
  end

  assign o_b_up = !b_req_r && !b_ack_seen && !b_peer_req_seen && !b_echo_r;
  assign o_b_clear = (b_req_r && b_ack_seen) || b_peer_req_seen;

  // o_b_up of the next clock, for a reader that registers it
  assign o_b_up_next = i_b_rst_n && !(b_req_r && !b_ack_seen) && !b_ack_next && !b_peer_req_next
      && !b_peer_req_seen;

  // assertions
`ifndef SYNTHESIS
  // Either reset can come from a register, so the checks of a side wait until that
  // side has been in reset at a clock edge.
  logic a_reset_seen;
  logic b_reset_seen;

  rd2d_reset_seen u_a_seen (
      .i_clk  (i_a_clk),
      .i_rst_n(i_a_rst_n),
      .o_seen (a_reset_seen)
  );

  rd2d_reset_seen u_b_seen (
      .i_clk  (i_b_clk),
      .i_rst_n(i_b_rst_n),
      .o_seen (b_reset_seen)
  );

  a_a_up_not_clear :
  assert property (@(posedge i_a_clk) disable iff (!i_a_rst_n || !a_reset_seen)
    !(o_a_up && o_a_clear));
  a_b_up_not_clear :
  assert property (@(posedge i_b_clk) disable iff (!i_b_rst_n || !b_reset_seen)
    !(o_b_up && o_b_clear));
  a_b_up_next :
  assert property (@(posedge i_b_clk) b_reset_seen |-> o_b_up == $past(o_b_up_next));
`endif

endmodule
