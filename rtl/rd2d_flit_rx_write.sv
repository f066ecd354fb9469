module rd2d_flit_rx_write
  import rd2d_pkg::*;
#(
    localparam int unsigned R_CTX_W = 2 + ID_W,
    localparam int unsigned S_CTX_W = TUSER_W + TDEST_W,
    localparam int unsigned TAIL_SLOTS = BEAT_SLOTS,
    localparam int unsigned ENTRY_W = RXB_PTR_W - 1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_valid,
    input  logic       [       SLOTS-1:0][    TAG_W-1:0] i_tags,
    input  flit_body_t                                   i_slots,
    input  logic       [  TAIL_SLOTS-1:0][    TAG_W-1:0] i_tail_tags,
    input  logic       [  TAIL_SLOTS-1:0][   SLOT_W-1:0] i_tail_slots,
    input  logic       [      NUM_CH-1:0][RXB_PTR_W-1:0] i_wp,
    input  logic       [     R_CTX_W-1:0]                i_r_ctx,
    input  logic       [     S_CTX_W-1:0]                i_s_ctx,
    input  logic       [       SLOTS-1:0]                i_end_w,
    input  logic       [       SLOTS-1:0]                i_end_r,
    input  logic       [       SLOTS-1:0]                i_end_s,
    input  logic       [      NUM_CH-1:0][RXB_PTR_W-1:0] i_rdptr,
    output logic       [MSG_PER_FLIT-1:0]                o_aw_we,
    output logic       [MSG_PER_FLIT-1:0][  ENTRY_W-1:0] o_aw_addr,
    output ax_req_t    [MSG_PER_FLIT-1:0]                o_aw_data,
    output logic       [MSG_PER_FLIT-1:0]                o_w_we,
    output logic       [MSG_PER_FLIT-1:0][  ENTRY_W-1:0] o_w_addr,
    output w_beat_t    [MSG_PER_FLIT-1:0]                o_w_data,
    output logic       [  B_PER_SLOT-1:0]                o_b_we,
    output logic       [  B_PER_SLOT-1:0][  ENTRY_W-1:0] o_b_addr,
    output b_rsp_t     [  B_PER_SLOT-1:0]                o_b_data,
    output logic       [MSG_PER_FLIT-1:0]                o_ar_we,
    output logic       [MSG_PER_FLIT-1:0][  ENTRY_W-1:0] o_ar_addr,
    output ax_req_t    [MSG_PER_FLIT-1:0]                o_ar_data,
    output logic       [MSG_PER_FLIT-1:0]                o_r_we,
    output logic       [MSG_PER_FLIT-1:0][  ENTRY_W-1:0] o_r_addr,
    output r_beat_t    [MSG_PER_FLIT-1:0]                o_r_data,
    output logic       [MSG_PER_FLIT-1:0]                o_s_we,
    output logic       [MSG_PER_FLIT-1:0][  ENTRY_W-1:0] o_s_addr,
    output s_beat_t    [MSG_PER_FLIT-1:0]                o_s_data,
    output logic                                         o_gated
);

  // slot indices are padded to a power of two so that no select runs off an array
  localparam int unsigned PAD_SLOTS = 2 ** SLOT_IDX_W;
  localparam int unsigned EXT_SLOTS = TAIL_SLOTS + PAD_SLOTS;
  localparam int unsigned EXT_IDX_W = $clog2(EXT_SLOTS);
  localparam int unsigned K_W = $clog2(B_PER_SLOT);
  localparam int unsigned B_RSP_W = $bits(b_rsp_t);
  localparam int unsigned B_USED_W = B_CNT_W + B_PER_SLOT * B_RSP_W;

  typedef logic [NUM_CH-1:0][RXB_PTR_W-1:0] ptr_vec_t;

  localparam ptr_vec_t DEPTH = {
    RXB_PTR_W'(RXB_DEPTH_S),
    RXB_PTR_W'(RXB_DEPTH_R),
    RXB_PTR_W'(RXB_DEPTH_AR),
    RXB_PTR_W'(RXB_DEPTH_B),
    RXB_PTR_W'(RXB_DEPTH_W),
    RXB_PTR_W'(RXB_DEPTH_AW)
  };

  // The previous flit's last slots sit below this flit's, so the beat ending
  // in slot j is ext_slots[j+1 +: BEAT_SLOTS] and its strobe slot is ext[j].
  logic [EXT_SLOTS-1:0][SLOT_W-1:0] ext_slots;
  logic [EXT_SLOTS-1:0][ TAG_W-1:0] ext_tags;

  logic [PAD_SLOTS-1:0][SLOT_W-1:0] slots;
  logic [PAD_SLOTS-1:0][ TAG_W-1:0] tags;

  always_comb begin
    slots = '0;
    tags = '0;
    slots[SLOTS-1:0] = i_slots;
    tags[SLOTS-1:0] = i_tags;
  end

  assign ext_slots = {slots, i_tail_slots};
  assign ext_tags  = {tags, i_tail_tags};

  // free space per channel
  ptr_vec_t used;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      used[c] = i_wp[c] - i_rdptr[c];
    end
  end

  function automatic logic fits(chan_e ch, logic [K_W-1:0] k, ptr_vec_t in_use);
    return ({1'b0, in_use[ch]} + (RXB_PTR_W + 1)'(k)) < {1'b0, DEPTH[ch]};
  endfunction

  function automatic logic [ENTRY_W-1:0] entry(chan_e ch, logic [K_W-1:0] k, ptr_vec_t wp);
    logic [RXB_PTR_W-1:0] ptr;
    ptr = wp[ch] + RXB_PTR_W'(k);
    return ENTRY_W'(ptr & (DEPTH[ch] - 1'b1));
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] lowest(logic [SLOTS-1:0] vec);
    logic [SLOT_IDX_W-1:0] idx;
    idx = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (vec[i]) idx = SLOT_IDX_W'(i);
    end
    return idx;
  endfunction

  // write ports ahead of their register
  logic [MSG_PER_FLIT-1:0] aw_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] aw_addr;
  ax_req_t [MSG_PER_FLIT-1:0] aw_data;
  logic [MSG_PER_FLIT-1:0] w_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] w_addr;
  w_beat_t [MSG_PER_FLIT-1:0] w_data;
  logic [B_PER_SLOT-1:0] b_we;
  logic [B_PER_SLOT-1:0][ENTRY_W-1:0] b_addr;
  b_rsp_t [B_PER_SLOT-1:0] b_data;
  logic [MSG_PER_FLIT-1:0] ar_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] ar_addr;
  ax_req_t [MSG_PER_FLIT-1:0] ar_data;
  logic [MSG_PER_FLIT-1:0] r_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] r_addr;
  r_beat_t [MSG_PER_FLIT-1:0] r_data;
  logic [MSG_PER_FLIT-1:0] s_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] s_addr;
  s_beat_t [MSG_PER_FLIT-1:0] s_data;

  // first and second message of a two-port channel
  typedef struct packed {
    logic [1:0] valid;
    logic [1:0][SLOT_IDX_W-1:0] slot;
  } pick_t;

  function automatic pick_t pick_two(logic [SLOTS-1:0] vec);
    pick_t p;
    logic [SLOTS-1:0] rest;
    p.slot[0] = lowest(vec);
    rest = vec & ~(SLOTS'(1) << p.slot[0]);
    p.slot[1] = lowest(rest);
    p.valid = {|rest, |vec};
    return p;
  endfunction

  logic [SLOTS-1:0] is_aw;
  logic [SLOTS-1:0] is_ar;
  logic [SLOTS-1:0] is_b;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      is_aw[i] = i_tags[i] == TAG_AW;
      is_ar[i] = i_tags[i] == TAG_AR;
      is_b[i]  = i_tags[i] == TAG_B;
    end
  end

  pick_t pick_aw;
  pick_t pick_ar;
  pick_t pick_w;
  pick_t pick_r;
  pick_t pick_s;

  assign pick_aw = pick_two(is_aw);
  assign pick_ar = pick_two(is_ar);
  assign pick_w  = pick_two(i_end_w);
  assign pick_r  = pick_two(i_end_r);
  assign pick_s  = pick_two(i_end_s);

  // contexts in force at each slot
  logic [PAD_SLOTS-1:0][R_CTX_W-1:0] r_ctx_at;
  logic [PAD_SLOTS-1:0][S_CTX_W-1:0] s_ctx_at;

  always_comb begin
    logic [R_CTX_W-1:0] r_ctx;
    logic [S_CTX_W-1:0] s_ctx;
    r_ctx = i_r_ctx;
    s_ctx = i_s_ctx;
    for (int i = 0; i < PAD_SLOTS; i++) begin
      r_ctx_at[i] = r_ctx;
      s_ctx_at[i] = s_ctx;
      if (tags[i] == TAG_R_HDR) r_ctx = slots[i][R_CTX_W-1:0];
      if (tags[i] == TAG_S_HDR) s_ctx = slots[i][S_CTX_W-1:0];
    end
  end

  function automatic logic [DATA_W-1:0] beat_data(logic [EXT_SLOTS-1:0][SLOT_W-1:0] ext,
                                                  logic [SLOT_IDX_W-1:0] last_slot);
    return ext[EXT_IDX_W'(last_slot)+1+:BEAT_SLOTS];
  endfunction

  // Port k writes the entry whose address parity is k, so each port feeds one
  // bank of the two-bank buffers.
  logic [MSG_PER_FLIT-1:0] gated_aw;
  logic [MSG_PER_FLIT-1:0] gated_ar;
  logic [MSG_PER_FLIT-1:0] gated_w;
  logic [MSG_PER_FLIT-1:0] gated_r;
  logic [MSG_PER_FLIT-1:0] gated_s;
  logic [  B_PER_SLOT-1:0] gated_b;

  always_comb begin
    logic [SLOT_IDX_W-1:0] j;
    logic [K_W-1:0] k;
    logic sel;
    for (int p = 0; p < MSG_PER_FLIT; p++) begin
      // aw
      sel = 1'(p) ^ i_wp[CH_AW][0];
      k = K_W'(sel);
      j = pick_aw.slot[sel];
      gated_aw[p] = i_valid && pick_aw.valid[sel] && !fits(CH_AW, k, used);
      aw_we[p] = i_valid && pick_aw.valid[sel] && fits(CH_AW, k, used);
      aw_addr[p] = entry(CH_AW, k, i_wp);
      aw_data[p] = ax_req_t'(slots[j][AX_REQ_W-1:0]);

      // ar
      sel = 1'(p) ^ i_wp[CH_AR][0];
      k = K_W'(sel);
      j = pick_ar.slot[sel];
      gated_ar[p] = i_valid && pick_ar.valid[sel] && !fits(CH_AR, k, used);
      ar_we[p] = i_valid && pick_ar.valid[sel] && fits(CH_AR, k, used);
      ar_addr[p] = entry(CH_AR, k, i_wp);
      ar_data[p] = ax_req_t'(slots[j][AX_REQ_W-1:0]);

      // w, strobes from the slot before the beat
      sel = 1'(p) ^ i_wp[CH_W][0];
      k = K_W'(sel);
      j = pick_w.slot[sel];
      gated_w[p] = i_valid && pick_w.valid[sel] && !fits(CH_W, k, used);
      w_we[p] = i_valid && pick_w.valid[sel] && fits(CH_W, k, used);
      w_addr[p] = entry(CH_W, k, i_wp);
      w_data[p].data = beat_data(ext_slots, j);
      w_data[p].strb = ext_tags[EXT_IDX_W'(j)] == TAG_W_STRB ? ext_slots[EXT_IDX_W'(j)] : '1;
      w_data[p].last = tags[j] == TAG_W_DATA_LAST;

      // r
      sel = 1'(p) ^ i_wp[CH_R][0];
      k = K_W'(sel);
      j = pick_r.slot[sel];
      gated_r[p] = i_valid && pick_r.valid[sel] && !fits(CH_R, k, used);
      r_we[p] = i_valid && pick_r.valid[sel] && fits(CH_R, k, used);
      r_addr[p] = entry(CH_R, k, i_wp);
      r_data[p].data = beat_data(ext_slots, j);
      {r_data[p].resp, r_data[p].id} = r_ctx_at[j];
      r_data[p].last = tags[j] == TAG_R_DATA_LAST;

      // stream
      sel = 1'(p) ^ i_wp[CH_S][0];
      k = K_W'(sel);
      j = pick_s.slot[sel];
      gated_s[p] = i_valid && pick_s.valid[sel] && !fits(CH_S, k, used);
      s_we[p] = i_valid && pick_s.valid[sel] && fits(CH_S, k, used);
      s_addr[p] = entry(CH_S, k, i_wp);
      s_data[p].data = beat_data(ext_slots, j);
      {s_data[p].user, s_data[p].dest} = s_ctx_at[j];
      s_data[p].last = tags[j] == TAG_S_DATA_LAST;
      s_data[p].stream = '0;
    end
  end

  // b, first b slot only
  logic [B_USED_W-1:0] b_bits;
  logic b_found;
  logic [B_CNT_W-1:0] b_count;

  always_comb begin
    b_bits  = '0;
    b_found = 1'b0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (is_b[i]) begin
        b_bits  = i_slots[i][B_USED_W-1:0];
        b_found = 1'b1;
      end
    end
  end

  assign b_count = !b_found ? '0 :
                   b_bits[B_CNT_W-1:0] > B_CNT_W'(B_PER_SLOT) ? B_CNT_W'(B_PER_SLOT) : b_bits[B_CNT_W-1:0];

  always_comb begin
    for (int k = 0; k < B_PER_SLOT; k++) begin
      gated_b[k] = i_valid && B_CNT_W'(k) < b_count && !fits(CH_B, K_W'(k), used);
      b_we[k] = i_valid && B_CNT_W'(k) < b_count && fits(CH_B, K_W'(k), used);
      b_addr[k] = entry(CH_B, K_W'(k), i_wp);
      b_data[k] = b_bits[B_CNT_W+k*B_RSP_W+:B_RSP_W];
    end
  end

  assign o_gated = |{gated_aw, gated_ar, gated_w, gated_r, gated_s, gated_b};

  // The writes are registered because the write decode of a receive buffer
  // does not fit behind the slot decode in one clock. They land one clock after
  // the gate, which is safe because the read count only grows between resets.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_aw_we <= '0;
      o_w_we  <= '0;
      o_b_we  <= '0;
      o_ar_we <= '0;
      o_r_we  <= '0;
      o_s_we  <= '0;
    end else begin
      o_aw_we <= aw_we;
      o_w_we  <= w_we;
      o_b_we  <= b_we;
      o_ar_we <= ar_we;
      o_r_we  <= r_we;
      o_s_we  <= s_we;
    end
  end

  always_ff @(posedge i_clk) begin
    o_aw_addr <= aw_addr;
    o_aw_data <= aw_data;
    o_w_addr  <= w_addr;
    o_w_data  <= w_data;
    o_b_addr  <= b_addr;
    o_b_data  <= b_data;
    o_ar_addr <= ar_addr;
    o_ar_data <= ar_data;
    o_r_addr  <= r_addr;
    o_r_data  <= r_data;
    o_s_addr  <= s_addr;
    o_s_data  <= s_data;
  end

endmodule
