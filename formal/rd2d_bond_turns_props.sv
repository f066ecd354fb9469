module rd2d_bond_turns_props #(
    parameter int unsigned SEND_DEPTH     = 2,
    parameter int unsigned LINK_DEPTH     = 2,
    parameter int unsigned RECV_DEPTH     = 2,
    parameter int unsigned PROGRESS_BOUND = 2
) (
    input logic            i_clk,
    input logic [1:0]      i_offer,
    input logic [1:0]      i_last,
    input logic [1:0][1:0] i_take,
    input logic [1:0][1:0] i_deliver,
    input logic [1:0]      i_retrain,
    input logic [1:0]      i_out_ready,
    input logic [1:0]      i_link_reset,
    input logic [1:0]      i_send_flush,
    input logic [1:0]      i_recv_flush,
    input logic [1:0]      i_init
);

  localparam int unsigned WINDOW = 2 * (2 * SEND_DEPTH + LINK_DEPTH + RECV_DEPTH);
  localparam int unsigned STUCK_W = $clog2(PROGRESS_BOUND + 2);

  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  // channel 0 changes stack after every entry, channel 1 after two beats or a LAST beat
  for (genvar c = 0; c < 2; c++) begin : g_channel
    rd2d_bond_turns_harness #(
        .BEATS     (c == 1),
        .SEND_DEPTH(SEND_DEPTH),
        .LINK_DEPTH(LINK_DEPTH),
        .RECV_DEPTH(RECV_DEPTH),
        .WINDOW    (WINDOW)
    ) u_harness (
        .i_clk       (i_clk),
        .i_rst_n     (rst_n),
        .i_offer     (i_offer[c]),
        .i_last      (i_last[c]),
        .i_take      (i_take[c]),
        .i_deliver   (i_deliver[c]),
        .i_retrain   (i_retrain[c]),
        .i_out_ready (i_out_ready[c]),
        .i_link_reset(i_link_reset[c]),
        .i_send_flush(i_send_flush[c]),
        .i_recv_flush(i_recv_flush[c]),
        .i_init      (i_init[c])
    );

    // clocks with entries held and nothing stalled, but no output
    logic               stuck;
    logic [STUCK_W-1:0] stuck_r;

    assign stuck = u_harness.up && !u_harness.quiet && !i_retrain[c] && &i_take[c] &&
        &i_deliver[c] && i_out_ready[c] && !u_harness.out_fire;

    always_ff @(posedge i_clk) begin
      if (!rst_n || !stuck) begin
        stuck_r <= '0;
      end else if (stuck_r != '1) begin
        stuck_r <= stuck_r + 1'b1;
      end
    end

    // properties
    always @(posedge i_clk) begin
      if (rst_n) begin
        if (u_harness.out_fire) begin
          assert (u_harness.out_index == u_harness.expect_r);
          assert (u_harness.out_first == !u_harness.open_r);
        end
        assert (32'(u_harness.ahead) <= WINDOW);
        if (u_harness.up && u_harness.quiet) begin
          assert (u_harness.deal_turn == u_harness.merge_turn);
        end
        assert (32'(stuck_r) <= PROGRESS_BOUND);
      end
    end

    // invariants that close the induction
    always @(posedge i_clk) begin
      if (rst_n) begin
        assert (u_harness.held_in_order);
        for (int s = 0; s < 2; s++) begin
          assert (32'(u_harness.recv_count[s]) <= RECV_DEPTH);
          assert (32'(u_harness.link_count[s]) <= LINK_DEPTH);
          assert (32'(u_harness.send_count[s]) <= SEND_DEPTH);
          if (u_harness.between_flushes || u_harness.awaiting_init) begin
            assert (u_harness.link_count[s] == '0);
          end
          if (u_harness.awaiting_init) begin
            assert (u_harness.recv_count[s] == '0);
          end
        end
      end
    end
  end

endmodule
