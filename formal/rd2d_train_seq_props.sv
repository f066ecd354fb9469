module rd2d_train_seq_props
  import rd2d_pkg::*;
  import rd2d_train_seq_wait_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned CRYPTO  = 0
) (
    input logic                               i_clk,
    input logic                               i_ref_pulse,
    input link_cfg_t                          i_cfg_pending,
    input logic                               i_cfg_seen,
    input logic                               i_sw_retrain,
    input logic                               i_fab_down,
    input logic                               i_sb_msg_ready,
    input logic                               i_sb_msg_valid,
    input sb_msg_t                            i_sb_msg,
    input logic                               i_sb_up,
    input logic                               i_sb_partner_new,
    input logic      [MODULES-1:0]            i_phy_cal_done,
    input logic      [MODULES-1:0]            i_phy_ready,
    input logic      [MODULES-1:0]            i_cal_done,
    input logic      [MODULES-1:0]            i_cal_fail,
    input logic      [MODULES-1:0]            i_eye_done,
    input logic      [MODULES-1:0][LANES-1:0] i_eye_fail,
    input logic                               i_dsk_done,
    input logic      [MODULES-1:0][LANES-1:0] i_dsk_fail,
    input logic      [MODULES-1:0]            i_drift_retrain,
    input logic      [MODULES-1:0]            i_marker_sent,
    input logic      [MODULES-1:0]            i_marker_seen,
    input logic      [MODULES-1:0][ MF_W-1:0] i_marker_latency,
    input logic      [MODULES-1:0]            i_retry_retrain,
    input link_cfg_t                          i_fair_cfg_pending,
    input logic                               i_fair_cfg_seen,
    input logic                               i_fair_sw_retrain,
    input logic                               i_fair_fab_down,
    input logic                               i_fair_sb_msg_ready,
    input logic                               i_fair_sb_msg_valid,
    input sb_msg_t                            i_fair_sb_msg,
    input logic                               i_fair_sb_up,
    input logic                               i_fair_sb_partner_new,
    input logic      [MODULES-1:0]            i_fair_phy_cal_done,
    input logic      [MODULES-1:0]            i_fair_phy_ready,
    input logic      [MODULES-1:0]            i_fair_cal_done,
    input logic      [MODULES-1:0]            i_fair_cal_fail,
    input logic      [MODULES-1:0]            i_fair_eye_done,
    input logic      [MODULES-1:0][LANES-1:0] i_fair_eye_fail,
    input logic                               i_fair_dsk_done,
    input logic      [MODULES-1:0][LANES-1:0] i_fair_dsk_fail,
    input logic      [MODULES-1:0]            i_fair_drift_retrain,
    input logic      [MODULES-1:0]            i_fair_marker_sent,
    input logic      [MODULES-1:0]            i_fair_marker_seen,
    input logic      [MODULES-1:0][ MF_W-1:0] i_fair_marker_latency,
    input logic      [MODULES-1:0]            i_fair_retry_retrain,
    input crypt_cfg_t                         i_crypt_cfg_pending,
    input crypt_match_t                       i_crypt_match_pending,
    input crypt_ctr_t    [MODULES-1:0][CRYPT_STREAMS-1:0] i_tx_ctr,
    input stream_mask_t  [MODULES-1:0]        i_tx_set,
    input logic    [CRYPT_STREAMS-1:0][1:0]   i_tx_key_valid,
    input logic    [CRYPT_STREAMS-1:0][1:0]   i_rx_key_valid,
    input logic      [MODULES-1:0][SEQ_W-1:0] i_next_seq,
    input logic                               i_integrity,
    input stream_mask_t                       i_integrity_stream
);

  // the sequencer's step timer is 22 bits and counts its timeout in units of 64 clocks
  localparam int unsigned STEP_SHIFT = 6;
  localparam int unsigned TIMER_W = 22;

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // every input is free, so the partner, the PHY and the software do anything
  /* verilator lint_off PINCONNECTEMPTY */
  rd2d_train_seq #(
      .MODULES(MODULES),
      .CRYPTO (CRYPTO)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (started_r),
      .i_epoch_rst_n   (started_r),
      .i_ref_pulse     (i_ref_pulse),
      .i_cfg_pending   (i_cfg_pending),
      .i_cfg_seen      (i_cfg_seen),
      .i_sw_retrain    (i_sw_retrain),
      .i_fab_down      (i_fab_down),
      .o_cfg           (),
      .o_mf_cnt        (),
      .o_sb_msg_valid  (),
      .o_sb_msg        (),
      .i_sb_msg_ready  (i_sb_msg_ready),
      .i_sb_msg_valid  (i_sb_msg_valid),
      .i_sb_msg        (i_sb_msg),
      .o_sb_msg_ready  (),
      .i_sb_up         (i_sb_up),
      .i_sb_partner_new(i_sb_partner_new),
      .o_phy_rate      (),
      .o_phy_cal_req   (),
      .i_phy_cal_done  (i_phy_cal_done),
      .i_phy_ready     (i_phy_ready),
      .o_cal_start     (),
      .i_cal_done      (i_cal_done),
      .i_cal_fail      (i_cal_fail),
      .o_track_enable  (),
      .o_eye_start     (),
      .i_eye_done      (i_eye_done),
      .i_eye_fail      (i_eye_fail),
      .o_dsk_start     (),
      .i_dsk_done      (i_dsk_done),
      .i_dsk_fail      (i_dsk_fail),
      .o_dsk_exclude   (),
      .i_drift_retrain (i_drift_retrain),
      .o_tx_mode       (),
      .o_tx_map        (),
      .o_rx_map        (),
      .o_tx_place      (),
      .o_rx_place      (),
      .o_ll_ctrl       (),
      .o_rx_enable     (),
      .o_credit_init   (),
      .o_credit_load   (),
      .o_marker_req    (),
      .i_marker_sent   (i_marker_sent),
      .i_marker_seen   (i_marker_seen),
      .i_marker_latency(i_marker_latency),
      .i_retry_retrain (i_retry_retrain),
      .o_state         (),
      .o_active        (),
      .o_failed        (),
      .o_rate          (),
      .o_ev_retrain    (),
      .o_linkup_cycles (),
      .i_crypt_cfg_pending  (i_crypt_cfg_pending),
      .i_crypt_match_pending(i_crypt_match_pending),
      .i_tx_ctr             (i_tx_ctr),
      .i_tx_set             (i_tx_set),
      .i_tx_key_valid       (i_tx_key_valid),
      .i_rx_key_valid       (i_rx_key_valid),
      .i_next_seq           (i_next_seq),
      .i_integrity          (i_integrity),
      .i_integrity_stream   (i_integrity_stream),
      .o_crypt_cfg          (),
      .o_crypt_match        (),
      .o_crypt_bypass       (),
      .o_crypt_set_held     (),
      .o_crypt_ev_set_held  (),
      .o_crypt_change_valid (),
      .o_crypt_change_secure(),
      .o_crypt_change_seq   (),
      .o_crypt_drain        (),
      .o_exchange           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // No training step outlives its timeout. The timer restarts at every step and phase, and
  // counts every clock in between, so each step ends within (step_timeout + 1) * 64 clocks
  // whatever the partner does.
  always @(posedge i_clk) begin
    if (started_r && u_seq.u_fsm.training && u_seq.u_fsm.cfg_r.step_timeout != '0) begin
      assert ((u_seq.u_fsm.timer_r >> STEP_SHIFT) <= TIMER_W'(u_seq.u_fsm.cfg_r.step_timeout));
    end
  end

  // A restart of the partner is not counted. It starts a new attempt at TS_SB_UP with the
  // failed attempts kept, unless a fabric reset or an integrity failure starts training again.
  // A die that reaches TS_ACTIVE in the same clock has no failed attempts left to keep.
  logic       partner_restart_r = 1'b0;
  logic [3:0] attempts_before_r;

  always_ff @(posedge i_clk) begin
    partner_restart_r <= started_r && u_seq.u_fsm.partner_restart;
    attempts_before_r <= u_seq.u_fsm.i_step.enter_active ? 4'd0 : u_seq.u_fsm.attempts_r;
  end

  always @(posedge i_clk) begin
    if (partner_restart_r && !u_seq.u_fsm.cfg_load_r) begin
      assert (u_seq.u_fsm.state_r == TS_SB_UP);
      assert (u_seq.u_fsm.attempts_r == attempts_before_r);
      assert (u_seq.u_fsm.timer_r == '0);
    end
  end

  // A second sequencer shows that training ends. Its step timeout is kept below
  // TIMEOUT_LIMIT so that the clock counts below stay narrow enough to prove.
  localparam int unsigned TIMEOUT_LIMIT = 32;
  localparam int unsigned COUNT_W = 24;

  /* verilator lint_off PINCONNECTEMPTY */
  rd2d_train_seq #(
      .MODULES(MODULES),
      .CRYPTO (CRYPTO)
  ) u_fair (
      .i_clk           (i_clk),
      .i_rst_n         (started_r),
      .i_epoch_rst_n   (started_r),
      .i_ref_pulse     (i_ref_pulse),
      .i_cfg_pending   (i_fair_cfg_pending),
      .i_cfg_seen      (i_fair_cfg_seen),
      .i_sw_retrain    (i_fair_sw_retrain),
      .i_fab_down      (i_fair_fab_down),
      .o_cfg           (),
      .o_mf_cnt        (),
      .o_sb_msg_valid  (),
      .o_sb_msg        (),
      .i_sb_msg_ready  (i_fair_sb_msg_ready),
      .i_sb_msg_valid  (i_fair_sb_msg_valid),
      .i_sb_msg        (i_fair_sb_msg),
      .o_sb_msg_ready  (),
      .i_sb_up         (i_fair_sb_up),
      .i_sb_partner_new(i_fair_sb_partner_new),
      .o_phy_rate      (),
      .o_phy_cal_req   (),
      .i_phy_cal_done  (i_fair_phy_cal_done),
      .i_phy_ready     (i_fair_phy_ready),
      .o_cal_start     (),
      .i_cal_done      (i_fair_cal_done),
      .i_cal_fail      (i_fair_cal_fail),
      .o_track_enable  (),
      .o_eye_start     (),
      .i_eye_done      (i_fair_eye_done),
      .i_eye_fail      (i_fair_eye_fail),
      .o_dsk_start     (),
      .i_dsk_done      (i_fair_dsk_done),
      .i_dsk_fail      (i_fair_dsk_fail),
      .o_dsk_exclude   (),
      .i_drift_retrain (i_fair_drift_retrain),
      .o_tx_mode       (),
      .o_tx_map        (),
      .o_rx_map        (),
      .o_tx_place      (),
      .o_rx_place      (),
      .o_ll_ctrl       (),
      .o_rx_enable     (),
      .o_credit_init   (),
      .o_credit_load   (),
      .o_marker_req    (),
      .i_marker_sent   (i_fair_marker_sent),
      .i_marker_seen   (i_fair_marker_seen),
      .i_marker_latency(i_fair_marker_latency),
      .i_retry_retrain (i_fair_retry_retrain),
      .o_state         (),
      .o_active        (),
      .o_failed        (),
      .o_rate          (),
      .o_ev_retrain    (),
      .o_linkup_cycles (),
      .i_crypt_cfg_pending  (i_crypt_cfg_pending),
      .i_crypt_match_pending(i_crypt_match_pending),
      .i_tx_ctr             (i_tx_ctr),
      .i_tx_set             (i_tx_set),
      .i_tx_key_valid       (i_tx_key_valid),
      .i_rx_key_valid       (i_rx_key_valid),
      .i_next_seq           (i_next_seq),
      .i_integrity          (i_integrity),
      .i_integrity_stream   (i_integrity_stream),
      .o_crypt_cfg          (),
      .o_crypt_match        (),
      .o_crypt_bypass       (),
      .o_crypt_set_held     (),
      .o_crypt_ev_set_held  (),
      .o_crypt_change_valid (),
      .o_crypt_change_secure(),
      .o_crypt_change_seq   (),
      .o_crypt_drain        (),
      .o_exchange           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // environment
  always @(posedge i_clk) begin
    assume (i_fair_cfg_pending.step_timeout != '0);
    assume (i_fair_cfg_pending.step_timeout < 16'(TIMEOUT_LIMIT));
  end


  // one step timeout in clocks, a whole attempt, and the bound of a training
  logic [COUNT_W-1:0] step_clocks;
  logic [COUNT_W-1:0] attempt_clocks;
  logic [COUNT_W-1:0] stage_clocks;
  logic [COUNT_W-1:0] used_clocks;
  logic [COUNT_W-1:0] train_bound;
  logic [        3:0] attempts;
  logic               timeouts_on;

  assign timeouts_on = u_fair.u_fsm.cfg_r.step_timeout != '0;
  assign step_clocks = (COUNT_W'(u_fair.u_fsm.cfg_r.step_timeout) << STEP_SHIFT) + 1'b1;
  assign attempt_clocks = COUNT_W'(ATTEMPT_WAITS) * step_clocks;
  assign stage_clocks = COUNT_W'(wait_stage(
      u_fair.u_fsm.state_r, u_fair.u_fsm.phase_r
  )) * step_clocks;
  assign used_clocks = COUNT_W'(u_fair.u_fsm.attempts_r) * attempt_clocks + stage_clocks
                     + COUNT_W'(u_fair.u_fsm.timer_r);
  assign attempts = (u_fair.u_fsm.cfg_r.attempts == '0) ? 4'd1 : u_fair.u_fsm.cfg_r.attempts;
  assign train_bound = COUNT_W'(attempts) * attempt_clocks;

  // Clocks since training started, after reset, a retrain, a fabric reset or TS_FAILED, or
  // since the last restart of the partner. The count after a restart of the partner starts
  // with the attempts that have already failed, which still count against the bound, and
  // with none if the die reaches TS_ACTIVE in the same clock.
  logic [COUNT_W-1:0] since_start_r;
  logic [COUNT_W-1:0] since_start;
  logic               reset_wait_r;

  always_ff @(posedge i_clk) begin
    reset_wait_r <= started_r && u_fair.u_fsm.state_r == TS_RESET && i_fair_cfg_seen;
    if (u_fair.u_fsm.cfg_load_r) begin
      since_start_r <= COUNT_W'(1);
    end else if (u_fair.u_fsm.partner_restart) begin
      since_start_r <= COUNT_W'(u_fair.u_fsm.i_step.enter_active ? 4'd0 : u_fair.u_fsm.attempts_r)
                     * attempt_clocks;
    end else if (since_start_r != '1) begin
      since_start_r <= since_start_r + 1'b1;
    end
  end

  assign since_start = u_fair.u_fsm.cfg_load_r ? '0 : since_start_r;

  // Training ends within the bound, whatever the partner, the PHY and the units do.
  // A zero step timeout disables the timeouts, and with them this bound. The clock
  // in which the settings are taken still holds the old ones, so it is left out.
  always @(posedge i_clk) begin
    if (started_r) begin
      assert (!reset_wait_r || u_fair.u_fsm.state_r != TS_RESET);
      if (u_fair.u_fsm.cfg_load_r && u_fair.u_fsm.training) begin
        assert (u_fair.u_fsm.state_r == TS_SB_UP && u_fair.u_fsm.attempts_r == '0 && u_fair.u_fsm.timer_r == '0);
      end
      if (!u_fair.u_fsm.cfg_load_r && u_fair.u_fsm.state_r != TS_RESET) begin
        assert (u_fair.u_fsm.cfg_r.step_timeout < 16'(TIMEOUT_LIMIT));
      end
      if (u_fair.u_fsm.training && !u_fair.u_fsm.cfg_load_r) begin
        assert (u_fair.u_fsm.attempts_r == '0 || u_fair.u_fsm.attempts_r < u_fair.u_fsm.cfg_r.attempts);
      end
      if (u_fair.u_fsm.training && !u_fair.u_fsm.cfg_load_r && timeouts_on) begin
        assert (u_fair.u_fsm.timer_r <= TIMER_W'(u_fair.u_fsm.cfg_r.step_timeout) << STEP_SHIFT);
        assert (since_start <= used_clocks);
        assert (since_start < train_bound);
      end
    end
  end

endmodule
