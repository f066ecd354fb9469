module rd2d_regs_link
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned CRYPTO  = 0
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_cfg_valid,
    input  link_cfg_t                                               i_cfg,
    input  logic                                                    i_cfg_first,
    input  logic                                                    i_retrain_toggle,
    input  logic                                                    i_clear_toggle,
    output link_cfg_t                                               o_cfg_pending,
    output logic                                                    o_cfg_seen,
    output logic                                                    o_sw_retrain,
    // read in the crypto build only, where the epoch count of the status is kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input  crypt_cfg_t                                              i_crypt_cfg,
    input  crypt_match_t                                            i_crypt_match,
    input  stream_mask_t                                            i_switch_toggle,
    input  crypt_status_t                                           i_crypt_status,
    input  crypt_event_t                                            i_crypt_event,
    /* verilator lint_on UNUSEDSIGNAL */
    output crypt_cfg_t                                              o_crypt_cfg,
    output crypt_match_t                                            o_crypt_match,
    output stream_mask_t                                            o_crypt_switch_req,
    input  train_state_e                                            i_state,
    input  logic                                                    i_active,
    input  logic                                                    i_failed,
    input  rate_e                                                   i_rate,
    input  lane_map_t     [                MODULES-1:0]             i_tx_map,
    input  lane_map_t     [                MODULES-1:0]             i_rx_map,
    // read in the bonded build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  place_e                                                  i_tx_place,
    input  place_e                                                  i_rx_place,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [                   MF_W-1:0]             i_latency,
    input  logic                                                    i_offset_small,
    input  lane_stat_t    [                MODULES-1:0][ LANES-1:0] i_lane_stat,
    input  logic          [                MODULES-1:0]             i_ev_crc,
    input  logic          [                MODULES-1:0]             i_ev_replay,
    input  logic          [                MODULES-1:0]             i_ev_timer,
    input  logic          [                MODULES-1:0]             i_ev_late,
    // read in the bonded build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [                MODULES-1:0][HELD_W-1:0] i_ev_held,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                    i_ev_retrain,
    input  logic          [                       31:0]             i_linkup_cycles,
    input  logic          [                       31:0]             i_cnt_stream_drop,
    output logic                                                    o_status_valid,
    input  logic                                                    i_status_ready,
    output link_status_t                                            o_status,
    output bond_status_t                                            o_bond,
    output logic          [                  IRQ_W-1:0]             o_events,
    output crypt_status_t                                           o_crypt,
    output logic          [                       31:0]             o_cnt_integrity,
    output logic          [IRQ_CRYPT_W-1:IRQ_INTEGRITY]             o_crypt_events
);

  localparam logic [31:0] CNT_MAX = '1;

  logic ref_seen_r;
  logic cfg_seen_r;
  logic retrain_toggle_seen_r;
  logic clear_toggle_seen_r;
  logic cnt_clear;
  logic [MODULES-1:0] ev_crc_r;
  logic [MODULES-1:0] ev_replay_r;
  logic [MODULES-1:0] ev_timer_r;
  logic [MODULES-1:0] ev_late_r;
  logic ev_retrain_r;
  logic [MODULES-1:0][31:0] cnt_crc_r;
  logic [MODULES-1:0][31:0] cnt_replay_r;
  logic [MODULES-1:0][31:0] cnt_timer_r;
  logic [MODULES-1:0][31:0] cnt_late_r;
  logic [31:0] cnt_retrain_r;
  logic active_q_r;
  logic failed_q_r;
  logic offset_small_q_r;
  logic [IRQ_W-1:0] events_now;
  logic [IRQ_W-1:0] events_pending_r;
  logic status_offer_r;
  logic [31:0] cnt_integrity_r;
  logic [31:0] cnt_epoch_r;

  // The first mirror after either reset only sets the reference toggles. It may have been
  // launched before the link-domain reset and held there, so the settings are taken from the
  // second one, which was launched after the reset and carries every write made during it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_seen_r            <= 1'b0;
      cfg_seen_r            <= 1'b0;
      retrain_toggle_seen_r <= 1'b0;
      clear_toggle_seen_r   <= 1'b0;
    end else if (i_cfg_valid) begin
      ref_seen_r            <= 1'b1;
      cfg_seen_r            <= ref_seen_r;
      retrain_toggle_seen_r <= i_retrain_toggle;
      clear_toggle_seen_r   <= i_clear_toggle;
    end
  end

  assign o_cfg_seen = cfg_seen_r || (i_cfg_valid && ref_seen_r);
  assign o_cfg_pending = o_cfg_seen ? i_cfg : LINK_CFG_DEFAULT;
  assign o_sw_retrain = i_cfg_valid && ref_seen_r && !i_cfg_first
      && (i_retrain_toggle != retrain_toggle_seen_r);
  assign cnt_clear = i_cfg_valid && ref_seen_r && !i_cfg_first
      && (i_clear_toggle != clear_toggle_seen_r);

  // event counters, one set per link stack
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_crc_r     <= '0;
      ev_replay_r  <= '0;
      ev_timer_r   <= '0;
      ev_late_r    <= '0;
      ev_retrain_r <= 1'b0;
    end else begin
      ev_crc_r     <= i_ev_crc;
      ev_replay_r  <= i_ev_replay;
      ev_timer_r   <= i_ev_timer;
      ev_late_r    <= i_ev_late;
      ev_retrain_r <= i_ev_retrain;
    end
  end

  function automatic logic [31:0] count_up(input logic [31:0] count, input logic event_in);
    return (event_in && count != CNT_MAX) ? count + 32'd1 : count;
  endfunction

  for (genvar stack = 0; stack < MODULES; stack++) begin : g_stack_cnt
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || cnt_clear) begin
        cnt_crc_r[stack]    <= '0;
        cnt_replay_r[stack] <= '0;
        cnt_timer_r[stack]  <= '0;
        cnt_late_r[stack]   <= '0;
      end else begin
        cnt_crc_r[stack]    <= count_up(cnt_crc_r[stack], ev_crc_r[stack]);
        cnt_replay_r[stack] <= count_up(cnt_replay_r[stack], ev_replay_r[stack]);
        cnt_timer_r[stack]  <= count_up(cnt_timer_r[stack], ev_timer_r[stack]);
        cnt_late_r[stack]   <= count_up(cnt_late_r[stack], ev_late_r[stack]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cnt_clear) begin
      cnt_retrain_r <= '0;
    end else begin
      cnt_retrain_r <= count_up(cnt_retrain_r, ev_retrain_r);
    end
  end

  // interrupt causes, held until a mirror carries them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_q_r       <= 1'b0;
      failed_q_r       <= 1'b0;
      offset_small_q_r <= 1'b0;
    end else begin
      active_q_r       <= i_active;
      failed_q_r       <= i_failed;
      offset_small_q_r <= i_offset_small;
    end
  end

  always_comb begin
    events_now                   = '0;
    events_now[IRQ_LINK_UP]      = i_active && !active_q_r;
    events_now[IRQ_LINK_DOWN]    = !i_active && active_q_r;
    events_now[IRQ_FAILED]       = i_failed && !failed_q_r;
    events_now[IRQ_OFFSET_SMALL] = i_offset_small && !offset_small_q_r;
    events_now[IRQ_CRC_ERR]      = |i_ev_crc;
  end

  assign o_events = events_pending_r | events_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_pending_r <= '0;
    end else if (status_offer_r && i_status_ready) begin
      events_pending_r <= '0;
    end else begin
      events_pending_r <= o_events;
    end
  end

  // The status word is offered only from the clock after reset, so that it holds still through a
  // reset for a sideband side that still sees the request the reset cut short. A register is used
  // rather than the reset, which would have to be buffered out to every bit of the wide word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_offer_r <= 1'b0;
    end else begin
      status_offer_r <= 1'b1;
    end
  end

  assign o_status_valid = status_offer_r;

  assign o_status = '{
          lane: i_lane_stat[0],
          cnt: '{
              linkup_cycles: i_linkup_cycles,
              stream_drop: i_cnt_stream_drop,
              retrains: cnt_retrain_r,
              late: cnt_late_r[0],
              timer_expiry: cnt_timer_r[0],
              replays: cnt_replay_r[0],
              crc_errors: cnt_crc_r[0]
          },
          tx_map: i_tx_map[0],
          rx_map: i_rx_map[0],
          latency: i_latency,
          offset_small: i_offset_small,
          rate: i_rate,
          active: i_active,
          failed: i_failed,
          state: i_state
      };

  // The placement and module 1 widths follow the link while it is active and keep their last
  // active values through training, so a read shows the link that is running or last ran.
  if (MODULES > 1) begin : g_bond
    place_e tx_place_r;
    place_e rx_place_r;
    width_e tx_width_r;
    width_e rx_width_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tx_place_r <= PLACE_SPLIT;
        rx_place_r <= PLACE_SPLIT;
        tx_width_r <= WIDTH_X64;
        rx_width_r <= WIDTH_X64;
      end else if (i_active) begin
        tx_place_r <= i_tx_place;
        rx_place_r <= i_rx_place;
        tx_width_r <= i_tx_map[1].width;
        rx_width_r <= i_rx_map[1].width;
      end
    end

    // Entries held by the merge, counted per stack as many per clock as the merge holds. The
    // increment is registered here as the other events are, and comes registered from the
    // protocol layer, so the adder sees only flops.
    logic [1:0][HELD_W-1:0] ev_held_r;
    logic [1:0][31:0] cnt_held_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ev_held_r <= '0;
      end else begin
        ev_held_r <= i_ev_held;
      end
    end

    for (genvar stack = 0; stack < 2; stack++) begin : g_held_cnt
      logic [32:0] sum;

      assign sum = {1'b0, cnt_held_r[stack]} + 33'(ev_held_r[stack]);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || cnt_clear) begin
          cnt_held_r[stack] <= '0;
        end else begin
          cnt_held_r[stack] <= sum[32] ? CNT_MAX : sum[31:0];
        end
      end

    end

    assign o_bond = '{
            lane: i_lane_stat[1],
            held0: cnt_held_r[0],
            held1: cnt_held_r[1],
            late: cnt_late_r[1],
            timer_expiry: cnt_timer_r[1],
            replays: cnt_replay_r[1],
            crc_errors: cnt_crc_r[1],
            tx_map: i_tx_map[1],
            rx_map: i_rx_map[1],
            tx_width: i_active ? i_tx_map[1].width : tx_width_r,
            rx_width: i_active ? i_rx_map[1].width : rx_width_r,
            tx_place: i_active ? i_tx_place : tx_place_r,
            rx_place: i_active ? i_rx_place : rx_place_r
        };
  end else begin : g_single
    assign o_bond = '0;
  end

  // crypto build: settings, switch requests, counters and causes
  if (CRYPTO != 0) begin : g_crypt
    stream_mask_t switch_toggle_seen_r;
    logic ev_integrity_r;
    logic ev_epoch_r;
    logic [IRQ_CRYPT_W-1:IRQ_INTEGRITY] crypt_events_now;
    logic [IRQ_CRYPT_W-1:IRQ_INTEGRITY] crypt_events_pending_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        switch_toggle_seen_r <= '0;
      end else if (i_cfg_valid) begin
        switch_toggle_seen_r <= i_switch_toggle;
      end
    end

    assign o_crypt_cfg = o_cfg_seen ? i_crypt_cfg : CRYPT_CFG_DEFAULT;
    assign o_crypt_match = o_cfg_seen ? i_crypt_match : CRYPT_MATCH_DEFAULT;
    assign o_crypt_switch_req = (i_cfg_valid && ref_seen_r && !i_cfg_first) ?
        (i_switch_toggle ^ switch_toggle_seen_r) : '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ev_integrity_r <= 1'b0;
        ev_epoch_r     <= 1'b0;
      end else begin
        ev_integrity_r <= i_crypt_event.integrity;
        ev_epoch_r     <= i_crypt_event.epoch_checked;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || cnt_clear) begin
        cnt_integrity_r <= '0;
        cnt_epoch_r     <= '0;
      end else begin
        cnt_integrity_r <= count_up(cnt_integrity_r, ev_integrity_r);
        cnt_epoch_r     <= count_up(cnt_epoch_r, ev_epoch_r);
      end
    end

    always_comb begin
      o_crypt           = i_crypt_status;
      o_crypt.cnt_epoch = cnt_epoch_r;
    end

    assign o_cnt_integrity = cnt_integrity_r;

    always_comb begin
      crypt_events_now                  = '0;
      crypt_events_now[IRQ_INTEGRITY]   = i_crypt_event.integrity;
      crypt_events_now[IRQ_SET_HELD]    = i_crypt_event.set_held;
      crypt_events_now[IRQ_CTR_MAX]     = i_crypt_event.ctr_max;
      crypt_events_now[IRQ_KEY_REFUSED] = i_crypt_event.key_refused;
    end

    assign o_crypt_events = crypt_events_pending_r | crypt_events_now;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        crypt_events_pending_r <= '0;
      end else if (status_offer_r && i_status_ready) begin
        crypt_events_pending_r <= '0;
      end else begin
        crypt_events_pending_r <= o_crypt_events;
      end
    end
  end else begin : g_plain
    assign o_crypt_cfg = CRYPT_CFG_DEFAULT;
    assign o_crypt_match = CRYPT_MATCH_DEFAULT;
    assign o_crypt_switch_req = '0;
    assign cnt_integrity_r = '0;
    assign cnt_epoch_r = '0;
    assign o_crypt = '0;
    assign o_cnt_integrity = '0;
    assign o_crypt_events = '0;
  end

  // assertions
