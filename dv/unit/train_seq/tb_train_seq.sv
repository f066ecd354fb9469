`timescale 1ns / 1ps

`ifndef RD2D_TB_MODULES
`define RD2D_TB_MODULES 1
`endif
`ifndef RD2D_TB_PARTNER_MODULES
`define RD2D_TB_PARTNER_MODULES `RD2D_TB_MODULES
`endif
`ifndef RD2D_TB_CRYPTO
`define RD2D_TB_CRYPTO 0
`endif
`ifndef RD2D_TB_PARTNER_CRYPTO
`define RD2D_TB_PARTNER_CRYPTO `RD2D_TB_CRYPTO
`endif

module tb_train_seq;
  import rd2d_pkg::*;

  // build of each die, and the module dimension of the per-module signals
  localparam int unsigned DIE_MODULES[2] = '{`RD2D_TB_MODULES, `RD2D_TB_PARTNER_MODULES};
  localparam int unsigned MAX_MODULES =
      (DIE_MODULES[0] > DIE_MODULES[1]) ? DIE_MODULES[0] : DIE_MODULES[1];
  localparam int unsigned DIE_CRYPTO[2] = '{`RD2D_TB_CRYPTO, `RD2D_TB_PARTNER_CRYPTO};

  // clocks and resets per die
  logic [1:0] sb_clk;
  logic [1:0] link_clk;
  logic [1:0] sb_rst_n;
  logic [1:0] link_rst_n;
  logic [1:0] ref_pulse;

  initial begin
    sb_clk   = '0;
    link_clk = '0;
  end
  always #3.75 sb_clk[0] = !sb_clk[0];
  always #3.76 sb_clk[1] = !sb_clk[1];
  always #0.9375 link_clk[0] = !link_clk[0];
  always #0.9375 link_clk[1] = !link_clk[1];

  // sideband wires with frame drops
  logic [1:0] sb_tx_clk;
  logic [1:0] sb_tx_data;
  logic [1:0] drop_now;
  int drop_pct;
  int drops;

  for (genvar die = 0; die < 2; die++) begin : g_wire
    logic prev;
    int   idle;
    always @(posedge sb_clk[die]) begin
      prev <= sb_tx_clk[die];
      if (sb_tx_clk[die] && !prev && idle > 20) begin
        drop_now[die] <= ($urandom_range(99) < drop_pct);
        if ($urandom_range(99) < drop_pct) drops++;
      end
      idle <= (sb_tx_clk[die] && !prev) ? 0 : idle + 1;
    end
  end

  // A test can cut the first request frame of one code from a die's wire. The frame
  // loses its clock after the code bits, so the partner discards it as a partial frame.
  logic [1:0] cut_now;
  logic [1:0][SB_CODE_W-1:0] cut_code;
  logic [1:0] cut_armed;
  int cuts[2];
  int code_frames[2];

  for (genvar die = 0; die < 2; die++) begin : g_cut
    logic prev;
    int idle;
    int bit_index;
    logic [7:0] head;
    always @(posedge sb_clk[die]) begin
      prev <= sb_tx_clk[die];
      idle <= (sb_tx_clk[die] && !prev) ? 0 : idle + 1;
      if (sb_tx_clk[die] && !prev) begin
        bit_index = (idle > 20) ? 0 : bit_index + 1;
        if (bit_index < 8) head[bit_index] = sb_tx_data[die];
        if (bit_index == 7 && !head[0] && head[7:2] == cut_code[die]) begin
          code_frames[die]++;
          if (cut_armed[die]) begin
            cut_now[die]   <= 1'b1;
            cut_armed[die] <= 1'b0;
            cuts[die]++;
          end
        end
      end
      if (idle > 20) cut_now[die] <= 1'b0;
    end
  end

  // per-die signals
  link_cfg_t [1:0] cfg_pending;
  logic [1:0] sw_retrain;
  logic [1:0] fab_down;
  logic [1:0] fab_reset;
  link_cfg_t [1:0] cfg;
  logic [1:0][MF_W-1:0] mf_cnt;
  logic [1:0] msg_tx_valid;
  sb_msg_t [1:0] msg_tx;
  logic [1:0] msg_tx_ready;
  logic [1:0] msg_rx_valid;
  sb_msg_t [1:0] msg_rx;
  logic [1:0] msg_rx_ready;
  logic [1:0] link_up;
  logic [1:0] partner_new;
  logic [1:0][1:0] phy_rate;
  logic [1:0][MAX_MODULES-1:0] phy_cal_req;
  logic [1:0][MAX_MODULES-1:0] phy_cal_done;
  logic [1:0][MAX_MODULES-1:0] phy_ready;
  logic [1:0][MAX_MODULES-1:0] cal_start;
  logic [1:0][MAX_MODULES-1:0] cal_done;
  logic [1:0][MAX_MODULES-1:0] cal_fail;
  logic [1:0][MAX_MODULES-1:0] track_enable;
  logic [1:0][MAX_MODULES-1:0] eye_start;
  logic [1:0][MAX_MODULES-1:0] eye_done;
  logic [1:0][MAX_MODULES-1:0][LANES-1:0] eye_fail;
  logic [1:0] dsk_start;
  logic [1:0] dsk_done;
  logic [1:0][MAX_MODULES-1:0][LANES-1:0] dsk_fail;
  logic [1:0][MAX_MODULES-1:0][LANES-1:0] dsk_exclude;
  logic [1:0][MAX_MODULES-1:0] drift_retrain;
  tx_mode_e [1:0] tx_mode;
  lane_map_t [1:0][MAX_MODULES-1:0] tx_map;
  lane_map_t [1:0][MAX_MODULES-1:0] rx_map;
  place_e [1:0] tx_place;
  place_e [1:0] rx_place;
  ll_ctrl_t [1:0] ll_ctrl;
  logic [1:0] rx_enable;
  credit_vec_t [1:0] credit_init;
  logic [1:0] credit_load;
  logic [1:0][MAX_MODULES-1:0] marker_req;
  logic [1:0][MAX_MODULES-1:0] marker_sent;
  logic [1:0][MAX_MODULES-1:0] marker_seen;
  logic [1:0][MAX_MODULES-1:0][MF_W-1:0] marker_latency;
  logic [1:0][MAX_MODULES-1:0] retry_retrain;
  train_state_e [1:0] state;
  logic [1:0] active;
  logic [1:0] failed;
  rate_e [1:0] rate;
  logic [1:0] ev_retrain;
  logic [1:0][31:0] linkup_cycles;
  logic [1:0] tx_stall;
  logic [1:0] unit_hold;
  logic echo_hold;
  logic [1:0] seq_tx_ready;
  logic hold_mode;
  logic hold_armed;
  logic hold_release;
  logic hold_r;
  logic hold_used;
  logic tx_hold;
  logic copied_r;
  train_payload_t [1:0] tx_payload;

  // crypto settings, counters and keys of each die, and what its sequencer decides
  crypt_cfg_t [1:0] crypt_cfg_pending;
  crypt_match_t [1:0] crypt_match_pending;
  crypt_ctr_t [1:0][MAX_MODULES-1:0][CRYPT_STREAMS-1:0] tx_ctr;
  stream_mask_t [1:0][MAX_MODULES-1:0] tx_set;
  logic [1:0][CRYPT_STREAMS-1:0][1:0] tx_key_valid;
  logic [1:0][CRYPT_STREAMS-1:0][1:0] rx_key_valid;
  logic [1:0][MAX_MODULES-1:0][SEQ_W-1:0] next_seq;
  logic [1:0] integrity;
  stream_mask_t [1:0] integrity_stream;
  crypt_cfg_t [1:0] crypt_cfg;
  crypt_match_t [1:0] crypt_match;
  logic [1:0] crypt_bypass;
  logic [1:0] crypt_set_held;
  logic [1:0] crypt_ev_set_held;
  logic [1:0][MAX_MODULES-1:0] crypt_change_valid;
  stream_mask_t [1:0] crypt_change_secure;
  logic [1:0][MAX_MODULES-1:0][SEQ_W-1:0] crypt_change_seq;
  logic [1:0] crypt_drain;
  crypt_exchange_t [1:0][MAX_MODULES-1:0] exchange;

  assign tx_payload[0] = msg_tx[0].payload;
  assign tx_payload[1] = msg_tx[1].payload;

  // A test can rewrite the placement of the next map messages a die sends, or flip
  // bit 0 of its next SBM_MAP1_ECHO.
  sb_msg_t [1:0] msg_to_sb;
  int tamper_left[2];
  logic [1:0] tamper_map0;
  place_e [1:0] tamper_place;
  int echo_flip_left[2];

  for (genvar die = 0; die < 2; die++) begin : g_tamper
    logic hit;
    logic echo_hit;
    assign hit = tamper_left[die] > 0 && (msg_tx[die].code == SBM_MAP1
        || (tamper_map0[die] && msg_tx[die].code == SBM_MAP));
    assign echo_hit = echo_flip_left[die] > 0 && msg_tx[die].code == SBM_MAP1_ECHO;
    always_comb begin
      map_payload_t map;
      map = msg_tx[die].payload;
      map.body.place = tamper_place[die];
      msg_to_sb[die] = msg_tx[die];
      if (hit) msg_to_sb[die].payload = map;
      if (echo_hit) msg_to_sb[die].payload[0] = !msg_tx[die].payload[0];
    end
    always @(posedge link_clk[die]) begin
      if (hit && msg_tx_valid[die] && msg_tx_ready[die]) tamper_left[die]--;
      if (echo_hit && msg_tx_valid[die] && msg_tx_ready[die]) echo_flip_left[die]--;
    end
  end

  // The epoch restarts with the sideband reset, brought into the link domain as the top does.
  // A test can also clear it with a link-domain reset, as a partner that reuses its epoch.
  logic [1:0] epoch_rst_n;
  logic [1:0] epoch_clear;

  for (genvar die = 0; die < 2; die++) begin : g_epoch_rst
    logic sb_rst_link_n;

    rd2d_sync #(
        .WIDTH(1)
    ) u_epoch_rst_sync (
        .i_clk  (link_clk[die]),
        .i_rst_n(1'b1),
        .i_d    (sb_rst_n[die]),
        .o_q    (sb_rst_link_n)
    );

    assign epoch_rst_n[die] = sb_rst_link_n && !epoch_clear[die];
  end

  for (genvar die = 0; die < 2; die++) begin : g_die
    localparam int unsigned M = DIE_MODULES[die];

    rd2d_sideband #(
        .CRYPTO(DIE_CRYPTO[die])
    ) u_sideband (
        .i_sb_clk       (sb_clk[die]),
        .i_sb_rst_n     (sb_rst_n[die]),
        .i_link_clk     (link_clk[die]),
        .i_link_rst_n   (link_rst_n[die]),
        .o_sb_tx_clk    (sb_tx_clk[die]),
        .o_sb_tx_data   (sb_tx_data[die]),
        .i_sb_rx_clk    (sb_tx_clk[1-die] && !drop_now[1-die] && !cut_now[1-die]),
        .i_sb_rx_data   (sb_tx_data[1-die]),
        .i_timeout      (16'd1024),
        .o_sb_up        (),
        .o_cnt_retx     (),
        .i_rra_valid    (1'b0),
        .i_rra_req      ('0),
        .o_rra_ready    (),
        .o_rra_rsp_valid(),
        .o_rra_rsp      (),
        .o_rri_valid    (),
        .o_rri_req      (),
        .i_rri_rsp_valid(1'b0),
        .i_rri_rdata    ('0),
        .i_msg_valid    (msg_tx_valid[die] && !tx_stall[die] && !(die == 0 && copied_r)),
        .i_msg          (msg_to_sb[die]),
        .o_msg_ready    (msg_tx_ready[die]),
        .o_msg_valid    (msg_rx_valid[die]),
        .o_msg          (msg_rx[die]),
        .i_msg_ready    (msg_rx_ready[die]),
        .o_link_up      (link_up[die]),
        .o_partner_new  (partner_new[die])
    );

    rd2d_train_seq #(
        .MODULES(M),
        .CRYPTO (DIE_CRYPTO[die])
    ) u_seq (
        .i_clk           (link_clk[die]),
        .i_rst_n         (link_rst_n[die]),
        .i_epoch_rst_n   (epoch_rst_n[die]),
        .i_ref_pulse     (ref_pulse[die]),
        .i_cfg_pending   (cfg_pending[die]),
        .i_cfg_seen      (1'b1),
        .i_sw_retrain    (sw_retrain[die]),
        .i_fab_down      (fab_down[die]),
        .o_cfg           (cfg[die]),
        .o_mf_cnt        (mf_cnt[die]),
        .o_sb_msg_valid  (msg_tx_valid[die]),
        .o_sb_msg        (msg_tx[die]),
        .i_sb_msg_ready  (seq_tx_ready[die]),
        .i_sb_msg_valid  (msg_rx_valid[die]),
        .i_sb_msg        (msg_rx[die]),
        .o_sb_msg_ready  (msg_rx_ready[die]),
        .i_sb_up         (link_up[die]),
        .i_sb_partner_new(partner_new[die]),
        .o_phy_rate      (phy_rate[die]),
        .o_phy_cal_req   (phy_cal_req[die][M-1:0]),
        .i_phy_cal_done  (phy_cal_done[die][M-1:0] & ~{M{unit_hold[die]}}),
        .i_phy_ready     (phy_ready[die][M-1:0]),
        .o_cal_start     (cal_start[die][M-1:0]),
        .i_cal_done      (cal_done[die][M-1:0] & ~{M{unit_hold[die]}}),
        .i_cal_fail      (cal_fail[die][M-1:0]),
        .o_track_enable  (track_enable[die][M-1:0]),
        .o_eye_start     (eye_start[die][M-1:0]),
        .i_eye_done      (eye_done[die][M-1:0] & ~{M{unit_hold[die]}}),
        .i_eye_fail      (eye_fail[die][M-1:0]),
        .o_dsk_start     (dsk_start[die]),
        .i_dsk_done      (dsk_done[die] && !unit_hold[die]),
        .i_dsk_fail      (dsk_fail[die][M-1:0]),
        .o_dsk_exclude   (dsk_exclude[die][M-1:0]),
        .i_drift_retrain (drift_retrain[die][M-1:0]),
        .o_tx_mode       (tx_mode[die]),
        .o_tx_map        (tx_map[die][M-1:0]),
        .o_rx_map        (rx_map[die][M-1:0]),
        .o_tx_place      (tx_place[die]),
        .o_rx_place      (rx_place[die]),
        .o_ll_ctrl       (ll_ctrl[die]),
        .o_rx_enable     (rx_enable[die]),
        .o_credit_init   (credit_init[die]),
        .o_credit_load   (credit_load[die]),
        .o_marker_req    (marker_req[die][M-1:0]),
        .i_marker_sent   (marker_sent[die][M-1:0]),
        .i_marker_seen   (marker_seen[die][M-1:0] & ~{M{unit_hold[die]}}),
        .i_marker_latency(marker_latency[die][M-1:0]),
        .i_retry_retrain (retry_retrain[die][M-1:0]),
        .o_state         (state[die]),
        .o_active        (active[die]),
        .o_failed        (failed[die]),
        .o_rate          (rate[die]),
        .o_ev_retrain    (ev_retrain[die]),
        .o_linkup_cycles (linkup_cycles[die]),
        .i_crypt_cfg_pending  (crypt_cfg_pending[die]),
        .i_crypt_match_pending(crypt_match_pending[die]),
        .i_tx_ctr             (tx_ctr[die][M-1:0]),
        .i_tx_set             (tx_set[die][M-1:0]),
        .i_tx_key_valid       (tx_key_valid[die]),
        .i_rx_key_valid       (rx_key_valid[die]),
        .i_next_seq           (next_seq[die][M-1:0]),
        .i_integrity          (integrity[die]),
        .i_integrity_stream   (integrity_stream[die]),
        .o_crypt_cfg          (crypt_cfg[die]),
        .o_crypt_match        (crypt_match[die]),
        .o_crypt_bypass       (crypt_bypass[die]),
        .o_crypt_set_held     (crypt_set_held[die]),
        .o_crypt_ev_set_held  (crypt_ev_set_held[die]),
        .o_crypt_change_valid (crypt_change_valid[die][M-1:0]),
        .o_crypt_change_secure(crypt_change_secure[die]),
        .o_crypt_change_seq   (crypt_change_seq[die][M-1:0]),
        .o_crypt_drain        (crypt_drain[die]),
        .o_exchange           (exchange[die][M-1:0])
    );
  end

  // stand-ins for the phy and the training units of each die
  logic [1:0][MAX_MODULES-1:0][LANES-1:0] sweep_fail_plan;
  logic [1:0][MAX_MODULES-1:0][LANES-1:0] corr_fail_plan;
  logic [1:0][MAX_MODULES-1:0] cal_fail_plan;
  int marker_flight[2][MAX_MODULES];
  int link_resets[2];
  int retrains[2];
  int deskew_errors;
  bit attempts_fail;
  int parity_errors;
  int barrier_errors;
  int exclude_errors;

  for (genvar die = 0; die < 2; die++) begin : g_units
    localparam int unsigned M = DIE_MODULES[die];
    int cal_wait[M];
    int unit_wait[M];
    int eye_wait[M];
    int dsk_wait;
    logic [1:0] rate_seen;
    int ready_wait[M];
    logic [M-1:0] marker_fly;
    int marker_delay[M];
    tx_mode_e mode_seen;
    logic deskew_first;

    // fabric monitor of the protocol unit, high from a fabric reset until the next link reset
    always @(posedge link_clk[die]) begin
      if (!link_rst_n[die]) begin
        fab_down[die] <= 1'b0;
      end else if (fab_reset[die]) begin
        fab_down[die] <= 1'b1;
      end else if (ll_ctrl[die].link_reset) begin
        fab_down[die] <= 1'b0;
      end
    end

    // the lane map drives the first deskew word one cycle after it sees the mode
    logic word_odd;
    logic deskew_seen;

    always @(posedge link_clk[die]) begin
      if (!link_rst_n[die]) begin
        mode_seen    <= TXM_PRBS;
        deskew_first <= 1'b0;
        word_odd     <= 1'b0;
        deskew_seen  <= 1'b0;
      end else begin
        mode_seen    <= tx_mode[die];
        deskew_first <= tx_mode[die] == TXM_DESKEW && mode_seen != TXM_DESKEW;
        word_odd     <= deskew_first ? 1'b1 : !word_odd;
        if (deskew_first) deskew_seen <= 1'b1;
        else if (state[die] == TS_PHY_RATE) deskew_seen <= 1'b0;
        if (deskew_first && mf_cnt[die][0]) begin
          parity_errors++;
          $error("die %0d starts the deskew pattern at odd multiframe count %0d", die, mf_cnt[die]);
        end
        if (deskew_seen && ref_pulse[die] && mf_cnt[die] != '1) begin
          parity_errors++;
          $error("die %0d multiframe count moved from %0d after the deskew pattern started", die,
                 mf_cnt[die]);
        end
        if (ev_retrain[die]) retrains[die]++;
      end
    end

    // module that carries a stack in the transmit direction
    function automatic int stack_module(input int stack);
      if (M == 1 || tx_place[die] == PLACE_SPLIT) return stack;
      return (tx_place[die] == PLACE_M1) ? 1 : 0;
    endfunction

    always @(posedge link_clk[die]) begin
      if (!link_rst_n[die]) begin
        phy_cal_done[die] <= '0;
        phy_ready[die] <= '1;
        cal_done[die] <= '0;
        cal_fail[die] <= '0;
        eye_done[die] <= '0;
        dsk_done[die] <= 1'b0;
        eye_fail[die] <= '0;
        dsk_fail[die] <= '0;
        marker_sent[die] <= '0;
        for (int m = 0; m < M; m++) begin
          cal_wait[m]   = 0;
          unit_wait[m]  = 0;
          eye_wait[m]   = 0;
          ready_wait[m] = 0;
        end
        dsk_wait  = 0;
        rate_seen = phy_rate[die];
      end else begin
        // ready drops for a while after a rate change, on each module
        if (phy_rate[die] != rate_seen) begin
          rate_seen = phy_rate[die];
          for (int m = 0; m < M; m++) ready_wait[m] = $urandom_range(100, 500);
        end
        for (int m = 0; m < M; m++) begin
          if (ready_wait[m] > 0) ready_wait[m]--;
          phy_ready[die][m] <= (ready_wait[m] == 0);

          if (phy_cal_req[die][m] && !phy_cal_done[die][m]) begin
            if (cal_wait[m] == 0) cal_wait[m] = $urandom_range(200, 1500);
            else begin
              cal_wait[m]--;
              if (cal_wait[m] == 0) phy_cal_done[die][m] <= 1'b1;
            end
          end
          if (!phy_cal_req[die][m]) phy_cal_done[die][m] <= 1'b0;
        end

        // the units pulse done for one cycle, and a calibration failure holds until the next start
        cal_done[die] <= '0;
        eye_done[die] <= '0;
        dsk_done[die] <= 1'b0;

        for (int m = 0; m < M; m++) begin
          if (cal_start[die][m]) begin
            unit_wait[m] = $urandom_range(300, 600);
            cal_fail[die][m] <= 1'b0;
          end else if (unit_wait[m] > 0) begin
            unit_wait[m]--;
            if (unit_wait[m] == 0) begin
              cal_done[die][m] <= 1'b1;
              cal_fail[die][m] <= cal_fail_plan[die][m];
            end
          end

          if (eye_start[die][m]) begin
            eye_wait[m] = $urandom_range(2000, 3000);
          end else if (eye_wait[m] > 0) begin
            eye_wait[m]--;
            if (eye_wait[m] == 0) begin
              eye_done[die][m] <= 1'b1;
              eye_fail[die][m] <= sweep_fail_plan[die][m];
            end
          end
        end

        // correlation needs the partner's deskew pattern the whole time
        if (dsk_start[die]) begin
          dsk_wait = $urandom_range(300, 500);
          for (int m = 0; m < M; m++) begin
            if (dsk_exclude[die][m] != (eye_fail[die][m] | {LANES{cal_fail[die][m]}})) begin
              exclude_errors++;
              $error("die %0d module %0d deskew leaves out %0h", die, m, dsk_exclude[die][m]);
            end
          end
        end else if (dsk_wait > 0) begin
          if (tx_mode[1-die] != TXM_DESKEW && !attempts_fail) begin
            deskew_errors++;
            $error("die %0d correlates while the partner sends %s", die, tx_mode[1-die].name());
          end
          dsk_wait--;
          if (dsk_wait == 0) begin
            dsk_done[die] <= 1'b1;
            dsk_fail[die] <= corr_fail_plan[die];
          end
        end

        // marker goes out on the multiframe boundary, and at x32 only on an even word count
        for (int s = 0; s < M; s++) begin
          marker_sent[die][s] <= marker_req[die][s] && !marker_sent[die][s] && mf_cnt[die] == '1
              && (tx_map[die][stack_module(s)].width == WIDTH_X64 || word_odd);
        end

        if (ll_ctrl[die].link_reset && !$past(ll_ctrl[die].link_reset)) begin
          link_resets[die]++;
        end
      end
    end

    // every barrier waits for all modules of the die
    always @(posedge link_clk[die]) begin
      if (link_rst_n[die] && msg_tx_valid[die] && msg_tx_ready[die] && msg_tx[die].code == SBM_STEP)
      begin
        if (tx_payload[die].step.step == 3'd1 && (phy_ready[die][M-1:0] != '1
            || phy_cal_done[die][M-1:0] != '0 || phy_cal_req[die][M-1:0] != '0)) begin
          barrier_errors++;
          $error("die %0d ends the rate step with ready %b, done %b, request %b", die,
                 phy_ready[die][M-1:0], phy_cal_done[die][M-1:0], phy_cal_req[die][M-1:0]);
        end
        for (int m = 0; m < M; m++) begin
          if (tx_payload[die].step.step == 3'd2 && eye_wait[m] != 0) begin
            barrier_errors++;
            $error("die %0d ends the sweep with module %0d still sweeping", die, m);
          end
        end
      end
      for (int m = 0; m < M; m++) begin
        if (link_rst_n[die] && eye_start[die][m] && unit_wait[m] != 0) begin
          barrier_errors++;
          $error("die %0d leaves clock calibration with module %0d still calibrating", die, m);
        end
      end
    end

    // The partner's stack sees our marker a fixed number of cycles later and measures D. An
    // x32 flit reaches its check pipeline with the second half, one cycle after an x64 flit.
    always @(posedge link_clk[1-die]) begin
      if (!link_rst_n[1-die]) begin
        marker_fly <= '0;
        marker_seen[1-die] <= '0;
      end else begin
        marker_seen[1-die] <= '0;
        for (int s = 0; s < M; s++) begin
          if (marker_sent[die][s] && tx_mode[die] == TXM_FLIT) begin
            marker_fly[s] <= 1'b1;
            marker_delay[s] = marker_flight[die][s]
                + int'(tx_map[die][stack_module(s)].width inside {WIDTH_X32_LO, WIDTH_X32_HI});
          end else if (marker_fly[s]) begin
            marker_delay[s]--;
            if (marker_delay[s] == 0) begin
              marker_fly[s] <= 1'b0;
              marker_seen[1-die][s] <= rx_enable[1-die];
              marker_latency[1-die][s] <= mf_cnt[1-die];
            end
          end
        end
      end
    end
  end

  // message trace for debugging
  for (genvar die = 0; die < 2; die++) begin : g_trace
    always @(posedge link_clk[die]) begin
      if ($test$plusargs("trace")) begin
        if (msg_tx_valid[die] && msg_tx_ready[die])
          $display(
              "%0t die %0d sends %0h %0h state %s",
              $time,
              die,
              msg_tx[die].code,
              msg_tx[die].payload,
              state[die].name()
          );
        if (msg_rx_valid[die] && msg_rx_ready[die])
          $display(
              "%0t die %0d gets %0h %0h state %s",
              $time,
              die,
              msg_rx[die].code,
              msg_rx[die].payload,
              state[die].name()
          );
        if (partner_new[die]) $display("%0t die %0d partner_new", $time, die);
        if (state[die] != $past(state[die]))
          $display("%0t die %0d -> %s", $time, die, state[die].name());
      end
    end
  end

  // die 0 holds its first SBM_STEP 1 until 20 cycles after its eye sweep ends
  logic stall_mode;
  logic stall_r;
  logic stall_used;
  int   stall_release;
  int   stalled_done;

  initial stall_mode = $test$plusargs("stall_done");

  assign tx_stall[1] = unit_hold[1] || (echo_hold && msg_tx_valid[1] && msg_tx[1].code == (
      (DIE_MODULES[1] > 1) ? SBM_MAP1_ECHO : SBM_MAP_ECHO));
  assign tx_stall[0] = stall_r || (stall_mode && !stall_used && msg_tx_valid[0]
      && msg_tx[0].code == SBM_STEP && tx_payload[0].step.step == 3'd1);

  // The engine of die 0 takes its SBM_STEP 5 at once while the sequencer is kept waiting
  // for the handshake, so that the sequencer enters TS_ACTIVE with the message pending.
  initial hold_mode = $test$plusargs("sw_retrain_held");

  assign tx_hold = hold_r || (hold_armed && !hold_used && msg_tx_valid[0]
      && msg_tx[0].code == SBM_STEP && tx_payload[0].step.step == 3'd5);
  assign seq_tx_ready[0] = !tx_hold && (copied_r || (msg_tx_ready[0] && !tx_stall[0]));
  assign seq_tx_ready[1] = msg_tx_ready[1] && !tx_stall[1];

  always @(posedge link_clk[0]) begin
    if (!link_rst_n[0]) begin
      stall_r <= 1'b0;
      stall_used <= 1'b0;
      stall_release = 0;
      stalled_done  = 0;
      hold_r <= 1'b0;
      hold_used <= 1'b0;
      copied_r <= 1'b0;
    end else begin
      if (hold_release) begin
        hold_r <= 1'b0;
      end else if (tx_hold && !hold_r) begin
        hold_r <= 1'b1;
        hold_used <= 1'b1;
      end
      if (copied_r) begin
        if (msg_tx_valid[0] && seq_tx_ready[0]) copied_r <= 1'b0;
      end else if (tx_hold && msg_tx_valid[0] && msg_tx_ready[0] && !tx_stall[0]) begin
        copied_r <= 1'b1;
      end

      if (tx_stall[0] && !stall_r) begin
        stall_r <= 1'b1;
        stall_used <= 1'b1;
      end
      if (stall_r && eye_done[0]) begin
        if (!msg_tx_valid[0]) $error("no message waits when the eye sweep ends");
        stalled_done++;
        stall_release = 20;
      end else if (stall_release > 0 && --stall_release == 0) begin
        stall_r <= 1'b0;
      end
    end
  end

  // reference pulse, every 1024 cycles unless a test asks for a longer period or a phase
  int ref_count[2];
  int ref_period = 1024;
  int ref_phase = 0;
  logic [1:0] pulse_seen = '0;
  logic [1:0] sweep_before_pulse = '0;
  for (genvar die = 0; die < 2; die++) begin : g_ref
    always @(posedge link_clk[die]) begin
      if (!link_rst_n[die]) begin
        ref_count[die] = 0;
        ref_pulse[die] <= 1'b0;
      end else begin
        ref_count[die]++;
        ref_pulse[die] <= ((ref_count[die] + ref_phase) % ref_period == 0);
        if (ref_pulse[die]) pulse_seen[die] <= 1'b1;
        if (eye_done[die] && !pulse_seen[die]) sweep_before_pulse[die] <= 1'b1;
      end
    end
  end

  // checks while both are active
  always @(posedge link_clk[0]) begin
    if (active == 2'b11) begin
      if (rx_map[0] != tx_map[1] || rx_map[1] != tx_map[0]) begin
        $error("lane maps differ: rx0 %0h tx1 %0h rx1 %0h tx0 %0h", rx_map[0], tx_map[1],
               rx_map[1], tx_map[0]);
      end
      if (credit_init[0] != credit_init[1]) begin
        $error("credits differ between the dies");
      end
      if (rx_place[0] != tx_place[1] || rx_place[1] != tx_place[0]) begin
        $error("placements differ: rx0 %s tx1 %s rx1 %s tx0 %s", rx_place[0].name(),
               tx_place[1].name(), rx_place[1].name(), tx_place[0].name());
      end
    end
  end

  // drift tracking from the end of clock calibration
  int track_errors[2];
  for (genvar die = 0; die < 2; die++) begin : g_track
    localparam int unsigned M = DIE_MODULES[die];
    always @(posedge link_clk[die]) begin
      if (link_rst_n[die] && track_enable[die][M-1:0] != ~cal_fail[die][M-1:0]
          && state[die] inside {TS_EYE, TS_DESKEW, TS_REPAIR, TS_AGREE, TS_LL_INIT, TS_MARKER,
          TS_ACTIVE}) begin
        if (track_errors[die] < 4)
          $error("die %0d: drift tracker off in %s", die, state[die].name());
        track_errors[die]++;
      end
    end
  end

  // depth fields of each capabilities message, and the credits loaded from the partner's
  localparam int unsigned RXB_DEPTHS[NUM_CH] = '{
      RXB_DEPTH_AW,
      RXB_DEPTH_W,
      RXB_DEPTH_B,
      RXB_DEPTH_AR,
      RXB_DEPTH_R,
      RXB_DEPTH_S
  };

  function automatic int unsigned depth_field(input int unsigned depth);
    return depth / 4 - 1;
  endfunction

  function automatic int unsigned field_credit(input int unsigned field);
    int unsigned credit;
    credit = 4 * (field + 1);
    return (credit >= (1 << CREDIT_W)) ? (1 << CREDIT_W) - 1 : credit;
  endfunction

  int depth_errors;
  int caps_checked[2];
  int loads_checked[2];
  for (genvar die = 0; die < 2; die++) begin : g_depth
    always @(posedge link_clk[die]) begin
      if (link_rst_n[die] && msg_tx_valid[die] && msg_tx_ready[die]
          && msg_tx[die].code == SBM_CAPS) begin
        caps_checked[die]++;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (tx_payload[die].caps.depth[ch] != depth_field(RXB_DEPTHS[ch])) begin
            if (depth_errors < 8)
              $error("die %0d announces depth field %0d on channel %0d for %0d entries", die,
                     tx_payload[die].caps.depth[ch], ch, RXB_DEPTHS[ch]);
            depth_errors++;
          end
        end
      end
      if (link_rst_n[die] && credit_load[die]) begin
        loads_checked[die]++;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          int unsigned expect_credit;
          expect_credit = field_credit(depth_field(RXB_DEPTHS[ch]));
          if (credit_init[die][ch] != CREDIT_W'(expect_credit)) begin
            if (depth_errors < 8)
              $error("die %0d loads %0d credits on channel %0d, expected %0d", die,
                     credit_init[die][ch], ch, expect_credit);
            depth_errors++;
          end
        end
      end
    end
  end

  final begin
    if (caps_checked[0] == 0 || caps_checked[1] == 0)
      $error("depth fields not checked: %0d and %0d capabilities", caps_checked[0],
             caps_checked[1]);
    $display("tb_train_seq: depth fields of %0d/%0d capabilities, %0d/%0d credit loads checked",
             caps_checked[0], caps_checked[1], loads_checked[0], loads_checked[1]);
  end

  // every capabilities message between TS_FAILED and the next TS_ACTIVE says fresh
  logic [1:0] after_failed;
  int fresh_caps[2];
  for (genvar die = 0; die < 2; die++) begin : g_fresh
    always @(posedge link_clk[die]) begin
      if (!link_rst_n[die]) begin
        after_failed[die] <= 1'b0;
      end else begin
        if (failed[die]) after_failed[die] <= 1'b1;
        else if (active[die]) after_failed[die] <= 1'b0;
        if (after_failed[die] && !failed[die] && msg_tx_valid[die] && msg_tx_ready[die]
            && msg_tx[die].code == SBM_CAPS) begin
          if (tx_payload[die].caps.fresh) begin
            fresh_caps[die]++;
          end else begin
            $error("die %0d: capabilities after TS_FAILED do not say fresh", die);
          end
        end
      end
    end
  end

  // Each restart opens a new sideband session and brings new capabilities with
  // another rate. The partner is reset as soon as its capabilities reach die 0,
  // before the exchange can finish.
  int partner_restarts;
  int train_cycles;
  int fail_cycles[$];
  fail_payload_t fail_sent[$];
  bit storm_stop;
  logic failed_seen;

  task automatic restart_partner();
    @(posedge link_clk[0] iff (storm_stop || (msg_rx_valid[0] && msg_rx[0].code == SBM_CAPS)));
    if (storm_stop) return;
    @(posedge sb_clk[1]);
    sb_rst_n[1] = 1'b0;
    link_rst_n[1] = 1'b0;
    cfg_pending[1].rate = (cfg_pending[1].rate == RATE_12G8) ? RATE_8G53 : RATE_12G8;
    repeat (20) @(posedge sb_clk[1]);
    sb_rst_n[1]   = 1'b1;
    link_rst_n[1] = 1'b1;
    partner_restarts++;
  endtask

  // Die 0 from the start of its training, with every SBM_FAIL it sends. This runs
  // only in the tests that need it, so that the other tests keep their random draws.
  task automatic watch_die0();
    logic fail_valid;
    train_cycles = 0;
    failed_seen  = 1'b0;
    fail_valid   = 1'b0;
    forever begin
      @(posedge link_clk[0]);
      if (state[0] != TS_RESET) begin
        if (!failed[0] && !active[0]) train_cycles++;
        if (failed[0]) failed_seen = 1'b1;
        if (msg_tx_valid[0] && msg_tx[0].code == SBM_FAIL && !fail_valid) begin
          fail_cycles.push_back(train_cycles);
          fail_sent.push_back(tx_payload[0].fail);
        end
        fail_valid = msg_tx_valid[0] && msg_tx[0].code == SBM_FAIL;
      end
    end
  endtask

  task automatic wait_active(input string what, input int limit_cycles);
    int cycles;
    cycles = 0;
    while (active != 2'b11 || (state[0] != TS_ACTIVE || state[1] != TS_ACTIVE)) begin
      @(posedge link_clk[0]);
      cycles++;
      if (cycles > limit_cycles)
        $fatal(
            1,
            "%s: not active after %0d cycles, states %s %s",
            what,
            cycles,
            state[0].name(),
            state[1].name()
        );
    end
    repeat (200) @(posedge link_clk[0]);
    if (active != 2'b11) $fatal(1, "%s: active did not hold", what);
    $display("%s: active after %0d cycles, linkup %0d %0d, rx maps %0h %0h", what, cycles,
             linkup_cycles[0], linkup_cycles[1], rx_map[0], rx_map[1]);
  endtask

  initial begin
    #30ms;
    $fatal(1, "watchdog");
  end

  // epoch of each die's last SBM_CAPS, and the SBM_FAIL each die sends
  logic [1:0][TRAIN_EPOCH_W-1:0] caps_epoch_sent;
  int fails_sent[2];

  for (genvar die = 0; die < 2; die++) begin : g_sent
    always @(posedge link_clk[die]) begin
      if (link_rst_n[die] && msg_tx_valid[die] && seq_tx_ready[die]) begin
        if (msg_tx[die].code == SBM_CAPS) caps_epoch_sent[die] <= tx_payload[die].caps.epoch;
        if (msg_tx[die].code == SBM_FAIL) fails_sent[die]++;
      end
    end
  end

  // Die 0's link domain is reset while die 1 is in each state from TS_PHY_RATE to TS_MARKER
  // of their first training. Die 1 must take die 0's next SBM_CAPS as a restart at once, and
  // both must train again, with a link reset each, within one step timeout and without
  // SBM_FAIL. With same_epoch die 0's epoch restarts too, so that its new attempt carries
  // the epoch of the abandoned one.
  task automatic link_reset_restart_test();
    train_state_e targets[8] = '{
        TS_PHY_RATE,
        TS_CLK_CAL,
        TS_EYE,
        TS_DESKEW,
        TS_REPAIR,
        TS_AGREE,
        TS_LL_INIT,
        TS_MARKER
    };
    bit same_epoch;
    int step_cycles;
    int cycles;
    int worst;
    logic [TRAIN_EPOCH_W-1:0] abandoned;
    logic [TRAIN_EPOCH_W-1:0] fresh_epoch;
    train_state_e taken_in;
    int resets_before[2];
    int fails_before[2];
    bit taken[train_state_e];

    same_epoch = $test$plusargs("same_epoch");
    step_cycles = 64 * cfg_pending[0].step_timeout;
    worst = 0;
    foreach (targets[round]) begin
      // Both dies start from reset, so that both are in their first training. With same_epoch
      // die 0 must be on epoch 1, which a new sideband session during its capabilities
      // exchange can move on.
      for (int tries = 0; tries < 10; tries++) begin
        attempts_fail = 0;
        sb_rst_n = '0;
        link_rst_n = '0;
        repeat (20) @(posedge sb_clk[0]);
        sb_rst_n   = '1;
        link_rst_n = '1;
        // TS_LL_INIT passes in a clock unless its SBM_STEP 5 has to wait, so that round
        // holds die 1's last echo
        echo_hold = (targets[round] == TS_LL_INIT);
        @(posedge link_clk[1] iff state[1] == targets[round]);
        if (!same_epoch || caps_epoch_sent[0] == TRAIN_EPOCH_W'(1)) break;
      end

      // Die 1 is held until the capabilities reach it: its units and messages wait, and it
      // may already have a message waiting.
      unit_hold[1] <= 1'b1;
      repeat ($urandom_range(0, 40)) @(posedge link_clk[1]);

      // die 0's link domain alone, for 20 sideband clocks
      abandoned = caps_epoch_sent[0];
      resets_before = link_resets;
      fails_before = fails_sent;
      attempts_fail = 1;
      @(posedge sb_clk[0]);
      link_rst_n[0] = 1'b0;
      epoch_clear[0] = same_epoch;
      repeat (20) @(posedge sb_clk[0]);
      link_rst_n[0] = 1'b1;
      epoch_clear[0] = 1'b0;

      // the first SBM_CAPS of die 0 after the reset
      @(posedge link_clk[0] iff msg_tx_valid[0] && seq_tx_ready[0] && msg_tx[0].code == SBM_CAPS);
      fresh_epoch = tx_payload[0].caps.epoch;
      if (!same_epoch && fresh_epoch == abandoned)
        $error("round %0d: die 0 restarts with the epoch %0d of its abandoned attempt", round,
               abandoned);
      if (same_epoch && fresh_epoch != abandoned)
        $error("round %0d: die 0 restarts with epoch %0d, not its abandoned %0d", round,
               fresh_epoch, abandoned);

      // die 1 restarts on it at once
      @(posedge link_clk[1] iff msg_rx_valid[1] && msg_rx_ready[1] && msg_rx[1].code == SBM_CAPS);
      taken_in = state[1];
      taken[taken_in] = 1'b1;
      unit_hold[1] <= 1'b0;
      echo_hold <= 1'b0;
      if (!(taken_in inside {TS_PHY_RATE, TS_CLK_CAL, TS_EYE, TS_DESKEW, TS_REPAIR, TS_AGREE,
                             TS_LL_INIT, TS_MARKER}))
        $error("round %0d: die 1 gets the new capabilities in %s", round, taken_in.name());
      repeat (2) @(posedge link_clk[1]);
      if (!(state[1] inside {TS_SB_UP, TS_CAPS}))
        $error("round %0d: die 1 ignores the new capabilities in %s, now %s", round,
               taken_in.name(), state[1].name());

      // The deskew check comes back with die 1's next correlation, so that no message of
      // the abandoned attempt can start it while die 0 sends no deskew pattern.
      fork
        begin
          @(posedge link_clk[1] iff dsk_start[1]);
          attempts_fail = 0;
        end
      join_none

      // link-up of both, counted from the end of die 0's reset
      cycles = 0;
      while (active != 2'b11) begin
        @(posedge link_clk[0]);
        cycles++;
        if (cycles > 4 * step_cycles)
          $fatal(1, "round %0d: not active after %0d cycles, states %s %s", round, cycles,
                 state[0].name(), state[1].name());
      end
      disable fork;
      attempts_fail = 0;
      $display("round %0d: die 1 in %s, epochs %0d then %0d, both active %0d cycles after the reset",
               round, taken_in.name(), abandoned, fresh_epoch, cycles);
      if (cycles > worst) worst = cycles;
      if (cycles >= step_cycles)
        $error("round %0d: link-up %0d cycles after the reset, a step timeout is %0d", round,
               cycles, step_cycles);
      if (fails_sent[0] != fails_before[0] || fails_sent[1] != fails_before[1])
        $error("round %0d: SBM_FAIL sent %0d and %0d times", round,
               fails_sent[0] - fails_before[0], fails_sent[1] - fails_before[1]);
      if (link_resets[0] == resets_before[0] || link_resets[1] == resets_before[1])
        $error("round %0d: a die kept its link layer", round);
    end
    foreach (targets[round]) begin
      if (!taken.exists(targets[round])) $error("no round took the capabilities in %s",
                                                 targets[round].name());
    end
    if (deskew_errors != 0) $error("deskew pattern errors %0d", deskew_errors);
    if (barrier_errors != 0) $error("barriers passed early %0d", barrier_errors);
    $display("tb_train_seq: PASS link-domain reset in every training state, %s, worst link-up %0d cycles, frame drops %0d",
             same_epoch ? "same epoch" : "epoch kept", worst, drops);
  endtask

  // Die 1's link domain is reset while die 0 is in TS_EYE, so that die 0 takes die 1's next
  // SBM_CAPS as a restart of the partner. With ATTEMPTS of 1 this is die 0's last attempt, and
  // both must train again without SBM_FAIL or TS_FAILED. With ATTEMPTS of 2 die 0's receiver
  // has no clean half, so its own first attempt fails before the restart, the restart keeps
  // that count, and the next failure of its own is the final one.
  task automatic partner_restart_count_test(input int attempts);
    int cycles;
    int fails_before;
    train_state_e taken_in;

    fork
      watch_die0();
    join_none
    attempts_fail = 1;
    cfg_pending[0].attempts = 4'(attempts);
    cfg_pending[1].attempts = 4'd8;
    if (attempts > 1) begin
      for (int m = 0; m < DIE_MODULES[0]; m++) sweep_fail_plan[0][m] = (68'h7 << 1) | (68'h7 << 33);
    end
    sb_rst_n = '0;
    link_rst_n = '0;
    repeat (20) @(posedge sb_clk[0]);
    sb_rst_n   = '1;
    link_rst_n = '1;

    // die 0's own failures before the restart
    if (attempts > 1) begin
      for (cycles = 0; fail_sent.size() < attempts - 1; cycles++) begin
        @(posedge link_clk[0]);
        if (cycles > 200000) $fatal(1, "die 0 sent no SBM_FAIL, state %s", state[0].name());
      end
      foreach (fail_sent[i]) begin
        if (fail_sent[i].last || fail_sent[i].reason != FAIL_LANE_MAP)
          $error("die 0 attempt %0d failed with reason %0d, last %0d, expected a lane map failure",
                 i, fail_sent[i].reason, fail_sent[i].last);
      end
    end

    // die 1's link domain alone, for 20 sideband clocks, once die 0 sweeps
    @(posedge link_clk[0] iff state[0] == TS_EYE);
    fails_before = fail_sent.size();
    @(posedge sb_clk[1]);
    link_rst_n[1] = 1'b0;
    repeat (20) @(posedge sb_clk[1]);
    link_rst_n[1] = 1'b1;

    // die 0 restarts on die 1's next SBM_CAPS
    @(posedge link_clk[0] iff msg_rx_valid[0] && msg_rx_ready[0] && msg_rx[0].code == SBM_CAPS);
    taken_in = state[0];
    if (!(taken_in inside {TS_PHY_RATE, TS_CLK_CAL, TS_EYE, TS_DESKEW, TS_REPAIR, TS_AGREE,
                           TS_LL_INIT, TS_MARKER}))
      $error("die 0 gets the partner's new capabilities in %s", taken_in.name());
    repeat (2) @(posedge link_clk[0]);
    if (!(state[0] inside {TS_SB_UP, TS_CAPS}))
      $error("die 0 in %s after a partner restart in %s, expected TS_SB_UP or TS_CAPS",
             state[0].name(), taken_in.name());
    repeat (200) @(posedge link_clk[0]);
    if (failed_seen) $error("die 0 entered TS_FAILED on a partner restart with %0d attempts", attempts);
    if (fail_sent.size() != fails_before)
      $error("die 0 sent %0d SBM_FAIL on a partner restart", fail_sent.size() - fails_before);

    if (attempts == 1) begin
      wait_active("partner restart on the last attempt", 300000);
      attempts_fail = 0;
      if (failed_seen) $error("die 0 passed TS_FAILED");
      if (fail_sent.size() != 0) $error("die 0 sent %0d SBM_FAIL", fail_sent.size());
    end else begin
      // the next failure of die 0's own uses its last attempt
      for (cycles = 0; !failed[0]; cycles++) begin
        @(posedge link_clk[0]);
        if (cycles > 200000)
          $fatal(1, "die 0 not in TS_FAILED after the partner restart, state %s", state[0].name());
      end
      // the final SBM_FAIL goes out a few clocks after TS_FAILED is entered
      repeat (20) @(posedge link_clk[0]);
      if (fail_sent.size() != fails_before + 1 || !fail_sent[fail_sent.size()-1].last)
        $error("die 0 sent %0d SBM_FAIL after the partner restart, expected one final",
               fail_sent.size() - fails_before);
      for (int i = 0; i < fail_sent.size() - 1; i++) begin
        if (fail_sent[i].last) $error("die 0 SBM_FAIL %0d is final before its last attempt", i);
      end

      // a software request brings both out of TS_FAILED
      sweep_fail_plan = '0;
      repeat (2000) @(posedge link_clk[0]);
      attempts_fail = 0;
      @(posedge link_clk[0]);
      sw_retrain[0] = 1'b1;
      @(posedge link_clk[0]);
      sw_retrain[0] = 1'b0;
      wait_active("after the final failure", 300000);
    end
    if (deskew_errors != 0) $error("deskew pattern errors %0d", deskew_errors);
    if (barrier_errors != 0) $error("barriers passed early %0d", barrier_errors);
    $display("tb_train_seq: PASS partner restart in %s with ATTEMPTS %0d, SBM_FAIL sent %0d, frame drops %0d",
             taken_in.name(), attempts, fail_sent.size(), drops);
  endtask

  `include "tb_train_seq_bond.svh"
  `include "tb_train_seq_crypto.svh"

  initial begin
    int resets_before[2];
    int retrains_before[2];
    lane_map_t expect_map;
    int restart_count;

    void'($value$plusargs("ref_period=%d", ref_period));
    void'($value$plusargs("ref_phase=%d", ref_phase));
    drop_pct = 3;
    drops = 0;
    deskew_errors = 0;
    attempts_fail = 0;
    parity_errors = 0;
    barrier_errors = 0;
    exclude_errors = 0;
    cut_now = '0;
    epoch_clear = '0;
    unit_hold = '0;
    echo_hold = 1'b0;
    fails_sent = '{0, 0};
    cut_armed = '0;
    cut_code = '0;
    cuts = '{0, 0};
    code_frames = '{0, 0};
    cal_fail_plan = '0;
    drift_retrain = '0;
    tamper_left = '{0, 0};
    echo_flip_left = '{0, 0};
    tamper_map0 = '0;
    tamper_place = '{PLACE_SPLIT, PLACE_SPLIT};
    for (int die = 0; die < 2; die++) begin
      for (int stack = 0; stack < MAX_MODULES; stack++) marker_flight[die][stack] = 12;
    end
    link_resets = '{0, 0};
    track_errors = '{0, 0};
    fresh_caps = '{0, 0};
    retrains = '{0, 0};
    hold_armed = 1'b0;
    hold_release = 1'b0;
    fab_reset = '0;
    drop_now = '0;
    sw_retrain = '0;
    retry_retrain = '0;
    sweep_fail_plan = '0;
    corr_fail_plan = '0;
    for (int die = 0; die < 2; die++) begin
      cfg_pending[die] = LINK_CFG_DEFAULT;
      crypt_cfg_pending[die] = CRYPT_CFG_DEFAULT;
      crypt_match_pending[die] = CRYPT_MATCH_DEFAULT;
    end
    tx_ctr = '0;
    tx_set = '0;
    tx_key_valid = '0;
    rx_key_valid = '0;
    next_seq = '0;
    integrity = '0;
    integrity_stream = '0;
    cfg_pending[1].rate = RATE_12G8;
    sb_rst_n = '0;
    link_rst_n = '0;
    repeat (20) @(posedge sb_clk[0]);
    sb_rst_n   = '1;
    link_rst_n = '1;

    if ($test$plusargs("link_reset_restart")) begin
      link_reset_restart_test();
      $finish;
    end

    if ($value$plusargs("restart_attempts=%d", restart_count)) begin
      partner_restart_count_test(restart_count);
      $finish;
    end

    // the crypto build runs its own tests
    if ($test$plusargs("crypto")) begin
      crypto_test();
      $finish;
    end

    // Bonded builds run their own tests. Verilator goes on past $finish to the next delay, so
    // the crypto tests are kept out here too.
    if (MAX_MODULES > 1 && !$test$plusargs("crypto")) begin
      bond_test();
      $finish;
    end

    // x32 from the start, with the first reference pulse after the deskew step would begin
    if ($test$plusargs("late_pulse")) begin
      for (int die = 0; die < 2; die++) cfg_pending[die].force_x32 = 1'b1;
      sb_rst_n   = '0;
      link_rst_n = '0;
      repeat (20) @(posedge sb_clk[0]);
      sb_rst_n   = '1;
      link_rst_n = '1;
      wait_active("late pulse", 100000);
      if (rx_map[0][0].width == WIDTH_X64 || rx_map[1][0].width == WIDTH_X64) $error("not x32");
      if (parity_errors != 0) $error("multiframe parity errors %0d", parity_errors);
      if (sweep_before_pulse == '0) $error("the first pulse came before the eye sweep ended");
      $display("tb_train_seq: PASS late pulse at x32, frame drops %0d", drops);
      $finish;
    end

    // software retrain of die 0 in TS_ACTIVE while its SBM_STEP 5 still waits for the handshake
    if (hold_mode) begin
      int cycles;
      wait_active("start", 200000);
      @(posedge link_clk[1]);
      hold_armed = 1'b1;
      sw_retrain[1] = 1'b1;
      @(posedge link_clk[1]);
      sw_retrain[1] = 1'b0;
      wait (active != 2'b11);
      wait_active("held step message", 200000);
      if (!hold_r || !msg_tx_valid[0]) $fatal(1, "die 0 active with no message waiting");
      retrains_before = retrains;
      @(posedge link_clk[0]);
      sw_retrain[0] = 1'b1;
      @(posedge link_clk[0]);
      sw_retrain[0] = 1'b0;
      repeat (100) @(posedge link_clk[0]);
      if (!active[0]) $error("die 0 left TS_ACTIVE before its message was taken");
      hold_release = 1'b1;
      for (cycles = 0; active[0] && cycles < 5000; cycles++) @(posedge link_clk[0]);
      if (active[0]) $fatal(1, "software retrain made while a message waited was lost");
      wait_active("retrain after the held message", 200000);
      if (retrains[0] != retrains_before[0] + 1 || retrains[1] != retrains_before[1] + 1)
        $error("retrains counted %0d and %0d, expected one each", retrains[0] - retrains_before[0],
               retrains[1] - retrains_before[1]);
      $display("tb_train_seq: PASS software retrain held behind a waiting message, frame drops %0d",
               drops);
      $finish;
    end

    // the eye sweep of die 0 ends while its step message is held
    if (stall_mode) begin
      wait_active("stalled message", 100000);
      if (stalled_done == 0) $error("no eye sweep ended during the stall");
      $display("tb_train_seq: PASS done pulse during a stalled message, frame drops %0d", drops);
      $finish;
    end

    // A partner that never lets the capabilities exchange finish holds die 0 in
    // TS_SB_UP and TS_CAPS. Each attempt must time out there after one step timeout
    // and die 0 must fail after ATTEMPTS of them.
    if ($test$plusargs("caps_storm")) begin
      int step_cycles;
      int attempts;
      int failed_cycles;
      fork
        watch_die0();
      join_none
      attempts_fail = 1;
      partner_restarts = 0;
      storm_stop = 0;
      step_cycles = 64 * cfg_pending[0].step_timeout + 1;
      attempts = (cfg_pending[0].attempts == 0) ? 1 : cfg_pending[0].attempts;
      fork
        while (!storm_stop) restart_partner();
        begin
          wait (failed[0]);
          storm_stop = 1;
          failed_cycles = train_cycles;
        end
      join
      repeat (10) @(posedge link_clk[0]);
      $display("caps storm: die 0 failed after %0d cycles, bound %0d, partner restarts %0d",
               failed_cycles, attempts * step_cycles, partner_restarts);
      if (failed_cycles > attempts * step_cycles)
        $error("TS_FAILED after %0d cycles, bound %0d", failed_cycles, attempts * step_cycles);
      if (partner_restarts < 2 * attempts)
        $error("only %0d partner restarts, too few to hold an attempt", partner_restarts);

      // a timeout SBM_FAIL ends each attempt but the last, then the final SBM_FAIL follows
      if (fail_sent.size() != attempts) begin
        $error("%0d SBM_FAIL sent, expected %0d", fail_sent.size(), attempts);
      end else begin
        // the first length also holds the two clocks from the timeout to the message
        for (int attempt = 0; attempt < attempts; attempt++) begin
          int length;
          length = fail_cycles[attempt] - ((attempt == 0) ? 2 : fail_cycles[attempt-1]);
          $display("attempt %0d: %0d cycles, reason %0d, last %0d", attempt, length,
                   fail_sent[attempt].reason, fail_sent[attempt].last);
          if (length > step_cycles + 1) $error("attempt %0d lasted %0d cycles", attempt, length);
          if (attempt < attempts - 1 && (fail_sent[attempt].reason != FAIL_TIMEOUT
                                         || fail_sent[attempt].last))
            $error("attempt %0d did not fail as a timeout", attempt);
        end
        if (!fail_sent[attempts-1].last) $error("no final SBM_FAIL on entering TS_FAILED");
      end
      if (!ll_ctrl[0].link_reset || !ll_ctrl[0].failed) $error("link layer not reset in TS_FAILED");

      // a partner left alone again brings die 0 out of TS_FAILED
      attempts_fail = 0;
      wait_active("after the storm", 300000);
      $display("tb_train_seq: PASS capabilities storm, frame drops %0d", drops);
      $finish;
    end

    // a partner that restarts a few times and then settles must train without a failure
    if ($value$plusargs("partner_restarts=%d", restart_count)) begin
      fork
        watch_die0();
      join_none
      partner_restarts = 0;
      repeat (restart_count) restart_partner();
      wait_active("settled partner", 300000);
      if (failed_seen) $error("die 0 passed TS_FAILED");
      if (fail_sent.size() != 0) $error("die 0 sent %0d SBM_FAIL", fail_sent.size());
      $display("tb_train_seq: PASS partner restarts, frame drops %0d", drops);
      $finish;
    end

    // first training, die 1 asks for a lower rate
    wait_active("start", 200000);
    if (rate[0] != RATE_12G8 || rate[1] != RATE_12G8) $error("rate not the lower of the two");
    if (link_resets[0] == 0 || link_resets[1] == 0) $error("fresh link without link reset");

    // a new rate alone changes nothing until software asks for a retrain
    cfg_pending[0].rate = RATE_8G53;
    for (int cycle = 0; cycle < 5000; cycle++) begin
      @(posedge link_clk[0]);
      if (active != 2'b11) $fatal(1, "a rate write alone started a retrain");
    end
    if (rate[0] != RATE_12G8) $error("rate changed without a retrain");

    // three failed lanes on die 0's receiver are repaired at x64, at the new rate
    sweep_fail_plan[0] = 68'h1 << 5;
    corr_fail_plan[0] = (68'h1 << 40) | (68'h1 << 66);
    resets_before = link_resets;
    @(posedge link_clk[0]);
    sw_retrain[0] = 1'b1;
    @(posedge link_clk[0]);
    sw_retrain[0] = 1'b0;
    wait_active("repair", 200000);
    expect_map = '{width: WIDTH_X64, failed: (68'h1 << 5) | (68'h1 << 40) | (68'h1 << 66)};
    if (rx_map[0] != expect_map) $error("die 0 map %0h, expected %0h", rx_map[0], expect_map);
    if (link_resets[0] != resets_before[0] || link_resets[1] != resets_before[1]) begin
      $error("retrain reset the link layer");
    end
    if (rate[0] != RATE_8G53 || rate[1] != RATE_8G53) $error("rate not changed by the retrain");

    // six failures with a clean lower half go to x32 low, retrain from the partner side
    sweep_fail_plan[1] = (68'h3f << 33);
    @(posedge link_clk[1]);
    retry_retrain[1] = 1'b1;
    @(posedge link_clk[1]);
    retry_retrain[1] = 1'b0;
    wait_active("x32", 200000);
    if (rx_map[1][0].width != WIDTH_X32_LO)
      $error("die 1 width %s, expected x32 low", rx_map[1][0].width.name());

    // full reset of die 1 while active: both discard the link layer
    sweep_fail_plan = '0;
    corr_fail_plan  = '0;
    resets_before   = link_resets;
    retrains_before = retrains;
    @(posedge sb_clk[1]);
    sb_rst_n[1]   = 1'b0;
    link_rst_n[1] = 1'b0;
    repeat (10) @(posedge sb_clk[1]);
    sb_rst_n[1]   = 1'b1;
    link_rst_n[1] = 1'b1;
    repeat (100) @(posedge link_clk[0]);
    if (active[0]) begin
      wait (!active[0]);
    end
    wait_active("partner reset", 300000);
    if (link_resets[0] == resets_before[0])
      $error("die 0 kept its link layer after the partner reset");
    if (retrains != retrains_before) $error("partner reset counted as a retrain");

    // sideband-only reset of die 0 leaves the link active, with its mirror back at the defaults
    @(posedge sb_clk[0]);
    sb_rst_n[0] = 1'b0;
    cfg_pending[0] = LINK_CFG_DEFAULT;
    repeat (10) @(posedge sb_clk[0]);
    sb_rst_n[0] = 1'b1;
    for (int cycle = 0; cycle < 30000; cycle++) begin
      @(posedge link_clk[0]);
      if (active != 2'b11) $error("sideband-only reset took the link down");
    end
    if (!link_up[0] || !link_up[1]) $error("sideband did not come back");
    if (rate[0] != RATE_8G53) $error("sideband-only reset changed the active rate");

    // fabric reset of die 0 while active: both dies reset the link layer and train again
    resets_before   = link_resets;
    retrains_before = retrains;
    @(posedge link_clk[0]);
    fab_reset[0] = 1'b1;
    @(posedge link_clk[0]);
    fab_reset[0] = 1'b0;
    wait (!active[0]);
    wait_active("fabric reset", 300000);
    if (link_resets[0] == resets_before[0] || link_resets[1] == resets_before[1])
      $error("fabric reset while active kept a link layer");
    if (retrains[0] != retrains_before[0]) $error("fabric reset counted as a retrain");
    if (fab_down[0]) $error("fabric reset not cleared by a link reset");

    // fabric reset of die 0 after its flits started in a retrain
    resets_before = link_resets;
    @(posedge link_clk[0]);
    sw_retrain[1] = 1'b1;
    @(posedge link_clk[0]);
    sw_retrain[1] = 1'b0;
    wait (state[0] == TS_MARKER);
    @(posedge link_clk[0]);
    fab_reset[0] = 1'b1;
    @(posedge link_clk[0]);
    fab_reset[0] = 1'b0;
    wait_active("fabric reset in training", 300000);
    if (link_resets[0] == resets_before[0] || link_resets[1] == resets_before[1])
      $error("fabric reset in training kept a link layer");

    // attempts that all fail end in TS_FAILED, and training after it starts fresh.
    // The deskew check is off here because the partner may still be correlating when
    // an attempt is abandoned.
    attempts_fail = 1;
    for (int die = 0; die < 2; die++) cfg_pending[die].attempts = 4'd2;
    sweep_fail_plan[0] = (68'h7 << 1) | (68'h7 << 33);
    @(posedge link_clk[0]);
    sw_retrain[0] = 1'b1;
    @(posedge link_clk[0]);
    sw_retrain[0] = 1'b0;
    for (int cycle = 0; failed != 2'b11; cycle++) begin
      @(posedge link_clk[0]);
      if (cycle > 300000)
        $fatal(1, "TS_FAILED not reached: states %s %s", state[0].name(), state[1].name());
    end
    sweep_fail_plan = '0;
    resets_before = link_resets;
    fresh_caps = '{0, 0};
    repeat (2000) @(posedge link_clk[0]);
    attempts_fail = 0;
    if (failed != 2'b11) $error("TS_FAILED left without a request");
    @(posedge link_clk[0]);
    sw_retrain[0] = 1'b1;
    @(posedge link_clk[0]);
    sw_retrain[0] = 1'b0;
    wait_active("after failure", 300000);
    if (link_resets[0] == resets_before[0] || link_resets[1] == resets_before[1])
      $error("training after TS_FAILED kept a link layer");
    if (fresh_caps[0] == 0 || fresh_caps[1] == 0)
      $error("capabilities after TS_FAILED fresh %0d and %0d times", fresh_caps[0], fresh_caps[1]);

    if (deskew_errors != 0) $error("deskew pattern errors %0d", deskew_errors);
    if (track_errors[0] != 0 || track_errors[1] != 0)
      $error(
          "drift tracker off after calibration %0d/%0d cycles", track_errors[0], track_errors[1]
      );
    if (parity_errors != 0) $error("deskew starts at odd multiframe counts %0d", parity_errors);
    if (barrier_errors != 0) $error("barriers passed early %0d", barrier_errors);
    if (exclude_errors != 0) $error("deskew exclusions wrong %0d", exclude_errors);
    $display("tb_train_seq: PASS link resets %0d/%0d, frame drops %0d", link_resets[0],
             link_resets[1], drops);
    $finish;
  end

endmodule
