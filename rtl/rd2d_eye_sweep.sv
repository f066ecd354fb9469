module rd2d_eye_sweep
  import rd2d_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [     15:0]              i_dwell,
    input  logic [      7:0]              i_settle,
    input  logic [EYE_W-1:0]              i_min_eye,
    input  logic                          i_start,
    output logic                          o_done,
    input  logic [LANES-1:0][ WORD_W-1:0] i_rx_data,
    input  logic                          i_drift_step,
    input  logic                          i_drift_dir,
    output logic [LANES-1:0][DCODE_W-1:0] o_dcode,
    output logic [LANES-1:0]              o_lane_fail,
    output logic [LANES-1:0][  EYE_W-1:0] o_window
);

  localparam int unsigned WAIT_W = 9;
  localparam int unsigned DWELL_W = 16;
  localparam int unsigned NET_W = 8;
  localparam int unsigned CLOSE_W = DCODE_W + 1;
  localparam int unsigned CHECK_PIPE = 2;

  // a drift step late in the settle time stretches it to this, so the moved
  // code reaches the lanes and the checker history before the dwell
  localparam logic [WAIT_W-1:0] WAIT_DRIFT_MIN = WAIT_W'(PHY_CODE_LAT + 2);

  localparam logic signed [NET_W-1:0] NET_ONE = NET_W'(1);
  localparam logic signed [NET_W-1:0] NET_MAX = NET_W'(2 ** (NET_W - 1) - 2);

  typedef enum logic [3:0] {
    EYE_IDLE    = 4'd0,
    EYE_MOVE    = 4'd1,
    EYE_WAIT    = 4'd2,
    EYE_DWELL   = 4'd3,
    EYE_DRAIN   = 4'd4,
    EYE_RESOLVE = 4'd5,
    EYE_LOAD    = 4'd6,
    EYE_CENTRE  = 4'd7
  } eye_state_e;

  eye_state_e state_r, state_nxt;
  logic signed [NET_W-1:0] net_r, net_nxt;
  logic [DCODE_W-1:0] index_r, index_nxt;
  logic last_r, last_nxt;
  logic [WAIT_W-1:0] wait_r, wait_nxt;
  logic [DWELL_W-1:0] dwell_r, dwell_nxt;
  logic [CLOSE_W-1:0] closes_r;
  logic [CHECK_PIPE-1:0] count_pipe_r;
  logic [CHECK_PIPE-1:0] close_pipe_r;
  logic done_r, done_nxt;
  logic early_r, early_nxt;
  logic moved_r, moved_nxt;
  logic repeated_r, repeated_nxt;
  logic restart_r, restart_nxt;

  logic clear;
  logic clear_checks;
  logic count_now;
  logic close_now;
  logic resolve;
  logic load;
  logic centre;
  logic move_up;
  logic move_down;
  logic busy_any;

  logic [WAIT_W-1:0] settle_load;
  logic [WAIT_W-1:0] wait_load;
  logic early_step;
  logic [DWELL_W-1:0] dwell_last;
  logic signed [NET_W-1:0] drift_signed;
  logic signed [NET_W-1:0] net_total;
  logic repeat_first;
  logic drift_up;
  logic drift_down;
  logic net_up;
  logic net_down;
  logic [LANES-1:0] lane_busy;

  assign settle_load = i_settle == '0 ? WAIT_W'(1) : WAIT_W'(i_settle);
  assign wait_load = WAIT_W'(PHY_CODE_LAT) + settle_load;
  assign dwell_last = i_dwell == '0 ? '0 : i_dwell - DWELL_W'(1);
  assign drift_signed = !i_drift_step ? '0 : i_drift_dir ? NET_ONE : -NET_ONE;
  assign net_total = net_r + drift_signed;
  assign busy_any = |lane_busy;
  assign drift_up = i_drift_step & i_drift_dir;
  assign drift_down = i_drift_step & !i_drift_dir;
  assign net_up = !net_r[NET_W-1] && net_r != '0;
  assign net_down = net_r[NET_W-1];

  // A drift step in the first dwell measures that code again from the moved
  // lane codes, once. The first step after clock calibration often corrects
  // the clock code rather than following drift, and counting it as drift
  // would measure the start code twice and never the code below it.
  assign repeat_first = index_r == '0 && !repeated_r && (moved_r || i_drift_step);

  // The lane moves are decided from the registered count and the drift step
  // alone, because the drift step arrives late and fans out to every lane.
  assign early_step = state_r == EYE_DWELL && !early_r && dwell_r == DWELL_W'(PHY_CODE_LAT) &&
      net_r == '0 && !i_drift_step && index_r != DCODE_W'(DCODES - 1);

  // sequencing
  always_comb begin
    state_nxt = state_r;
    net_nxt = net_r;
    index_nxt = index_r;
    last_nxt = last_r;
    wait_nxt = wait_r;
    dwell_nxt = dwell_r;
    done_nxt = 1'b0;
    early_nxt = early_r;
    moved_nxt = moved_r;
    repeated_nxt = repeated_r;
    restart_nxt = 1'b0;
    clear = 1'b0;
    count_now = 1'b0;
    close_now = 1'b0;
    resolve = 1'b0;
    load = 1'b0;
    centre = 1'b0;
    move_up = 1'b0;
    move_down = 1'b0;

    unique case (state_r)
      EYE_MOVE: begin
        move_up   = net_up ? !drift_down : !net_down && drift_up;
        move_down = net_down ? !drift_up : !net_up && drift_down;
        net_nxt   = move_up ? net_total - NET_ONE : move_down ? net_total + NET_ONE : net_total;
        if (net_nxt == '0) begin
          state_nxt = last_r ? EYE_DRAIN : EYE_WAIT;
          wait_nxt  = wait_load;
        end
      end

      EYE_WAIT: begin
        move_up   = drift_up;
        move_down = drift_down;
        wait_nxt  = wait_r - WAIT_W'(1);
        if (i_drift_step && wait_r < WAIT_DRIFT_MIN) begin
          wait_nxt = WAIT_DRIFT_MIN - WAIT_W'(1);
        end else if (wait_r == WAIT_W'(1)) begin
          state_nxt = EYE_DWELL;
          dwell_nxt = dwell_last;
          early_nxt = 1'b0;
          moved_nxt = 1'b0;
        end
      end

      // the next code is driven early enough that it first reaches the
      // words just after this dwell
      EYE_DWELL: begin
        count_now = 1'b1;
        net_nxt   = net_total;
        dwell_nxt = dwell_r - DWELL_W'(1);
        moved_nxt = moved_r | i_drift_step;
        if (early_step) begin
          move_up   = 1'b1;
          early_nxt = 1'b1;
        end
        if (dwell_r == '0 && repeat_first) begin
          repeated_nxt = 1'b1;
          restart_nxt  = 1'b1;
          early_nxt    = 1'b0;
          state_nxt    = EYE_MOVE;
          net_nxt      = early_r ? net_total - NET_ONE : net_total;
        end else if (dwell_r == '0) begin
          close_now = 1'b1;
          state_nxt = EYE_MOVE;
          if (index_r == DCODE_W'(DCODES - 1)) begin
            last_nxt = 1'b1;
          end else begin
            index_nxt = index_r + DCODE_W'(1);
            if (!early_r) begin
              net_nxt = net_total + NET_ONE;
            end else if (net_total == '0) begin
              state_nxt = EYE_WAIT;
              wait_nxt  = settle_load;
            end
          end
        end
      end

      EYE_DRAIN: begin
        move_up   = drift_up;
        move_down = drift_down;
        if (closes_r == CLOSE_W'(DCODES)) begin
          state_nxt = EYE_RESOLVE;
        end
      end

      EYE_RESOLVE: begin
        move_up   = drift_up;
        move_down = drift_down;
        resolve   = 1'b1;
        state_nxt = EYE_LOAD;
      end

      EYE_LOAD: begin
        move_up   = drift_up;
        move_down = drift_down;
        load      = 1'b1;
        state_nxt = EYE_CENTRE;
      end

      EYE_CENTRE: begin
        move_up   = drift_up;
        move_down = drift_down;
        centre    = 1'b1;
        if (!busy_any) begin
          state_nxt = EYE_IDLE;
          done_nxt  = 1'b1;
        end
      end

      default: begin
        move_up   = drift_up;
        move_down = drift_down;
      end
    endcase

    if (i_start) begin
      state_nxt = EYE_MOVE;
      net_nxt = net_total;
      index_nxt = '0;
      last_nxt = 1'b0;
      early_nxt = 1'b0;
      repeated_nxt = 1'b0;
      done_nxt = 1'b0;
      clear = 1'b1;
      count_now = 1'b0;
      close_now = 1'b0;
      move_up = 1'b0;
      move_down = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EYE_IDLE;
      net_r   <= '0;
      index_r <= '0;
      last_r  <= 1'b0;
      wait_r  <= '0;
      dwell_r <= '0;
      done_r  <= 1'b0;
      early_r <= 1'b0;
      moved_r <= 1'b0;
      repeated_r <= 1'b0;
      restart_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      net_r   <= net_nxt;
      index_r <= index_nxt;
      last_r  <= last_nxt;
      wait_r  <= wait_nxt;
      dwell_r <= dwell_nxt;
      done_r  <= done_nxt;
      early_r <= early_nxt;
      moved_r <= moved_nxt;
      repeated_r <= repeated_nxt;
      restart_r <= restart_nxt;
    end
  end

  // the lanes are cleared a clock after a repeat is decided, to keep the late
  // drift step off their clear
  assign clear_checks = clear | restart_r;

  // align the dwell with the checker pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_pipe_r <= '0;
      close_pipe_r <= '0;
      closes_r <= '0;
    end else begin
      count_pipe_r <= {count_pipe_r[CHECK_PIPE-2:0], count_now};
      close_pipe_r <= {close_pipe_r[CHECK_PIPE-2:0], close_now};
      if (clear_checks) begin
        count_pipe_r <= '0;
        close_pipe_r <= '0;
        closes_r <= '0;
      end else if (close_pipe_r[CHECK_PIPE-1]) begin
        closes_r <= closes_r + CLOSE_W'(1);
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    rd2d_eye_lane u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_word     (i_rx_data[l]),
        .i_clear    (clear_checks),
        .i_count    (count_pipe_r[CHECK_PIPE-1]),
        .i_close    (close_pipe_r[CHECK_PIPE-1]),
        .i_index    (closes_r[DCODE_W-1:0]),
        .i_resolve  (resolve),
        .i_load     (load),
        .i_min_eye  (i_min_eye),
        .i_move_up  (move_up),
        .i_move_down(move_down),
        .i_centre   (centre),
        .o_code     (o_dcode[l]),
        .o_busy     (lane_busy[l]),
        .o_window   (o_window[l]),
        .o_fail     (o_lane_fail[l])
    );
  end

  assign o_done = done_r;

`ifndef SYNTHESIS
  a_net_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) net_r < NET_MAX && net_r > -NET_MAX);

  a_lanes_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {EYE_MOVE, EYE_WAIT, EYE_DWELL} |=>
      o_dcode[LANES-1] - o_dcode[0] == $past(
      o_dcode[LANES-1] - o_dcode[0]
  ));

  a_hold_in_dwell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EYE_DWELL && (move_up || move_down) |-> dwell_r == DWELL_W'(PHY_CODE_LAT));

  a_closes_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closes_r <= CLOSE_W'(DCODES));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  // outside a code's dwell every lane code takes each drift step in the same
  // clock as the clock code, and no lane code moves by more than one step
  logic follow;
  logic follow_r;
  logic [LANES-1:0][DCODE_W-1:0] follow_code_r;
  logic [LANES-1:0][DCODE_W-1:0] code_q;
  logic started_r;

  assign follow = i_drift_step && !i_start && !(state_r inside {EYE_MOVE, EYE_DWELL});

  always_ff @(posedge i_clk) begin
    follow_r  <= i_rst_n && follow;
    started_r <= i_rst_n;
    code_q    <= o_dcode;
    for (int l = 0; l < LANES; l++) begin
      follow_code_r[l] <= o_dcode[l] + (i_drift_dir ? DCODE_W'(1) : -DCODE_W'(1));
    end
  end

  a_codes_follow_drift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) follow_r |-> o_dcode == follow_code_r);

  for (genvar l = 0; l < LANES; l++) begin : g_one_step
    a_lane_one_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r |-> o_dcode[l] - code_q[l] inside {DCODE_W'(0), DCODE_W'(1), DCODE_W'(DCODES - 1)});
  end
`endif

endmodule
