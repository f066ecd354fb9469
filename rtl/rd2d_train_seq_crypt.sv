module rd2d_train_seq_crypt
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned CRYPTO  = 0,
    parameter int unsigned EPOCH_W = TRAIN_EPOCH_W,
    parameter int unsigned PHASE_W = 3
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  train_state_e                                           i_state,
    input  logic            [      PHASE_W-1:0]                    i_phase,
    input  logic            [      EPOCH_W-1:0]                    i_epoch,
    input  logic                                                   i_fresh,
    input  logic                                                   i_cfg_load,
    input  logic                                                   i_receive,
    input  logic                                                   i_current,
    input  sb_msg_t                                                i_sb_msg,
    input  logic                                                   i_map_in,
    input  logic                                                   i_partner_crypto,
    input  logic                                                   i_send_taken,
    input  logic                                                   i_agreed,
    output logic                                                   o_send,
    output sb_msg_t                                                o_send_msg,
    output logic                                                   o_done,
    output logic                                                   o_fail,
    output crypt_fail_e                                            o_fail_reason,
    input  crypt_cfg_t                                             i_cfg_pending,
    input  crypt_match_t                                           i_match_pending,
    input  crypt_ctr_t      [      MODULES-1:0][CRYPT_STREAMS-1:0] i_tx_ctr,
    input  stream_mask_t    [      MODULES-1:0]                    i_tx_set,
    input  logic            [CRYPT_STREAMS-1:0][              1:0] i_tx_key_valid,
    input  logic            [CRYPT_STREAMS-1:0][              1:0] i_rx_key_valid,
    input  logic            [      MODULES-1:0][        SEQ_W-1:0] i_next_seq,
    input  logic                                                   i_integrity,
    input  stream_mask_t                                           i_integrity_stream,
    output crypt_cfg_t                                             o_cfg,
    output crypt_match_t                                           o_match,
    output logic                                                   o_bypass,
    output logic                                                   o_set_held,
    output logic                                                   o_ev_set_held,
    output logic            [      MODULES-1:0]                    o_change_valid,
    output stream_mask_t                                           o_change_secure,
    output logic            [      MODULES-1:0][        SEQ_W-1:0] o_change_seq,
    output logic                                                   o_drain,
    output crypt_exchange_t [      MODULES-1:0]                    o_exchange
);

  localparam int unsigned STREAMS = CRYPT_STREAMS;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_W = CRYPT_CTR_W / HALVES;
  localparam int unsigned CTR_MSGS = MODULES * STREAMS * HALVES;
  localparam int unsigned CTR_INDEX_W = $clog2(CTR_MSGS);
  localparam int unsigned SENT_W = $clog2(CTR_MSGS + 2);
  localparam logic ON = (CRYPTO != 0);

  // where the messages count
  logic training;
  logic caps_phase;
  logic keep;
  logic agree_wait;

  assign training = (i_state != TS_RESET) && (i_state != TS_ACTIVE) && (i_state != TS_FAILED);
  assign caps_phase = (i_state == TS_SB_UP) || (i_state == TS_CAPS);
  assign keep = training && !caps_phase;
  assign agree_wait = (i_state == TS_AGREE) && (i_phase == '0);

  // message decode
  /* verilator lint_off UNUSEDSIGNAL */
  train_payload_t payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take;
  logic rx_crypt;
  logic rx_ctr;
  logic rx_stack;
  logic [CRYPT_STREAM_W-1:0] rx_stream;
  logic rx_half;

  assign payload = i_sb_msg.payload;
  assign take = ON && i_receive && i_current && keep;
  assign rx_crypt = take && (i_sb_msg.code == SBM_CRYPT);
  assign rx_stream = payload.ctr.stream;
  assign rx_half = payload.ctr.half;
  assign rx_stack = payload.ctr.link_stack;

  // the x64 build has no stack 1, so such a message is dropped
  assign rx_ctr = take && (i_sb_msg.code == SBM_CTR) && (MODULES > 1 || !rx_stack);

  // partner's settings and counters of this attempt
  logic                                                               crypt_in_r;
  stream_mask_t                                                       peer_secure_r;
  logic            [MODULES-1:0][  SEQ_W-1:0]                         peer_seq_r;
  logic            [MODULES-1:0][STREAMS-1:0][HALVES-1:0]             ctr_in_r;
  logic            [MODULES-1:0][STREAMS-1:0][HALVES-1:0][HALF_W-1:0] ctr_half_r;
  logic            [MODULES-1:0][STREAMS-1:0]                         ex_set_r;
  logic            [MODULES-1:0][STREAMS-1:0]                         ex_valid_r;
  logic            [MODULES-1:0][STREAMS-1:0]                         ex_failure_r;
  crypt_exchange_t [MODULES-1:0]                                      exchange_r;
  crypt_ctr_t      [MODULES-1:0][STREAMS-1:0]                         joined;

  // the arriving half beside the one already in
  always_comb begin
    for (int m = 0; m < MODULES; m++) begin
      for (int n = 0; n < STREAMS; n++) begin
        joined[m][n] = rx_half ? {payload.ctr.count, ctr_half_r[m][n][0]}
                               : {ctr_half_r[m][n][1], payload.ctr.count};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crypt_in_r <= 1'b0;
      ctr_in_r   <= '0;
      exchange_r <= '0;
    end else begin
      for (int m = 0; m < MODULES; m++) begin
        exchange_r[m].valid <= 1'b0;
      end

      if (!keep) begin
        crypt_in_r <= 1'b0;
        ctr_in_r   <= '0;
      end else begin
        // a second copy within the attempt is ignored
        if (rx_crypt && !crypt_in_r) begin
          crypt_in_r <= 1'b1;
        end

        for (int m = 0; m < MODULES; m++) begin
          for (int n = 0; n < STREAMS; n++) begin
            if (rx_ctr && rx_stack == 1'(m) && rx_stream == CRYPT_STREAM_W'(n)
                && !ctr_in_r[m][n][rx_half]) begin
              ctr_in_r[m][n][rx_half] <= 1'b1;
              if (ctr_in_r[m][n][!rx_half]) begin
                exchange_r[m] <= '{
                    valid: 1'b1,
                    link_stack: 1'(m),
                    stream: CRYPT_STREAM_W'(n),
                    ctr: joined[m][n],
                    set: payload.ctr.set,
                    key_valid: payload.ctr.valid,
                    failure: payload.ctr.failure
                };
              end
            end
          end
        end
      end
    end
  end

  // message contents, kept off the reset because the flags above qualify them
  always_ff @(posedge i_clk) begin
    if (rx_crypt && !crypt_in_r) begin
      peer_secure_r <= payload.crypt.secure;
      peer_seq_r[0] <= payload.crypt.seq0;
      if (MODULES > 1) begin
        peer_seq_r[MODULES-1] <= payload.crypt.seq1;
      end
    end
    for (int m = 0; m < MODULES; m++) begin
      for (int n = 0; n < STREAMS; n++) begin
        if (rx_ctr && rx_stack == 1'(m) && rx_stream == CRYPT_STREAM_W'(n)
            && !ctr_in_r[m][n][rx_half]) begin
          ctr_half_r[m][n][rx_half] <= payload.ctr.count;
          ex_set_r[m][n]            <= payload.ctr.set;
          ex_valid_r[m][n]          <= payload.ctr.valid;
          ex_failure_r[m][n]        <= payload.ctr.failure;
        end
      end
    end
  end

  // own messages: SBM_CRYPT, then with a fresh link layer every counter half
  logic         [     SENT_W-1:0]             sent_r;
  logic         [     SENT_W-1:0]             send_total;
  logic         [CTR_INDEX_W-1:0]             ctr_index;
  logic         [   CTR_MSGS-1:0][HALF_W-1:0] half_word;
  logic         [   CTR_MSGS-1:0]             half_set;
  logic         [   CTR_MSGS-1:0]             half_valid;
  stream_mask_t                               fail_stream_r;
  crypt_cfg_t                                 pend_cfg_r;
  crypt_match_t                               pend_match_r;
  logic                                       bypass_r;

  assign send_total = i_fresh ? SENT_W'(CTR_MSGS + 1) : SENT_W'(1);
  assign ctr_index  = CTR_INDEX_W'(sent_r - 1'b1);

  always_comb begin
    for (int m = 0; m < MODULES; m++) begin
      for (int n = 0; n < STREAMS; n++) begin
        for (int h = 0; h < HALVES; h++) begin
          half_word[(m*STREAMS+n)*HALVES+h]  = i_tx_ctr[m][n][h*HALF_W+:HALF_W];
          half_set[(m*STREAMS+n)*HALVES+h]   = i_tx_set[m][n];
          half_valid[(m*STREAMS+n)*HALVES+h] = i_tx_key_valid[n][i_tx_set[m][n]];
        end
      end
    end
  end

  always_comb begin
    crypt_payload_t crypt;
    ctr_payload_t   ctr;

    crypt        = '0;
    crypt.epoch  = i_epoch;
    crypt.secure = pend_cfg_r.secure;
    // a fresh link layer takes the bypass that its settings choose
    crypt.bypass = i_fresh ? pend_cfg_r.secure == '0 : bypass_r;

    // the first flit after a fresh link layer is number 0
    if (!i_fresh) begin
      crypt.seq0 = i_next_seq[0];
      if (MODULES > 1) begin
        crypt.seq1 = i_next_seq[MODULES-1];
      end
    end

    ctr            = '0;
    ctr.epoch      = i_epoch;
    ctr.stream     = ctr_index[1+:CRYPT_STREAM_W];
    ctr.half       = ctr_index[0];
    ctr.link_stack = (MODULES > 1) && (int'(ctr_index) >= STREAMS * HALVES);
    ctr.count      = half_word[ctr_index];
    ctr.set        = half_set[ctr_index];
    ctr.valid      = half_valid[ctr_index];
    ctr.failure    = fail_stream_r[ctr.stream];

    o_send_msg     = '0;
    if (sent_r == '0) begin
      o_send_msg.code    = SBM_CRYPT;
      o_send_msg.payload = crypt;
    end else begin
      o_send_msg.code    = SBM_CTR;
      o_send_msg.payload = ctr;
    end
  end

  assign o_send = ON && agree_wait && i_map_in && i_partner_crypto && (sent_r < send_total);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
    end else if (!agree_wait) begin
      sent_r <= '0;
    end else if (i_send_taken) begin
      sent_r <= sent_r + 1'b1;
    end
  end

  // checks once everything is in
  logic         all_in;
  logic         decided;
  logic         build_differs;
  logic         settings_differ;
  stream_mask_t key_ok;
  logic         key_missing;
  logic         held;
  crypt_cfg_t   cfg_r;

  assign all_in = crypt_in_r && (!i_fresh || (&ctr_in_r)) && (sent_r == send_total);
  assign decided = ON && agree_wait && i_map_in && i_partner_crypto && all_in;
  assign build_differs = ON && agree_wait && i_map_in && !i_partner_crypto;
  assign settings_differ = (peer_secure_r != pend_cfg_r.secure);

  // a secure stream needs the active transmit set of every stack and the receive set that the
  // partner names for it, both valid
  always_comb begin
    key_ok = '1;
    for (int m = 0; m < MODULES; m++) begin
      for (int n = 0; n < STREAMS; n++) begin
        if (!i_tx_key_valid[n][i_tx_set[m][n]] || !ex_valid_r[m][n] || ex_failure_r[m][n]
            || !i_rx_key_valid[n][ex_set_r[m][n]]) begin
          key_ok[n] = 1'b0;
        end
      end
    end
  end

  assign key_missing = |(pend_cfg_r.secure & ~key_ok);

  assign o_fail = build_differs || (decided && i_fresh && (settings_differ || key_missing));
  always_comb begin
    if (build_differs) begin
      o_fail_reason = CRYPT_FAIL_BUILD;
    end else if (settings_differ) begin
      o_fail_reason = CRYPT_FAIL_SETTINGS;
    end else begin
      o_fail_reason = CRYPT_FAIL_KEY;
    end
  end
  assign o_done = !ON || (decided && !o_fail);

  // At a retrain the last agreed settings are kept when the dies differ, or when the bypass
  // would have to carry a secure stream.
  assign held   = settings_differ || (bypass_r && pend_cfg_r.secure != '0);

  // settings in use
  logic                                  set_held_r;
  logic                                  ev_set_held_r;
  logic                                  drain_r;
  logic         [MODULES-1:0]            change_valid_r;
  stream_mask_t                          change_secure_r;
  logic         [MODULES-1:0][SEQ_W-1:0] change_seq_r;
  crypt_match_t                          match_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_cfg_r      <= CRYPT_CFG_DEFAULT;
      pend_match_r    <= CRYPT_MATCH_DEFAULT;
      cfg_r           <= CRYPT_CFG_DEFAULT;
      match_r         <= CRYPT_MATCH_DEFAULT;
      bypass_r        <= 1'b1;
      set_held_r      <= 1'b0;
      ev_set_held_r   <= 1'b0;
      drain_r         <= 1'b0;
      change_valid_r  <= '0;
      change_secure_r <= '0;
      change_seq_r    <= '0;
      fail_stream_r   <= '0;
    end else begin
      ev_set_held_r  <= 1'b0;
      drain_r        <= 1'b0;
      change_valid_r <= '0;

      if (i_cfg_load) begin
        pend_cfg_r   <= i_cfg_pending;
        pend_match_r <= i_match_pending;
        set_held_r   <= 1'b0;
      end

      // The failure bits are sent in one exchange only, because a later one could reach the
      // partner after software has loaded its fresh keys and invalidate them again.
      if (ON && i_integrity) begin
        fail_stream_r <= fail_stream_r | i_integrity_stream;
      end else if (i_send_taken && i_fresh && sent_r == send_total - 1'b1) begin
        fail_stream_r <= '0;
      end

      if (ON && i_agreed) begin
        if (i_fresh) begin
          cfg_r    <= pend_cfg_r;
          match_r  <= pend_match_r;
          bypass_r <= (pend_cfg_r.secure == '0);
        end else if (held) begin
          // a later attempt of the same training records no second event
          set_held_r    <= 1'b1;
          ev_set_held_r <= !set_held_r;
        end else begin
          // Every change of the own settings drains the send side. Only a change of SECURE,
          // which both dies share, moves the partner's flits and is announced to the receivers.
          cfg_r   <= pend_cfg_r;
          match_r <= pend_match_r;
          if (pend_cfg_r != cfg_r || pend_match_r != match_r) begin
            drain_r <= 1'b1;
          end
          if (pend_cfg_r.secure != cfg_r.secure) begin
            change_valid_r  <= '1;
            change_secure_r <= pend_cfg_r.secure;
            change_seq_r    <= peer_seq_r;
          end
        end
      end
    end
  end

  assign o_cfg = cfg_r;
  assign o_match = match_r;
  assign o_bypass = bypass_r;
  assign o_set_held = set_held_r;
  assign o_ev_set_held = ev_set_held_r;
  assign o_change_valid = change_valid_r;
  assign o_change_secure = change_secure_r;
  assign o_change_seq = change_seq_r;
  assign o_drain = drain_r;
  assign o_exchange = exchange_r;

  // assertions
`ifndef SYNTHESIS
  a_agreed_after_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_agreed |-> !ON || (decided && !o_fail));
  a_send_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send_taken |-> o_send);
  a_one_exchange :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(exchange_valid(exchange_r)));

  function automatic logic [MODULES-1:0] exchange_valid(input crypt_exchange_t [MODULES-1:0] ex);
    for (int m = 0; m < MODULES; m++) begin
      exchange_valid[m] = ex[m].valid;
    end
  endfunction
`endif

endmodule
