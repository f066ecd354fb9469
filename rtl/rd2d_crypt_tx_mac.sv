module rd2d_crypt_tx_mac
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // flits after the keystream xor, one per clock
    input logic                                                         i_valid,
    input logic                                                         i_member,
    input logic                                                         i_first,
    input logic         [    SEQ_W-1:0]                                 i_seq,
    input logic         [    SLOTS-1:0][    TAG_W-1:0]                  i_tags,
    input crypt_hdr_t                                                   i_hdr,
    input flit_body_t                                                   i_slots,
    input stream_mask_t                                                 i_hash_valid,
    input logic         [  STREAMS-1:0][    SLOTS-1:0]                  i_hash_mask,
    input stream_mask_t                                                 i_hash_set,
    input logic         [  STREAMS-1:0][MAC_CTR_W-1:0]                  i_ctr_low,
    input block_t       [SCHEDULES-1:0]                                 i_j0,
    input block_t       [  STREAMS-1:0][     SETS-1:0][HASH_POWERS-1:0] i_powers,

    // the same flit with its mac slots filled
    output flit_body_t o_slots
);

  // Tags wait from the end of their epoch until the flit that carries them,
  // 12 flits later, so at most 13 epochs are held.
  localparam int unsigned HASH_LATENCY = 8;
  localparam int unsigned TAG_DEPTH = 16;
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned HEADER_TAGS_W = 64;
  localparam int unsigned J0_ZERO = 0;
  localparam int unsigned J0_NAMED = 1;

  typedef logic [TAG_PTR_W-1:0] tag_ptr_t;
  typedef logic [TAG_COUNT_W-1:0] tag_count_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    stream_mask_t streams;
    logic [STREAMS-1:0][MAC_CTR_W-1:0] ctr;
    logic [STREAMS-1:0][MAC_W-1:0] tag;
    logic hashed;
  } tag_entry_t;

  typedef struct packed {
    logic valid;
    tag_ptr_t ptr;
  } hash_wait_t;

  block_t                                           header;
  logic                                             hash_rst_n;
  logic                                             hash_start;
  logic                                             hash_end;
  block_t       [     STREAMS-1:0][HASH_POWERS-1:0] powers;
  logic         [     STREAMS-1:0]                  ghash_valid;
  block_t       [     STREAMS-1:0]                  ghash;

  // epoch of each stream
  stream_mask_t                                     carries;
  stream_mask_t                                     carried_r;
  stream_mask_t                                     mac_streams;
  logic         [     STREAMS-1:0][      MAC_W-1:0] j0_r;
  logic         [     STREAMS-1:0][      MAC_W-1:0] j0_epoch;

  // tags
  tag_entry_t   [   TAG_DEPTH-1:0]                  tags_r;
  tag_ptr_t                                         wr_r;
  tag_ptr_t                                         rd_r;
  tag_count_t                                       count_r;
  hash_wait_t   [HASH_LATENCY-1:0]                  wait_r;
  hash_wait_t                                       wait_in;
  logic                                             push;
  logic                                             pop;
  logic         [       SLOTS-1:0]                  mac_mask;
  tag_entry_t                                       head;
  mac_slot_t    [       SLOTS-1:0]                  mac_slots;

  // header block: seq, the tags as a little-endian integer, the crypto bits
  always_comb begin
    header = '0;
    header[0+:SEQ_W] = i_seq;
    header[BYTE_W+:HEADER_TAGS_W] = HEADER_TAGS_W'(i_tags);
    header[BYTE_W*(1+HEADER_TAGS_W/BYTE_W)+:$bits(crypt_hdr_t)] = i_hdr;
  end

  // ghash per stream
  assign hash_rst_n = i_rst_n && !i_clear;
  assign hash_start = i_valid && i_member && i_first;
  assign hash_end   = i_valid && i_member && i_hdr.eend;

  for (genvar n = 0; n < STREAMS; n++) begin : g_stream
    assign powers[n] = i_powers[n][i_hash_set[n]];

    rd2d_crypt_ghash #(
        .SLOTS      (SLOTS),
        .EPOCH_FLITS(EPOCH_MAX)
    ) u_ghash (
        .i_clk   (i_clk),
        .i_rst_n (hash_rst_n),
        .i_valid (i_valid && i_hash_valid[n]),
        .i_start (hash_start),
        .i_end   (hash_end),
        .i_mask  (i_hash_mask[n]),
        .i_header(header),
        .i_slots (i_slots),
        .i_powers(powers[n]),
        .o_valid (ghash_valid[n]),
        .o_ghash (ghash[n])
    );
  end

  // streams that carried a secure slot, with their j0 keystream
  always_comb begin
    for (int n = 0; n < STREAMS; n++) begin
      carries[n]  = i_valid && i_member && |i_hash_mask[n];
      j0_epoch[n] = j0_r[n];
      if (carries[n]) begin
        j0_epoch[n] = i_j0[n==0?J0_ZERO : J0_NAMED][MAC_W-1:0];
      end
    end
    mac_streams = carried_r | carries;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      carried_r <= '0;
    end else if (i_valid && i_member) begin
      carried_r <= i_hdr.eend ? '0 : mac_streams;
    end
  end

  always_ff @(posedge i_clk) begin
    j0_r <= j0_epoch;
  end

  // tag queue
  assign push = hash_end && mac_streams != '0;
  assign wait_in = '{valid: push, ptr: wr_r};

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      mac_mask[k] = i_tags[k] == TAG_MAC;
    end
  end

  assign pop  = i_valid && mac_mask != '0;
  assign head = tags_r[rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_r    <= '0;
      rd_r    <= '0;
      count_r <= '0;
      wait_r  <= '0;
    end else begin
      wr_r    <= wr_r + tag_ptr_t'(push);
      rd_r    <= rd_r + tag_ptr_t'(pop);
      count_r <= count_r + tag_count_t'(push) - tag_count_t'(pop);
      wait_r  <= {wait_r[HASH_LATENCY-2:0], wait_in};
    end
  end

  // The tag is stored as the j0 keystream at the end of the epoch, and the
  // ghash is added when it comes out 8 clocks later.
  always_ff @(posedge i_clk) begin
    if (push) begin
      tags_r[wr_r] <= '{
          seq: i_seq,
          streams: mac_streams,
          ctr: i_ctr_low,
          tag: j0_epoch,
          hashed: 1'b0
      };
    end
    if (wait_r[HASH_LATENCY-1].valid) begin
      for (int n = 0; n < STREAMS; n++) begin
        tags_r[wait_r[HASH_LATENCY-1].ptr].tag[n] <= tags_r[wait_r[HASH_LATENCY-1].ptr].tag[n]
            ^ ghash[n][MAC_W-1:0];
      end
      tags_r[wait_r[HASH_LATENCY-1].ptr].hashed <= 1'b1;
    end
  end

  // mac fill
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      mac_slots[k] = i_slots[k];
      mac_slots[k].mac = head.tag[mac_slots[k].stream];
      o_slots[k] = mac_mask[k] ? mac_slots[k] : i_slots[k];
    end
  end

