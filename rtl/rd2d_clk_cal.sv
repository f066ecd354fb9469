module rd2d_clk_cal
  import rd2d_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [ HYST_W-1:0] i_hyst,
    input  logic               i_start,
    output logic               o_done,
    output logic               o_fail,
    input  logic               i_track_enable,
    input  logic [ WORD_W-1:0] i_track_data,
    input  logic [ WORD_W-1:0] i_track_edge,
    output logic [CCODE_W-1:0] o_ccode,
    input  logic               i_step_allow,
    output logic               o_drift_step,
    output logic               o_drift_dir,
    output logic               o_drift_retrain
);

  localparam int unsigned CAL_SETTLE = 2;
  localparam int unsigned CAL_WORDS = 8;
  localparam int unsigned HALF_UI = 32;
  localparam int unsigned EDGE_RUN_MAX = 16;
  localparam int unsigned VOTE_PIPE = 4;
  localparam int unsigned BLANK_CYCLES = PHY_CODE_LAT + VOTE_PIPE;
  localparam logic [HYST_W-1:0] HYST_MIN = HYST_W'(4);
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned WORD_CNT_W = 4;
  localparam int unsigned BLANK_W = 4;
  localparam int unsigned POP_W = 6;
  localparam int unsigned VOTE_W = 10;

  // the input register adds one cycle to the code latency
  localparam logic [WAIT_W-1:0] HOLD_CYCLES = WAIT_W'(PHY_CODE_LAT + 1 + CAL_SETTLE);

  localparam logic [WORD_W-1:0] TRACK_EVEN = 32'h5555_5555;
  localparam logic [WORD_W-1:0] TRACK_ODD = 32'hAAAA_AAAA;

  typedef enum logic [2:0] {
    CAL_IDLE   = 3'd0,
    CAL_HOLD = 3'd1,
    CAL_SAMPLE = 3'd2,
    CAL_MOVE   = 3'd3,
    CAL_END    = 3'd4
  } cal_state_e;

  typedef enum logic [1:0] {
    CLS_NONE = 2'd0,
    CLS_EVEN = 2'd1,
    CLS_ODD  = 2'd2
  } cls_e;

  cal_state_e state_r, state_nxt;
  logic [CCODE_W-1:0] ccode_r, ccode_nxt;
  logic [WAIT_W-1:0] wait_r, wait_nxt;
  logic [WORD_CNT_W-1:0] words_r, words_nxt;
  logic [CCODE_W-1:0] index_r, index_nxt;
  logic all_even_r, all_even_nxt;
  logic all_odd_r, all_odd_nxt;
  cls_e last_cls_r, last_cls_nxt;
  logic [CCODE_W-1:0] last_index_r, last_index_nxt;
  logic [CCODE_W-1:0] last_code_r, last_code_nxt;
  logic found_r, found_nxt;
  logic [CCODE_W-1:0] target_r, target_nxt;
  logic done_r, done_nxt;
  logic fail_r, fail_nxt;
  logic cal_ok_r, cal_ok_nxt;

  logic [WORD_W-1:0] data_r;
  logic [WORD_W-1:0] edge_r;
  logic is_even_r;
  logic is_odd_r;

  // input register and classification
  always_ff @(posedge i_clk) begin
    data_r <= i_track_data;
    edge_r <= i_track_edge;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      is_even_r <= 1'b0;
      is_odd_r  <= 1'b0;
    end else begin
      is_even_r <= i_track_data == TRACK_EVEN;
      is_odd_r  <= i_track_data == TRACK_ODD;
    end
  end

  // calibration
  logic code_even;
  logic code_odd;
  cls_e code_cls;
  logic [CCODE_W-1:0] gap;
  logic [CCODE_W-1:0] edge_code;
  logic [CCODE_W-1:0] move_diff;
  logic track_step;
  logic dir_r;
  logic dir_nxt;

  assign code_even = all_even_r & is_even_r;
  assign code_odd = all_odd_r & is_odd_r;
  assign code_cls = code_even ? CLS_EVEN : code_odd ? CLS_ODD : CLS_NONE;
  assign gap = index_r - last_index_r - CCODE_W'(1);
  // The edge is the middle of the unclean codes, rounded up. An odd run is
  // centred on the code that samples the transition itself, which is where the
  // tracker holds its edge samples, so rounding past it leaves the clock code
  // one step late.
  assign edge_code = last_code_r + CCODE_W'(1) + (gap >> 1);
  assign move_diff = target_r - ccode_r;

  always_comb begin
    state_nxt = state_r;
    ccode_nxt = ccode_r;
    wait_nxt = wait_r;
    words_nxt = words_r;
    index_nxt = index_r;
    all_even_nxt = all_even_r;
    all_odd_nxt = all_odd_r;
    last_cls_nxt = last_cls_r;
    last_index_nxt = last_index_r;
    last_code_nxt = last_code_r;
    found_nxt = found_r;
    target_nxt = target_r;
    done_nxt = 1'b0;
    fail_nxt = fail_r;
    cal_ok_nxt = cal_ok_r;

    unique case (state_r)
      CAL_IDLE: ;

      CAL_HOLD: begin
        wait_nxt = wait_r - WAIT_W'(1);
        if (wait_r == WAIT_W'(1)) begin
          state_nxt = CAL_SAMPLE;
          words_nxt = WORD_CNT_W'(CAL_WORDS - 1);
          all_even_nxt = 1'b1;
          all_odd_nxt = 1'b1;
        end
      end

      CAL_SAMPLE: begin
        all_even_nxt = code_even;
        all_odd_nxt = code_odd;
        words_nxt = words_r - WORD_CNT_W'(1);
        if (words_r == '0) begin
          if (code_cls != CLS_NONE) begin
            if (last_cls_r != CLS_NONE && code_cls != last_cls_r && !found_r &&
                gap <= CCODE_W'(EDGE_RUN_MAX)) begin
              found_nxt  = 1'b1;
              target_nxt = edge_code + CCODE_W'(HALF_UI);
            end
            last_cls_nxt   = code_cls;
            last_index_nxt = index_r;
            last_code_nxt  = ccode_r;
          end
          if (index_r == CCODE_W'(CCODES - 1)) begin
            state_nxt = CAL_MOVE;
          end else begin
            index_nxt = index_r + CCODE_W'(1);
            ccode_nxt = ccode_r + CCODE_W'(1);
            wait_nxt  = HOLD_CYCLES;
            state_nxt = CAL_HOLD;
          end
        end
      end

      CAL_MOVE: begin
        if (!found_r || move_diff == '0) begin
          state_nxt  = CAL_END;
          done_nxt   = 1'b1;
          fail_nxt   = !found_r;
          cal_ok_nxt = found_r;
        end else if (!move_diff[CCODE_W-1]) begin
          ccode_nxt = ccode_r + CCODE_W'(1);
        end else begin
          ccode_nxt = ccode_r - CCODE_W'(1);
        end
      end

      CAL_END: ;

      default: state_nxt = CAL_IDLE;
    endcase

    if (track_step) begin
      ccode_nxt = dir_r ? ccode_r + CCODE_W'(1) : ccode_r - CCODE_W'(1);
    end

    if (i_start) begin
      state_nxt = CAL_HOLD;
      wait_nxt = HOLD_CYCLES;
      index_nxt = '0;
      last_cls_nxt = CLS_NONE;
      found_nxt = 1'b0;
      fail_nxt = 1'b0;
      cal_ok_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CAL_IDLE;
      ccode_r <= '0;
      wait_r <= '0;
      words_r <= '0;
      index_r <= '0;
      all_even_r <= 1'b0;
      all_odd_r <= 1'b0;
      last_cls_r <= CLS_NONE;
      last_index_r <= '0;
      last_code_r <= '0;
      found_r <= 1'b0;
      target_r <= '0;
      done_r <= 1'b0;
      fail_r <= 1'b0;
      cal_ok_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      ccode_r <= ccode_nxt;
      wait_r <= wait_nxt;
      words_r <= words_nxt;
      index_r <= index_nxt;
      all_even_r <= all_even_nxt;
      all_odd_r <= all_odd_nxt;
      last_cls_r <= last_cls_nxt;
      last_index_r <= last_index_nxt;
      last_code_r <= last_code_nxt;
      found_r <= found_nxt;
      target_r <= target_nxt;
      done_r <= done_nxt;
      fail_r <= fail_nxt;
      cal_ok_r <= cal_ok_nxt;
    end
  end

  // early and late pairs
  logic data_last_r;
  logic edge_last_r;
  logic [WORD_W:0] pair_data;
  logic [WORD_W-1:0] pair_edge;
  logic [WORD_W-1:0] early_vec_r;
  logic [WORD_W-1:0] late_vec_r;

  assign pair_data = {data_r, data_last_r};
  assign pair_edge = {edge_r[WORD_W-2:0], edge_last_r};

  always_ff @(posedge i_clk) begin
    data_last_r <= data_r[WORD_W-1];
    edge_last_r <= edge_r[WORD_W-1];
    for (int k = 0; k < WORD_W; k++) begin
      early_vec_r[k] <= (pair_data[k] ^ pair_data[k+1]) & (pair_edge[k] == pair_data[k]);
      late_vec_r[k]  <= (pair_data[k] ^ pair_data[k+1]) & (pair_edge[k] == pair_data[k+1]);
    end
  end

  // vote per word
  logic [POP_W-1:0] early_cnt;
  logic [POP_W-1:0] late_cnt;
  logic [POP_W-1:0] early_cnt_r;
  logic [POP_W-1:0] late_cnt_r;

  always_comb begin
    early_cnt = '0;
    late_cnt  = '0;
    for (int k = 0; k < WORD_W; k++) begin
      early_cnt = early_cnt + POP_W'(early_vec_r[k]);
      late_cnt  = late_cnt + POP_W'(late_vec_r[k]);
    end
  end

  logic vote_early_r;
  logic vote_late_r;

  always_ff @(posedge i_clk) begin
    early_cnt_r  <= early_cnt;
    late_cnt_r   <= late_cnt;
    vote_early_r <= early_cnt_r > late_cnt_r;
    vote_late_r  <= late_cnt_r > early_cnt_r;
  end

  // up/down count with hysteresis
  logic tracking;
  logic signed [VOTE_W-1:0] votes_r, votes_nxt;
  logic signed [VOTE_W-1:0] votes_sum;
  logic signed [VOTE_W-1:0] delta;
  logic votes_pos;
  logic votes_neg;
  logic votes_zero;
  logic raw_pos;
  logic raw_neg;
  logic leak_r;
  logic signed [VOTE_W-1:0] hyst;
  logic pending_r, pending_nxt;
  logic [BLANK_W-1:0] blank_r, blank_nxt;

  assign tracking = cal_ok_r & i_track_enable & (state_r == CAL_END);
  // A threshold below HYST_MIN lets jitter alone walk the codes, because a move
  // reaches the votes only after the blanking time, so smaller settings act as it.
  assign hyst = (i_hyst < HYST_MIN) ? VOTE_W'(HYST_MIN) : VOTE_W'(i_hyst);

  // The count leaks one vote towards zero every second word. At the lock point
  // the votes balance only on average, and without the leak their random walk
  // passes the hysteresis every few dozen words and dithers every lane code.
  // The vote and the leak are folded into one small delta, so that a single
  // adder stands between the count and its compare.
  assign votes_pos = !votes_r[VOTE_W-1] && votes_r != '0;
  assign votes_neg = votes_r[VOTE_W-1];
  assign votes_zero = votes_r == '0;
  assign raw_pos = votes_pos && !(votes_r == VOTE_W'(1) && vote_late_r) || votes_zero && vote_early_r;
  assign raw_neg = votes_neg && !(votes_r == -VOTE_W'(1) && vote_early_r) || votes_zero && vote_late_r;

  always_comb begin
    delta = vote_early_r ? VOTE_W'(1) : vote_late_r ? -VOTE_W'(1) : '0;
    if (leak_r && raw_pos) begin
      delta = delta - VOTE_W'(1);
    end else if (leak_r && raw_neg) begin
      delta = delta + VOTE_W'(1);
    end
  end

  assign votes_sum  = votes_r + delta;

  assign track_step = tracking & pending_r & i_step_allow;

  always_comb begin
    votes_nxt = votes_r;
    pending_nxt = pending_r;
    dir_nxt = dir_r;
    blank_nxt = blank_r;

    if (!tracking) begin
      votes_nxt   = '0;
      pending_nxt = 1'b0;
      blank_nxt   = '0;
    end else if (pending_r) begin
      if (i_step_allow) begin
        pending_nxt = 1'b0;
        blank_nxt   = BLANK_W'(BLANK_CYCLES);
      end
    end else if (blank_r != '0) begin
      blank_nxt = blank_r - BLANK_W'(1);
    end else if (votes_sum > hyst) begin
      votes_nxt = '0;
      pending_nxt = 1'b1;
      dir_nxt = 1'b1;
    end else if (votes_sum < -hyst) begin
      votes_nxt = '0;
      pending_nxt = 1'b1;
      dir_nxt = 1'b0;
    end else begin
      votes_nxt = votes_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      votes_r <= '0;
      pending_r <= 1'b0;
      dir_r <= 1'b0;
      blank_r <= '0;
      leak_r <= 1'b0;
    end else begin
      leak_r <= tracking & !leak_r;
      votes_r <= votes_nxt;
      pending_r <= pending_nxt;
      dir_r <= dir_nxt;
      blank_r <= blank_nxt;
    end
  end

  // net moves since calibration started
  localparam int unsigned NET_W = $clog2(DRIFT_RETRAIN_STEPS) + 2;
  localparam logic signed [NET_W-1:0] NET_LIMIT = NET_W'(DRIFT_RETRAIN_STEPS);

  logic signed [NET_W-1:0] net_r, net_nxt;
  logic retrain_r, retrain_nxt;

  always_comb begin
    net_nxt = net_r;
    retrain_nxt = retrain_r;
    if (track_step && !retrain_r) begin
      net_nxt = dir_r ? net_r + NET_W'(1) : net_r - NET_W'(1);
    end
    if (net_nxt >= NET_LIMIT || net_nxt <= -NET_LIMIT) begin
      retrain_nxt = 1'b1;
    end
    if (i_start) begin
      net_nxt = '0;
      retrain_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      net_r <= '0;
      retrain_r <= 1'b0;
    end else begin
      net_r <= net_nxt;
      retrain_r <= retrain_nxt;
    end
  end

  assign o_done = done_r;
  assign o_fail = fail_r;
  assign o_ccode = ccode_r;
  assign o_drift_step = track_step;
  assign o_drift_dir = dir_r;
  assign o_drift_retrain = retrain_r;

`ifndef SYNTHESIS
  logic [CCODE_W-1:0] ccode_delta;
  assign ccode_delta = ccode_nxt - ccode_r;

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ccode_delta inside {CCODE_W'(0), CCODE_W'(1), CCODE_W'(CCODES - 1)});

  a_step_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drift_step |-> i_step_allow);

  // while tracking, the clock code moves only with a drift step, so with the lane codes
  a_move_is_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CAL_END && !i_start && ccode_delta != '0 |-> o_drift_step);

  a_step_moves_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drift_step |=> o_ccode == ($past(
      o_ccode
  ) + ($past(
      o_drift_dir
  ) ? CCODE_W'(1) : -CCODE_W'(1))));

  a_no_step_while_calibrating :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != CAL_END) |-> !o_drift_step);

  a_net_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) net_r <= NET_LIMIT && net_r >= -NET_LIMIT);

  a_retrain_at_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drift_retrain == (net_r == NET_LIMIT || net_r == -NET_LIMIT));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
`endif

endmodule
