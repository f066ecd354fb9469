module rd2d_train_seq_restart
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned LINK_RESET_CYCLES = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  train_state_e               i_state,
    input  logic         [        2:0] i_phase,
    input  logic                       i_training,
    input  logic                       i_fresh,
    input  logic                       i_tx_free,
    input  logic                       i_link_reset,
    input  logic                       i_sw_retrain,
    input  logic                       i_rate_change,
    input  logic         [MODULES-1:0] i_retry_retrain,
    input  logic         [MODULES-1:0] i_drift_retrain,
    input  logic                       i_fab_down,
    input  logic                       i_integrity,
    output logic                       o_retrain,
    output logic         [        3:0] o_retrain_cause,
    output logic                       o_fab_restart,
    output logic                       o_fab_reset
);

  localparam int unsigned RESET_CNT_W = $clog2(LINK_RESET_CYCLES + 1);

  // retrain causes, as SBM_RETRAIN names them
  localparam int unsigned RT_SOFTWARE = 0;
  localparam int unsigned RT_RATE = 1;
  localparam int unsigned RT_REPLAY = 2;
  localparam int unsigned RT_HEADROOM = 3;

  // The software request is a single pulse from the settings mirror. It is held here
  // until SBM_RETRAIN can be sent, and dropped once the die leaves TS_ACTIVE.
  logic sw_retrain_held_r;
  logic sw_request;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_retrain_held_r <= 1'b0;
    end else if (i_state != TS_ACTIVE || o_retrain) begin
      sw_retrain_held_r <= 1'b0;
    end else if (i_sw_retrain) begin
      sw_retrain_held_r <= 1'b1;
    end
  end

  assign sw_request = i_sw_retrain || sw_retrain_held_r;

  // A new RATE only names the cause of a software request and never starts a retrain
  // itself. Either stack's replay timer and either module's drift headroom retrain both.
  always_comb begin
    o_retrain_cause = '0;
    o_retrain_cause[RT_SOFTWARE] = sw_request;
    o_retrain_cause[RT_RATE] = sw_request && i_rate_change;
    o_retrain_cause[RT_REPLAY] = |i_retry_retrain;
    o_retrain_cause[RT_HEADROOM] = |i_drift_retrain;
  end

  assign o_retrain = (i_state == TS_ACTIVE) && (|o_retrain_cause) && i_tx_free;

  // A fabric reset resets the link layer at once, because the fabric side's read pointers
  // are already back at zero. A fresh attempt that has not reached its own link reset then
  // carries on, and anything later restarts training so that the partner resets as well.
  // An integrity failure discards the link layer in the same way.
  logic [RESET_CNT_W-1:0] fab_reset_cnt_r;
  logic                   flits_started;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fab_reset_cnt_r <= '0;
    end else if ((i_fab_down || i_integrity) && fab_reset_cnt_r == '0 && !i_link_reset) begin
      fab_reset_cnt_r <= RESET_CNT_W'(LINK_RESET_CYCLES);
    end else if (fab_reset_cnt_r != '0) begin
      fab_reset_cnt_r <= fab_reset_cnt_r - 1'b1;
    end
  end

  assign flits_started = (i_state == TS_LL_INIT) || (i_state == TS_MARKER)
                      || (i_state == TS_AGREE && i_phase >= 3'd2);
  assign o_fab_restart = i_fab_down
                      && ((i_state == TS_ACTIVE) || (i_training && (!i_fresh || flits_started)));
  assign o_fab_reset = (fab_reset_cnt_r != '0);

endmodule