`ifndef SYNTHESIS
  stream_mask_t             slot_streams;
  logic                     slots_in_order;
  logic                     counters_match;
  logic         [SLOTS-1:0] mac_first;

  always_comb begin
    slot_streams   = '0;
    slots_in_order = 1'b1;
    counters_match = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      mac_first[k] = k < $countones(mac_mask);
      if (mac_mask[k]) begin
        if (slot_streams >> mac_slots[k].stream != '0) slots_in_order = 1'b0;
        slot_streams[mac_slots[k].stream] = 1'b1;
        if (mac_slots[k].ctr != head.ctr[mac_slots[k].stream]) counters_match = 1'b0;
      end
    end
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || i_clear); a_controls_known :
  assert property (!$isunknown({i_valid, push, pop}));

  a_hash_in_step :
  assert property (ghash_valid == {STREAMS{ghash_valid[0]}});

  a_hash_with_tag :
  assert property (wait_r[HASH_LATENCY-1].valid |-> ghash_valid[0]);

  a_tag_room :
  assert property (push |-> count_r < tag_count_t'(TAG_DEPTH) || pop);

  // the mac slots are those of the epoch that ended 12 flits before
  a_mac_pending :
  assert property (pop |-> count_r != '0 && head.hashed);

  a_mac_streams :
  assert property (pop |-> slot_streams == head.streams);

  a_mac_order :
  assert property (pop |-> slots_in_order && mac_mask == mac_first);

  a_mac_counters :
  assert property (pop |-> counters_match);

  a_mac_distance :
  assert property (pop |-> i_seq == head.seq + SEQ_W'(MAC_DISTANCE));
`endif

endmodule
