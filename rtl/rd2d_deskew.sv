module rd2d_deskew
  import rd2d_pkg::*;
  import rd2d_seed_pkg::*;
#(
    parameter int unsigned NUM_LANES = LANES
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start,
    output logic                             o_done,
    input  logic [NUM_LANES-1:0]             i_lane_exclude,
    output logic [NUM_LANES-1:0]             o_lane_fail,
    input  logic [NUM_LANES-1:0][WORD_W-1:0] i_rx_data,
    output logic [NUM_LANES-1:0][WORD_W-1:0] o_word,
    output logic [   SLIP_W-1:0]             o_phase
);

  localparam int unsigned WALK_W = SLIP_W + 1;
  localparam logic [SLIP_W-1:0] PERIOD_LAST = SLIP_W'(DESKEW_PERIOD - 1);

  // A slip is held for one pattern period of compares and one more cycle, in
  // which the registered compare of the period's last word decides the step.
  localparam logic [WALK_W-1:0] SLOT_STEP = WALK_W'(DESKEW_PERIOD);

  typedef enum logic [2:0] {
    DSK_IDLE   = 3'd0,
    DSK_SCAN   = 3'd1,
    DSK_VERIFY = 3'd2,
    DSK_OCCUPY = 3'd3,
    DSK_GAP    = 3'd4,
    DSK_OFFSET = 3'd5,
    DSK_ADJUST = 3'd6
  } dsk_state_e;

  dsk_state_e state_r, state_nxt;
  logic [SLIP_W-1:0] phase_r;
  logic [SLIP_W-1:0] period_r, period_nxt;
  logic [WALK_W-1:0] slot_r, slot_nxt;
  logic done_r, done_nxt;

  logic init;
  logic scan;
  logic scan_step;
  logic verify;
  logic verify_end;
  logic adjust;

  logic [NUM_LANES-1:0] lane_locked;
  logic [NUM_LANES-1:0][SLIP_W-1:0] lane_arrival;
  logic [NUM_LANES-1:0] lane_fail;
  logic [NUM_LANES-1:0] lane_valid;

  assign lane_valid = lane_locked & ~lane_fail & ~i_lane_exclude;

  // pattern word counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + SLIP_W'(1);
    end
  end

  // arrival occupancy and the largest circular gap
  logic [DESKEW_PERIOD-1:0] occupied;
  logic [DESKEW_PERIOD-1:0] occupied_r;
  logic [WALK_W-1:0] walk_r, walk_nxt;
  logic [WALK_W-1:0] run_r, run_nxt;
  logic [WALK_W-1:0] best_r, best_nxt;
  logic [SLIP_W-1:0] last_r, last_nxt;
  logic seen_r, seen_nxt;
  logic [SLIP_W-1:0] target_r, target_nxt;

  always_comb begin
    occupied = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_valid[l]) begin
        occupied[lane_arrival[l]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    occupied_r <= occupied;
  end

  // sequencing
  always_comb begin
    state_nxt = state_r;
    period_nxt = period_r;
    slot_nxt = slot_r;
    walk_nxt = walk_r;
    run_nxt = run_r;
    best_nxt = best_r;
    last_nxt = last_r;
    seen_nxt = seen_r;
    target_nxt = target_r;
    done_nxt = 1'b0;
    init = 1'b0;
    scan = 1'b0;
    scan_step = 1'b0;
    verify = 1'b0;
    verify_end = 1'b0;
    adjust = 1'b0;

    unique case (state_r)
      DSK_SCAN: begin
        slot_nxt = slot_r + WALK_W'(1);
        if (slot_r != SLOT_STEP) begin
          scan = 1'b1;
        end else begin
          slot_nxt   = '0;
          period_nxt = period_r + SLIP_W'(1);
          if (period_r == PERIOD_LAST) begin
            state_nxt = DSK_VERIFY;
          end else begin
            scan_step = 1'b1;
          end
        end
      end

      DSK_VERIFY: begin
        slot_nxt = slot_r + WALK_W'(1);
        if (slot_r != SLOT_STEP) begin
          verify = 1'b1;
        end else begin
          slot_nxt   = '0;
          verify_end = 1'b1;
          state_nxt  = DSK_OCCUPY;
        end
      end

      DSK_OCCUPY: begin
        state_nxt = DSK_GAP;
        walk_nxt = '0;
        run_nxt = '0;
        best_nxt = '0;
        seen_nxt = 1'b0;
        target_nxt = '0;
      end

      // two laps, so the gap across the wrap is measured whole
      DSK_GAP: begin
        walk_nxt = walk_r + WALK_W'(1);
        if (occupied_r[walk_r[SLIP_W-1:0]]) begin
          if (seen_r && run_r > best_r) begin
            best_nxt   = run_r;
            target_nxt = last_r;
          end
          last_nxt = walk_r[SLIP_W-1:0];
          seen_nxt = 1'b1;
          run_nxt  = '0;
        end else begin
          run_nxt = run_r + WALK_W'(1);
        end
        if (walk_r == '1) begin
          state_nxt = DSK_OFFSET;
        end
      end

      // the lanes register their word offsets from the final target
      DSK_OFFSET: begin
        state_nxt = DSK_ADJUST;
      end

      DSK_ADJUST: begin
        adjust = 1'b1;
        done_nxt = 1'b1;
        state_nxt = DSK_IDLE;
      end

      default: ;
    endcase

    if (i_start) begin
      state_nxt = DSK_SCAN;
      period_nxt = '0;
      slot_nxt = '0;
      done_nxt = 1'b0;
      init = 1'b1;
      scan = 1'b0;
      scan_step = 1'b0;
      verify = 1'b0;
      verify_end = 1'b0;
      adjust = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DSK_IDLE;
      period_r <= '0;
      slot_r <= '0;
      walk_r <= '0;
      run_r <= '0;
      best_r <= '0;
      last_r <= '0;
      seen_r <= 1'b0;
      target_r <= '0;
      done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      period_r <= period_nxt;
      slot_r <= slot_nxt;
      walk_r <= walk_nxt;
      run_r <= run_nxt;
      best_r <= best_nxt;
      last_r <= last_nxt;
      seen_r <= seen_nxt;
      target_r <= target_nxt;
      done_r <= done_nxt;
    end
  end

  // every module repeats the seeds of the first
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    rd2d_deskew_lane #(
        .HEAD(LANE_HEAD[l%LANES])
    ) u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_word      (i_rx_data[l]),
        .i_init      (init),
        .i_scan      (scan),
        .i_scan_step (scan_step),
        .i_phase     (phase_r),
        .i_verify    (verify),
        .i_verify_end(verify_end),
        .i_adjust    (adjust),
        .i_target    (target_r),
        .o_word      (o_word[l]),
        .o_locked    (lane_locked[l]),
        .o_arrival   (lane_arrival[l]),
        .o_fail      (lane_fail[l])
    );
  end

  assign o_done = done_r;
  assign o_lane_fail = lane_fail & ~i_lane_exclude;
  assign o_phase = phase_r - target_r;

`ifndef SYNTHESIS
  // checker only, set once the lanes follow the target
  logic tracking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      tracking_r <= 1'b0;
    end else if (state_r == DSK_ADJUST) begin
      tracking_r <= 1'b1;
    end
  end

  a_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r <= SLOT_STEP);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_phase_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r && $past(
      tracking_r
  ) |-> o_phase == $past(
      o_phase
  ) + SLIP_W'(1));
`endif

endmodule
