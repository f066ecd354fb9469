module rd2d_crypt_tx
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
#(
    parameter int unsigned STACK = 0
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_flit_en,
    input  logic                                                  i_clear,
    input  logic                                                  i_bypass,
    input  logic                                                  i_valid,
    input  logic        [  SLOTS-1:0][TAG_W-1:0]                  i_tags,
    input  flit_body_t                                            i_slots,
    input  crypt_pack_t                                           i_crypt,
    output logic                                                  o_ready,
    output logic                                                  o_valid,
    output logic        [  SLOTS-1:0][TAG_W-1:0]                  o_tags,
    output flit_body_t                                            o_slots,
    output crypt_hdr_t                                            o_crypt,
    input  logic                                                  i_ready,
    input  schedule_t   [STREAMS-1:0][ SETS-1:0]                  i_schedule,
    input  block_t      [STREAMS-1:0][ SETS-1:0][HASH_POWERS-1:0] i_powers,
    input  fixed_t      [STREAMS-1:0][ SETS-1:0]                  i_fixed,
    output logic                                                  o_empty
);

  // Every flit taken stays counted until the retry takes it, and the output
  // FIFO holds them all, because the cipher pipelines cannot stop. One entry
  // more than the flits in flight at one flit per clock keeps the rate with
  // a registered ready.
  localparam int unsigned STAGES = AES_LATENCY;
  localparam int unsigned OUT_DEPTH = STAGES + 2;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned CTR_BYTE = 4;
  localparam int unsigned COUNT_BYTE = 12;
  localparam int unsigned BLOCK_COUNT_W = 9;
  localparam int unsigned SEL_ZERO = 0;
  localparam int unsigned SEL_NAMED = 1;
  localparam int unsigned J0_PIPES = SCHEDULES;
  localparam logic [COUNT_W-1:0] J0_COUNT = 32'd1;
  localparam logic [COUNT_W-1:0] FIRST_COUNT = 32'd2;

  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [OUT_PTR_W-1:0] out_ptr_t;
  typedef logic [OUT_COUNT_W-1:0] out_count_t;

  // what travels beside the cipher pipelines
  typedef struct packed {
    logic [SLOTS-1:0][TAG_W-1:0] tags;
    flit_body_t slots;
    crypt_hdr_t hdr;
    logic [SEQ_W-1:0] seq;
    logic member;
    logic first;
    slot_mask_t encrypt;
    slot_mask_t [STREAMS-1:0] hash_mask;
    stream_mask_t hash_valid;
    stream_mask_t hash_set;
    logic [STREAMS-1:0][MAC_CTR_W-1:0] ctr_low;
  } stage_t;

  typedef struct packed {
    logic [SLOTS-1:0][TAG_W-1:0] tags;
    flit_body_t slots;
    crypt_hdr_t hdr;
  } out_entry_t;

  // block with the iv of the fixed field and counter, and a 32-bit count
  function automatic block_t counter_block(input fixed_t fixed, input crypt_ctr_t ctr,
                                           input logic [COUNT_W-1:0] count);
    logic [COUNT_W-1:0] head;
    block_t block;
    head = {fixed, 1'(STACK)};
    for (int i = 0; i < COUNT_W / BYTE_W; i++) begin
      block[BYTE_W*i+:BYTE_W] = head[COUNT_W-BYTE_W*(i+1)+:BYTE_W];
      block[BYTE_W*(COUNT_BYTE+i)+:BYTE_W] = count[COUNT_W-BYTE_W*(i+1)+:BYTE_W];
    end
    for (int i = 0; i < CRYPT_CTR_W / BYTE_W; i++) begin
      block[BYTE_W*(CTR_BYTE+i)+:BYTE_W] = ctr[CRYPT_CTR_W-BYTE_W*(i+1)+:BYTE_W];
    end
    return block;
  endfunction

  function automatic logic is_axi(input logic [TAG_W-1:0] tag);
    return tag >= TAG_AW && tag <= TAG_R_DATA_LAST;
  endfunction

  function automatic logic is_stream(input logic [TAG_W-1:0] tag);
    return tag >= TAG_S_HDR && tag <= TAG_S_DATA_LAST;
  endfunction

  // input
  logic                         take;
  logic                         deliver;
  stream_t                      named;
  logic                         named_secure;
  logic                         zero_secure;
  fixed_t                       fixed_zero;
  fixed_t                       fixed_named;
  crypt_ctr_t                   ctr_zero;
  crypt_ctr_t                   ctr_named;
  block_t       [    SLOTS-1:0] blocks;
  slot_mask_t                   key_sel;
  block_t       [ J0_PIPES-1:0] j0_blocks;
  stage_t                       stage_in;

  // key set of each stream for its hash
  stream_mask_t                 track_set_r;
  stream_mask_t                 track_open_r;
  stream_mask_t                 track_seen_r;
  stream_mask_t                 set_named;
  stream_mask_t                 set_in_flit;
  stream_mask_t                 set_inferred;

  // cipher pipelines
  logic         [   STAGES-1:0] stage_valid_r;
  stage_t       [   STAGES-1:0] stage_r;
  schedule_t    [SCHEDULES-1:0] schedules;
  logic         [    SLOTS-1:0] aes_valid;
  logic         [    SLOTS-1:0] aes_key_sel;
  block_t       [    SLOTS-1:0] keystream;
  logic         [ J0_PIPES-1:0] j0_valid;
  logic         [ J0_PIPES-1:0] j0_key_sel;
  block_t       [ J0_PIPES-1:0] j0_keystream;

  // keystream xor and mac fill
  stage_t                       last;
  logic                         last_valid;
  flit_body_t                   cipher;
  flit_body_t                   filled;

  // output fifo
  out_entry_t   [OUT_DEPTH-1:0] out_r;
  out_entry_t                   out_head;
  out_ptr_t                     out_wr_r;
  out_ptr_t                     out_rd_r;
  out_count_t                   out_count_r;
  out_count_t                   flight_r;
  out_count_t                   flight_nxt;
  logic                         ready_r;
  logic                         out_valid;

  // input
  assign take = i_flit_en && i_valid && ready_r && !i_bypass && !i_clear;
  assign named = i_crypt.hdr.sstream;
  assign zero_secure = i_crypt.member && i_crypt.secure[0];
  assign named_secure = i_crypt.member && named != '0 && i_crypt.secure[named];
  assign fixed_zero = i_fixed[0][i_crypt.hdr.kset0];
  assign fixed_named = i_fixed[named][i_crypt.hdr.ksetn];
  assign ctr_zero = i_crypt.ctr[0];
  assign ctr_named = i_crypt.ctr[named];

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      logic [BLOCK_COUNT_W-1:0] count;
      count = BLOCK_COUNT_W'(i_crypt.index) * BLOCK_COUNT_W'(SLOTS) + BLOCK_COUNT_W'(k)
          + BLOCK_COUNT_W'(FIRST_COUNT);
      key_sel[k] = is_stream(i_tags[k]);
      blocks[k] = key_sel[k] ? counter_block(fixed_named, ctr_named, COUNT_W'(count)) :
          counter_block(fixed_zero, ctr_zero, COUNT_W'(count));
    end
    j0_blocks[SEL_ZERO]  = counter_block(fixed_zero, ctr_zero, J0_COUNT);
    j0_blocks[SEL_NAMED] = counter_block(fixed_named, ctr_named, J0_COUNT);
  end

  // The header names the key set of stream 0 and of the stream whose slots
  // the flit holds. A stream that is secure in a flit without its slots takes
  // the set it last had, or the other set once its counter is back at 0,
  // because only a key switch restarts a counter.
  always_comb begin
    for (int n = 0; n < STREAMS; n++) begin
      set_named[n] = n == 0 ? zero_secure : named_secure && named == stream_t'(n);
      set_inferred[n] = track_set_r[n] ^ (track_seen_r[n] && !track_open_r[n]
          && i_crypt.ctr[n] == '0);
      set_in_flit[n] = set_named[n] ? (n == 0 ? i_crypt.hdr.kset0 : i_crypt.hdr.ksetn)
                                    : set_inferred[n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_set_r  <= '0;
      track_seen_r <= '0;
      track_open_r <= '0;
    end else if (i_clear) begin
      track_open_r <= '0;
    end else if (take) begin
      for (int n = 0; n < STREAMS; n++) begin
        if (set_named[n]) begin
          track_set_r[n]  <= set_in_flit[n];
          track_seen_r[n] <= 1'b1;
        end
        if (i_crypt.member) begin
          track_open_r[n] <= (track_open_r[n] || set_named[n]) && !i_crypt.hdr.eend;
        end
      end
    end
  end

  // pipeline record
  always_comb begin
    stage_in.tags = i_tags;
    stage_in.slots = i_slots;
    stage_in.hdr = i_crypt.hdr;
    stage_in.seq = i_crypt.seq;
    stage_in.member = i_crypt.member;
    stage_in.first = i_crypt.first;
    stage_in.hash_set = set_in_flit;
    stage_in.hash_mask = '0;
    for (int k = 0; k < SLOTS; k++) begin
      stage_in.encrypt[k] = (is_axi(i_tags[k]) && zero_secure) ||
          (is_stream(i_tags[k]) && named_secure);
      if (is_axi(i_tags[k])) begin
        stage_in.hash_mask[0][k] = zero_secure;
      end
      if (is_stream(i_tags[k])) begin
        stage_in.hash_mask[named][k] = named_secure;
      end
    end
    for (int n = 0; n < STREAMS; n++) begin
      stage_in.hash_valid[n] = i_crypt.member && i_crypt.secure[n];
      stage_in.ctr_low[n] = i_crypt.ctr[n][MAC_CTR_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], take};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[STAGES-2:0], stage_in};
  end

  // Both schedules are built per stage from the flit that the stage holds,
  // so one pair serves every cipher pipeline while flits of different
  // streams and key sets follow each other.
  always_comb begin
    schedules[SEL_ZERO][0]  = i_schedule[0][i_crypt.hdr.kset0][0];
    schedules[SEL_NAMED][0] = i_schedule[named][i_crypt.hdr.ksetn][0];
    for (int s = 1; s < ROUND_KEYS; s++) begin
      schedules[SEL_ZERO][s]  = i_schedule[0][stage_r[s-1].hdr.kset0][s];
      schedules[SEL_NAMED][s] = i_schedule[stage_r[s-1].hdr.sstream][stage_r[s-1].hdr.ksetn][s];
    end
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    rd2d_crypt_aes u_aes (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_schedules(schedules),
        .i_valid    (take),
        .i_key_sel  (key_sel[k]),
        .i_block    (blocks[k]),
        .o_valid    (aes_valid[k]),
        .o_key_sel  (aes_key_sel[k]),
        .o_block    (keystream[k])
    );
  end

  // j0 of stream 0 and of the named stream
  for (genvar p = 0; p < J0_PIPES; p++) begin : g_j0
    rd2d_crypt_aes u_aes (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_schedules(schedules),
        .i_valid    (take),
        .i_key_sel  (p == SEL_NAMED),
        .i_block    (j0_blocks[p]),
        .o_valid    (j0_valid[p]),
        .o_key_sel  (j0_key_sel[p]),
        .o_block    (j0_keystream[p])
    );
  end

  // keystream xor
  assign last = stage_r[STAGES-1];
  assign last_valid = stage_valid_r[STAGES-1];

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      cipher[k] = last.slots[k] ^ (keystream[k] & {SLOT_W{last.encrypt[k]}});
    end
  end

  rd2d_crypt_tx_mac u_mac (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_valid     (last_valid),
      .i_member    (last.member),
      .i_first     (last.first),
      .i_seq       (last.seq),
      .i_tags      (last.tags),
      .i_hdr       (last.hdr),
      .i_slots     (cipher),
      .i_hash_valid(last.hash_valid),
      .i_hash_mask (last.hash_mask),
      .i_hash_set  (last.hash_set),
      .i_ctr_low   (last.ctr_low),
      .i_j0        (j0_keystream),
      .i_powers    (i_powers),
      .o_slots     (filled)
  );

  // output fifo
  assign out_valid = out_count_r != '0;
  assign deliver = i_flit_en && out_valid && i_ready && !i_bypass;
  assign flight_nxt = flight_r + out_count_t'(take) - out_count_t'(deliver);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_wr_r    <= '0;
      out_rd_r    <= '0;
      out_count_r <= '0;
      flight_r    <= '0;
      ready_r     <= 1'b0;
    end else begin
      if (last_valid) begin
        out_wr_r <= out_wr_r == out_ptr_t'(OUT_DEPTH - 1) ? '0 : out_wr_r + out_ptr_t'(1);
      end
      if (deliver) begin
        out_rd_r <= out_rd_r == out_ptr_t'(OUT_DEPTH - 1) ? '0 : out_rd_r + out_ptr_t'(1);
      end
      out_count_r <= out_count_r + out_count_t'(last_valid) - out_count_t'(deliver);
      flight_r    <= flight_nxt;
      ready_r     <= flight_nxt < out_count_t'(OUT_DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (last_valid) begin
      out_r[out_wr_r] <= '{tags: last.tags, slots: filled, hdr: last.hdr};
    end
  end

  // the depth is not a power of two, so the read names every entry
  always_comb begin
    out_head = '0;
    for (int e = 0; e < OUT_DEPTH; e++) begin
      if (out_rd_r == out_ptr_t'(e)) begin
        out_head = out_r[e];
      end
    end
  end

  // bypass
  assign o_ready = i_bypass ? i_ready : ready_r && !i_clear;
  assign o_valid = i_bypass ? i_valid : out_valid;
  assign o_tags  = i_bypass ? i_tags : out_head.tags;
  assign o_slots = i_bypass ? i_slots : out_head.slots;
  assign o_crypt = i_bypass ? '0 : out_head.hdr;
  assign o_empty = flight_r == '0;

`ifndef SYNTHESIS
  logic         [EPOCH_INDEX_W-1:0] index_r;
  logic                             epoch_open_r;
  crypt_ctr_t   [      STREAMS-1:0] epoch_ctr_r;
  stream_mask_t                     unnamed_r;
  slot_mask_t                       stream_slots;
  out_entry_t                       offer;
  logic                             offer_held;

  assign offer = '{tags: o_tags, slots: o_slots, hdr: o_crypt};
  assign offer_held = o_valid && !i_bypass && !(i_flit_en && i_ready) && !i_clear;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      stream_slots[k] = is_stream(last.tags[k]);
    end
  end

  // epoch order at the input, and streams hashed before the header named their set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      index_r      <= '0;
      epoch_open_r <= 1'b0;
      epoch_ctr_r  <= '0;
      unnamed_r    <= '0;
    end else if (take && i_crypt.member) begin
      index_r      <= i_crypt.index;
      epoch_open_r <= !i_crypt.hdr.eend;
      epoch_ctr_r  <= i_crypt.ctr;
      for (int n = 0; n < STREAMS; n++) begin
        unnamed_r[n] <= !i_crypt.hdr.eend && !track_open_r[n] && !set_named[n]
            && (unnamed_r[n] || i_crypt.secure[n]);
      end
    end
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_controls_known :
  assert property (!$isunknown({i_clear, i_bypass, o_ready, o_valid, o_empty}));

  a_input_known :
  assert property (take |-> !$isunknown({i_tags, i_crypt}));

  // counter blocks never repeat within an epoch
  a_first_index :
  assert property (take && i_crypt.member && i_crypt.first |-> i_crypt.index == '0 && !epoch_open_r);

  a_next_index :
  assert property (take && i_crypt.member && !i_crypt.first |->
                   epoch_open_r && i_crypt.index == index_r + 1'b1);

  a_epoch_counter :
  assert property (take && i_crypt.member && !i_crypt.first |-> i_crypt.ctr == epoch_ctr_r);

  // a stream hashed under an inferred set before the flit that names it
  a_inferred_set :
  assert property (take && |(set_named & unnamed_r) |->
                   (set_in_flit & set_named & unnamed_r) == (set_inferred & set_named & unnamed_r));

  a_keystream_ready :
  assert property (last_valid |-> &aes_valid && &j0_valid);

  a_key_sel_travels :
  assert property (last_valid |-> j0_key_sel == J0_PIPES'(1 << SEL_NAMED));

  a_slot_key_sel :
  assert property (last_valid |-> ((aes_key_sel ^ stream_slots) & last.encrypt) == '0);

  a_latency :
  assert property (take ##1 !i_clear [* STAGES] |-> ##1 out_valid);

  a_fifo_room :
  assert property (last_valid |-> out_count_r < out_count_t'(OUT_DEPTH) || deliver);

  a_flight_bound :
  assert property (flight_r <= out_count_t'(OUT_DEPTH) && out_count_r <= flight_r);

  a_hold_offer :
  assert property (offer_held |=> o_valid && $stable(offer));
`endif

endmodule
