module rd2d_crypt_rx
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
#(
    parameter int unsigned STACK = 0
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_clear,
    input  logic                                                     i_bypass,
    input  logic                                                     i_valid,
    input  flit_hdr_t                                                i_hdr,
    input  flit_body_t                                               i_slots,
    input  stream_mask_t                                             i_secure,
    input  logic                                                     i_change_valid,
    input  stream_mask_t                                             i_change_secure,
    input  logic            [  SEQ_W-1:0]                            i_change_seq,
    output logic                                                     o_valid,
    output flit_hdr_t                                                o_hdr,
    output flit_body_t                                               o_slots,
    output logic            [  SEQ_W-1:0]                            o_checked_seq,
    input  schedule_t       [STREAMS-1:0][SETS-1:0]                  i_schedule,
    input  block_t          [STREAMS-1:0][SETS-1:0][HASH_POWERS-1:0] i_powers,
    input  fixed_t          [STREAMS-1:0][SETS-1:0]                  i_fixed,
    input  logic            [STREAMS-1:0][SETS-1:0]                  i_key_valid,
    input  stream_mask_t                                             i_rx_set,
    output stream_mask_t                                             o_rx_switch,
    output stream_mask_t                                             o_rx_retire,
    input  crypt_exchange_t                                          i_exchange,
    output logic                                                     o_integrity,
    output stream_mask_t                                             o_integrity_stream,
    output logic                                                     o_epoch_checked,
    output crypt_ctr_t      [STREAMS-1:0]                            o_rx_ctr
);

  localparam int unsigned LATENCY = AES_LATENCY + 1;
  localparam int unsigned DELAY = AES_LATENCY;
  localparam int unsigned RECORDS = 32;
  localparam int unsigned RECORD_W = $clog2(RECORDS);
  localparam int unsigned INT_W = 32;
  localparam int unsigned FLIT_BLOCKS = 15;
  localparam int unsigned BLOCK_BASE = 2;
  localparam int unsigned IV_W = 96;
  localparam int unsigned CHUNK_W = 16;
  localparam logic [SEQ_W-1:0] HALF_SEQ = SEQ_W'(1 << (SEQ_W - 1));

  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [INT_W-1:0] count_t;
  typedef logic [IV_W-1:0] iv_t;
  typedef logic [SLOTS-1:0] slot_mask_t;

  // integers go into blocks most significant byte first
  function automatic iv_t iv_of(input fixed_t fixed, input crypt_ctr_t ctr);
    logic [INT_W-1:0] head;
    iv_t iv;
    head = {fixed, STACK[0]};
    for (int i = 0; i < INT_W / BYTE_W; i++) begin
      iv[BYTE_W*i+:BYTE_W] = head[INT_W-BYTE_W*(i+1)+:BYTE_W];
    end
    for (int i = 0; i < CRYPT_CTR_W / BYTE_W; i++) begin
      iv[INT_W+BYTE_W*i+:BYTE_W] = ctr[CRYPT_CTR_W-BYTE_W*(i+1)+:BYTE_W];
    end
    return iv;
  endfunction

  // The counter is stepped in chunks that each take the carry of the chunks
  // below at once, because a plain 64-bit increment was synthesized as one
  // carry chain and missed 533 MHz.
  function automatic crypt_ctr_t increment(input crypt_ctr_t value);
    crypt_ctr_t result;
    logic carry;
    carry = 1'b1;
    for (int c = 0; c < CRYPT_CTR_W / CHUNK_W; c++) begin
      result[CHUNK_W*c+:CHUNK_W] = value[CHUNK_W*c+:CHUNK_W] + CHUNK_W'(carry);
      carry = carry && &value[CHUNK_W*c+:CHUNK_W];
    end
    return result;
  endfunction

  function automatic block_t counter_block(input iv_t iv, input count_t count);
    block_t block;
    block[IV_W-1:0] = iv;
    for (int i = 0; i < INT_W / BYTE_W; i++) begin
      block[IV_W+BYTE_W*i+:BYTE_W] = count[INT_W-BYTE_W*(i+1)+:BYTE_W];
    end
    return block;
  endfunction

  function automatic slot_mask_t named_slots(input logic [SLOTS-1:0][TAG_W-1:0] tags,
                                             input stream_t named);
    slot_mask_t mask;
    for (int k = 0; k < SLOTS; k++) begin
      mask[k] = tags[k] >= TAG_W'(TAG_S_HDR) && tags[k] <= TAG_W'(TAG_S_DATA_LAST) && named != '0;
    end
    return mask;
  endfunction

  // input flit
  logic                                            take;
  crypt_hdr_t                                      crypt;
  slot_mask_t                                      axi_slot;
  slot_mask_t                                      stream_slot;
  slot_mask_t                                      message;
  logic                                            member;
  logic                                            first;
  logic                                            last;
  logic                                            too_long;
  logic         [EPOCH_INDEX_W-1:0]                index;
  count_t                                          base_next;
  count_t       [        SLOTS-1:0]                slot_count;
  crypt_ctr_t   [      STREAMS-1:0]                ctr_after;
  stream_mask_t                                    flit_secure;
  logic                                            apply_change;
  stream_mask_t                                    carries;
  stream_mask_t                                    keyed;
  stream_mask_t                                    flit_set;
  stream_mask_t                                    carried_before;
  stream_mask_t                                    bound_before;
  stream_mask_t                                    first_carry;
  stream_mask_t                                    active_set;
  stream_mask_t                                    switch_seen;
  stream_mask_t                                    switch_made;
  stream_mask_t                                    bad_set;
  stream_mask_t                                    moved_set;
  stream_mask_t                                    early_switch;
  stream_mask_t                                    error_streams;
  logic                                            flit_error;
  crypt_ctr_t   [      STREAMS-1:0]                ctr_used;
  logic         [        SEQ_W-1:0]                expected_nxt;
  logic         [        SEQ_W-1:0]                change_distance;

  // epoch state at the input
  logic         [        SEQ_W-1:0]                expected_r;
  logic                                            open_r;
  logic         [EPOCH_INDEX_W-1:0]                index_r;
  stream_mask_t                                    carried_r;
  stream_mask_t                                    bound_r;
  stream_mask_t                                    bound_set_r;
  crypt_ctr_t   [      STREAMS-1:0]                epoch_ctr_r;
  crypt_ctr_t   [      STREAMS-1:0]                ctr_r;
  record_t                                         epoch_ptr_r;

  // settings, switch and retire
  stream_mask_t                                    secure_r;
  logic                                            changed_r;
  logic                                            change_pending_r;
  stream_mask_t                                    change_secure_r;
  logic         [        SEQ_W-1:0]                change_seq_r;
  stream_mask_t                                    switch_r;
  stream_mask_t                                    retire_r;
  stream_mask_t                                    retire_wait_r;
  record_t      [      STREAMS-1:0]                retire_ptr_r;
  stream_mask_t                                    retire_now;
  logic                                            exchange_here;

  // keystream
  logic                                            pipe_rst_n;
  iv_t                                             iv_axi;
  iv_t                                             iv_named;
  block_t       [        SLOTS-1:0]                slot_block;
  schedule_t    [    SCHEDULES-1:0]                schedules;
  logic         [       ROUNDS-1:0]                set_axi_r;
  stream_t      [       ROUNDS-1:0]                named_r;
  logic         [       ROUNDS-1:0]                set_named_r;
  logic         [        SLOTS-1:0]                key_valid;
  logic         [        SLOTS-1:0]                key_sel;
  logic         [        SLOTS-1:0]                key_sel_out;
  block_t       [        SLOTS-1:0]                keystream;
  logic                                            j0_axi_in;
  logic                                            j0_named_in;
  logic         [              1:0]                j0_valid;
  logic         [              1:0]                j0_sel;
  block_t       [              1:0]                j0_block;
  record_t      [        DELAY-1:0]                j0_ptr_r;
  stream_t      [        DELAY-1:0]                j0_stream_r;

  // flit pipeline, entry 0 is the check stage
  logic         [        DELAY-1:0]                pipe_valid_r;
  flit_hdr_t    [        DELAY-1:0]                pipe_hdr_r;
  flit_body_t   [        DELAY-1:0]                pipe_slots_r;
  slot_mask_t   [        DELAY-1:0]                pipe_decrypt_r;
  slot_mask_t                                      decrypt;
  logic                                            out_valid_r;
  flit_hdr_t                                       out_hdr_r;
  flit_body_t                                      out_slots_r;

  // check stage
  logic                                            check_member_r;
  logic                                            check_first_r;
  logic                                            check_last_r;
  stream_mask_t                                    check_secure_r;
  stream_mask_t                                    check_first_carry_r;
  stream_mask_t                                    check_set_r;
  logic                                            check_hash_set_r;
  logic         [      STREAMS-1:0][MAC_CTR_W-1:0] check_ctr_r;
  slot_mask_t   [      STREAMS-1:0]                check_mask_r;
  logic                                            check_error_r;
  stream_mask_t                                    check_error_streams_r;
  slot_mask_t   [      STREAMS-1:0]                stream_mask;
  record_t                                         head;
  logic                                            failed;
  logic         [        SEQ_W-1:0]                checked_seq;

  assign take = i_valid && !i_bypass;
  assign crypt = i_hdr.crypt;
  assign pipe_rst_n = i_rst_n && !i_clear;

  // slot classes
  assign stream_slot = named_slots(i_hdr.tags, crypt.sstream);

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      axi_slot[k] = i_hdr.tags[k] >= TAG_W'(TAG_AW) && i_hdr.tags[k] <= TAG_W'(TAG_R_DATA_LAST);
      message[k]  = i_hdr.tags[k] != TAG_W'(TAG_EMPTY) && i_hdr.tags[k] != TAG_W'(TAG_MAC);
    end
  end

  // epoch membership
  assign member = |message || crypt.eend;
  assign first = member && !open_r;
  assign last = member && crypt.eend;
  assign too_long = member && open_r && index_r == EPOCH_INDEX_W'(EPOCH_MAX - 1);
  assign index = first ? '0 : index_r + EPOCH_INDEX_W'(1);

  // The block counts and the counter after the epoch are formed from the
  // registers alone, and the flit only selects, to keep the adders off the
  // path from the flit header.
  assign base_next = count_t'(index_r) * count_t'(FLIT_BLOCKS) + count_t'(FLIT_BLOCKS + BLOCK_BASE);

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_count[k] = first ? count_t'(BLOCK_BASE + k) : base_next + count_t'(k);
    end
  end

  // A change applies from the flit that carries the announced number.
  assign apply_change = change_pending_r && i_hdr.seq == change_seq_r;
  assign flit_secure  = apply_change ? change_secure_r : secure_r;

  // streams of the flit and their key sets
  always_comb begin
    for (int n = 0; n < STREAMS; n++) begin
      if (n == 0) begin
        carries[n] = member && flit_secure[n] && |axi_slot;
        keyed[n] = member && flit_secure[n];
        flit_set[n] = crypt.kset0;
      end else begin
        carries[n] = member && flit_secure[n] && crypt.sstream == stream_t'(n) && |stream_slot;
        keyed[n] = carries[n];
        flit_set[n] = crypt.ksetn;
      end
    end
  end

  // The key engine shows a switch one clock after the pulse, so the pulse
  // itself stands in for it at the flit that follows.
  assign active_set = i_rx_set ^ switch_r;
  assign carried_before = open_r ? carried_r : '0;
  assign bound_before = open_r ? bound_r : '0;
  assign first_carry = carries & ~carried_before;
  assign switch_seen = first_carry & (flit_set ^ active_set);

  always_comb begin
    for (int n = 0; n < STREAMS; n++) begin
      bad_set[n] = keyed[n] && !i_key_valid[n][flit_set[n]];
      moved_set[n] = keyed[n] && bound_before[n] && flit_set[n] != bound_set_r[n];
      early_switch[n] = switch_seen[n] && retire_wait_r[n];
      if (carried_before[n]) begin
        ctr_used[n]  = epoch_ctr_r[n];
        ctr_after[n] = increment(epoch_ctr_r[n]);
      end else if (switch_seen[n]) begin
        ctr_used[n]  = '0;
        ctr_after[n] = CRYPT_CTR_W'(1);
      end else begin
        ctr_used[n]  = ctr_r[n];
        ctr_after[n] = increment(ctr_r[n]);
      end
    end
  end

  // An epoch past the limit fails every stream secure in it.
  assign error_streams = bad_set | moved_set | early_switch | (too_long ? flit_secure : '0);
  assign flit_error = take && (error_streams != '0 || too_long);
  assign switch_made = take && !failed ? switch_seen & ~bad_set & ~moved_set & ~early_switch : '0;

  // settings
  assign expected_nxt = take ? i_hdr.seq + SEQ_W'(1) : expected_r;
  assign change_distance = expected_nxt - i_change_seq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      secure_r         <= '0;
      changed_r        <= 1'b0;
      change_pending_r <= 1'b0;
      change_secure_r  <= '0;
      change_seq_r     <= '0;
    end else begin
      // i_secure moves to the new setting with the announcement, ahead of the flits that the
      // change applies to, so it is followed only until the first announcement.
      if (!changed_r && !i_change_valid) begin
        secure_r <= i_secure;
      end
      if (take && apply_change) begin
        secure_r         <= change_secure_r;
        changed_r        <= 1'b1;
        change_pending_r <= 1'b0;
      end
      if (i_change_valid) begin
        changed_r <= 1'b1;
        if (change_distance < HALF_SEQ) begin
          secure_r         <= i_change_secure;
          change_pending_r <= 1'b0;
        end else begin
          change_pending_r <= 1'b1;
          change_secure_r  <= i_change_secure;
          change_seq_r     <= i_change_seq;
        end
      end
    end
  end

  // epoch state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      expected_r  <= '0;
      open_r      <= 1'b0;
      index_r     <= '0;
      carried_r   <= '0;
      bound_r     <= '0;
      bound_set_r <= '0;
      epoch_ctr_r <= '0;
      epoch_ptr_r <= '0;
    end else begin
      if (i_valid) begin
        expected_r <= i_hdr.seq + SEQ_W'(1);
      end
      if (take && member) begin
        open_r    <= !crypt.eend;
        index_r   <= index;
        carried_r <= carried_before | carries;
        bound_r   <= bound_before | keyed;
        for (int n = 0; n < STREAMS; n++) begin
          if (keyed[n] && !bound_before[n]) begin
            bound_set_r[n] <= flit_set[n];
          end
          if (first_carry[n]) begin
            epoch_ctr_r[n] <= ctr_used[n];
          end
        end
        if (crypt.eend) begin
          epoch_ptr_r <= epoch_ptr_r + RECORD_W'(1);
        end
      end
    end
  end

  // Counters survive a link reset and are loaded by the exchange.
  assign exchange_here = i_exchange.valid && i_exchange.link_stack == STACK[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctr_r <= '0;
    end else begin
      for (int n = 0; n < STREAMS; n++) begin
        if (exchange_here && i_exchange.stream == stream_t'(n)) begin
          ctr_r[n] <= i_exchange.ctr;
        end else if (take && last && (carried_before[n] || carries[n])) begin
          ctr_r[n] <= ctr_after[n];
        end
      end
    end
  end

  // switch and retire
  always_comb begin
    for (int n = 0; n < STREAMS; n++) begin
      retire_now[n] = retire_wait_r[n] && !switch_r[n] && !failed && head == retire_ptr_r[n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      switch_r      <= '0;
      retire_r      <= '0;
      retire_wait_r <= '0;
      retire_ptr_r  <= '0;
    end else begin
      switch_r <= switch_made;
      retire_r <= retire_now;
      for (int n = 0; n < STREAMS; n++) begin
        if (exchange_here && i_exchange.stream == stream_t'(n)) begin
          retire_wait_r[n] <= 1'b0;
        end else if (switch_made[n]) begin
          retire_wait_r[n] <= 1'b1;
          retire_ptr_r[n]  <= epoch_ptr_r;
        end else if (retire_now[n]) begin
          retire_wait_r[n] <= 1'b0;
        end
      end
    end
  end

  // counter blocks
  assign iv_axi   = iv_of(i_fixed[0][crypt.kset0], ctr_used[0]);
  assign iv_named = iv_of(i_fixed[crypt.sstream][crypt.ksetn], ctr_used[crypt.sstream]);

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_block[k] = counter_block(stream_slot[k] ? iv_named : iv_axi, slot_count[k]);
      key_sel[k] = stream_slot[k];
      decrypt[k] = (axi_slot[k] && flit_secure[0]) || (stream_slot[k] && flit_secure[crypt.sstream]);
    end
  end

  // Every pipeline stage takes its round key from the flit it holds. Slots
  // of stream 0 select schedule 0 and slots of the named stream schedule 1.
  always_comb begin
    schedules[0][0] = i_schedule[0][crypt.kset0][0];
    schedules[1][0] = i_schedule[crypt.sstream][crypt.ksetn][0];
    for (int s = 1; s < ROUND_KEYS; s++) begin
      schedules[0][s] = i_schedule[0][set_axi_r[s-1]][s];
      schedules[1][s] = i_schedule[named_r[s-1]][set_named_r[s-1]][s];
    end
  end

  always_ff @(posedge i_clk) begin
    set_axi_r   <= {set_axi_r[ROUNDS-2:0], crypt.kset0};
    named_r     <= {named_r[ROUNDS-2:0], crypt.sstream};
    set_named_r <= {set_named_r[ROUNDS-2:0], crypt.ksetn};
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    rd2d_crypt_aes u_aes (
        .i_clk      (i_clk),
        .i_rst_n    (pipe_rst_n),
        .i_schedules(schedules),
        .i_valid    (take),
        .i_key_sel  (key_sel[k]),
        .i_block    (slot_block[k]),
        .o_valid    (key_valid[k]),
        .o_key_sel  (key_sel_out[k]),
        .o_block    (keystream[k])
    );
  end

  // J0 of each stream at its first secure slot of the epoch
  assign j0_axi_in   = take && first_carry[0];
  assign j0_named_in = take && crypt.sstream != '0 && first_carry[crypt.sstream];

  for (genvar p = 0; p < 2; p++) begin : g_j0
    rd2d_crypt_aes u_aes (
        .i_clk      (i_clk),
        .i_rst_n    (pipe_rst_n),
        .i_schedules(schedules),
        .i_valid    (p == 0 ? j0_axi_in : j0_named_in),
        .i_key_sel  (p == 1),
        .i_block    (counter_block(p == 0 ? iv_axi : iv_named, count_t'(1))),
        .o_valid    (j0_valid[p]),
        .o_key_sel  (j0_sel[p]),
        .o_block    (j0_block[p])
    );
  end

  always_ff @(posedge i_clk) begin
    j0_ptr_r    <= {j0_ptr_r[DELAY-2:0], epoch_ptr_r};
    j0_stream_r <= {j0_stream_r[DELAY-2:0], crypt.sstream};
  end

  // flit pipeline
  always_ff @(posedge i_clk) begin
    if (!pipe_rst_n) begin
      pipe_valid_r <= '0;
      out_valid_r  <= 1'b0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[DELAY-2:0], take};
      out_valid_r  <= pipe_valid_r[DELAY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_hdr_r     <= {pipe_hdr_r[DELAY-2:0], i_hdr};
    pipe_slots_r   <= {pipe_slots_r[DELAY-2:0], i_slots};
    pipe_decrypt_r <= {pipe_decrypt_r[DELAY-2:0], decrypt};
    out_hdr_r      <= pipe_hdr_r[DELAY-1];
    for (int k = 0; k < SLOTS; k++) begin
      out_slots_r[k] <= pipe_slots_r[DELAY-1][k]
          ^ (keystream[k] & {BLOCK_W{pipe_decrypt_r[DELAY-1][k]}});
    end
  end

  // check stage
  always_comb begin
    for (int n = 0; n < STREAMS; n++) begin
      stream_mask[n] = n == 0 ? axi_slot : crypt.sstream == stream_t'(n) ? stream_slot : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    check_member_r        <= member;
    check_first_r         <= first;
    check_last_r          <= last;
    check_secure_r        <= flit_secure;
    check_first_carry_r   <= first_carry;
    check_set_r           <= flit_set;
    check_hash_set_r      <= keyed[0] ? crypt.kset0 : bound_set_r[0];
    check_mask_r          <= stream_mask;
    check_error_r         <= flit_error;
    check_error_streams_r <= error_streams;
    for (int n = 0; n < STREAMS; n++) begin
      check_ctr_r[n] <= ctr_used[n][MAC_CTR_W-1:0];
    end
  end

  rd2d_crypt_rx_check #(
      .RECORDS(RECORDS)
  ) u_check (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (i_clear),
      .i_valid           (pipe_valid_r[0]),
      .i_seq             (pipe_hdr_r[0].seq),
      .i_tags            (pipe_hdr_r[0].tags),
      .i_crypt           (pipe_hdr_r[0].crypt),
      .i_slots           (pipe_slots_r[0]),
      .i_member          (check_member_r),
      .i_first           (check_first_r),
      .i_last            (check_last_r),
      .i_secure          (check_secure_r),
      .i_first_carry     (check_first_carry_r),
      .i_set             (check_set_r),
      .i_hash_set        (check_hash_set_r),
      .i_ctr             (check_ctr_r),
      .i_mask            (check_mask_r),
      .i_error           (check_error_r),
      .i_error_streams   (check_error_streams_r),
      .i_powers          (i_powers),
      .i_j0_valid        (j0_valid),
      .i_j0_ptr          ({j0_ptr_r[DELAY-1], j0_ptr_r[DELAY-1]}),
      .i_j0_stream       ({j0_stream_r[DELAY-1], stream_t'(0)}),
      .i_j0_block        (j0_block),
      .o_head            (head),
      .o_failed          (failed),
      .o_checked_seq     (checked_seq),
      .o_integrity       (o_integrity),
      .o_integrity_stream(o_integrity_stream),
      .o_epoch_checked   (o_epoch_checked)
  );

  // outputs
  assign o_valid = i_bypass ? i_valid : out_valid_r;
  assign o_hdr = i_bypass ? i_hdr : out_hdr_r;
  assign o_slots = i_bypass ? i_slots : out_slots_r;
  assign o_checked_seq = i_bypass ? expected_r : checked_seq;
  assign o_rx_switch = switch_r;
  assign o_rx_retire = retire_r;
  assign o_rx_ctr = ctr_r;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_control_known :
  assert property (!$isunknown(
      {o_valid, o_rx_switch, o_rx_retire, o_integrity, o_epoch_checked, open_r, retire_wait_r}
  ));

  a_in_order :
  assert property (take |-> i_hdr.seq == expected_r);

  a_latency :
  assert property (disable iff (!i_rst_n || i_clear || i_bypass) take |-> ##LATENCY o_valid);

  a_keystream_in_step :
  assert property (disable iff (!i_rst_n || i_clear) key_valid == {SLOTS{pipe_valid_r[DELAY-1]}});

  a_slot_schedule :
  assert property (disable iff (!i_rst_n || i_clear)
      pipe_valid_r[DELAY-1] |-> key_sel_out == named_slots(
      pipe_hdr_r[DELAY-1].tags, pipe_hdr_r[DELAY-1].crypt.sstream
  ));

  a_j0_schedule :
  assert property ((j0_valid[0] |-> !j0_sel[0]) and(j0_valid[1] |-> j0_sel[1]));

  a_switch_not_retire :
  assert property ((o_rx_switch & o_rx_retire) == '0);

  a_retire_after_switch :
  assert property ((o_rx_retire & ~$past(retire_wait_r)) == '0);
`endif

endmodule
