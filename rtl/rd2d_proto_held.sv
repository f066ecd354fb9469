module rd2d_proto_held
  import rd2d_pkg::*;
#(
    parameter bit          BEATS       = 1'b0,
    parameter int unsigned DEPTH       = 32,
    parameter int unsigned WRITE_PORTS = MSG_PER_FLIT
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic [1:0]                                 i_open,
    input  logic [1:0][WRITE_PORTS-1:0]                i_we,
    input  logic [1:0][WRITE_PORTS-1:0][RXB_PTR_W-2:0] i_addr,
    input  logic [1:0][WRITE_PORTS-1:0]                i_last,
    input  logic [1:0][  RXB_PTR_W-1:0]                i_commit,
    output logic [1:0][            1:0]                o_held
);

  // Follows one channel's merge order in the link domain over the entries that both stacks
  // publish to their fabric crossings, and names in each clock the entries of each stack that
  // are published before the other stack's entry ahead of them in merge order. The commit
  // crossing of AW, AR and B chases the commit pointer by one entry per clock, and each of the
  // two banks of W, R and S by one, so the published count follows the commit by one or two
  // entries per clock, as the receive buffer's own crossing does. Both stacks are followed in
  // the clock their crossings publish, which keeps the comparison exact.
  localparam int unsigned ENTRY_W = $clog2(DEPTH);
  localparam int unsigned DIFF_W = 10;

  logic                                 run;
  logic [1:0][RXB_PTR_W-1:0]            pub_r;
  logic [1:0][                    1:0] step;
  logic [1:0][                    1:0] n_r;
  logic [1:0][                    1:0] last_pub_r;

  // Both receive buffers of the channel are emptied together at a link reset, and their
  // published pointers restart at zero when their link sides open again.
  assign run = i_rst_n && (&i_open);

  for (genvar s = 0; s < 2; s++) begin : g_pub
    logic [RXB_PTR_W-1:0] ahead;

    assign ahead = i_commit[s] - pub_r[s];

    if (BEATS) begin : g_two_banks
      assign step[s] = ahead == '0 ? 2'd0 : ahead == RXB_PTR_W'(1) ? 2'd1 : 2'd2;
    end else begin : g_one_bank
      assign step[s] = {1'b0, ahead != '0};
    end

    always_ff @(posedge i_clk) begin
      if (!run) begin
        pub_r[s] <= '0;
        n_r[s]   <= '0;
      end else begin
        pub_r[s] <= pub_r[s] + RXB_PTR_W'(step[s]);
        n_r[s]   <= step[s];
      end
    end

    // LAST of every written beat, read back when the beat is published; a group of AW, AR or
    // B is one entry
    if (BEATS) begin : g_last
      logic [DEPTH-1:0] last_mem;

      always_ff @(posedge i_clk) begin
        for (int k = 0; k < WRITE_PORTS; k++) begin
          if (i_we[s][k]) begin
            last_mem[ENTRY_W'(i_addr[s][k])] <= i_last[s][k];
          end
        end
      end

      always_ff @(posedge i_clk) begin
        last_pub_r[s][0] <= last_mem[ENTRY_W'(pub_r[s])];
        last_pub_r[s][1] <= last_mem[ENTRY_W'(pub_r[s] + 1'b1)];
      end
    end else begin : g_single
      assign last_pub_r[s] = 2'b11;

      /* verilator lint_off UNUSEDSIGNAL */
      logic unused;
      assign unused = ^{i_we[s], i_addr[s], i_last[s]};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  end

  // Groups: stack 0's group j, then stack 1's group j, then stack 0's group j + 1. diff_r is
  // the number of complete groups published by stack 0 less those of stack 1, and second_r
  // says that a stack's open group of a beat channel already has a beat. A beat of stack 1 in
  // group j is held while stack 0 has published j groups or fewer, and a beat of stack 0 in
  // group j while stack 1 has published fewer than j, counting the groups completed in the
  // same clock.
  logic signed [DIFF_W-1:0] diff_r;
  logic        [       1:0] second_r;
  logic        [       1:0] first_ends;
  logic        [       1:0] second_ends;
  logic        [1:0][1:0] done;
  logic        [1:0][1:0] held;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      first_ends[s] = last_pub_r[s][0] || second_r[s] || !BEATS;
      second_ends[s] = last_pub_r[s][1] || !first_ends[s] || !BEATS;
      done[s] = n_r[s] == 2'd0 ? 2'd0 : n_r[s] == 2'd1 ? 2'(first_ends[s]) :
          2'(first_ends[s]) + 2'(second_ends[s]);
    end
  end

  logic signed [DIFF_W+1:0] ahead0;
  logic signed [DIFF_W+1:0] ahead1;
  logic signed [DIFF_W+1:0] ahead0_next;
  logic signed [DIFF_W+1:0] ahead1_next;

  always_comb begin
    // stack 0's complete groups less the group of stack 1's first beat, and stack 1's complete
    // groups less the group of stack 0's first beat; a second beat is in the next group when
    // the first one ended its group
    ahead0 = $signed({{2{diff_r[DIFF_W-1]}}, diff_r}) + $signed({(DIFF_W)'(0), done[0]});
    ahead1 = $signed({(DIFF_W)'(0), done[1]}) - $signed({{2{diff_r[DIFF_W-1]}}, diff_r});
    ahead0_next = ahead0 - $signed({(DIFF_W + 1)'(0), first_ends[1]});
    ahead1_next = ahead1 - $signed({(DIFF_W + 1)'(0), first_ends[0]});
    held[1][0] = n_r[1] != 2'd0 && ahead0 <= 0;
    held[1][1] = n_r[1] == 2'd2 && ahead0_next <= 0;
    held[0][0] = n_r[0] != 2'd0 && ahead1 < 0;
    held[0][1] = n_r[0] == 2'd2 && ahead1_next < 0;
  end

  always_ff @(posedge i_clk) begin
    if (!run) begin
      diff_r   <= '0;
      second_r <= '0;
      o_held   <= '0;
    end else begin
      diff_r <= diff_r + DIFF_W'(done[0]) - DIFF_W'(done[1]);
      for (int s = 0; s < 2; s++) begin
        if (n_r[s] == 2'd1) begin
          second_r[s] <= BEATS && !first_ends[s];
        end else if (n_r[s] == 2'd2) begin
          second_r[s] <= BEATS && !second_ends[s];
        end
        o_held[s] <= 2'(held[s][0]) + 2'(held[s][1]);
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  // the merge pops the stacks' groups in turn, so neither stack runs far ahead of the other
  a_diff_bound :
  assert property (@(posedge i_clk) disable iff (!run) diff_r < 256 && diff_r > -256);
  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!run) step[0] <= 2'd2 && step[1] <= 2'd2);
  // the link layer commits one flit per clock, so a stack's crossing never falls behind by more
  // than the AW, AR or B entries of the flits in flight
  a_pub_behind :
  assert property (@(posedge i_clk) disable iff (!run)
    RXB_PTR_W'(i_commit[0] - pub_r[0]) <= RXB_PTR_W'(DEPTH)
      && RXB_PTR_W'(i_commit[1] - pub_r[1]) <= RXB_PTR_W'(DEPTH));
  if (!BEATS) begin : g_chase_checks
    a_chase_step :
    assert property (@(posedge i_clk) disable iff (!run) n_r[0] <= 2'd1 && n_r[1] <= 2'd1);
  end
  a_held_published :
  assert property (@(posedge i_clk) disable iff (!run)
    $past(run) |-> o_held[0] <= $past(n_r[0]) && o_held[1] <= $past(n_r[1]));
  // stack 0's beats are held only behind a group that stack 1 has not completed, and stack 1's
  // only behind one of stack 0
  a_held0_behind :
  assert property (@(posedge i_clk) disable iff (!run) held[0] != '0 |-> diff_r >= 0);
  a_held1_behind :
  assert property (@(posedge i_clk) disable iff (!run) held[1] != '0 |-> diff_r <= 1);
`endif

endmodule
