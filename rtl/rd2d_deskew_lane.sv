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

  // bit slip
  logic [COMP_W-1:0] comp_r, comp_nxt;
  logic [REVISIT_W-1:0] revisit_r, revisit_nxt;
  logic [TAP_W-1:0] delay;
  logic [SLIP_W-1:0] slip;
  logic [WORD_W-1:0] upper;
  logic [WORD_W-1:0] lower;
  logic [EV_W-1:0] tag;
  logic apply_up;
  logic apply_down;
  logic [WORD_W-1:0] upper_eff;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the low word of the shifted pair is the aligned word
  logic [2*WORD_W-1:0] pair;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] aligned;
  logic match;

  assign delay = comp_r[COMP_W-1:SLIP_W];
  assign slip = ~comp_r[SLIP_W-1:0];
  assign upper = raw_tap[delay];
  assign lower = raw_tap[delay+TAP_W'(1)];
  assign tag = tag_tap[delay];
  assign apply_up = tag == EV_UP && revisit_r == '0;
  assign apply_down = tag == EV_DOWN && revisit_r == '0;

  // on the wrap word the upper part already carries the new slip: a repeated
  // bit is dropped going up, and the bit the phy skipped going down is lost
  always_comb begin
    upper_eff = upper;
    if (apply_up) begin
      upper_eff = {1'b0, upper[WORD_W-1:1]};
    end else if (apply_down) begin
      upper_eff = {upper[WORD_W-2:0], 1'b0};
    end
  end

  assign pair = {upper_eff, lower} >> slip;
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

  // compensation update
  logic [COMP_W-1:0] comp_event;
  logic [SLIP_W-1:0] words_add;
  logic [COMP_W:0] comp_adjusted;
  logic adjust_ok;
  logic signed [REVISIT_W+1:0] revisit_sum;

  assign words_add = i_target - arrival_r;
  assign comp_adjusted = {1'b0, comp_event} + {words_add, SLIP_W'(0)};
  assign adjust_ok = words_add <= SLIP_W'(ADJUST_MAX) && comp_adjusted <= (COMP_W + 1)'(COMP_MAX);

  always_comb begin
    comp_event = comp_r;
    if (apply_up && comp_r != '0) begin
      comp_event = comp_r - COMP_W'(1);
    end else if (apply_down && comp_r != COMP_W'(COMP_MAX)) begin
      comp_event = comp_r + COMP_W'(1);
    end
  end

  always_comb begin
    comp_nxt = comp_event;
    locked_nxt = locked_r;
    arrival_nxt = arrival_r;
    seen_nxt = seen_r | verify_hit;
    bad_nxt = bad_r | verify_bad;
    fail_nxt = fail_r;

    if (i_scan && !locked_r && match) begin
      locked_nxt  = 1'b1;
      arrival_nxt = i_phase;
    end else if (i_scan_step && !locked_r) begin
      comp_nxt = comp_event[SLIP_W-1:0] == LOW_FULL ? comp_event + COMP_W'(WORD_W - 1) :
          comp_event - COMP_W'(1);
    end

    if (i_verify_end) begin
      fail_nxt = !locked_r | bad_nxt | !seen_nxt;
    end

    if (i_adjust && locked_r && !fail_r) begin
      if (adjust_ok) begin
        comp_nxt = comp_adjusted[COMP_W-1:0];
      end else begin
        fail_nxt = 1'b1;
      end
    end

    if (i_init) begin
      comp_nxt = SCAN_INIT;
      locked_nxt = 1'b0;
      seen_nxt = 1'b0;
      bad_nxt = 1'b0;
      fail_nxt = 1'b0;
    end
  end

  // a raised word delay shows words whose tags were already applied
  always_comb begin
    revisit_sum = (REVISIT_W + 2)'(revisit_r == '0 ? REVISIT_W'(0) : REVISIT_W'(revisit_r - REVISIT_W'(1))) +
        (REVISIT_W + 2)'(comp_nxt[COMP_W-1:SLIP_W]) - (REVISIT_W + 2)'(delay);
    revisit_nxt = revisit_sum[REVISIT_W+1] ? '0 : revisit_sum[REVISIT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_r <= SCAN_INIT;
      revisit_r <= '0;
      locked_r <= 1'b0;
      arrival_r <= '0;
      seen_r <= 1'b0;
      bad_r <= 1'b0;
      fail_r <= 1'b0;
    end else begin
      comp_r <= comp_nxt;
      revisit_r <= revisit_nxt;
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

  a_revisit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) revisit_r <= REVISIT_W'(TAPS));
`endif

endmodule
