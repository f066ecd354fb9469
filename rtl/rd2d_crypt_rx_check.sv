module rd2d_crypt_rx_check
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
#(
    parameter int unsigned RECORDS = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // accepted flit, one clock after the input
    input logic                                                       i_valid,
    input logic         [  SEQ_W-1:0]                                 i_seq,
    input logic         [  SLOTS-1:0][    TAG_W-1:0]                  i_tags,
    input crypt_hdr_t                                                 i_crypt,
    input flit_body_t                                                 i_slots,
    input logic                                                       i_member,
    input logic                                                       i_first,
    input logic                                                       i_last,
    input stream_mask_t                                               i_secure,
    input stream_mask_t                                               i_first_carry,
    input stream_mask_t                                               i_set,
    input logic                                                       i_hash_set,
    input logic         [STREAMS-1:0][MAC_CTR_W-1:0]                  i_ctr,
    input logic         [STREAMS-1:0][    SLOTS-1:0]                  i_mask,
    input logic                                                       i_error,
    input stream_mask_t                                               i_error_streams,
    input block_t       [STREAMS-1:0][     SETS-1:0][HASH_POWERS-1:0] i_powers,

    // encrypted J0 blocks
    input logic    [1:0]                      i_j0_valid,
    input logic    [1:0][$clog2(RECORDS)-1:0] i_j0_ptr,
    input stream_t [1:0]                      i_j0_stream,
    input block_t  [1:0]                      i_j0_block,

    output logic         [$clog2(RECORDS)-1:0] o_head,
    output logic                               o_failed,
    output logic         [          SEQ_W-1:0] o_checked_seq,
    output logic                               o_integrity,
    output stream_mask_t                       o_integrity_stream,
    output logic                               o_epoch_checked
);

  localparam int unsigned RECORD_W = $clog2(RECORDS);
  localparam int unsigned HEADER_PAD_W = BLOCK_W - SEQ_W - SLOTS * TAG_W - 4 - $bits(crypt_hdr_t);
  localparam int unsigned POSITION_W = $clog2(STREAMS + 1);

  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [MAC_W-1:0] mac_t;
  typedef logic [POSITION_W-1:0] position_t;

  // seq, then the tags as a little-endian integer, then the crypto bits
  function automatic block_t header_block(input logic [SEQ_W-1:0] seq,
                                          input logic [SLOTS-1:0][TAG_W-1:0] tags,
                                          input crypt_hdr_t crypt);
    return {HEADER_PAD_W'(0), crypt, 4'b0, tags, seq};
  endfunction

  // epoch records, indexed as the input side counts epochs
  logic         [  SEQ_W-1:0]                start_seq_r        [RECORDS];
  logic         [  SEQ_W-1:0]                end_seq_r          [RECORDS];
  stream_mask_t                              carried_r          [RECORDS];
  stream_mask_t                              set_r              [RECORDS];
  logic         [STREAMS-1:0][MAC_CTR_W-1:0] ctr_r              [RECORDS];
  mac_t         [STREAMS-1:0]                sum_r              [RECORDS];
  stream_mask_t                              j0_done_r          [RECORDS];
  logic                                      ghash_done_r       [RECORDS];
  logic                                      mac_done_r         [RECORDS];
  record_t                                   wr_ptr_r;
  record_t                                   rd_ptr_r;
  record_t                                   mac_ptr_r;
  record_t                                   ghash_ptr_r;
  logic                                      open_r;
  logic         [  SEQ_W-1:0]                expected_r;
  logic                                      failed_r;
  logic         [  SEQ_W-1:0]                checked_r;
  logic                                      integrity_r;
  stream_mask_t                              integrity_stream_r;
  logic                                      epoch_checked_r;

  // ghash per stream and key set
  logic                                      feed;
  block_t                                    header;
  logic         [STREAMS-1:0][     SETS-1:0] ghash_valid;
  block_t       [STREAMS-1:0][     SETS-1:0] ghash;
  logic                                      ghash_event;
  logic         [  SEQ_W-1:0]                flit_seq;

  // mac slots
  logic                                      mac_due;
  stream_mask_t                              mac_streams;
  position_t    [STREAMS-1:0]                position;
  position_t                                 mac_count;
  logic         [  SLOTS-1:0]                mac_slot;
  mac_slot_t    [  SLOTS-1:0]                mac_field;
  logic                                      mac_error;
  stream_mask_t                              mac_error_streams;

  // head of the records
  logic                                      head_ended;
  stream_mask_t                              head_carried;
  logic                                      head_complete;
  stream_mask_t                              head_mismatch;
  logic                                      flit_fail;
  logic                                      head_fail;
  logic                                      fail_now;
  logic                                      pop;

  assign flit_seq = i_seq;
  assign header = header_block(i_seq, i_tags, i_crypt);

  // Nothing is hashed after a failure, so an epoch past the limit never
  // reaches the hash units.
  assign feed = i_valid && !failed_r && !i_error;

  // A header names the key set of streams 1 to 3 only in flits with their
  // slots, after earlier header blocks of the epoch were hashed, so each of
  // these streams is hashed under both sets and the check keeps the one
  // named. Every secure flit names the set of stream 0, which has one unit.
  for (genvar n = 0; n < STREAMS; n++) begin : g_stream
    for (genvar s = 0; s < SETS; s++) begin : g_set
      if (n != 0 || s == 0) begin : g_unit
        rd2d_crypt_ghash #(
            .SLOTS      (SLOTS),
            .EPOCH_FLITS(EPOCH_MAX)
        ) u_ghash (
            .i_clk   (i_clk),
            .i_rst_n (i_rst_n && !i_clear),
            .i_valid (feed && i_member && i_secure[n]),
            .i_start (feed && i_first),
            .i_end   (feed && i_last),
            .i_mask  (i_mask[n]),
            .i_header(header),
            .i_slots (i_slots),
            .i_powers(n == 0 ? i_powers[0][i_hash_set] : i_powers[n][s]),
            .o_valid (ghash_valid[n][s]),
            .o_ghash (ghash[n][s])
        );
      end else begin : g_shared
        assign ghash_valid[n][s] = ghash_valid[n][0];
        assign ghash[n][s] = ghash[n][0];
      end
    end
  end

  assign ghash_event = ghash_valid[0][0];

  // The MAC slots of an epoch come first in the flit twelve after its last
  // flit, one per stream that carried a secure slot, in stream order.
  assign mac_due = i_valid && mac_ptr_r != wr_ptr_r
      && end_seq_r[mac_ptr_r] + SEQ_W'(MAC_DISTANCE) == flit_seq;
  assign mac_streams = mac_due ? carried_r[mac_ptr_r] : '0;

  always_comb begin
    mac_count = '0;
    for (int n = 0; n < STREAMS; n++) begin
      position[n] = mac_count;
      mac_count   = mac_count + position_t'(mac_streams[n]);
    end
  end

  always_comb begin
    mac_error = 1'b0;
    mac_error_streams = mac_streams;
    for (int k = 0; k < SLOTS; k++) begin
      mac_slot[k]  = i_tags[k] == TAG_W'(TAG_MAC);
      mac_field[k] = mac_slot_t'(i_slots[k]);
      if (k >= int'(mac_count) && mac_slot[k]) begin
        mac_error = 1'b1;
        mac_error_streams[mac_field[k].stream] = 1'b1;
      end
    end
    for (int n = 0; n < STREAMS; n++) begin
      if (mac_streams[n]) begin
        if (!mac_slot[SLOT_IDX_W'(position[n])] || mac_field[position[n]].stream != stream_t'(n)
            || mac_field[position[n]].ctr != ctr_r[mac_ptr_r][n]) begin
          mac_error = 1'b1;
        end
      end
    end
    mac_error = mac_error && i_valid;
  end

  // head record
  assign head_ended = rd_ptr_r != wr_ptr_r;
  assign head_carried = carried_r[rd_ptr_r];
  assign head_complete = head_ended && (head_carried == '0 || (ghash_done_r[rd_ptr_r]
      && mac_done_r[rd_ptr_r] && (j0_done_r[rd_ptr_r] & head_carried) == head_carried));

  always_comb begin
    for (int n = 0; n < STREAMS; n++) begin
      head_mismatch[n] = head_carried[n] && sum_r[rd_ptr_r][n] != '0;
    end
  end

  assign flit_fail = i_valid && (i_error || mac_error);
  assign head_fail = head_complete && head_mismatch != '0 && !flit_fail;
  assign fail_now = !failed_r && (flit_fail || head_fail);
  assign pop = head_complete && head_mismatch == '0 && !failed_r && !flit_fail;

  // pointers and flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r           <= '0;
      rd_ptr_r           <= '0;
      mac_ptr_r          <= '0;
      ghash_ptr_r        <= '0;
      open_r             <= 1'b0;
      expected_r         <= '0;
      failed_r           <= 1'b0;
      checked_r          <= '0;
      integrity_r        <= 1'b0;
      integrity_stream_r <= '0;
      epoch_checked_r    <= 1'b0;
    end else begin
      if (i_valid) begin
        expected_r <= flit_seq + SEQ_W'(1);
      end
      if (i_valid && i_member) begin
        open_r <= !i_last;
      end
      if (i_valid && i_last) begin
        wr_ptr_r <= wr_ptr_r + RECORD_W'(1);
      end
      if (mac_due) begin
        mac_ptr_r <= mac_ptr_r + RECORD_W'(1);
      end
      if (ghash_event) begin
        ghash_ptr_r <= ghash_ptr_r + RECORD_W'(1);
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + RECORD_W'(1);
      end
      failed_r <= failed_r || fail_now;
      integrity_r <= fail_now;
      integrity_stream_r <= (flit_fail ? i_error_streams | mac_error_streams : '0)
          | (head_fail ? head_mismatch : '0);
      epoch_checked_r <= pop;

      // A flit counts as checked once every flit before it has, and the
      // flits of an epoch wait for the epoch.
      if (!failed_r && !fail_now) begin
        if (head_ended) begin
          checked_r <= start_seq_r[rd_ptr_r];
        end else if (open_r) begin
          checked_r <= start_seq_r[wr_ptr_r];
        end else begin
          checked_r <= expected_r;
        end
      end
    end
  end

  // record fields
  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      start_seq_r[wr_ptr_r]  <= flit_seq;
      ghash_done_r[wr_ptr_r] <= 1'b0;
      mac_done_r[wr_ptr_r]   <= 1'b0;
    end
    if (i_valid && i_last) begin
      end_seq_r[wr_ptr_r] <= flit_seq;
    end
    if (i_valid && i_member) begin
      carried_r[wr_ptr_r] <= (i_first ? '0 : carried_r[wr_ptr_r]) | i_first_carry;
    end
    for (int n = 0; n < STREAMS; n++) begin
      if (i_valid && i_first_carry[n]) begin
        set_r[wr_ptr_r][n] <= i_set[n];
        ctr_r[wr_ptr_r][n] <= i_ctr[n];
      end
    end
    if (mac_due) begin
      mac_done_r[mac_ptr_r] <= 1'b1;
    end
    if (ghash_event) begin
      ghash_done_r[ghash_ptr_r] <= 1'b1;
    end
  end

  // The tag, the encrypted J0 and the received MAC of each stream are summed
  // into one word as they arrive, and the epoch matches when it is zero.
  for (genvar r = 0; r < RECORDS; r++) begin : g_record
    always_ff @(posedge i_clk) begin
      for (int n = 0; n < STREAMS; n++) begin
        mac_t sum;
        logic done;
        sum  = sum_r[r][n];
        done = j0_done_r[r][n];
        for (int p = 0; p < 2; p++) begin
          if (i_j0_valid[p] && i_j0_ptr[p] == record_t'(r) && i_j0_stream[p] == stream_t'(n)) begin
            sum  = sum ^ i_j0_block[p][MAC_W-1:0];
            done = 1'b1;
          end
        end
        if (ghash_event && ghash_ptr_r == record_t'(r)) begin
          sum = sum ^ ghash[n][set_r[r][n]][MAC_W-1:0];
        end
        if (mac_streams[n] && mac_ptr_r == record_t'(r)) begin
          sum = sum ^ mac_field[position[n]].mac;
        end
        if (i_valid && i_first && wr_ptr_r == record_t'(r)) begin
          sum  = '0;
          done = 1'b0;
        end
        sum_r[r][n] <= sum;
        j0_done_r[r][n] <= done;
      end
    end
  end

  assign o_head = rd_ptr_r;
  assign o_failed = failed_r;
  assign o_checked_seq = checked_r;
  assign o_integrity = integrity_r;
  assign o_integrity_stream = integrity_stream_r;
  assign o_epoch_checked = epoch_checked_r;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_control_known :
  assert property (!$isunknown(
      {
        wr_ptr_r,
        rd_ptr_r,
        mac_ptr_r,
        ghash_ptr_r,
        failed_r,
        checked_r,
        o_integrity,
        o_epoch_checked
      }
  ));

  a_records_free :
  assert property (disable iff (!i_rst_n || i_clear)
      i_valid && i_first && !failed_r |-> wr_ptr_r + record_t'(1) != rd_ptr_r);

  a_ghash_in_step :
  assert property (disable iff (!i_rst_n || i_clear) ghash_valid == '0 || ghash_valid == '1);

  a_ghash_of_ended :
  assert property (disable iff (!i_rst_n || i_clear)
      ghash_event && !failed_r |-> ghash_ptr_r != wr_ptr_r);

  a_j0_of_live :
  assert property (disable iff (!i_rst_n || i_clear)
      i_j0_valid[0] && !failed_r |-> i_j0_ptr[0] - rd_ptr_r <= wr_ptr_r - rd_ptr_r);

  a_integrity_once :
  assert property (disable iff (!i_rst_n || i_clear) failed_r |=> !o_integrity);

  a_pop_complete :
  assert property (pop |-> mac_ptr_r != rd_ptr_r || head_carried == '0);
`endif

endmodule
