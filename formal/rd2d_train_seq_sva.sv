module rd2d_train_seq_sva
  import rd2d_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             training,
    input logic      [21:0] timer_r,
    input link_cfg_t        cfg_r
);

  // the step timer counts its timeout in units of 64 clocks
  localparam int unsigned STEP_SHIFT = 6;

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

endmodule

bind rd2d_train_seq rd2d_train_seq_sva u_train_seq_sva (.*);
