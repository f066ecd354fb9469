module rd2d_deskew_lane
  import rd2d_pkg::*;
#(
    parameter logic [WORD_W-1:0] HEAD = '0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [WORD_W-1:0] i_word,
    input  logic              i_init,
    input  logic              i_scan,
    input  logic              i_scan_step,
    input  logic [SLIP_W-1:0] i_phase,
    input  logic              i_verify,
    input  logic              i_verify_end,
    input  logic              i_adjust,
    input  logic [SLIP_W-1:0] i_target,
    output logic [WORD_W-1:0] o_word,
    output logic              o_locked,
    output logic [SLIP_W-1:0] o_arrival,
    output logic              o_fail
);

  localparam int unsigned TAPS = DESKEW_FIFO_WORDS + 1;
  localparam int unsigned TAP_W = 4;
  localparam int unsigned TAP_SPAN = 2 ** TAP_W;
  localparam int unsigned COMP_W = TAP_W + SLIP_W;
  localparam int unsigned COMP_MAX = DESKEW_FIFO_WORDS * WORD_W + WORD_W - 1;
  localparam int unsigned ADJUST_MAX = SKEW_MAX_WORDS + 1;

  // The compensation in bits holds the word delay above the inverted slip. The
  // scan starts at slip 0 with no word delay and then takes slips 1 to 31 with
  // one word delay, so that the latest lane keeps a guard word of 31 to 62 bits.
  localparam logic [COMP_W-1:0] SCAN_INIT = COMP_W'(WORD_W - 1);
  localparam logic [SLIP_W-1:0] LOW_FULL = '1;

  // raw word fifo
  logic [TAPS-1:0][WORD_W-1:0] raw_r;
  logic [TAP_SPAN-1:0][WORD_W-1:0] raw_tap;

  // taps past the fifo are never selected, the padding keeps every index in range
  always_comb begin
    raw_tap = '0;
    raw_tap[TAPS:0] = {raw_r, i_word};
  end

  always_ff @(posedge i_clk) begin
    raw_r <= raw_tap[TAPS-1:0];
  end

  // bit slip
  logic [COMP_W-1:0] comp_r, comp_nxt;
  logic [TAP_W-1:0] delay;
  logic [TAP_SPAN-1:0] word_select_r;
  logic [SLIP_W-1:0] slip_r;
  logic [WORD_W-1:0] upper;
  logic [WORD_W-1:0] lower;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the low word of the shifted pair is the aligned word
  logic [2*WORD_W-1:0] pair;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] aligned;

  assign delay = comp_r[COMP_W-1:SLIP_W];

  always_comb begin
    upper = '0;
    lower = '0;
    for (int k = 0; k < TAPS; k++) begin
      upper = upper | (word_select_r[k] ? raw_tap[k] : '0);
      lower = lower | (word_select_r[k] ? raw_tap[k+1] : '0);
    end
  end

  assign pair = {upper, lower} >> slip_r;
  assign aligned = pair[WORD_W-1:0];

  // head compare, registered with the phase and window of its word
  logic match_r;
  logic scan_r;
  logic verify_r;
  logic [SLIP_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    match_r <= aligned == HEAD;
    phase_r <= i_phase;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r   <= 1'b0;
      verify_r <= 1'b0;
    end else begin
      scan_r   <= i_scan & !i_init;
      verify_r <= i_verify & !i_init;
    end
  end

  // correlation
  logic locked_r, locked_nxt;
  logic [SLIP_W-1:0] arrival_r, arrival_nxt;
  logic seen_r, seen_nxt;
  logic bad_r, bad_nxt;
  logic fail_r, fail_nxt;
  logic hit;
  logic verify_hit;
  logic verify_bad;

  assign hit = locked_r & (phase_r == arrival_r);
  assign verify_hit = verify_r & match_r & hit;
  assign verify_bad = verify_r & match_r & !hit;

  // word delay and slip
  logic [SLIP_W-1:0] words_add_r;
  logic [COMP_W:0] adjusted;
  logic adjusting;
  logic adjust_ok;
  logic scan_stepping;

  assign adjusted = {1'b0, comp_r} + {words_add_r, SLIP_W'(0)};
  assign adjusting = i_adjust && locked_r && !fail_r;
  assign adjust_ok = words_add_r <= SLIP_W'(ADJUST_MAX) && adjusted <= (COMP_W + 1)'(COMP_MAX);
  assign scan_stepping = i_scan_step && !locked_r && !(scan_r && match_r);

  always_comb begin
    locked_nxt = locked_r;
    arrival_nxt = arrival_r;
    seen_nxt = seen_r | verify_hit;
    bad_nxt = bad_r | verify_bad;
    fail_nxt = fail_r;
    comp_nxt = comp_r;

    if (scan_r && !locked_r && match_r) begin
      locked_nxt  = 1'b1;
      arrival_nxt = phase_r;
    end

    if (scan_stepping) begin
      comp_nxt = comp_r[SLIP_W-1:0] == LOW_FULL ? comp_r + COMP_W'(WORD_W - 1) : comp_r - COMP_W'(1);
    end

    if (i_verify_end) begin
      fail_nxt = !locked_r | bad_nxt | !seen_nxt;
    end

    if (adjusting) begin
      if (adjust_ok) begin
        comp_nxt = adjusted[COMP_W-1:0];
      end else begin
        fail_nxt = 1'b1;
      end
    end

    if (i_init) begin
      locked_nxt = 1'b0;
      seen_nxt = 1'b0;
      bad_nxt = 1'b0;
      fail_nxt = 1'b0;
      comp_nxt = SCAN_INIT;
    end
  end

  // copies of the word delay (one-hot) and slip for the 32-bit data path, left
  // without reset so that synthesis keeps them apart from the control registers
  always_ff @(posedge i_clk) begin
    words_add_r <= i_target - arrival_r;
    word_select_r <= TAP_SPAN'(1) << comp_nxt[COMP_W-1:SLIP_W];
    slip_r <= ~comp_nxt[SLIP_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_r <= SCAN_INIT;
      locked_r <= 1'b0;
      arrival_r <= '0;
      seen_r <= 1'b0;
      bad_r <= 1'b0;
      fail_r <= 1'b0;
    end else begin
      comp_r <= comp_nxt;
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

`ifndef SYNTHESIS
  a_comp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) comp_r <= COMP_W'(COMP_MAX));

  a_step_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_step |-> !i_init && !adjusting);

  a_step_after_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_step |-> !i_scan);

  a_data_path_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_select_r == TAP_SPAN'(1) << delay && slip_r == ~comp_r[SLIP_W-1:0]);

  a_words_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    adjusting |-> words_add_r == i_target - arrival_r);

  a_locked_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    locked_r && !i_init && !adjusting |=> $stable(
      comp_r
  ));
`endif

endmodule
