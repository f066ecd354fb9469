module tb_crypt_tx;
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
  import rd2d_crypt_ref_pkg::*;

`ifdef CRYPT_TX_STACK0
  localparam int unsigned STACK = 0;
`else
  localparam int unsigned STACK = 1;
`endif
  localparam int unsigned WATCHDOG_CYCLES = 1000000;
  localparam int unsigned LATENCY = AES_LATENCY + 1;
  localparam int unsigned TAG_SLOTS_MAX = 4;
  localparam int unsigned HEADER_BLOCK_TAGS = 8;
  localparam int unsigned HEADER_BLOCK_CRYPT = 72;

  typedef logic [SLOTS-1:0][TAG_W-1:0] tags_t;

  typedef struct {
    tags_t       tags;
    flit_body_t  slots;
    crypt_hdr_t  hdr;
    int unsigned taken;
  } expected_t;

  typedef struct {
    logic [SEQ_W-1:0]        due;
    stream_mask_t            streams;
    mac_slot_t [STREAMS-1:0] slot;
  } mac_due_t;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // dut
  logic                                                 i_rst_n;
  logic                                                 flit_en;
  logic                                                 clear;
  logic                                                 bypass;
  logic                                                 in_valid;
  tags_t                                                in_tags;
  flit_body_t                                           in_slots;
  crypt_pack_t                                          in_crypt;
  logic                                                 in_ready;
  logic                                                 out_valid;
  tags_t                                                out_tags;
  flit_body_t                                           out_slots;
  crypt_hdr_t                                           out_crypt;
  logic                                                 out_ready;
  schedule_t   [STREAMS-1:0][SETS-1:0]                  schedule;
  block_t      [STREAMS-1:0][SETS-1:0][HASH_POWERS-1:0] powers;
  fixed_t      [STREAMS-1:0][SETS-1:0]                  fixed;
  logic                                                 empty;

  rd2d_crypt_tx #(
      .STACK(STACK)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flit_en (flit_en),
      .i_clear   (clear),
      .i_bypass  (bypass),
      .i_valid   (in_valid),
      .i_tags    (in_tags),
      .i_slots   (in_slots),
      .i_crypt   (in_crypt),
      .o_ready   (in_ready),
      .o_valid   (out_valid),
      .o_tags    (out_tags),
      .o_slots   (out_slots),
      .o_crypt   (out_crypt),
      .i_ready   (out_ready),
      .i_schedule(schedule),
      .i_powers  (powers),
      .i_fixed   (fixed),
      .o_empty   (empty)
  );

  // key material
  key_t                     keys               [STREAMS] [SETS];
  block_t                   hash_keys          [STREAMS] [SETS];

  // packer state
  crypt_ctr_t               ctr                [STREAMS];
  logic                     active_set         [STREAMS];
  logic                     may_switch         [STREAMS];
  logic         [SEQ_W-1:0] seq;
  logic                     epoch_open;
  int unsigned              epoch_length;
  int unsigned              epoch_index;
  stream_mask_t             epoch_secure;
  crypt_ctr_t               epoch_ctr          [STREAMS];
  stream_mask_t             epoch_carried;
  int unsigned              hashed_headers     [STREAMS];
  int unsigned              hashed_slots       [STREAMS];
  block_t                   hash_blocks        [STREAMS] [   $];
  mac_due_t                 macs               [      $];

  // scoreboard
  expected_t                expected           [      $];
  int unsigned              now;
  int unsigned              errors;
  int unsigned              flits_taken;
  int unsigned              flits_checked;
  int unsigned              flits_dropped;
  int unsigned              bypass_flits;
  int unsigned              secure_slots;
  int unsigned              clear_slots;
  int unsigned              macs_checked;
  int unsigned              mac_flits_in_epoch;
  int unsigned              gcm_checked;
  int unsigned              epochs;
  int unsigned              short_epochs;
  int unsigned              long_epochs;
  int unsigned              switches;
  int unsigned              clears;
  int unsigned              long_stops;
  int unsigned              fillers;
  int unsigned              max_latency;
  int unsigned              rate_misses;
  int unsigned              setting_changes;
  int unsigned              rate_flits;
  int unsigned              sets_used          [STREAMS] [SETS];
  int unsigned              last_given;
  bit                       head_offered;

  initial begin
    int unsigned cycles;
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge i_clk);
      cycles++;
    end
    $fatal(1, "watchdog expired");
  end

  function automatic block_t multiply(input block_t x, input block_t y);
    bit [BLOCK_W-1:0] product;
    void'(rd2d_gcm_multiply(x, y, product));
    return product;
  endfunction

  // integers go into blocks most significant byte first
  function automatic block_t counter_block(input fixed_t fixed_field, input crypt_ctr_t counter,
                                           input int unsigned count);
    bit [31:0] head;
    bit [31:0] tail;
    block_t block;
    head = {fixed_field, 1'(STACK)};
    tail = count;
    for (int i = 0; i < 4; i++) begin
      block[8*i+:8] = head[24-8*i+:8];
      block[8*(12+i)+:8] = tail[24-8*i+:8];
    end
    for (int i = 0; i < 8; i++) block[8*(4+i)+:8] = counter[56-8*i+:8];
    return block;
  endfunction

  function automatic block_t length_block(input int unsigned headers, input int unsigned blocks);
    bit [63:0] header_bits;
    bit [63:0] cipher_bits;
    block_t value;
    header_bits = 64'(headers) * BLOCK_W;
    cipher_bits = 64'(blocks) * BLOCK_W;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8]    = header_bits[56-8*i+:8];
      value[64+8*i+:8] = cipher_bits[56-8*i+:8];
    end
    return value;
  endfunction

  // seq in byte 0, the tags as a 64-bit little-endian integer in bytes 1 to 8,
  // header bits 94:90 in byte 9
  function automatic block_t header_block(input logic [SEQ_W-1:0] number, input tags_t tags,
                                          input crypt_hdr_t hdr);
    block_t block;
    block = '0;
    block[0+:SEQ_W] = number;
    block[HEADER_BLOCK_TAGS+:SLOTS*TAG_W] = tags;
    block[HEADER_BLOCK_CRYPT+:$bits(crypt_hdr_t)] = hdr;
    return block;
  endfunction

  task automatic load_key(input int unsigned n, input int unsigned s);
    block_t power;
    keys[n][s] = random_key();
    hash_keys[n][s] = encrypt(keys[n][s], '0);
    schedule[n][s] = key_schedule(keys[n][s]);
    fixed[n][s] = fixed_t'($urandom());
    power = hash_keys[n][s];
    for (int p = 0; p < HASH_POWERS; p++) begin
      powers[n][s][p] = power;
      power = multiply(power, hash_keys[n][s]);
    end
  endtask

  function automatic int unsigned draw_length();
    int unsigned pick;
    pick = $urandom_range(9, 0);
    if (pick == 0) return 1;
    if (pick == 1) return EPOCH_MAX;
    if (pick < 5) return $urandom_range(4, 1);
    return $urandom_range(EPOCH_MAX, 1);
  endfunction

  task automatic open_epoch();
    epoch_open   = 1'b1;
    epoch_length = draw_length();
    epoch_index  = 0;
    epochs++;
    if (epoch_length == 1) short_epochs++;
    if (epoch_length == EPOCH_MAX) long_epochs++;
    epoch_secure  = $urandom_range(4, 0) == 0 ? '0 : stream_mask_t'($urandom());
    epoch_carried = '0;
    for (int n = 0; n < STREAMS; n++) begin
      // a switch needs the receiver to have followed the last one, which it
      // does at the first epoch in which the stream carries a secure slot
      if (may_switch[n] && $urandom_range(5, 0) == 0) begin
        active_set[n] = !active_set[n];
        ctr[n] = '0;
        may_switch[n] = 1'b0;
        switches++;
      end
      epoch_ctr[n] = ctr[n];
      hashed_headers[n] = 0;
      hashed_slots[n] = 0;
      hash_blocks[n].delete();
    end
  endtask

  // tag of every stream that carried a secure slot, due 12 flits later
  task automatic close_epoch(input logic [SEQ_W-1:0] last_seq);
    mac_due_t mac;
    bit [GHASH_MAX_BLOCKS*BLOCK_W-1:0] chain;
    bit [BLOCK_W-1:0] ghash;
    block_t tag;
    int unsigned count;
    mac.due = last_seq + SEQ_W'(MAC_DISTANCE);
    mac.streams = epoch_carried;
    mac.slot = '0;
    for (int n = 0; n < STREAMS; n++) begin
      if (epoch_carried[n]) begin
        chain = '0;
        count = 0;
        for (int b = 0; b < hash_blocks[n].size(); b++) begin
          chain[BLOCK_W*count+:BLOCK_W] = hash_blocks[n][b];
          count++;
        end
        chain[BLOCK_W*count+:BLOCK_W] = length_block(hashed_headers[n], hashed_slots[n]);
        count++;
        if (rd2d_ghash(hash_keys[n][active_set[n]], chain, int'(count), ghash) != 0) begin
          $fatal(1, "ghash model failed");
        end
        tag = ghash ^ encrypt(keys[n][active_set[n]],
                              counter_block(fixed[n][active_set[n]], epoch_ctr[n], 1));
        mac.slot[n].ctr = epoch_ctr[n][MAC_CTR_W-1:0];
        mac.slot[n].stream = CRYPT_STREAM_W'(n);
        mac.slot[n].mac = tag[MAC_W-1:0];
        ctr[n] = ctr[n] + 1;
        may_switch[n] = 1'b1;
      end
    end
    if (epoch_carried != '0) macs.push_back(mac);
    epoch_open = 1'b0;
  endtask

  // A one-flit epoch whose stream-0 slots are slots 0 to n-1 is exactly
  // AES-256-GCM with the header block as AAD.
  task automatic gcm_check(input tags_t tags, input flit_body_t plain, input flit_body_t cipher,
                           input block_t header, input mac_due_t mac);
    bit [IV_W-1:0] iv;
    bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] plain_bits;
    bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] cipher_bits;
    bit [BLOCK_W-1:0] tag;
    block_t block;
    int unsigned count;
    count = 0;
    while (count < SLOTS && tags[count] >= TAG_AW && tags[count] <= TAG_R_DATA_LAST) count++;
    for (int k = count; k < SLOTS; k++) begin
      if (tags[k] >= TAG_AW && tags[k] <= TAG_R_DATA_LAST) return;
    end
    block = counter_block(fixed[0][active_set[0]], epoch_ctr[0], 0);
    iv = block[IV_W-1:0];
    plain_bits = '0;
    for (int k = 0; k < count; k++) plain_bits[BLOCK_W*k+:BLOCK_W] = plain[k];
    if (rd2d_aes256_gcm_encrypt(
            keys[0][active_set[0]], iv, header, plain_bits, int'(count), cipher_bits, tag
        ) != 0) begin
      $fatal(1, "libcrypto aes-256-gcm failed");
    end
    for (int k = 0; k < count; k++) begin
      if (cipher_bits[BLOCK_W*k+:BLOCK_W] != cipher[k]) begin
        $error("gcm: slot %0d ciphertext differs from libcrypto", k);
        errors++;
      end
    end
    if (tag[MAC_W-1:0] != mac.slot[0].mac) begin
      $error("gcm: tag %024h, libcrypto %024h", mac.slot[0].mac, tag[MAC_W-1:0]);
      errors++;
    end
    gcm_checked++;
  endtask

  function automatic logic [TAG_W-1:0] draw_tag(input logic [1:0] sstream, input bit stream_first);
    int unsigned pick;
    pick = $urandom_range(9, 0);
    if (pick < 2) return TAG_EMPTY;
    if (sstream != 0 && (pick > 6 || stream_first))
      return TAG_W'($urandom_range(TAG_S_DATA_LAST, TAG_S_HDR));
    return TAG_W'($urandom_range(TAG_R_DATA_LAST, TAG_AW));
  endfunction

  // The next packed flit and what must leave for it. The packer's epoch and
  // counter state moves on here, so a flit once drawn is always taken.
  task automatic next_flit(output tags_t tags, output flit_body_t slots, output crypt_pack_t pack,
                           output expected_t want);
    int unsigned first_free;
    logic [1:0] sstream;
    bit member;
    bit contiguous;
    bit stream_first;
    mac_due_t mac;
    mac_due_t closed;
    stream_mask_t secure_now;
    block_t header;

    tags  = '0;
    slots = '0;
    for (int k = 0; k < SLOTS; k++) slots[k] = random_block();
    first_free = 0;

    // mac slots first in flit s + 12
    if (macs.size() != 0 && macs[0].due == seq) begin
      mac = macs.pop_front();
      for (int n = 0; n < STREAMS; n++) begin
        if (mac.streams[n]) begin
          mac_slot_t slot;
          slot = mac.slot[n];
          slot.mac = '0;
          tags[first_free] = TAG_MAC;
          slots[first_free] = slot;
          first_free++;
        end
      end
    end

    if (!epoch_open && $urandom_range(5, 0) != 0) open_epoch();
    member = epoch_open;
    secure_now = epoch_open ? epoch_secure : stream_mask_t'($urandom());

    pack = '0;
    pack.seq = seq;
    pack.secure = secure_now;
    for (int n = 0; n < STREAMS; n++) pack.ctr[n] = epoch_open ? epoch_ctr[n] : ctr[n];

    if (member) begin
      sstream = $urandom_range(2, 0) == 0 ? 2'd0 : 2'($urandom_range(STREAMS - 1, 1));
      contiguous = epoch_length == 1 && first_free == 0 && $urandom_range(1, 0) == 0;
      stream_first = $urandom_range(3, 0) == 0;
      if ($urandom_range(9, 0) != 0) begin
        for (int k = first_free; k < SLOTS; k++) begin
          if (contiguous) begin
            tags[k] = k < 6 ? TAG_W'($urandom_range(TAG_R_DATA_LAST, TAG_AW)) : TAG_EMPTY;
          end else begin
            tags[k] = draw_tag(sstream, stream_first);
          end
        end
      end
      if (sstream != 0) begin
        bit any;
        any = 1'b0;
        for (int k = 0; k < SLOTS; k++) any |= tags[k] >= TAG_S_HDR && tags[k] <= TAG_S_DATA_LAST;
        if (!any) sstream = 0;
      end
      pack.member = 1'b1;
      pack.first = epoch_index == 0;
      pack.index = EPOCH_INDEX_W'(epoch_index);
      pack.hdr.sstream = sstream;
      pack.hdr.kset0 = epoch_secure[0] ? active_set[0] : 1'b0;
      pack.hdr.ksetn = sstream != 0 && epoch_secure[sstream] ? active_set[sstream] : 1'b0;
      pack.hdr.eend = epoch_index + 1 == epoch_length;
    end else if (first_free == 0) begin
      fillers++;
    end

    // keystream of the specification's counter blocks
    want.tags  = tags;
    want.slots = slots;
    want.hdr   = pack.hdr;
    for (int k = 0; k < SLOTS; k++) begin
      int unsigned n;
      bit stream_slot;
      bit axi_slot;
      axi_slot = tags[k] >= TAG_AW && tags[k] <= TAG_R_DATA_LAST;
      stream_slot = tags[k] >= TAG_S_HDR && tags[k] <= TAG_S_DATA_LAST;
      n = stream_slot ? pack.hdr.sstream : 0;
      if (member && (axi_slot || stream_slot) && secure_now[n] && (axi_slot || n != 0)) begin
        want.slots[k] = slots[k] ^ encrypt(
            keys[n][active_set[n]],
            counter_block(
                fixed[n][active_set[n]], epoch_ctr[n], 2 + SLOTS * epoch_index + k)
        );
        epoch_carried[n] = 1'b1;
        secure_slots++;
        sets_used[n][active_set[n]]++;
      end else if (axi_slot || stream_slot) begin
        clear_slots++;
      end
    end
    if (first_free != 0) begin
      for (int n = 0; n < STREAMS; n++) begin
        if (mac.streams[n]) begin
          mac_slot_t slot;
          slot = want.slots[$countones(mac.streams&((1<<n)-1))];
          slot.mac = mac.slot[n].mac;
          want.slots[$countones(mac.streams&((1<<n)-1))] = slot;
        end
      end
      if (member) mac_flits_in_epoch++;
    end

    // hash inputs of every stream secure in the flit
    if (member) begin
      header = header_block(seq, tags, pack.hdr);
      for (int n = 0; n < STREAMS; n++) begin
        if (epoch_secure[n]) begin
          hash_blocks[n].push_back(header);
          hashed_headers[n]++;
          for (int k = 0; k < SLOTS; k++) begin
            bit axi_slot;
            bit stream_slot;
            axi_slot = tags[k] >= TAG_AW && tags[k] <= TAG_R_DATA_LAST;
            stream_slot = tags[k] >= TAG_S_HDR && tags[k] <= TAG_S_DATA_LAST;
            if ((n == 0 && axi_slot) || (n != 0 && stream_slot && pack.hdr.sstream == n)) begin
              hash_blocks[n].push_back(want.slots[k]);
              hashed_slots[n]++;
            end
          end
        end
      end
      epoch_index++;
      if (pack.hdr.eend) begin
        close_epoch(seq);
        if (epoch_length == 1 && macs.size() != 0 && macs[$].due == seq + SEQ_W'(MAC_DISTANCE)
            && macs[$].streams[0]) begin
          closed = macs[$];
          gcm_check(tags, slots, want.slots, header, closed);
        end
      end
    end
    seq++;
  endtask

  // the packer's link reset: the open epoch's counters move past it
  task automatic link_reset();
    if (epoch_open) begin
      for (int n = 0; n < STREAMS; n++) begin
        if (epoch_carried[n]) begin
          ctr[n] = ctr[n] + 1;
          may_switch[n] = 1'b1;
        end
      end
    end
    epoch_open = 1'b0;
    macs.delete();
    flits_dropped += expected.size();
    expected.delete();
    seq = '0;
    clears++;
  endtask

  // every output flit against the model, in order and within the latency
  task automatic check_output();
    expected_t want;
    if (expected.size() != 0 && out_valid && !head_offered) begin
      int unsigned latency;
      head_offered = 1'b1;
      latency = now - expected[0].taken;
      if (now - last_given > 1 && latency > LATENCY) begin
        $error("flit offered %0d clocks after it was taken", latency);
        errors++;
      end
      if (now - last_given > 1 && latency > max_latency) max_latency = latency;
    end
    if (!(flit_en && out_valid && out_ready)) return;
    if (expected.size() == 0) begin
      $error("flit out with none expected");
      errors++;
      return;
    end
    want = expected.pop_front();
    head_offered = 1'b0;
    last_given = now;
    if (out_tags !== want.tags) begin
      $error("flit %0d: tags %h, expected %h", flits_checked, out_tags, want.tags);
      errors++;
    end
    if (out_crypt !== want.hdr) begin
      $error("flit %0d: header bits %b, expected %b", flits_checked, out_crypt, want.hdr);
      errors++;
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (out_slots[k] !== want.slots[k]) begin
        $error("flit %0d slot %0d tag %0d: %032h, expected %032h", flits_checked, k, want.tags[k],
               out_slots[k], want.slots[k]);
        errors++;
      end
      if (want.tags[k] == TAG_MAC) macs_checked++;
    end
    flits_checked++;
  endtask

  task automatic check_bypass();
    if (out_valid !== in_valid || in_ready !== out_ready || out_crypt !== '0) begin
      $error("bypass: valid %b/%b ready %b/%b crypt %b", out_valid, in_valid, in_ready, out_ready,
             out_crypt);
      errors++;
    end
    if (in_valid && (out_tags !== in_tags || out_slots !== in_slots)) begin
      $error("bypass: flit changed");
      errors++;
    end
  endtask

  // One clock: outputs and handshakes are read at the falling edge, and the
  // inputs change just after the rising edge.
  int unsigned stop_left;
  int unsigned phase_left;
  bit          half_rate;
  bit          full_rate;

  task automatic clock(output bit took);
    @(negedge i_clk);
    took = i_rst_n && flit_en && in_valid && in_ready && !bypass && !clear;
    if (full_rate && in_valid) begin
      if (took) rate_flits++;
      else rate_misses++;
    end
    if (bypass) begin
      check_bypass();
      if (flit_en && in_valid && out_ready) bypass_flits++;
    end else if (!clear) begin
      check_output();
    end
    @(posedge i_clk);
    now++;
    #1;
    flit_en = half_rate ? !flit_en : 1'b1;
    if (full_rate) begin
      out_ready = 1'b1;
    end else if (stop_left != 0) begin
      stop_left--;
      out_ready = stop_left == 0;
    end else if ($urandom_range(999, 0) == 0) begin
      stop_left = $urandom_range(300, 40);
      out_ready = 1'b0;
      long_stops++;
    end else begin
      out_ready = $urandom_range(5, 0) != 0;
    end
  endtask

  task automatic run_flits(input int unsigned count, input int unsigned gap_odds);
    tags_t tags;
    flit_body_t slots;
    crypt_pack_t pack;
    expected_t want;
    bit took;
    for (int f = 0; f < count; f++) begin
      // a retrain that changes the secure streams inside an epoch, after
      // which nothing new is packed until every flit has left
      if (!full_rate && epoch_open && epoch_index != 0 && $urandom_range(99, 0) == 0) begin
        while (expected.size() != 0) clock(took);
        epoch_secure = stream_mask_t'($urandom());
        setting_changes++;
      end
      next_flit(tags, slots, pack, want);
      in_valid = 1'b1;
      in_tags = tags;
      in_slots = slots;
      in_crypt = pack;
      took = 1'b0;
      while (!took) clock(took);
      want.taken = now - 1;
      expected.push_back(want);
      flits_taken++;
      in_valid = 1'b0;
      in_tags  = 'x;
      in_slots = 'x;
      in_crypt = 'x;
      while ($urandom_range(gap_odds, 0) == 0) clock(took);
    end
  endtask

  // fillers until every mac slot has gone, then the pipeline drains
  task automatic drain();
    bit took;
    while (epoch_open || macs.size() != 0) run_flits(1, 3);
    while (expected.size() != 0) clock(took);
    repeat (4) clock(took);
    if (!empty) begin
      $error("not empty after the last flit left");
      errors++;
    end
  endtask

  task automatic link_clear(input bit new_keys);
    bit took;
    clear = 1'b1;
    repeat ($urandom_range(3, 1)) clock(took);
    link_reset();
    if (new_keys) begin
      for (int n = 0; n < STREAMS; n++) load_key(n, !active_set[n]);
    end
    clear = 1'b0;
    head_offered = 1'b0;
    clock(took);
  endtask

  task automatic bypass_phase(input int unsigned cycles);
    bit took;
    link_clear(1'b0);
    bypass = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      in_valid = $urandom_range(1, 0);
      in_tags  = tags_t'({$urandom(), $urandom()});
      in_slots = '0;
      for (int k = 0; k < SLOTS; k++) in_slots[k] = random_block();
      in_crypt = '0;
      clock(took);
    end
    in_valid = 1'b0;
    bypass   = 1'b0;
    link_clear(1'b0);
  endtask

  initial begin
    int unsigned rounds;
    bit took;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
    errors = 0;
    now = 0;
    i_rst_n = 1'b0;
    flit_en = 1'b1;
    clear = 1'b0;
    bypass = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b1;
    half_rate = 1'b0;
    full_rate = 1'b0;
    rate_misses = 0;
    setting_changes = 0;
    rate_flits = 0;
    stop_left = 0;
    seq = '0;
    epoch_open = 1'b0;
    for (int n = 0; n < STREAMS; n++) begin
      ctr[n] = '0;
      active_set[n] = 1'b0;
      may_switch[n] = 1'b0;
      for (int s = 0; s < SETS; s++) load_key(n, s);
    end
    repeat (3) clock(took);
    i_rst_n = 1'b1;
    clock(took);

    for (int r = 0; r < rounds; r++) begin
      half_rate = r % 3 == 2;
      run_flits(1000, r % 2 == 0 ? 1000 : 2);
      if (r % 2 == 1) begin
        drain();
      end
      link_clear(r % 2 == 0);
      if (r % 3 == 1) bypass_phase(200);
    end
    half_rate = 1'b0;
    run_flits(300, 6);
    drain();

    // one flit per clock with the retry always ready
    full_rate = 1'b1;
    run_flits(2000, 1000000);
    full_rate = 1'b0;
    drain();
    if (rate_misses != 0) begin
      $error("ready low %0d times at one flit per clock, over %0d flits", rate_misses, rate_flits);
      errors++;
    end

    if (flits_checked + flits_dropped != flits_taken) begin
      $error("%0d flits taken, %0d checked and %0d dropped by a clear", flits_taken, flits_checked,
             flits_dropped);
      errors++;
    end
    for (int n = 0; n < STREAMS; n++) begin
      for (int s = 0; s < SETS; s++) begin
        if (sets_used[n][s] == 0) begin
          $error("stream %0d set %0d never used", n, s);
          errors++;
        end
      end
    end
    if (short_epochs == 0 || long_epochs == 0 || switches == 0 || macs_checked == 0
        || mac_flits_in_epoch == 0 || gcm_checked == 0 || fillers == 0 || long_stops == 0
        || bypass_flits == 0 || clear_slots == 0 || setting_changes == 0) begin
      $error(
          "cases missed: %0d short, %0d long, %0d switches, %0d macs, %0d in epochs, %0d gcm, %0d fillers, %0d stops, %0d bypass, %0d clear slots, %0d setting changes",
          short_epochs, long_epochs, switches, macs_checked, mac_flits_in_epoch, gcm_checked,
          fillers, long_stops, bypass_flits, clear_slots, setting_changes);
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_crypt_tx failed: %0d errors", errors);
    $display(
        "tb_crypt_tx passed: %0d flits checked (%0d dropped by %0d clears), %0d epochs (%0d of 1 flit, %0d of %0d), %0d secure and %0d clear slots, %0d macs (%0d gcm), %0d switches, %0d bypass flits, %0d long stops, %0d setting changes, latency %0d, %0d flits at full rate",
        flits_checked, flits_dropped, clears, epochs, short_epochs, long_epochs, EPOCH_MAX,
        secure_slots, clear_slots, macs_checked, gcm_checked, switches, bypass_flits, long_stops,
        setting_changes, max_latency, rate_flits);
    $finish;
  end

endmodule
