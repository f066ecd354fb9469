module rd2d_flit_tx_epoch
  import rd2d_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_clear,
    input  logic                                          i_active,
    input  logic                                          i_bypass,
    input  crypt_cfg_t                                    i_cfg,
    input  logic                                          i_drain,
    input  logic                                          i_replay_empty,
    input  logic                                          i_send_empty,
    input  stream_mask_t                                  i_tx_set,
    input  stream_mask_t                                  i_tx_switch_pending,
    output stream_mask_t                                  o_tx_switch,
    input  logic         [ CRYPT_STREAMS-1:0][       1:0] i_tx_key_valid,
    output logic                                          o_crypt_on,
    output stream_mask_t                                  o_held,
    output stream_mask_t                                  o_beat_held,
    output logic                                          o_need,
    output logic                                          o_block,
    output logic         [               2:0]             o_mac_len,
    output logic         [ CRYPT_STREAMS-1:0][SLOT_W-1:0] o_mac_slots,
    input  logic                                          i_pack_valid,
    input  logic                                          i_load,
    input  logic                                          i_carry,
    input  logic                                          i_eligible,
    input  logic         [CRYPT_STREAM_W-1:0]             i_sstream,
    input  logic                                          i_axi,
    output crypt_pack_t                                   o_pack_crypt,
    output crypt_ctr_t   [ CRYPT_STREAMS-1:0]             o_tx_ctr,
    output logic         [         SEQ_W-1:0]             o_next_seq,
    output stream_mask_t                                  o_ctr_max,
    output logic                                          o_ev_ctr_max
);

  localparam crypt_ctr_t CTR_LAST = '1;

  // The settings are registered ahead of their use on the eligibility paths.
  // The epoch length is thus taken a clock late, which is safe because the
  // setting changes only during a training. A new SECURE or EPOCH waits until
  // no remainder is pending, so the flit that ends a straddling beat goes out
  // under the setting of the beat's first part.
  logic                           crypt_on_r;
  stream_mask_t                   secure_r;
  stream_mask_t                   key_ok_r;
  logic         [EPOCH_LEN_W-1:0] cfg_length_r;
  logic                           settle_r;
  stream_mask_t                   secure_nxt;
  logic         [EPOCH_LEN_W-1:0] cfg_length;
  logic         [EPOCH_LEN_W-1:0] length_nxt;

  always_comb begin
    if (i_cfg.epoch == '0) begin
      cfg_length = EPOCH_LEN_W'(1);
    end else if (i_cfg.epoch > EPOCH_LEN_W'(EPOCH_MAX)) begin
      cfg_length = EPOCH_LEN_W'(EPOCH_MAX);
    end else begin
      cfg_length = i_cfg.epoch;
    end
  end

  assign secure_nxt = i_carry ? secure_r : i_cfg.secure;
  assign length_nxt = i_carry ? cfg_length_r : cfg_length;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crypt_on_r   <= 1'b0;
      secure_r     <= '0;
      settle_r     <= 1'b0;
      key_ok_r     <= '0;
      cfg_length_r <= EPOCH_LEN_W'(EPOCH_DEFAULT);
    end else begin
      crypt_on_r   <= !i_bypass;
      secure_r     <= secure_nxt;
      cfg_length_r <= length_nxt;
      settle_r     <= !i_bypass && secure_nxt != i_cfg.secure;
      for (int n = 0; n < CRYPT_STREAMS; n++) begin
        key_ok_r[n] <= i_tx_key_valid[n][i_tx_set[n]];
      end
    end
  end

  // epoch state
  logic                             open_r;
  logic         [EPOCH_INDEX_W-1:0] index_r;
  logic         [  EPOCH_LEN_W-1:0] length_r;
  stream_mask_t                     carried_r;
  logic         [        SEQ_W-1:0] seq_r;
  logic                             block_r;

  logic                             at_last;
  logic                             member;
  logic                             eend;
  stream_mask_t                     carried_flit;
  stream_mask_t                     carried_epoch;

  assign at_last = open_r ? EPOCH_LEN_W'(index_r) == length_r - 1'b1
      : cfg_length_r == EPOCH_LEN_W'(1);
  assign member = crypt_on_r && (i_eligible || open_r);
  assign eend = member && (at_last || !i_eligible);

  always_comb begin
    carried_flit = '0;
    carried_flit[0] = i_axi;
    if (i_sstream != '0) begin
      carried_flit[i_sstream] = 1'b1;
    end
    carried_flit  = carried_flit & secure_r & {CRYPT_STREAMS{member}};
    carried_epoch = carried_r | carried_flit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      open_r    <= 1'b0;
      index_r   <= '0;
      length_r  <= EPOCH_LEN_W'(1);
      carried_r <= '0;
      seq_r     <= '0;
    end else if (i_load) begin
      seq_r <= seq_r + 1'b1;
      if (member) begin
        open_r <= !eend;
        index_r <= eend ? '0 : index_r + 1'b1;
        carried_r <= eend ? '0 : carried_epoch;
        if (!open_r) begin
          length_r <= cfg_length_r;
        end
      end
    end
  end

  // Drain after a setting change. A pending remainder still goes, alone, and
  // the drain then waits for it too, because the new setting starts only
  // after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      block_r <= 1'b0;
    end else if (i_drain && crypt_on_r) begin
      block_r <= 1'b1;
    end else if (!i_pack_valid && i_replay_empty && i_send_empty && !i_carry) begin
      block_r <= 1'b0;
    end
  end

  // key switch, only between epochs
  stream_mask_t switch_now;

  assign switch_now = i_tx_switch_pending & {CRYPT_STREAMS{i_active && !i_clear && !open_r}};

  // The advance at an epoch end is applied a clock later from adv_r, which
  // keeps the late slot terms off the 64-bit counters. adv_r and carried_r
  // are never set together, so one incrementer serves both.
  crypt_ctr_t   [CRYPT_STREAMS-1:0] ctr_r;
  stream_mask_t                     adv_r;
  stream_mask_t                     at_max_r;
  stream_mask_t                     below_max_r;
  stream_mask_t                     two_below_r;
  stream_mask_t                     ctr_max_r;
  logic                             ev_ctr_max_r;
  crypt_ctr_t   [CRYPT_STREAMS-1:0] ctr_plus;
  crypt_ctr_t   [CRYPT_STREAMS-1:0] ctr_now;
  crypt_ctr_t   [CRYPT_STREAMS-1:0] ctr_next;
  crypt_ctr_t   [CRYPT_STREAMS-1:0] ctr_pack;
  stream_mask_t                     ctr_max;
  stream_mask_t                     ctr_near;

  always_comb begin
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      ctr_plus[n] = ctr_r[n] + 1'b1;
      ctr_now[n]  = adv_r[n] ? ctr_plus[n] : ctr_r[n];
      ctr_next[n] = switch_now[n] ? '0 : ctr_now[n];
      ctr_pack[n] = ctr_next[n];
      o_tx_ctr[n] = adv_r[n] || carried_r[n] ? ctr_plus[n] : ctr_r[n];
      ctr_max[n]  = adv_r[n] ? below_max_r[n] : at_max_r[n];
      ctr_near[n] = adv_r[n] ? two_below_r[n] : below_max_r[n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctr_r        <= '0;
      adv_r        <= '0;
      at_max_r     <= '0;
      below_max_r  <= '0;
      two_below_r  <= '0;
      ctr_max_r    <= '0;
      ev_ctr_max_r <= 1'b0;
    end else begin
      for (int n = 0; n < CRYPT_STREAMS; n++) begin
        ctr_r[n]       <= ctr_next[n];
        at_max_r[n]    <= !switch_now[n] && ctr_now[n] == CTR_LAST;
        below_max_r[n] <= !switch_now[n] && ctr_now[n] == CTR_LAST - 1'b1;
        two_below_r[n] <= !switch_now[n] && ctr_now[n] == CTR_LAST - crypt_ctr_t'(2);
      end
      if (i_clear) begin
        adv_r <= carried_r;
      end else begin
        adv_r <= i_load && eend ? carried_epoch : '0;
      end
      ctr_max_r    <= ctr_max;
      ev_ctr_max_r <= (ctr_max & ~ctr_max_r) != '0;
    end
  end

  assign o_held = secure_r & (ctr_max | ~key_ok_r) & {CRYPT_STREAMS{crypt_on_r}};

  // A beat that starts in the last flit of an epoch can straddle into the
  // next one, so a stream one short of its counter maximum starts none there.
  assign o_beat_held = secure_r & ctr_near & {CRYPT_STREAMS{crypt_on_r && at_last}};
  assign o_ctr_max = ctr_max_r;
  assign o_ev_ctr_max = ev_ctr_max_r;
  assign o_tx_switch = switch_now;

  // MAC schedule: entry 0 is for the next flit packed, and the epoch ending
  // in a flit enters at the far end, so it comes out in the twelfth flit after
  typedef logic [CRYPT_STREAMS-1:0][MAC_CTR_W-1:0] mac_ctr_t;

  stream_mask_t [MAC_DISTANCE-1:0] mac_streams_r;
  mac_ctr_t     [MAC_DISTANCE-1:0] mac_ctr_r;
  mac_ctr_t                        mac_ctr_in;
  logic                            mac_wait;

  always_comb begin
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      mac_ctr_in[n] = ctr_pack[n][MAC_CTR_W-1:0];
    end
    mac_wait = mac_streams_r != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mac_streams_r <= '0;
    end else if (i_load) begin
      mac_streams_r <= {eend ? carried_epoch : '0, mac_streams_r[MAC_DISTANCE-1:1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      mac_ctr_r <= {mac_ctr_in, mac_ctr_r[MAC_DISTANCE-1:1]};
    end
  end

  function automatic logic [2:0] count_of(input stream_mask_t streams);
    logic [2:0] count;
    count = '0;
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      count = count + 3'(streams[n]);
    end
    return count;
  endfunction

  always_comb begin
    logic [2:0] k;
    k = '0;
    o_mac_slots = '0;
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      if (mac_streams_r[0][n]) begin
        o_mac_slots[k[1:0]] = mac_slot_t'{
            ctr: mac_ctr_r[0][n],
            rsvd: '0,
            stream: CRYPT_STREAM_W'(n),
            mac: '0
        };
        k = k + 1'b1;
      end
    end
  end

  // the count of the next flit's MAC slots is loaded a flit ahead
  logic [2:0] mac_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mac_len_r <= '0;
    end else if (i_load) begin
      mac_len_r <= count_of(mac_streams_r[1]);
    end
  end

  assign o_mac_len = mac_len_r;
  assign o_crypt_on = crypt_on_r;
  assign o_need = crypt_on_r && (open_r || mac_wait);
  assign o_block = block_r || settle_r;

  // the first flit under a new setting, announced in SBM_CRYPT
  assign o_next_seq = seq_r + SEQ_W'(i_carry);

  // record of the packed flit
  crypt_pack_t  pack_crypt_r;
  stream_mask_t set_now;

  assign set_now = i_tx_set ^ switch_now;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      pack_crypt_r.seq    <= seq_r;
      pack_crypt_r.member <= member;
      pack_crypt_r.first  <= member && !open_r;
      pack_crypt_r.index  <= open_r ? index_r : '0;
      pack_crypt_r.secure <= secure_r;
      pack_crypt_r.ctr    <= ctr_pack;
      pack_crypt_r.hdr    <= '0;
      if (member) begin
        pack_crypt_r.hdr.eend <= eend;
        pack_crypt_r.hdr.sstream <= i_sstream;
        pack_crypt_r.hdr.kset0 <= secure_r[0] && set_now[0];
        pack_crypt_r.hdr.ksetn <= i_sstream != '0 && secure_r[i_sstream] && set_now[i_sstream];
      end
    end
  end

  assign o_pack_crypt = pack_crypt_r;

`ifndef SYNTHESIS
  a_index_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r |-> EPOCH_LEN_W'(index_r) < length_r && length_r <= EPOCH_LEN_W'(EPOCH_MAX));
  a_switch_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_switch != '0 |-> !open_r);
  a_mac_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mac_len_r == count_of(mac_streams_r[0]));
  a_adv_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (adv_r & carried_r) == '0);
  a_block_remainder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load && o_block |-> i_carry);
`endif

endmodule
