module rd2d_deskew_lane
  import rd2d_pkg::*;
#(
    parameter logic [WORD_W-1:0] HEAD = '0
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [ WORD_W-1:0] i_word,
    input  logic [DCODE_W-1:0] i_dcode,
    input  logic               i_drift_seen,
    input  logic               i_init,
    input  logic               i_scan,
    input  logic               i_scan_step,
    input  logic [ SLIP_W-1:0] i_phase,
    input  logic               i_verify,
    input  logic               i_verify_end,
    input  logic               i_adjust,
    input  logic [ SLIP_W-1:0] i_target,
    output logic [ WORD_W-1:0] o_word,
    output logic               o_locked,
    output logic [ SLIP_W-1:0] o_arrival,
    output logic               o_fail,
    output logic               o_headroom_low
);

  localparam int unsigned TAPS = DESKEW_FIFO_WORDS + 1;
  localparam int unsigned TAP_W = 4;
  localparam int unsigned TAP_SPAN = 2 ** TAP_W;
  localparam int unsigned COMP_W = TAP_W + SLIP_W;
  localparam int unsigned COMP_MAX = DESKEW_FIFO_WORDS * WORD_W + WORD_W - 1;
  localparam int unsigned HEADROOM_BITS = 4;
  localparam int unsigned ADJUST_MAX = SKEW_MAX_WORDS + 1;
  localparam int unsigned REVISIT_W = 5;
  localparam logic [SLIP_W-1:0] LOW_FULL = '1;

  // the compensation in bits holds the word delay above the inverted slip, and
  // the scan starts at slip 0 with no word delay
  localparam logic [COMP_W-1:0] SCAN_INIT = COMP_W'(WORD_W - 1);

  localparam int unsigned EV_W = 2;
  localparam logic [EV_W-1:0] EV_NONE = 2'd0;
  localparam logic [EV_W-1:0] EV_UP = 2'd1;
  localparam logic [EV_W-1:0] EV_DOWN = 2'd2;
  localparam int unsigned EVENTS = 2 ** EV_W;
  localparam int unsigned MOVE_W = 3;

  // code wrap events, aligned to the raw word they first affect
  logic [DCODE_W-1:0] code_prev_r;
  logic [EV_W-1:0] event_now;
  logic [PHY_CODE_LAT-1:0][EV_W-1:0] event_pipe_r;

  always_comb begin
    event_now = EV_NONE;
    if (i_drift_seen && code_prev_r == DCODE_W'(DCODES - 1) && i_dcode == '0) begin
      event_now = EV_UP;
    end else if (i_drift_seen && code_prev_r == '0 && i_dcode == DCODE_W'(DCODES - 1)) begin
      event_now = EV_DOWN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_prev_r  <= '0;
      event_pipe_r <= '0;
    end else begin
      code_prev_r  <= i_dcode;
      event_pipe_r <= {event_pipe_r[PHY_CODE_LAT-2:0], event_now};
    end
  end

  // raw word fifo with its event tags
  logic [TAPS-1:0][WORD_W-1:0] raw_r;
  logic [TAPS-1:0][EV_W-1:0] tag_r;
  logic [TAP_SPAN-1:0][WORD_W-1:0] raw_tap;
  logic [TAP_SPAN-1:0][EV_W-1:0] tag_tap;

  // taps past the fifo are never selected, the padding keeps every index in range
  always_comb begin
    raw_tap = '0;
    tag_tap = '0;
    raw_tap[TAPS:0] = {raw_r, i_word};
    tag_tap[TAPS:0] = {tag_r, event_pipe_r[PHY_CODE_LAT-1]};
  end

  always_ff @(posedge i_clk) begin
    raw_r <= raw_tap[TAPS-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= tag_tap[TAPS-1:0];
    end
  end

  // the tags as they will stand next cycle, so the tag at the next word delay
  // can be read a cycle early and the wrap decision starts from a register
  logic [TAP_SPAN-1:0][EV_W-1:0] tag_ahead;
  logic [SLIP_W-1:0] words_add_r;

  assign tag_ahead = {tag_tap[TAP_SPAN-2:0], event_pipe_r[PHY_CODE_LAT-2]};

  // rotated views, so that every read below is indexed by the word delay alone
  logic [  TAP_SPAN-1:0][EV_W-1:0] tag_down;
  logic [  TAP_SPAN-1:0][EV_W-1:0] tag_up;
  logic [2*TAP_SPAN-1:0][EV_W-1:0] tag_twice;
  logic [  TAP_SPAN-1:0][EV_W-1:0] tag_added;
  logic [  TAP_SPAN-1:0][EV_W-1:0] tag_added_down;
  logic [  TAP_SPAN-1:0][EV_W-1:0] tag_added_up;

  assign tag_down = {tag_ahead[TAP_SPAN-2:0], tag_ahead[TAP_SPAN-1]};
  assign tag_up = {tag_ahead[0], tag_ahead[TAP_SPAN-1:1]};
  assign tag_twice = {tag_ahead, tag_ahead};
  assign tag_added = tag_twice[TAP_W'(words_add_r)+:TAP_SPAN];
  assign tag_added_down = {tag_added[TAP_SPAN-2:0], tag_added[TAP_SPAN-1]};
  assign tag_added_up = {tag_added[0], tag_added[TAP_SPAN-1:1]};

  // bit slip
  logic [COMP_W-1:0] comp_r, comp_nxt;
  logic [REVISIT_W-1:0] revisit_r, revisit_nxt;
  logic [EV_W-1:0] tag_now_r, tag_now_nxt;
  logic [TAP_W-1:0] delay;
  logic [TAP_SPAN-1:0] word_select_r;
  logic [SLIP_W-1:0] slip_r;
  logic apply_up_r;
  logic apply_down_r;
  logic [WORD_W-1:0] upper;
  logic [WORD_W-1:0] lower;
  logic apply_up;
  logic apply_down;
  logic [EV_W-1:0] applied;
  logic [WORD_W-1:0] upper_eff;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the low word of the shifted pair is the aligned word
  logic [2*WORD_W-1:0] pair;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] aligned;
  logic match;

  assign delay = comp_r[COMP_W-1:SLIP_W];

  always_comb begin
    upper = '0;
    lower = '0;
    for (int k = 0; k < TAPS; k++) begin
      upper = upper | (word_select_r[k] ? raw_tap[k] : '0);
      lower = lower | (word_select_r[k] ? raw_tap[k+1] : '0);
    end
  end

  assign apply_up = tag_now_r == EV_UP && revisit_r == '0;
  assign apply_down = tag_now_r == EV_DOWN && revisit_r == '0;
  assign applied = apply_up ? EV_UP : apply_down ? EV_DOWN : EV_NONE;

  // on the wrap word the upper part already carries the new slip: a repeated
  // bit is dropped going up, and the bit the phy skipped going down is lost
  always_comb begin
    upper_eff = upper;
    if (apply_up_r) begin
      upper_eff = {1'b0, upper[WORD_W-1:1]};
    end else if (apply_down_r) begin
      upper_eff = {upper[WORD_W-2:0], 1'b0};
    end
  end

  assign pair = {upper_eff, lower} >> slip_r;
  assign aligned = pair[WORD_W-1:0];
  assign match = aligned == HEAD;

  // correlation
  logic locked_r, locked_nxt;
  logic [SLIP_W-1:0] arrival_r, arrival_nxt;
  logic seen_r, seen_nxt;
  logic bad_r, bad_nxt;
  logic fail_r, fail_nxt;
  logic verify_hit;
  logic verify_bad;

  assign verify_hit = i_verify & match & locked_r & (i_phase == arrival_r);
  assign verify_bad = i_verify & match & !(locked_r & (i_phase == arrival_r));

  // compensation candidates, one per wrap event, so the tag picks a result
  // instead of starting the arithmetic
  logic adjusting;
  logic scan_stepping;
  logic [COMP_W-1:0] event_comp[EVENTS];
  logic [COMP_W-1:0] scan_comp[EVENTS];
  logic [COMP_W:0] adjusted_comp[EVENTS];
  logic adjust_ok[EVENTS];
  logic signed [MOVE_W-1:0] event_move[EVENTS];
  logic signed [MOVE_W-1:0] scan_move[EVENTS];

  assign adjusting = i_adjust && locked_r && !fail_r;
  assign scan_stepping = i_scan_step && !locked_r && !(i_scan && match);

  always_comb begin
    for (int e = 0; e < EVENTS; e++) begin
      event_comp[e] = comp_r;
      event_move[e] = '0;
    end
    if (comp_r != '0) begin
      event_comp[EV_UP] = comp_r - COMP_W'(1);
      event_move[EV_UP] = comp_r[SLIP_W-1:0] == '0 ? -MOVE_W'(1) : '0;
    end
    if (comp_r != COMP_W'(COMP_MAX)) begin
      event_comp[EV_DOWN] = comp_r + COMP_W'(1);
      event_move[EV_DOWN] = comp_r[SLIP_W-1:0] == LOW_FULL ? MOVE_W'(1) : '0;
    end

    for (int e = 0; e < EVENTS; e++) begin
      if (event_comp[e][SLIP_W-1:0] == LOW_FULL) begin
        scan_comp[e] = event_comp[e] + COMP_W'(WORD_W - 1);
        scan_move[e] = event_move[e] + MOVE_W'(1);
      end else if (event_comp[e] == '0) begin
        // wrap events can walk a scan that never locks down to no word
        // delay, so it wraps within the word instead of leaving the range
        scan_comp[e] = COMP_W'(WORD_W - 1);
        scan_move[e] = event_move[e];
      end else begin
        scan_comp[e] = event_comp[e] - COMP_W'(1);
        scan_move[e] = event_comp[e][SLIP_W-1:0] == '0 ? event_move[e] - MOVE_W'(1) : event_move[e];
      end
      adjusted_comp[e] = {1'b0, event_comp[e]} + {words_add_r, SLIP_W'(0)};
      adjust_ok[e] = words_add_r <= SLIP_W'(ADJUST_MAX) && adjusted_comp[e] <= (COMP_W + 1)'(COMP_MAX);
    end
  end

  // the scan step depends on a match late in the cycle, so both outcomes are
  // prepared and it selects last
  logic [COMP_W-1:0] comp_hold;
  logic [COMP_W-1:0] comp_step;
  logic [REVISIT_W-1:0] revisit_hold;
  logic [REVISIT_W-1:0] revisit_step;
  logic [EV_W-1:0] tag_hold;
  logic [EV_W-1:0] tag_step;

  always_comb begin
    locked_nxt = locked_r;
    arrival_nxt = arrival_r;
    seen_nxt = seen_r | verify_hit;
    bad_nxt = bad_r | verify_bad;
    fail_nxt = fail_r;

    if (i_scan && !locked_r && match) begin
      locked_nxt  = 1'b1;
      arrival_nxt = i_phase;
    end

    if (i_verify_end) begin
      fail_nxt = !locked_r | bad_nxt | !seen_nxt;
    end

    if (adjusting && !adjust_ok[applied]) begin
      fail_nxt = 1'b1;
    end

    if (i_init) begin
      locked_nxt = 1'b0;
      seen_nxt = 1'b0;
      bad_nxt = 1'b0;
      fail_nxt = 1'b0;
    end
  end

  // a raised word delay shows words whose tags were already applied, so the
  // count and the next tag follow the word delay change of the case taken
  logic [REVISIT_W-1:0] revisit_left;
  logic [REVISIT_W-1:0] revisit_less;
  logic [REVISIT_W-1:0] revisit_more;
  logic [REVISIT_W-1:0] revisit_init;
  logic [REVISIT_W-1:0] revisit_adjust[EVENTS];
  logic signed [REVISIT_W+1:0] init_sum;
  logic signed [REVISIT_W+1:0] adjust_base;
  logic signed [REVISIT_W+1:0] adjust_sum[EVENTS];
  logic [EV_W-1:0] adjust_tag[EVENTS];
  logic signed [MOVE_W-1:0] hold_move;
  logic [EV_W-1:0] tag_less;
  logic [EV_W-1:0] tag_same;
  logic [EV_W-1:0] tag_more;
  logic signed [MOVE_W-1:0] step_move;

  assign revisit_left = revisit_r == '0 ? '0 : revisit_r - REVISIT_W'(1);
  assign revisit_less = revisit_left == '0 ? '0 : revisit_left - REVISIT_W'(1);
  assign revisit_more = revisit_left + REVISIT_W'(1);
  assign init_sum = (REVISIT_W + 2)'(revisit_left) - (REVISIT_W + 2)'(delay);
  assign revisit_init = init_sum[REVISIT_W+1] ? '0 : init_sum[REVISIT_W-1:0];
  assign adjust_base = (REVISIT_W + 2)'(revisit_left) + (REVISIT_W + 2)'(words_add_r);
  assign hold_move = event_move[applied];
  assign tag_less = tag_down[delay];
  assign tag_same = tag_ahead[delay];
  assign tag_more = tag_up[delay];
  assign step_move = scan_move[applied];

  always_comb begin
    for (int e = 0; e < EVENTS; e++) begin
      adjust_sum[e] = adjust_base + (REVISIT_W + 2)'(event_move[e]);
      revisit_adjust[e] = adjust_sum[e][REVISIT_W+1] ? '0 : adjust_sum[e][REVISIT_W-1:0];
      adjust_tag[e] = event_move[e] < 0 ? tag_added_down[delay] :
          event_move[e] > 0 ? tag_added_up[delay] : tag_added[delay];
    end
  end

  always_comb begin
    comp_hold = event_comp[applied];
    revisit_hold = hold_move < 0 ? revisit_less : hold_move > 0 ? revisit_more : revisit_left;
    tag_hold = hold_move < 0 ? tag_less : hold_move > 0 ? tag_more : tag_same;

    if (adjusting && adjust_ok[applied]) begin
      comp_hold = adjusted_comp[applied][COMP_W-1:0];
      revisit_hold = revisit_adjust[applied];
      tag_hold = adjust_tag[applied];
    end

    if (i_init) begin
      comp_hold = SCAN_INIT;
      revisit_hold = revisit_init;
      tag_hold = tag_ahead[0];
    end

    comp_step = scan_comp[applied];
    revisit_step = step_move < 0 ? revisit_less : step_move > 0 ? revisit_more : revisit_left;
    tag_step = step_move < 0 ? tag_less : step_move > 0 ? tag_more : tag_same;
  end

  // copies of the word delay (one-hot), slip and wrap decision for the 32-bit
  // data path, left without reset so that synthesis keeps them apart from the
  // control registers and their fan-out
  logic [TAP_SPAN-1:0] select_hold;
  logic [TAP_SPAN-1:0] select_step;

  assign select_hold = TAP_SPAN'(1) << comp_hold[COMP_W-1:SLIP_W];
  assign select_step = TAP_SPAN'(1) << comp_step[COMP_W-1:SLIP_W];

  logic apply_up_hold;
  logic apply_up_step;
  logic apply_down_hold;
  logic apply_down_step;

  assign apply_up_hold   = tag_hold == EV_UP && revisit_hold == '0;
  assign apply_up_step   = tag_step == EV_UP && revisit_step == '0;
  assign apply_down_hold = tag_hold == EV_DOWN && revisit_hold == '0;
  assign apply_down_step = tag_step == EV_DOWN && revisit_step == '0;

  always_ff @(posedge i_clk) begin
    words_add_r <= i_target - arrival_r;
    word_select_r <= scan_stepping ? select_step : select_hold;
    slip_r <= ~comp_nxt[SLIP_W-1:0];
    apply_up_r <= scan_stepping ? apply_up_step : apply_up_hold;
    apply_down_r <= scan_stepping ? apply_down_step : apply_down_hold;
  end

  assign comp_nxt = scan_stepping ? comp_step : comp_hold;
  assign revisit_nxt = scan_stepping ? revisit_step : revisit_hold;
  assign tag_now_nxt = scan_stepping ? tag_step : tag_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_r <= SCAN_INIT;
      revisit_r <= '0;
      tag_now_r <= EV_NONE;
      locked_r <= 1'b0;
      arrival_r <= '0;
      seen_r <= 1'b0;
      bad_r <= 1'b0;
      fail_r <= 1'b0;
    end else begin
      comp_r <= comp_nxt;
      revisit_r <= revisit_nxt;
      tag_now_r <= tag_now_nxt;
      locked_r <= locked_nxt;
      arrival_r <= arrival_nxt;
      seen_r <= seen_nxt;
      bad_r <= bad_nxt;
      fail_r <= fail_nxt;
    end
  end

  assign o_word = aligned;
  assign o_locked = locked_r;
  assign o_arrival = arrival_r;
  assign o_fail = fail_r;
  assign o_headroom_low = comp_r <= COMP_W'(HEADROOM_BITS) ||
      comp_r >= COMP_W'(COMP_MAX - HEADROOM_BITS);

`ifndef SYNTHESIS
  a_comp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) comp_r <= COMP_W'(COMP_MAX));

  // a lowered word delay skips one raw word, which must carry no event
  a_no_skipped_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    locked_r && !i_init && comp_nxt[COMP_W-1:SLIP_W] < delay |=>
      tag_tap[delay+TAP_W'(1)] == EV_NONE);

  // the scan-step outcome ignores init and adjust
  a_step_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_step |-> !i_init && !adjusting);

  a_data_path_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_select_r == TAP_SPAN'(1) << delay && slip_r == ~comp_r[SLIP_W-1:0] &&
      apply_up_r == apply_up && apply_down_r == apply_down);

  a_words_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    adjusting |-> words_add_r == i_target - arrival_r);

  a_tag_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_now_r == tag_tap[delay]);

  a_revisit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) revisit_r <= REVISIT_W'(TAPS));
`endif

endmodule
