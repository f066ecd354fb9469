module rd2d_flit_tx_pack
  import rd2d_pkg::*;
#(
    parameter int unsigned CRYPTO = 0
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_flit_en,
    input  logic                                                i_clear,
    input  logic                                                i_active,
    input  logic         [               7:0]                   i_weight_axi,
    input  logic         [               7:0]                   i_weight_stream,
    // b eligibility comes from the accumulator, which holds only what its credit covers
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [        NUM_CH-1:0][MSG_PER_FLIT-1:0] i_enough,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [        NUM_CH-1:0][     B_CNT_W-1:0] o_consume,
    input  logic         [  MSG_PER_FLIT-1:0]                   i_aw_valid,
    input  ax_req_t      [  MSG_PER_FLIT-1:0]                   i_aw,
    output logic         [               1:0]                   o_aw_pop,
    input  logic         [  MSG_PER_FLIT-1:0]                   i_w_valid,
    input  w_beat_t      [  MSG_PER_FLIT-1:0]                   i_w,
    output logic         [               1:0]                   o_w_pop,
    input  logic         [  MSG_PER_FLIT-1:0]                   i_ar_valid,
    input  ax_req_t      [  MSG_PER_FLIT-1:0]                   i_ar,
    output logic         [               1:0]                   o_ar_pop,
    input  logic         [  MSG_PER_FLIT-1:0]                   i_r_valid,
    input  r_beat_t      [  MSG_PER_FLIT-1:0]                   i_r,
    output logic         [               1:0]                   o_r_pop,
    input  logic         [  MSG_PER_FLIT-1:0]                   i_s_valid,
    input  s_beat_t      [  MSG_PER_FLIT-1:0]                   i_s,
    output logic         [               1:0]                   o_s_pop,
    input  logic         [       B_CNT_W-1:0]                   i_b_count,
    input  logic                                                i_b_nonempty,
    input  b_rsp_t       [    B_PER_SLOT-1:0]                   i_b_rsp,
    input  logic                                                i_b_due,
    output logic                                                o_b_take,
    output logic                                                o_pack_valid,
    output logic         [         SLOTS-1:0][       TAG_W-1:0] o_pack_tags,
    output flit_body_t                                          o_pack_slots,
    input  logic                                                i_pack_ready,
    input  logic                                                i_crypt_on,
    input  stream_mask_t                                        i_held,
    input  stream_mask_t                                        i_beat_held,
    input  logic                                                i_need,
    input  logic                                                i_block,
    input  logic         [               2:0]                   i_mac_len,
    input  logic         [ CRYPT_STREAMS-1:0][      SLOT_W-1:0] i_mac_slots,
    output logic                                                o_load,
    output logic                                                o_carry,
    output logic                                                o_eligible,
    output logic         [CRYPT_STREAM_W-1:0]                   o_sstream,
    output logic                                                o_axi
);

  localparam int unsigned POS_W = 5;
  localparam int unsigned BEATS = 6;
  localparam int unsigned BEAT_IDX_W = 3;
  localparam int unsigned DEFICIT_W = 13;

  // beat candidates, two per beat channel
  localparam int unsigned C_W0 = 0;
  localparam int unsigned C_W1 = 1;
  localparam int unsigned C_R0 = 2;
  localparam int unsigned C_R1 = 3;
  localparam int unsigned C_S0 = 4;
  localparam int unsigned C_S1 = 5;

  typedef enum logic [1:0] {
    BEAT_W = 2'd0,
    BEAT_R = 2'd1,
    BEAT_S = 2'd2
  } beat_ch_e;

  typedef logic [BEAT_SLOTS-1:0][SLOT_W-1:0] beat_slots_t;
  typedef logic [BEATS-1:0][BEAT_IDX_W-1:0] beat_order_t;

  localparam logic signed [DEFICIT_W-1:0] DEBT_LIMIT = -DEFICIT_W'(64);

  // sequence state
  logic        [         POS_W-1:0]             carry_len_r;
  logic        [CRYPT_STREAM_W-1:0]             carry_stream_r;
  beat_ch_e                                     carry_ch_r;
  logic                                         carry_last_r;
  beat_slots_t                                  carry_data_r;
  logic        [          ID_W-1:0]             r_id_r;
  logic        [               1:0]             r_resp_r;
  logic        [       TDEST_W-1:0]             s_dest_r;
  logic        [       TUSER_W-1:0]             s_user_r;

  // arbitration state
  logic                                         turn_stream_r;
  logic                                         r_first_r;
  logic signed [     DEFICIT_W-1:0]             deficit_axi_r;
  logic signed [     DEFICIT_W-1:0]             deficit_stream_r;
  logic                                         packed_r;

  logic                                         pack_valid_r;
  logic        [         SLOTS-1:0][ TAG_W-1:0] pack_tags_r;
  flit_body_t                                   pack_slots_r;

  // candidate eligibility and lengths
  logic        [               1:0]             aw_ok;
  logic        [               1:0]             ar_ok;
  logic        [         BEATS-1:0]             beat_ok;
  logic        [         BEATS-1:0]             beat_hdr;
  logic        [         BEATS-1:0]             beat_last;
  beat_slots_t [         BEATS-1:0]             beat_data;
  logic        [         BEATS-1:0][SLOT_W-1:0] beat_hdr_slot;
  logic                                         b_ok;

  // MAC slots lead the flit, ahead of the remainder of a straddling beat
  logic        [         POS_W-1:0]             lead_len;

  // Both terms are registers, so the lead settles while the queue heads are
  // still on their way.
  assign lead_len = CRYPTO != 0 ? carry_len_r + POS_W'(i_mac_len) : carry_len_r;

  // stream gates
  logic                                        axi_held;
  logic                                        axi_beat_held;
  logic                                        carry_is_stream;
  logic [             1:0]                     s_gate;
  logic [             1:0]                     few_requests;
  logic                                        b_early_held;
  logic [MSG_PER_FLIT-1:0][CRYPT_STREAM_W-1:0] s_stream;

  // A stream beat never has stream 0 from the protocol unit, and one that did
  // would be packed as stream 1 so that sstream still names a stream.
  always_comb begin
    for (int k = 0; k < MSG_PER_FLIT; k++) begin
      s_stream[k] = i_s[k].stream == '0 ? CRYPT_STREAM_W'(1) : i_s[k].stream;
    end
    carry_is_stream = carry_len_r != '0 && carry_ch_r == BEAT_S;
    axi_held = 1'b0;
    axi_beat_held = 1'b0;
    s_gate = '1;
    few_requests = '0;
    b_early_held = 1'b0;
    if (CRYPTO != 0 && i_crypt_on) begin
      // while blocked only a pending remainder goes
      axi_held = i_held[0] || i_block;
      axi_beat_held = i_beat_held[0];
      s_gate[0] = !i_block && !i_held[s_stream[0]] && !i_beat_held[s_stream[0]] &&
          (!carry_is_stream || carry_stream_r == s_stream[0]);
      s_gate[1] = s_stream[1] == s_stream[0];
      // The MAC slots and a remainder take up to 12 slots, so requests are cut
      // to keep the first beat starting by slot 14.
      few_requests[0] = lead_len >= POS_W'(10);
      few_requests[1] = lead_len >= POS_W'(11);
      b_early_held = lead_len >= POS_W'(12);
    end
  end

  always_comb begin
    for (int k = 0; k < MSG_PER_FLIT; k++) begin
      aw_ok[k] = i_aw_valid[k] && i_enough[CH_AW][k] && !axi_held;
      ar_ok[k] = i_ar_valid[k] && i_enough[CH_AR][k] && !axi_held;
      beat_ok[C_W0+k] = i_w_valid[k] && i_enough[CH_W][k] && !axi_held && !axi_beat_held;
      beat_ok[C_R0+k] = i_r_valid[k] && i_enough[CH_R][k] && !axi_held && !axi_beat_held;
      beat_ok[C_S0+k] = i_s_valid[k] && i_enough[CH_S][k] && s_gate[k];

      beat_data[C_W0+k] = i_w[k].data;
      beat_data[C_R0+k] = i_r[k].data;
      beat_data[C_S0+k] = i_s[k].data;
      beat_last[C_W0+k] = i_w[k].last;
      beat_last[C_R0+k] = i_r[k].last;
      beat_last[C_S0+k] = i_s[k].last;
      beat_hdr_slot[C_W0+k] = i_w[k].strb;
      beat_hdr_slot[C_R0+k] = r_hdr_slot_t'{rsvd: '0, resp: i_r[k].resp, id: i_r[k].id};
      beat_hdr_slot[C_S0+k] = s_hdr_slot_t'{rsvd: '0, user: i_s[k].user, dest: i_s[k].dest};
      beat_hdr[C_W0+k] = !(&i_w[k].strb);
    end

    // a second beat is compared with the first, which sets the context ahead of it
    beat_hdr[C_R0] = {i_r[0].id, i_r[0].resp} != {r_id_r, r_resp_r};
    beat_hdr[C_R1] = {i_r[1].id, i_r[1].resp} != {i_r[0].id, i_r[0].resp};
    beat_hdr[C_S0] = {i_s[0].dest, i_s[0].user} != {s_dest_r, s_user_r};
    beat_hdr[C_S1] = {i_s[1].dest, i_s[1].user} != {i_s[0].dest, i_s[0].user};

    aw_ok[1] = aw_ok[1] && aw_ok[0] && !few_requests[0];
    ar_ok[1] = ar_ok[1] && ar_ok[0] && !few_requests[1];
    beat_ok[C_W1] = beat_ok[C_W1] && beat_ok[C_W0];
    beat_ok[C_R1] = beat_ok[C_R1] && beat_ok[C_R0];
    beat_ok[C_S1] = beat_ok[C_S1] && beat_ok[C_S0];

    // the accumulator only takes responses its credit covers
    b_ok = i_b_nonempty && !axi_held;
  end

  // beat picks
  beat_order_t             order;
  logic        [BEATS-1:0] ranked_ok;
  logic        [BEATS-1:0] first_at;
  logic        [BEATS-1:0] second_at;
  logic        [BEATS-1:0] pick1_sel;
  logic        [BEATS-1:0] pick2_sel;
  logic                    pick1_found;
  logic                    pick2_found;

  // the class holding the turn ranks first, and index 0 of a channel always ranks ahead of index 1
  function automatic beat_order_t order_for(input logic stream_first, input logic r_first);
    beat_order_t axi_first;
    beat_order_t stream_first_order;
    logic [BEAT_IDX_W-1:0] lead;
    logic [BEAT_IDX_W-1:0] follow;
    lead = BEAT_IDX_W'(r_first ? C_R0 : C_W0);
    follow = BEAT_IDX_W'(r_first ? C_W0 : C_R0);
    axi_first = {BEAT_IDX_W'(C_S1), BEAT_IDX_W'(C_S0), follow + 3'd1, lead + 3'd1, follow, lead};
    stream_first_order = {
      follow + 3'd1, lead + 3'd1, follow, lead, BEAT_IDX_W'(C_S1), BEAT_IDX_W'(C_S0)
    };
    return stream_first ? stream_first_order : axi_first;
  endfunction

  assign order = order_for(turn_stream_r, r_first_r);

  always_comb begin
    ranked_ok = '0;
    for (int k = 0; k < BEATS; k++) begin
      for (int c = 0; c < BEATS; c++) begin
        if (order[k] == BEAT_IDX_W'(c)) begin
          ranked_ok[k] = beat_ok[c];
        end
      end
    end

    first_at  = '0;
    second_at = '0;
    for (int k = BEATS - 1; k >= 0; k--) begin
      if (ranked_ok[k]) begin
        second_at = first_at;
        first_at = '0;
        first_at[k] = 1'b1;
      end
    end

    pick1_sel = '0;
    pick2_sel = '0;
    for (int k = 0; k < BEATS; k++) begin
      for (int c = 0; c < BEATS; c++) begin
        if (order[k] == BEAT_IDX_W'(c)) begin
          pick1_sel[c] = pick1_sel[c] | first_at[k];
          pick2_sel[c] = pick2_sel[c] | second_at[k];
        end
      end
    end
    pick1_found = |first_at;
    pick2_found = |second_at;
  end

  function automatic beat_ch_e channel_of(input logic [BEATS-1:0] sel);
    if ((sel & (BEATS'(1) << C_R0 | BEATS'(1) << C_R1)) != '0) begin
      return BEAT_R;
    end
    if ((sel & (BEATS'(1) << C_S0 | BEATS'(1) << C_S1)) != '0) begin
      return BEAT_S;
    end
    return BEAT_W;
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(input beat_ch_e ch, input logic header,
                                              input logic last);
    slot_tag_e tag;
    unique case (ch)
      BEAT_R:  tag = header ? TAG_R_HDR : (last ? TAG_R_DATA_LAST : TAG_R_DATA);
      BEAT_S:  tag = header ? TAG_S_HDR : (last ? TAG_S_DATA_LAST : TAG_S_DATA);
      default: tag = header ? TAG_W_STRB : (last ? TAG_W_DATA_LAST : TAG_W_DATA);
    endcase
    return tag;
  endfunction

  // picked beats
  beat_slots_t              pick1_data;
  beat_slots_t              pick2_data;
  logic        [SLOT_W-1:0] pick1_hdr_slot;
  logic        [SLOT_W-1:0] pick2_hdr_slot;
  logic                     pick1_hdr;
  logic                     pick2_hdr;
  logic                     pick1_last;
  logic                     pick2_last;
  beat_ch_e                 pick1_ch;
  beat_ch_e                 pick2_ch;

  always_comb begin
    pick1_data     = '0;
    pick2_data     = '0;
    pick1_hdr_slot = '0;
    pick2_hdr_slot = '0;
    pick1_hdr      = 1'b0;
    pick2_hdr      = 1'b0;
    pick1_last     = 1'b0;
    pick2_last     = 1'b0;
    for (int c = 0; c < BEATS; c++) begin
      pick1_data     = pick1_data | (beat_data[c] & {BEAT_SLOTS * SLOT_W{pick1_sel[c]}});
      pick2_data     = pick2_data | (beat_data[c] & {BEAT_SLOTS * SLOT_W{pick2_sel[c]}});
      pick1_hdr_slot = pick1_hdr_slot | (beat_hdr_slot[c] & {SLOT_W{pick1_sel[c]}});
      pick2_hdr_slot = pick2_hdr_slot | (beat_hdr_slot[c] & {SLOT_W{pick2_sel[c]}});
      pick1_hdr      = pick1_hdr | (beat_hdr[c] & pick1_sel[c]);
      pick2_hdr      = pick2_hdr | (beat_hdr[c] & pick2_sel[c]);
      pick1_last     = pick1_last | (beat_last[c] & pick1_sel[c]);
      pick2_last     = pick2_last | (beat_last[c] & pick2_sel[c]);
    end
  end

  assign pick1_ch = channel_of(pick1_sel);
  assign pick2_ch = channel_of(pick2_sel);

  // slot positions
  logic [      1:0] aw_count;
  logic [      1:0] ar_count;
  logic             b_early;
  logic             b_late;
  logic [POS_W-1:0] aw_pos;
  logic [POS_W-1:0] ar_pos;
  logic [POS_W-1:0] pick1_pos;
  logic [POS_W-1:0] pick2_pos;
  logic [POS_W-1:0] pick2_end;
  logic             pick2_fits;
  logic             pick1_take;
  logic             pick2_take;

  assign aw_count   = {aw_ok[1], aw_ok[0] & !aw_ok[1]};
  assign ar_count   = {ar_ok[1], ar_ok[0] & !ar_ok[1]};
  assign b_early    = b_ok && i_b_due && !b_early_held;
  assign aw_pos     = lead_len + POS_W'(b_early);
  assign ar_pos     = aw_pos + POS_W'(aw_count);
  assign pick1_pos  = ar_pos + POS_W'(ar_count);
  assign pick1_take = pick1_found;
  assign pick2_pos  = pick1_pos + POS_W'(BEAT_SLOTS) + POS_W'(pick1_hdr);
  assign pick2_end  = pick2_pos + POS_W'(BEAT_SLOTS) + POS_W'(pick2_hdr);

  // Each position is also kept as a mask of the slots below it, moved up by
  // the counts as they settle. The slot selects and the fit tests then take
  // a mux per count instead of an adder chain and a compare, which missed
  // the clock from the queue valids.
  typedef logic [SLOTS-1:0] below_t;

  function automatic below_t raise(input below_t below, input int unsigned by);
    return (below << by) | below_t'((1 << by) - 1);
  endfunction

  function automatic logic at(input below_t below, input int unsigned slot);
    logic [SLOTS:0] edges;
    edges = {below, 1'b1};
    return edges[slot] && !edges[slot+1];
  endfunction

  below_t mac_below;
  below_t carry_below;
  below_t aw_below;
  below_t ar_below;
  below_t pick1_below;
  below_t pick1_data_below;
  below_t pick2_below;
  below_t pick2_data_below;
  below_t free_below;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      mac_below[j]   = CRYPTO != 0 && POS_W'(j) < POS_W'(i_mac_len);
      carry_below[j] = POS_W'(j) < lead_len;
    end
    aw_below = b_early ? raise(carry_below, 1) : carry_below;
    ar_below = aw_ok[1] ? raise(aw_below, 2) : aw_ok[0] ? raise(aw_below, 1) : aw_below;
    pick1_below = ar_ok[1] ? raise(ar_below, 2) : ar_ok[0] ? raise(ar_below, 1) : ar_below;
    pick1_data_below = pick1_hdr ? raise(pick1_below, 1) : pick1_below;
    pick2_below = raise(pick1_data_below, BEAT_SLOTS);
    pick2_data_below = pick2_hdr ? raise(pick2_below, 1) : pick2_below;
    free_below = pick1_take ? pick2_below : pick1_below;
  end

  assign pick2_fits = !pick2_below[SLOTS-1];
  assign pick2_take = pick1_found && pick2_found && pick2_fits;

  // a b slot also goes wherever the flit would otherwise leave an empty slot
  assign b_late = b_ok && !b_early && !pick2_take && !free_below[SLOTS-1];

  // slot fill
  logic       [ SLOTS-1:0][TAG_W-1:0] tags;
  flit_body_t                         slots;
  logic       [SLOT_W-1:0]            b_slot;

  assign b_slot = b_slot_t'{rsvd: '0, rsp: i_b_rsp, count: i_b_count};

  always_comb begin
    logic [POS_W-1:0] index;
    logic             last;
    for (int j = 0; j < SLOTS; j++) begin
      tags[j]  = TAG_EMPTY;
      slots[j] = '0;
      index    = '0;
      last     = 1'b0;
      if (mac_below[j]) begin
        tags[j]  = TAG_MAC;
        slots[j] = i_mac_slots[j%CRYPT_STREAMS];
      end else if (carry_below[j]) begin
        index    = POS_W'(BEAT_SLOTS) - lead_len + POS_W'(j);
        tags[j]  = tag_of(carry_ch_r, 1'b0, carry_last_r && index == POS_W'(BEAT_SLOTS - 1));
        slots[j] = carry_data_r[index[BEAT_IDX_W-1:0]];
      end else if (b_early && aw_below[j]) begin
        tags[j]  = TAG_B;
        slots[j] = b_slot;
      end else if (ar_below[j]) begin
        tags[j]  = TAG_AW;
        slots[j] = ax_slot_t'{rsvd: '0, req: i_aw[!at(aw_below, j)]};
      end else if (pick1_below[j]) begin
        tags[j]  = TAG_AR;
        slots[j] = ax_slot_t'{rsvd: '0, req: i_ar[!at(ar_below, j)]};
      end else if (pick1_take && pick2_below[j]) begin
        if (pick1_hdr && at(pick1_below, j)) begin
          tags[j]  = tag_of(pick1_ch, 1'b1, 1'b0);
          slots[j] = pick1_hdr_slot;
        end else begin
          for (int k = 0; k < BEAT_SLOTS && k <= j; k++) begin
            if (at(pick1_data_below, j - k)) begin
              slots[j] = slots[j] | pick1_data[k];
              last = last | (k == BEAT_SLOTS - 1);
            end
          end
          tags[j] = tag_of(pick1_ch, 1'b0, pick1_last && last);
        end
      end else if (pick2_take) begin
        if (pick2_hdr && at(pick2_below, j)) begin
          tags[j]  = tag_of(pick2_ch, 1'b1, 1'b0);
          slots[j] = pick2_hdr_slot;
        end else begin
          tags[j] = tag_of(pick2_ch, 1'b0, 1'b0);
          for (int k = 0; k < BEAT_SLOTS && k <= j; k++) begin
            if (at(pick2_data_below, j - k)) begin
              slots[j] = slots[j] | pick2_data[k];
            end
          end
        end
      end else if (b_late && at(free_below, j)) begin
        tags[j]  = TAG_B;
        slots[j] = b_slot;
      end
    end
  end

  // flit register
  logic anything;
  logic advance;
  logic load;
  logic load_run;

  // State that the reset clears anyway is loaded on load_run, without the reset
  // term, which keeps the reset port off the credit and slot count paths.
  assign anything = carry_len_r != '0 || aw_ok[0] || ar_ok[0] || pick1_found || b_ok;
  assign advance  = i_flit_en && (!pack_valid_r || i_pack_ready);

  // while an epoch is open or waits for its MAC a flit goes out at every advance
  if (CRYPTO != 0) begin : g_crypt_load
    assign load_run = advance && i_active && !i_clear && (!i_block || carry_len_r != '0)
        && (anything || i_need);
  end else begin : g_load
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_crypt;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_crypt = ^{i_need, i_block};
    assign load_run = advance && i_active && !i_clear && anything;
  end
  assign load = load_run && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pack_valid_r <= 1'b0;
    end else if (advance) begin
      pack_valid_r <= load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      pack_tags_r  <= tags;
      pack_slots_r <= slots;
    end
  end

  assign o_pack_valid = pack_valid_r;
  assign o_pack_tags  = pack_tags_r;
  assign o_pack_slots = pack_slots_r;

  // queue pops and credit use
  logic [1:0] w_count;
  logic [1:0] r_count;
  logic [1:0] s_count;

  always_comb begin
    w_count = 2'(pick1_take && pick1_ch == BEAT_W) + 2'(pick2_take && pick2_ch == BEAT_W);
    r_count = 2'(pick1_take && pick1_ch == BEAT_R) + 2'(pick2_take && pick2_ch == BEAT_R);
    s_count = 2'(pick1_take && pick1_ch == BEAT_S) + 2'(pick2_take && pick2_ch == BEAT_S);
  end

  assign o_aw_pop = load ? aw_count : '0;
  assign o_ar_pop = load ? ar_count : '0;
  assign o_w_pop  = load ? w_count : '0;
  assign o_r_pop  = load ? r_count : '0;
  assign o_s_pop  = load ? s_count : '0;
  assign o_b_take = load && (b_early || b_late);

  always_comb begin
    o_consume = '0;
    if (load_run) begin
      o_consume[CH_AW] = B_CNT_W'(aw_count);
      o_consume[CH_AR] = B_CNT_W'(ar_count);
      o_consume[CH_W]  = B_CNT_W'(w_count);
      o_consume[CH_R]  = B_CNT_W'(r_count);
      o_consume[CH_S]  = B_CNT_W'(s_count);
      o_consume[CH_B]  = b_early || b_late ? i_b_count : '0;
    end
  end

  // straddle and contexts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      carry_len_r    <= '0;
      carry_ch_r     <= BEAT_W;
      carry_last_r   <= 1'b0;
      carry_stream_r <= '0;
      r_id_r         <= '0;
      r_resp_r       <= '0;
      s_dest_r       <= '0;
      s_user_r       <= '0;
    end else if (load) begin
      if (pick2_take) begin
        carry_len_r  <= pick2_end - POS_W'(SLOTS);
        carry_ch_r   <= pick2_ch;
        carry_last_r <= pick2_last;
      end else if (pick1_take && pick2_pos > POS_W'(SLOTS)) begin
        carry_len_r  <= pick2_pos - POS_W'(SLOTS);
        carry_ch_r   <= pick1_ch;
        carry_last_r <= pick1_last;
      end else begin
        carry_len_r <= '0;
      end
      carry_stream_r <= s_stream[0];

      if (pick2_take && pick2_sel[C_R1]) begin
        r_id_r   <= i_r[1].id;
        r_resp_r <= i_r[1].resp;
      end else if (pick1_sel[C_R0] || (pick2_take && pick2_sel[C_R0])) begin
        r_id_r   <= i_r[0].id;
        r_resp_r <= i_r[0].resp;
      end

      if (pick2_take && pick2_sel[C_S1]) begin
        s_dest_r <= i_s[1].dest;
        s_user_r <= i_s[1].user;
      end else if (pick1_sel[C_S0] || (pick2_take && pick2_sel[C_S0])) begin
        s_dest_r <= i_s[0].dest;
        s_user_r <= i_s[0].user;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_run) begin
      carry_data_r <= pick2_take ? pick2_data : pick1_data;
    end
  end

  // streams of the flit being packed, for the epoch unit
  assign o_load = load;
  assign o_carry = carry_len_r != '0;
  assign o_eligible = anything;
  assign o_sstream = carry_is_stream ? carry_stream_r : s_count != '0 ? s_stream[0] : '0;
  assign o_axi = (carry_len_r != '0 && carry_ch_r != BEAT_S) || b_early || b_late
      || aw_count != '0 || ar_count != '0 || (pick1_take && pick1_ch != BEAT_S)
      || (pick2_take && pick2_ch != BEAT_S);

  // slots per class of the flit being packed, each as one sum
  logic [POS_W-1:0] pick1_len;
  logic [POS_W-1:0] pick2_len;
  logic [POS_W-1:0] carry_axi;
  logic [POS_W-1:0] carry_stream;
  logic [POS_W-1:0] axi_count;
  logic [POS_W-1:0] stream_count;

  assign pick1_len = pick2_fits ? POS_W'(BEAT_SLOTS) + POS_W'(pick1_hdr)
      : POS_W'(SLOTS) - pick1_pos;
  assign pick2_len = POS_W'(SLOTS) - pick2_pos;
  assign carry_axi = carry_ch_r == BEAT_S ? '0 : carry_len_r;
  assign carry_stream = carry_ch_r == BEAT_S ? carry_len_r : '0;

  assign axi_count = carry_axi + POS_W'(b_early) + POS_W'(aw_count) + POS_W'(ar_count)
      + (pick1_take && pick1_ch != BEAT_S ? pick1_len : '0)
      + (pick2_take && pick2_ch != BEAT_S ? pick2_len : '0) + POS_W'(b_late);
  assign stream_count = carry_stream + (pick1_take && pick1_ch == BEAT_S ? pick1_len : '0)
      + (pick2_take && pick2_ch == BEAT_S ? pick2_len : '0);

  // deficit round robin, settled a cycle after packing
  logic        [    POS_W-1:0] axi_slots_r;
  logic        [    POS_W-1:0] stream_slots_r;
  logic signed [DEFICIT_W-1:0] quantum_axi_r;
  logic signed [DEFICIT_W-1:0] quantum_stream_r;
  logic signed [DEFICIT_W-1:0] floor_axi_r;
  logic signed [DEFICIT_W-1:0] floor_stream_r;
  logic                        floor_axi_ready_r;
  logic                        floor_stream_ready_r;
  logic signed [DEFICIT_W-1:0] axi_spent;
  logic signed [DEFICIT_W-1:0] stream_spent;
  logic signed [DEFICIT_W-1:0] axi_refill;
  logic signed [DEFICIT_W-1:0] stream_refill;
  logic                        axi_debt_capped;
  logic                        stream_debt_capped;
  logic signed [DEFICIT_W-1:0] axi_left;
  logic signed [DEFICIT_W-1:0] stream_left;
  logic signed [DEFICIT_W-1:0] axi_topped;
  logic signed [DEFICIT_W-1:0] stream_topped;
  logic                        axi_ready;
  logic                        stream_ready;
  logic                        packed_stream_turn_r;
  logic                        turn_idle;
  logic                        turn_spent;
  logic                        other_ready;

  always_ff @(posedge i_clk) begin
    if (load_run) begin
      axi_slots_r    <= axi_count;
      stream_slots_r <= stream_count;
    end
  end

  // a weight counts beats of eight slots, and a zero weight still gets one beat per round
  logic signed [DEFICIT_W-1:0] quantum_axi;
  logic signed [DEFICIT_W-1:0] quantum_stream;

  assign quantum_axi    = DEFICIT_W'(i_weight_axi == '0 ? 8'd1 : i_weight_axi) <<< 3;
  assign quantum_stream = DEFICIT_W'(i_weight_stream == '0 ? 8'd1 : i_weight_stream) <<< 3;

  always_ff @(posedge i_clk) begin
    quantum_axi_r        <= quantum_axi;
    quantum_stream_r     <= quantum_stream;
    floor_axi_r          <= quantum_axi + DEBT_LIMIT;
    floor_stream_r       <= quantum_stream + DEBT_LIMIT;
    floor_axi_ready_r    <= quantum_axi + DEBT_LIMIT > 0;
    floor_stream_ready_r <= quantum_stream + DEBT_LIMIT > 0;
  end

  // Every slot is charged to its class and debt is capped, so a long light phase is
  // not paid back later. The refilled value is summed beside the charge rather than
  // after the cap to keep the turn test to one adder.
  always_comb begin
    axi_spent          = deficit_axi_r - DEFICIT_W'(axi_slots_r);
    stream_spent       = deficit_stream_r - DEFICIT_W'(stream_slots_r);
    axi_refill         = deficit_axi_r + quantum_axi_r - DEFICIT_W'(axi_slots_r);
    stream_refill      = deficit_stream_r + quantum_stream_r - DEFICIT_W'(stream_slots_r);
    axi_debt_capped    = axi_spent < DEBT_LIMIT;
    stream_debt_capped = stream_spent < DEBT_LIMIT;

    axi_left           = axi_debt_capped ? DEBT_LIMIT : axi_spent;
    stream_left        = stream_debt_capped ? DEBT_LIMIT : stream_spent;
    axi_topped         = axi_debt_capped ? floor_axi_r : axi_refill;
    stream_topped      = stream_debt_capped ? floor_stream_r : stream_refill;
    axi_ready          = axi_debt_capped ? floor_axi_ready_r : axi_refill > 0;
    stream_ready       = stream_debt_capped ? floor_stream_ready_r : stream_refill > 0;
  end

  // the turn is judged only on a flit that was packed under it
  always_comb begin
    if (turn_stream_r) begin
      turn_idle   = stream_slots_r == '0;
      turn_spent  = stream_spent <= 0;
      other_ready = axi_ready;
    end else begin
      turn_idle   = axi_slots_r == '0;
      turn_spent  = axi_spent <= 0;
      other_ready = stream_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      turn_stream_r        <= 1'b0;
      packed_stream_turn_r <= 1'b0;
      deficit_axi_r        <= '0;
      deficit_stream_r     <= '0;
      packed_r             <= 1'b0;
      r_first_r            <= 1'b0;
    end else begin
      packed_r <= load;

      if (load) begin
        packed_stream_turn_r <= turn_stream_r;
        if (pick2_take && pick2_ch != BEAT_S) begin
          r_first_r <= pick2_ch == BEAT_W;
        end else if (pick1_take && pick1_ch != BEAT_S) begin
          r_first_r <= pick1_ch == BEAT_W;
        end
      end

      if (packed_r) begin
        deficit_axi_r    <= axi_left;
        deficit_stream_r <= stream_left;
        if (packed_stream_turn_r == turn_stream_r && (turn_idle || turn_spent)) begin
          if (turn_idle || other_ready) begin
            turn_stream_r <= !turn_stream_r;
            if (turn_stream_r) begin
              deficit_stream_r <= turn_idle ? '0 : stream_left;
              deficit_axi_r    <= axi_topped;
            end else begin
              deficit_axi_r    <= turn_idle ? '0 : axi_left;
              deficit_stream_r <= stream_topped;
            end
          end else begin
            // the other class is still in debt, so it only collects its quantum this round
            deficit_axi_r    <= axi_topped;
            deficit_stream_r <= stream_topped;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_hold_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    pack_valid_r && !(i_flit_en && i_pack_ready) |=> pack_valid_r && $stable(
      pack_tags_r
  ) && $stable(
      pack_slots_r
  ));
  a_pop_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_aw_pop <= 2'(i_aw_valid[0]) + 2'(i_aw_valid[1])) && (o_ar_pop <= 2'(i_ar_valid[0]) + 2'(i_ar_valid[1]))
    && (o_w_pop <= 2'(i_w_valid[0]) + 2'(i_w_valid[1])) && (o_r_pop <= 2'(i_r_valid[0]) + 2'(i_r_valid[1]))
    && (o_s_pop <= 2'(i_s_valid[0]) + 2'(i_s_valid[1])));
  a_carry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_len_r <= POS_W'(BEAT_SLOTS));
  a_one_straddle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick2_take |-> pick2_end > POS_W'(SLOTS));
  function automatic logic [POS_W-1:0] class_slots(input logic [SLOTS-1:0][TAG_W-1:0] flit_tags,
                                                   input logic stream);
    logic [POS_W-1:0] count;
    logic is_stream;
    count = '0;
    for (int j = 0; j < SLOTS; j++) begin
      is_stream = flit_tags[j] inside {TAG_S_HDR, TAG_S_DATA, TAG_S_DATA_LAST};
      if (!(flit_tags[j] inside {TAG_EMPTY, TAG_MAC}) && is_stream == stream) begin
        count = count + POS_W'(1);
      end
    end
    return count;
  endfunction

  a_slot_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) packed_r |-> axi_slots_r == class_slots(
      pack_tags_r, 1'b0
  ) && stream_slots_r == class_slots(
      pack_tags_r, 1'b1
  ));
  if (CRYPTO != 0) begin : g_crypt_checks
    a_first_beat_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pick1_take |-> pick1_pos < POS_W'(SLOTS));
    a_one_sstream :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_crypt_on && s_count == 2'd2 |-> s_stream[1] == s_stream[0]);
    a_remainder_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && i_block |-> carry_len_r != '0 && anything && !pick1_found && !aw_ok[0] && !ar_ok[0]
          && !b_ok ##1 carry_len_r == '0);
  end

  a_deficit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deficit_axi_r >= DEBT_LIMIT && deficit_stream_r >= DEBT_LIMIT);
`endif

endmodule
