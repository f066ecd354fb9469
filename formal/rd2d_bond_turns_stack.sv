module rd2d_bond_turns_stack #(
    parameter int unsigned SEND_DEPTH = 2,
    parameter int unsigned LINK_DEPTH = 2,
    parameter int unsigned RECV_DEPTH = 1,
    parameter int unsigned WIDTH      = 8,
    parameter int unsigned DEPTH      = SEND_DEPTH + LINK_DEPTH + RECV_DEPTH,
    parameter int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_push,
    input  logic [  WIDTH-1:0]            i_data,
    input  logic                          i_take,
    input  logic                          i_deliver,
    input  logic                          i_pop,
    input  logic                          i_send_flush,
    input  logic                          i_recv_flush,
    output logic [  DEPTH-1:0][WIDTH-1:0] o_slots,
    output logic [COUNT_W-1:0]            o_recv_count,
    output logic [COUNT_W-1:0]            o_link_count,
    output logic [COUNT_W-1:0]            o_send_count,
    output logic                          o_send_full,
    output logic                          o_can_take,
    output logic                          o_can_deliver,
    output logic                          o_recv_empty
);

  typedef logic [COUNT_W-1:0] count_t;

  // one in-order queue, the receive buffer at the head, then the link, then the send queue
  logic [DEPTH-1:0][WIDTH-1:0] slot_r;
  count_t recv_r;
  count_t link_r;
  count_t send_r;
  count_t drop;
  count_t tail;

  assign drop = i_recv_flush ? recv_r : count_t'(i_pop);
  assign tail = recv_r + link_r + send_r - drop;

  // nothing crosses the link while it is down, so the link and send parts are dropped
  // together at the send-queue flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recv_r <= '0;
      link_r <= '0;
      send_r <= '0;
    end else if (i_recv_flush) begin
      recv_r <= '0;
      send_r <= send_r + count_t'(i_push);
    end else if (i_send_flush) begin
      recv_r <= recv_r - count_t'(i_pop);
      link_r <= '0;
      send_r <= '0;
    end else begin
      recv_r <= recv_r + count_t'(i_deliver) - count_t'(i_pop);
      link_r <= link_r + count_t'(i_take) - count_t'(i_deliver);
      send_r <= send_r + count_t'(i_push) - count_t'(i_take);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (k + int'(drop) < DEPTH) begin
        slot_r[k] <= slot_r[k+int'(drop)];
      end
    end
    if (i_push) begin
      slot_r[tail] <= i_data;
    end
  end

  assign o_slots       = slot_r;
  assign o_recv_count  = recv_r;
  assign o_link_count  = link_r;
  assign o_send_count  = send_r;
  assign o_send_full   = send_r == count_t'(SEND_DEPTH);
  assign o_can_take    = send_r != '0 && link_r != count_t'(LINK_DEPTH);
  assign o_can_deliver = link_r != '0 && recv_r != count_t'(RECV_DEPTH);
  assign o_recv_empty  = recv_r == '0;

  // assertions
`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_send_full);
  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_can_take);
  a_deliver_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deliver |-> o_can_deliver);
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_recv_empty);
`endif

endmodule
