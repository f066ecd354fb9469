module rd2d_flit_rx_unpack
  import rd2d_pkg::*;
#(
    localparam int unsigned POS_W   = 3,
    localparam int unsigned R_CTX_W = 2 + ID_W,
    localparam int unsigned S_CTX_W = TUSER_W + TDEST_W
) (
    input  logic       [  SLOTS-1:0][     TAG_W-1:0] i_tags,
    input  flit_body_t                               i_slots,
    input  logic       [  POS_W-1:0]                 i_pos_w,
    input  logic       [  POS_W-1:0]                 i_pos_r,
    input  logic       [  POS_W-1:0]                 i_pos_s,
    input  logic       [R_CTX_W-1:0]                 i_r_ctx,
    input  logic       [S_CTX_W-1:0]                 i_s_ctx,
    output logic       [  SLOTS-1:0]                 o_end_w,
    output logic       [  SLOTS-1:0]                 o_end_r,
    output logic       [  SLOTS-1:0]                 o_end_s,
    output logic       [ NUM_CH-1:0][SLOT_IDX_W-1:0] o_added,
    output logic       [  POS_W-1:0]                 o_pos_w,
    output logic       [  POS_W-1:0]                 o_pos_r,
    output logic       [  POS_W-1:0]                 o_pos_s,
    output logic       [R_CTX_W-1:0]                 o_r_ctx,
    output logic       [S_CTX_W-1:0]                 o_s_ctx
);

  localparam int unsigned CNT_W = SLOT_IDX_W;
  localparam int unsigned REACH_W = CNT_W + 1;

  logic [SLOTS-1:0] is_aw;
  logic [SLOTS-1:0] is_ar;
  logic [SLOTS-1:0] is_b;
  logic [SLOTS-1:0] is_w_data;
  logic [SLOTS-1:0] is_r_data;
  logic [SLOTS-1:0] is_s_data;
  logic [SLOTS-1:0] is_r_hdr;
  logic [SLOTS-1:0] is_s_hdr;

  // tag decode
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      is_aw[i] = i_tags[i] == TAG_AW;
      is_ar[i] = i_tags[i] == TAG_AR;
      is_b[i] = i_tags[i] == TAG_B;
      is_w_data[i] = i_tags[i] == TAG_W_DATA || i_tags[i] == TAG_W_DATA_LAST;
      is_r_data[i] = i_tags[i] == TAG_R_DATA || i_tags[i] == TAG_R_DATA_LAST;
      is_s_data[i] = i_tags[i] == TAG_S_DATA || i_tags[i] == TAG_S_DATA_LAST;
      is_r_hdr[i] = i_tags[i] == TAG_R_HDR;
      is_s_hdr[i] = i_tags[i] == TAG_S_HDR;
    end
  end

  // A beat ends on the data slot whose position in the beat is the last one.
  // Each slot counts the data slots below it on its own so that no carry chain
  // runs across the flit. Positions wrap at BEAT_SLOTS, the range of POS_W.
  function automatic logic [SLOTS-1:0] beat_ends(logic [SLOTS-1:0] data, logic [POS_W-1:0] pos);
    logic [SLOTS-1:0] ends;
    logic [SLOTS-1:0] below;
    logic [POS_W-1:0] at;
    for (int i = 0; i < SLOTS; i++) begin
      below = data & ((SLOTS'(1) << i) - 1'b1);
      at = pos + POS_W'($countones(below));
      ends[i] = data[i] && at == POS_W'(BEAT_SLOTS - 1);
    end
    return ends;
  endfunction

  function automatic logic [CNT_W-1:0] count(logic [SLOTS-1:0] vec);
    return CNT_W'($countones(vec));
  endfunction

  // beat ends for the writes, positions and entries from the slot counts
  logic [REACH_W-1:0] w_reach;
  logic [REACH_W-1:0] r_reach;
  logic [REACH_W-1:0] s_reach;

  assign o_end_w = beat_ends(is_w_data, i_pos_w);
  assign o_end_r = beat_ends(is_r_data, i_pos_r);
  assign o_end_s = beat_ends(is_s_data, i_pos_s);
  assign w_reach = REACH_W'(i_pos_w) + REACH_W'(count(is_w_data));
  assign r_reach = REACH_W'(i_pos_r) + REACH_W'(count(is_r_data));
  assign s_reach = REACH_W'(i_pos_s) + REACH_W'(count(is_s_data));
  assign o_pos_w = w_reach[POS_W-1:0];
  assign o_pos_r = r_reach[POS_W-1:0];
  assign o_pos_s = s_reach[POS_W-1:0];

  logic [  CNT_W-1:0] aw_count;
  logic [  CNT_W-1:0] ar_count;
  logic [B_CNT_W-1:0] b_count;
  logic               b_found;

  assign aw_count = count(is_aw);
  assign ar_count = count(is_ar);

  // first b slot only
  always_comb begin
    b_count = '0;
    b_found = 1'b0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (is_b[i]) begin
        b_count = i_slots[i][B_CNT_W-1:0];
        b_found = 1'b1;
      end
    end
  end

  // entries this flit adds, as many as the write ports take
  always_comb begin
    o_added = '0;
    o_added[CH_AW] = aw_count > CNT_W'(MSG_PER_FLIT) ? CNT_W'(MSG_PER_FLIT) : aw_count;
    o_added[CH_AR] = ar_count > CNT_W'(MSG_PER_FLIT) ? CNT_W'(MSG_PER_FLIT) : ar_count;
    o_added[CH_B] = !b_found ? '0 : b_count > B_CNT_W'(B_PER_SLOT) ? CNT_W'(B_PER_SLOT) : CNT_W'(b_count);
    o_added[CH_W] = CNT_W'(w_reach[REACH_W-1:POS_W]);
    o_added[CH_R] = CNT_W'(r_reach[REACH_W-1:POS_W]);
    o_added[CH_S] = CNT_W'(s_reach[REACH_W-1:POS_W]);
  end

  // contexts after this flit
  always_comb begin
    o_r_ctx = i_r_ctx;
    o_s_ctx = i_s_ctx;
    for (int i = 0; i < SLOTS; i++) begin
      if (is_r_hdr[i]) begin
        o_r_ctx = i_slots[i][R_CTX_W-1:0];
      end
      if (is_s_hdr[i]) begin
        o_s_ctx = i_slots[i][S_CTX_W-1:0];
      end
    end
  end

endmodule
