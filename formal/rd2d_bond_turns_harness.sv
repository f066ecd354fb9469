module rd2d_bond_turns_harness #(
    parameter bit          BEATS      = 1'b0,
    parameter int unsigned SEND_DEPTH = 2,
    parameter int unsigned LINK_DEPTH = 2,
    parameter int unsigned RECV_DEPTH = 1,
    parameter int unsigned WINDOW     = 2 * (2 * SEND_DEPTH + LINK_DEPTH + RECV_DEPTH),
    parameter int unsigned INDEX_W    = $clog2(WINDOW + 2)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_offer,
    input logic       i_last,
    input logic [1:0] i_take,
    input logic [1:0] i_deliver,
    input logic       i_retrain,
    input logic       i_out_ready,
    input logic       i_link_reset,
    input logic       i_send_flush,
    input logic       i_recv_flush,
    input logic       i_init
);

  localparam int unsigned DEPTH = SEND_DEPTH + LINK_DEPTH + RECV_DEPTH;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    index_t index;
    logic   first;
    logic   last;
  } entry_t;

  typedef enum logic [1:0] {
    LINK_UP           = 2'd0,
    LINK_DOWN         = 2'd1,
    LINK_SEND_FLUSHED = 2'd2,
    LINK_RECV_FLUSHED = 2'd3
  } link_e;

  // link reset handshakes
  link_e link_r;
  logic  up;
  logic  link_reset;
  logic  send_flush;
  logic  recv_flush;
  logic  init;
  logic  between_flushes;
  logic  awaiting_init;

  assign between_flushes = link_r == LINK_SEND_FLUSHED;
  assign awaiting_init   = link_r == LINK_RECV_FLUSHED;
  assign up              = link_r == LINK_UP;
  assign link_reset      = up && i_link_reset;
  assign send_flush      = link_r == LINK_DOWN && i_send_flush;
  assign recv_flush      = between_flushes && i_recv_flush;
  assign init            = awaiting_init && i_init;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= LINK_UP;
    end else if (link_reset) begin
      link_r <= LINK_DOWN;
    end else if (send_flush) begin
      link_r <= LINK_SEND_FLUSHED;
    end else if (recv_flush) begin
      link_r <= LINK_RECV_FLUSHED;
    end else if (init) begin
      link_r <= LINK_UP;
    end
  end

  // sending port
  index_t       accepted_r;
  logic         sender_open_r;
  entry_t       offered;
  logic         accept;
  logic         deal_turn;
  logic   [1:0] send_full;

  assign offered = '{index: accepted_r, first: !sender_open_r, last: !BEATS || i_last};
  assign accept  = i_offer && link_r != LINK_DOWN && !send_full[deal_turn];

  // the beats still owed for an open burst are dropped at the send-queue flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r    <= '0;
      sender_open_r <= 1'b0;
    end else if (send_flush) begin
      sender_open_r <= 1'b0;
    end else if (accept) begin
      accepted_r    <= accepted_r + 1'b1;
      sender_open_r <= !offered.last;
    end
  end

  rd2d_proto_turn #(
      .BEATS(BEATS)
  ) u_deal (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(send_flush),
      .i_step   (accept),
      .i_last   (offered.last),
      .o_turn   (deal_turn)
  );

  // two stacks, each in order with any delay
  logic   [1:0]            can_take;
  logic   [1:0]            can_deliver;
  logic   [1:0]            recv_empty;
  logic   [1:0]            take;
  logic   [1:0]            deliver;
  entry_t [1:0][DEPTH-1:0] slots;
  count_t [1:0]            recv_count;
  count_t [1:0]            link_count;
  count_t [1:0]            send_count;
  count_t [1:0]            stack_count;
  logic                    merge_turn;
  logic                    out_fire;

  for (genvar s = 0; s < 2; s++) begin : g_stack
    assign take[s]        = up && !i_retrain && i_take[s] && can_take[s];
    assign deliver[s]     = up && !i_retrain && i_deliver[s] && can_deliver[s];
    assign stack_count[s] = recv_count[s] + link_count[s] + send_count[s];

    rd2d_bond_turns_stack #(
        .SEND_DEPTH(SEND_DEPTH),
        .LINK_DEPTH(LINK_DEPTH),
        .RECV_DEPTH(RECV_DEPTH),
        .WIDTH     ($bits(entry_t))
    ) u_stack (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push       (accept && deal_turn == 1'(s)),
        .i_data       (offered),
        .i_take       (take[s]),
        .i_deliver    (deliver[s]),
        .i_pop        (out_fire && merge_turn == 1'(s)),
        .i_send_flush (send_flush),
        .i_recv_flush (recv_flush),
        .o_slots      (slots[s]),
        .o_recv_count (recv_count[s]),
        .o_link_count (link_count[s]),
        .o_send_count (send_count[s]),
        .o_send_full  (send_full[s]),
        .o_can_take   (can_take[s]),
        .o_can_deliver(can_deliver[s]),
        .o_recv_empty (recv_empty[s])
    );
  end

  // merge to the output
  entry_t out_entry;
  index_t out_index;
  logic   out_first;
  logic   quiet;

  assign out_entry = slots[merge_turn][0];
  assign out_fire  = !recv_empty[merge_turn] && i_out_ready;
  assign out_index = out_entry.index;
  assign out_first = out_entry.first;
  assign quiet     = stack_count == '0;

  rd2d_proto_turn #(
      .BEATS(BEATS)
  ) u_merge (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(recv_flush),
      .i_step   (out_fire),
      .i_last   (out_entry.last),
      .o_turn   (merge_turn)
  );

  // expected output, which skips to the first entry accepted after the send-queue flush once
  // the receive buffers are flushed, because no older entry is left anywhere
  index_t lost_to_r;
  index_t expect_r;
  index_t ahead;
  logic   open_r;

  assign ahead = accepted_r - expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_to_r <= '0;
      expect_r  <= '0;
      open_r    <= 1'b0;
    end else begin
      if (send_flush) begin
        lost_to_r <= accepted_r;
      end
      if (recv_flush) begin
        expect_r <= lost_to_r;
        open_r   <= 1'b0;
      end else if (out_fire) begin
        expect_r <= expect_r + 1'b1;
        open_r   <= !out_entry.last;
      end
    end
  end

  // the entries held by the stacks, read in merge order from the merge turn on
  typedef struct packed {
    logic         turn;
    logic         second;
    index_t       index;
    logic         open;
    count_t [1:0] place;
    logic         ok;
  } drain_t;

  function automatic drain_t drain(input drain_t start, input count_t [1:0] limit,
                                   input entry_t [1:0][DEPTH-1:0] held);
    drain_t state;
    entry_t entry;
    logic   change;
    state = start;
    for (int k = 0; k < 2 * DEPTH; k++) begin
      if (state.place[state.turn] < limit[state.turn]) begin
        entry = held[state.turn][state.place[state.turn]];
        state.ok = state.ok && entry.index == state.index && entry.first == !state.open;
        change = !BEATS || entry.last || state.second;
        state.place[state.turn] = state.place[state.turn] + 1'b1;
        state.index = state.index + 1'b1;
        state.open = !entry.last;
        state.second = !change;
        state.turn = state.turn ^ change;
      end
    end
    return state;
  endfunction

  // Between the two flushes the receive buffers still hold older entries, which the merge
  // reads until it meets a stack whose older entries were lost, and the send queues hold
  // the entries dealt from the restarted turn.
  drain_t older;
  drain_t newer;
  count_t [1:0] older_limit;
  logic held_in_order;

  assign older_limit = between_flushes ? recv_count : stack_count;
  assign older = drain(
      '{
          turn: merge_turn,
          second: u_merge.second_r,
          index: expect_r,
          open: open_r,
          place: '0,
          ok: 1'b1
      },
      older_limit,
      slots
  );
  assign newer = drain(
      '{turn: 1'b0, second: 1'b0, index: lost_to_r, open: 1'b0, place: recv_count, ok: 1'b1},
      stack_count,
      slots
  );

  always_comb begin
    if (between_flushes) begin
      held_in_order = older.ok && newer.ok && 32'(index_t'(lost_to_r - expect_r)) <= 2 * DEPTH &&
          index_t'(older.index - expect_r) <= index_t'(lost_to_r - expect_r) &&
          newer.place == stack_count &&
          newer.index == accepted_r && newer.turn == deal_turn &&
          newer.second == u_deal.second_r && newer.open == sender_open_r;
    end else begin
      held_in_order = older.ok && older.place == stack_count && older.index == accepted_r &&
          older.turn == deal_turn && older.second == u_deal.second_r &&
          older.open == sender_open_r;
    end
  end

endmodule
