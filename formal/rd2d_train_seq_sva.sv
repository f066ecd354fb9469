module rd2d_train_seq_sva
  import rd2d_pkg::*;
  import rd2d_train_seq_wait_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_cfg_seen,
    input logic                training,
    input train_state_e        state_r,
    input logic         [ 2:0] phase_r,
    input logic         [21:0] timer_r,
    input logic         [ 3:0] attempts_r,
    input logic                cfg_load_r,
    input logic                partner_restart,
    input step_cmd_t           i_step,
    input link_cfg_t           cfg_r
);

  // the step timer counts its timeout in units of 64 clocks
  localparam int unsigned STEP_SHIFT = 6;
  localparam int unsigned COUNT_W = 32;

  // no training step outlives its timeout, the same property as the sequencer proof
  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      training && cfg_r.step_timeout != '0 |-> (timer_r >> STEP_SHIFT) <= 22'(cfg_r.step_timeout));

  // the timer advances or restarts in every clock of training
  a_step_timer_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      training && timer_r != '1 |=> timer_r == $past(
      timer_r
  ) + 1'b1 || timer_r == '0);

  // progress, the same properties as the proof of training's end
  logic [COUNT_W-1:0] since_start_r;
  logic [COUNT_W-1:0] since_start;
  logic [COUNT_W-1:0] step_clocks;
  logic [COUNT_W-1:0] attempt_clocks;
  logic [COUNT_W-1:0] stage_clocks;
  logic [COUNT_W-1:0] used_clocks;
  logic [COUNT_W-1:0] train_bound;
  logic [        3:0] attempts;
  logic               counted;

  // A restart of the partner starts the count again, with the failed attempts already
  // counted against the bound. Reaching TS_ACTIVE in the same clock leaves none.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_start_r <= '0;
    end else if (cfg_load_r) begin
      since_start_r <= COUNT_W'(1);
    end else if (partner_restart) begin
      since_start_r <= COUNT_W'(i_step.enter_active ? 4'd0 : attempts_r) * attempt_clocks;
    end else if (since_start_r != '1) begin
      since_start_r <= since_start_r + 1'b1;
    end
  end

  assign since_start = cfg_load_r ? '0 : since_start_r;
  assign step_clocks = (COUNT_W'(cfg_r.step_timeout) << STEP_SHIFT) + 1'b1;
  assign attempt_clocks = COUNT_W'(ATTEMPT_WAITS) * step_clocks;
  assign stage_clocks = COUNT_W'(wait_stage(state_r, phase_r)) * step_clocks;
  assign used_clocks = COUNT_W'(attempts_r) * attempt_clocks + stage_clocks + COUNT_W'(timer_r);
  assign attempts = (cfg_r.attempts == '0) ? 4'd1 : cfg_r.attempts;
  assign train_bound = COUNT_W'(attempts) * attempt_clocks;
  assign counted = training && !cfg_load_r && cfg_r.step_timeout != '0;

  // a restart of the partner keeps the failed attempts, of which there are none on reaching TS_ACTIVE
  a_partner_restart_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      partner_restart |=> cfg_load_r || (state_r == TS_SB_UP && timer_r == '0
      && attempts_r == ($past(i_step.enter_active) ? 4'd0 : $past(attempts_r))));

  a_reset_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TS_RESET && i_cfg_seen |=> state_r != TS_RESET);

  a_start_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cfg_load_r && training |-> state_r == TS_SB_UP && attempts_r == '0 && timer_r == '0);

  a_attempts_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      training && !cfg_load_r |-> attempts_r == '0 || attempts_r < cfg_r.attempts);

  a_step_timer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      counted |-> timer_r <= 22'(cfg_r.step_timeout) << STEP_SHIFT);

  a_clocks_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counted |-> since_start <= used_clocks);

  a_training_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counted |-> since_start < train_bound);

endmodule

bind rd2d_train_seq_fsm rd2d_train_seq_sva u_train_seq_sva (.*);
