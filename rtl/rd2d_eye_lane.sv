module rd2d_eye_lane
  import rd2d_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [ WORD_W-1:0] i_word,
    input  logic               i_clear,
    input  logic               i_count,
    input  logic               i_close,
    input  logic [DCODE_W-1:0] i_index,
    input  logic               i_resolve,
    input  logic               i_load,
    input  logic [  EYE_W-1:0] i_min_eye,
    input  logic               i_move_up,
    input  logic               i_move_down,
    input  logic               i_centre,
    output logic [DCODE_W-1:0] o_code,
    output logic               o_busy,
    output logic [  EYE_W-1:0] o_window,
    output logic               o_fail
);

  localparam int unsigned HIST_W = PRBS_W;
  localparam int unsigned DIST_W = DCODE_W + 1;
  localparam logic [DCODE_W-1:0] LAST_INDEX = DCODE_W'(DCODES - 1);

  // self-synchronizing checker
  logic [WORD_W-1:0] word_r;
  logic [HIST_W-1:0] hist_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the newest bits of the word are predicted but never used as taps
  logic [WORD_W+HIST_W-1:0] stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] predicted;
  logic error_r;

  assign stream = {word_r, hist_r};
  assign predicted = stream[WORD_W+PRBS_W-PRBS_TAP-1:PRBS_W-PRBS_TAP] ^ stream[WORD_W-1:0];

  always_ff @(posedge i_clk) begin
    word_r  <= i_word;
    hist_r  <= word_r[WORD_W-1:WORD_W-HIST_W];
    error_r <= |(word_r ^ predicted);
  end

  // window tracker
  logic seen_r, seen_nxt;
  logic pass;
  logic [DCODE_W-1:0] cur_start_r, cur_start_nxt;
  logic [EYE_W-1:0] cur_len_r, cur_len_nxt;
  logic [EYE_W-1:0] first_len_r, first_len_nxt;
  logic first_open_r, first_open_nxt;
  logic [DCODE_W-1:0] best_start_r, best_start_nxt;
  logic [EYE_W-1:0] best_len_r, best_len_nxt;
  logic [EYE_W-1:0] joined_len;
  logic [EYE_W-1:0] window_r, window_nxt;
  logic fail_r, fail_nxt;
  logic [DCODE_W-1:0] centre;
  logic [DCODE_W-1:0] centre_dist;

  assign pass = !(seen_r | error_r);
  assign joined_len = cur_len_r + first_len_r;
  assign centre = best_start_r + best_len_r[DCODE_W:1];
  assign centre_dist = centre - LAST_INDEX;

  always_comb begin
    seen_nxt = seen_r;
    cur_start_nxt = cur_start_r;
    cur_len_nxt = cur_len_r;
    first_len_nxt = first_len_r;
    first_open_nxt = first_open_r;
    best_start_nxt = best_start_r;
    best_len_nxt = best_len_r;
    window_nxt = window_r;
    fail_nxt = fail_r;

    if (i_count) begin
      seen_nxt = seen_r | error_r;
    end

    if (i_close) begin
      seen_nxt = 1'b0;
      if (pass) begin
        if (cur_len_r == '0) begin
          cur_start_nxt = i_index;
        end
        cur_len_nxt = cur_len_r + EYE_W'(1);
        if (first_open_r) begin
          first_len_nxt = first_len_r + EYE_W'(1);
        end
        if (cur_len_nxt > best_len_r) begin
          best_len_nxt   = cur_len_nxt;
          best_start_nxt = cur_start_nxt;
        end
      end else begin
        cur_len_nxt = '0;
        first_open_nxt = 1'b0;
      end
    end

    // join the last and first runs across the wrap
    if (i_resolve && !first_open_r && cur_len_r != '0 && first_len_r != '0 &&
        joined_len > best_len_r) begin
      best_len_nxt   = joined_len;
      best_start_nxt = cur_start_r;
    end

    if (i_load) begin
      window_nxt = best_len_r;
      fail_nxt   = best_len_r < i_min_eye;
    end

    if (i_clear) begin
      seen_nxt = 1'b0;
      cur_start_nxt = '0;
      cur_len_nxt = '0;
      first_len_nxt = '0;
      first_open_nxt = 1'b1;
      best_start_nxt = '0;
      best_len_nxt = '0;
      window_nxt = '0;
      fail_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
      cur_start_r <= '0;
      cur_len_r <= '0;
      first_len_r <= '0;
      first_open_r <= 1'b1;
      best_start_r <= '0;
      best_len_r <= '0;
      window_r <= '0;
      fail_r <= 1'b0;
    end else begin
      seen_r <= seen_nxt;
      cur_start_r <= cur_start_nxt;
      cur_len_r <= cur_len_nxt;
      first_len_r <= first_len_nxt;
      first_open_r <= first_open_nxt;
      best_start_r <= best_start_nxt;
      best_len_r <= best_len_nxt;
      window_r <= window_nxt;
      fail_r <= fail_nxt;
    end
  end

  // lane code
  logic [DCODE_W-1:0] code_r, code_nxt;
  logic signed [DIST_W-1:0] remaining_r, remaining_nxt;
  logic signed [DIST_W-1:0] remaining_step;

  // The step towards zero is chosen by the sign alone, because the drift moves
  // reach every lane late and must only select the result.
  assign remaining_step = remaining_r[DIST_W-1] ? remaining_r + DIST_W'(1)
      : remaining_r - DIST_W'(1);

  always_comb begin
    code_nxt = code_r;
    remaining_nxt = remaining_r;

    if (i_move_up) begin
      code_nxt = code_r + DCODE_W'(1);
    end else if (i_move_down) begin
      code_nxt = code_r - DCODE_W'(1);
    end else if (i_centre && !remaining_r[DIST_W-1] && remaining_r != '0) begin
      code_nxt = code_r + DCODE_W'(1);
      remaining_nxt = remaining_step;
    end else if (i_centre && remaining_r[DIST_W-1]) begin
      code_nxt = code_r - DCODE_W'(1);
      remaining_nxt = remaining_step;
    end

    // the load lands after the sweep's last code, at relative index 63
    if (i_load) begin
      remaining_nxt = best_len_r == '0 ? '0 : DIST_W'(signed'(centre_dist));
    end

    if (i_clear) begin
      remaining_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
      remaining_r <= '0;
    end else begin
      code_r <= code_nxt;
      remaining_r <= remaining_nxt;
    end
  end

  assign o_code   = code_r;
  assign o_busy   = remaining_r != '0;
  assign o_window = window_r;
  assign o_fail   = fail_r;

`ifndef SYNTHESIS
  a_one_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_move_up && i_move_down));

  a_run_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_len_r <= EYE_W'(DCODES) && best_len_r <= EYE_W'(DCODES));

  a_close_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close && !first_open_r |-> cur_len_r <= EYE_W'(i_index));
`endif

endmodule