`ifndef SYNTHESIS
  property p_sw_retrain_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_sw_retrain |=> !o_sw_retrain;
  endproperty
  a_sw_retrain_pulse :
  assert property (p_sw_retrain_pulse);

  property p_counter_monotonic(logic [31:0] count);
    @(posedge i_clk) disable iff (!i_rst_n) !cnt_clear |=> count >= $past(
        count
    );
  endproperty

  for (genvar stack = 0; stack < MODULES; stack++) begin : g_stack_check
    a_crc_monotonic :
    assert property (p_counter_monotonic(cnt_crc_r[stack]));
    a_replay_monotonic :
    assert property (p_counter_monotonic(cnt_replay_r[stack]));
    a_timer_monotonic :
    assert property (p_counter_monotonic(cnt_timer_r[stack]));
    a_late_monotonic :
    assert property (p_counter_monotonic(cnt_late_r[stack]));
  end

  a_crypt_switch_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_crypt_switch_req != '0 |=> o_crypt_switch_req == '0);
  a_integrity_monotonic :
  assert property (p_counter_monotonic(cnt_integrity_r));
  a_epoch_monotonic :
  assert property (p_counter_monotonic(cnt_epoch_r));

  if (MODULES > 1) begin : g_place_check
    // The end of a simulation reports both stacks' late and held counts, and the held entries
    // since time zero, which neither a clear nor a reset takes back.
    longint unsigned held_total[2];

    initial held_total = '{0, 0};

    always @(posedge i_clk) begin
      if (i_rst_n) begin
        for (int stack = 0; stack < 2; stack++) begin
          held_total[stack] <= held_total[stack] + 64'(i_ev_held[stack]);
        end
      end
    end

    // and at every link-up, so that a log shows the holds of each training's traffic
    always @(posedge i_clk) begin
      if (i_rst_n && i_active && !active_q_r) begin
        $display("%m: link up at %0t, %0d and %0d entries held since time zero", $time,
                 held_total[0], held_total[1]);
      end
    end

    final
      $display(
          "%m: late flits %0d and %0d, held entries %0d and %0d (stack 0 and 1), %0d and %0d held since time zero",
          cnt_late_r[0], cnt_late_r[1], o_bond.held0, o_bond.held1, held_total[0],
          held_total[1]);

    a_held0_monotonic :
    assert property (p_counter_monotonic(o_bond.held0));
    a_held1_monotonic :
    assert property (p_counter_monotonic(o_bond.held1));
    a_place_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active |-> i_tx_place inside {PLACE_SPLIT, PLACE_M0, PLACE_M1}
        && i_rx_place inside {PLACE_SPLIT, PLACE_M0, PLACE_M1});
  end
`endif

endmodule
