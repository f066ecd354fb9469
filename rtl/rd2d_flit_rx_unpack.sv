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
    output logic       [  SLOTS-1:0]                 o_data_w,
    output logic       [  SLOTS-1:0]                 o_data_r,
    output logic       [  SLOTS-1:0]                 o_data_s,
    output logic       [R_CTX_W-1:0]                 o_r_ctx,
    output logic       [S_CTX_W-1:0]                 o_s_ctx
);

  localparam int unsigned CNT_W = SLOT_IDX_W;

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
  // runs across the flit. The registered position is turned into the count that
  // must lie below the end, which leaves a compare rather than an add behind the
  // late slot counts. Positions wrap at BEAT_SLOTS, the range of POS_W.
  function automatic logic [SLOTS-1:0] beat_ends(logic [SLOTS-1:0] data, logic [POS_W-1:0] pos);
    logic [SLOTS-1:0] ends;
    logic [SLOTS-1:0] below;
    logic [POS_W-1:0] needed;
    needed = POS_W'(BEAT_SLOTS - 1) - pos;
    for (int i = 0; i < SLOTS; i++) begin
      below   = data & ((SLOTS'(1) << i) - 1'b1);
      ends[i] = data[i] && POS_W'($countones(below)) == needed;
    end
    return ends;
  endfunction

  function automatic logic [CNT_W-1:0] count(logic [SLOTS-1:0] vec);
    return CNT_W'($countones(vec));
  endfunction

  // beat ends and data slots
  assign o_end_w  = beat_ends(is_w_data, i_pos_w);
  assign o_end_r  = beat_ends(is_r_data, i_pos_r);
  assign o_end_s  = beat_ends(is_s_data, i_pos_s);
  assign o_data_w = is_w_data;
  assign o_data_r = is_r_data;
  assign o_data_s = is_s_data;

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

  // Entries this flit adds on the message channels, as many as the write ports
  // take. Data beats are left at zero here and counted from the registered beat
  // ends a stage later, because a carry out of the slot count misses the clock.
  always_comb begin
    o_added = '0;
    o_added[CH_AW] = aw_count > CNT_W'(MSG_PER_FLIT) ? CNT_W'(MSG_PER_FLIT) : aw_count;
    o_added[CH_AR] = ar_count > CNT_W'(MSG_PER_FLIT) ? CNT_W'(MSG_PER_FLIT) : ar_count;
    o_added[CH_B] = !b_found ? '0 : b_count > B_CNT_W'(B_PER_SLOT) ? CNT_W'(B_PER_SLOT) : CNT_W'(b_count);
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
