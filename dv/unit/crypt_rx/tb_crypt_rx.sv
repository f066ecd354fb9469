module tb_crypt_rx;
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
  import rd2d_crypt_ref_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned LATENCY = AES_LATENCY + 1;
  localparam int unsigned STACK = 1;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;
  localparam int unsigned DETECT_CYCLES = 40;

  typedef enum int {
    ERR_NONE,
    ERR_MAC_BIT,
    ERR_CIPHER_BIT,
    ERR_MAC_MISSING,
    ERR_MAC_EARLY,
    ERR_MAC_LATE,
    ERR_MAC_ORDER,
    ERR_MAC_CTR,
    ERR_MAC_STRAY,
    ERR_SET_INVALID,
    ERR_EPOCH_LONG,
    ERR_SET_MOVED
  } error_e;

  typedef struct {
    flit_hdr_t    hdr;
    flit_body_t   slots;
    flit_body_t   keystream;
    bit           check_plain;
    int           epoch;
    int           mac_epoch;
    int           plain_end_epoch;
    stream_mask_t switch_mask;
    bit           barrier;
  } flit_rec_t;

  typedef struct {
    int        due;
    int        epoch;
    mac_slot_t slots[$];
  } mac_due_t;

  typedef struct {
    int unsigned due;
    flit_hdr_t   hdr;
    flit_body_t  plain;
    bit          check_plain;
  } expected_t;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // dut ports
  logic                                                     i_rst_n;
  logic                                                     i_clear;
  logic                                                     i_bypass;
  logic                                                     i_valid;
  flit_hdr_t                                                i_hdr;
  flit_body_t                                               i_slots;
  stream_mask_t                                             i_secure;
  logic                                                     i_change_valid;
  stream_mask_t                                             i_change_secure;
  logic            [  SEQ_W-1:0]                            i_change_seq;
  logic                                                     o_valid;
  flit_hdr_t                                                o_hdr;
  flit_body_t                                               o_slots;
  logic            [  SEQ_W-1:0]                            o_checked_seq;
  schedule_t       [STREAMS-1:0][SETS-1:0]                  i_schedule;
  block_t          [STREAMS-1:0][SETS-1:0][HASH_POWERS-1:0] i_powers;
  fixed_t          [STREAMS-1:0][SETS-1:0]                  i_fixed;
  logic            [STREAMS-1:0][SETS-1:0]                  i_key_valid;
  stream_mask_t                                             i_rx_set;
  stream_mask_t                                             o_rx_switch;
  stream_mask_t                                             o_rx_retire;
  crypt_exchange_t                                          i_exchange;
  logic                                                     o_integrity;
  stream_mask_t                                             o_integrity_stream;
  logic                                                     o_epoch_checked;
  crypt_ctr_t      [STREAMS-1:0]                            o_rx_ctr;

  rd2d_crypt_rx #(
      .STACK(STACK)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (i_clear),
      .i_bypass          (i_bypass),
      .i_valid           (i_valid),
      .i_hdr             (i_hdr),
      .i_slots           (i_slots),
      .i_secure          (i_secure),
      .i_change_valid    (i_change_valid),
      .i_change_secure   (i_change_secure),
      .i_change_seq      (i_change_seq),
      .o_valid           (o_valid),
      .o_hdr             (o_hdr),
      .o_slots           (o_slots),
      .o_checked_seq     (o_checked_seq),
      .i_schedule        (i_schedule),
      .i_powers          (i_powers),
      .i_fixed           (i_fixed),
      .i_key_valid       (i_key_valid),
      .i_rx_set          (i_rx_set),
      .o_rx_switch       (o_rx_switch),
      .o_rx_retire       (o_rx_retire),
      .i_exchange        (i_exchange),
      .o_integrity       (o_integrity),
      .o_integrity_stream(o_integrity_stream),
      .o_epoch_checked   (o_epoch_checked),
      .o_rx_ctr          (o_rx_ctr)
  );

  int unsigned now;
  always @(posedge i_clk) now <= now + 1;

  // keys, shared by the sender model and the key engine model
  key_t                     key                  [STREAMS] [SETS];
  block_t                   hash_key             [STREAMS] [SETS];
  stream_mask_t             keep;

  // sender model
  int                       seq;
  bit                       open;
  int                       index;
  int                       target;
  int                       epoch_id;
  stream_mask_t             carried;
  crypt_ctr_t               epoch_ctr            [STREAMS];
  block_t                   hashed               [STREAMS] [   $];
  int                       header_count         [STREAMS];
  int                       cipher_count         [STREAMS];
  stream_mask_t             cfg_secure;
  stream_mask_t             tx_set;
  crypt_ctr_t               tx_ctr               [STREAMS];
  stream_mask_t             switch_req;
  stream_mask_t             follow;
  int                       epoch_len;
  mac_due_t                 mac_queue            [      $];
  flit_rec_t                to_drive             [      $];
  int                       gap_weight;
  bit                       early_end;
  bit                       no_plain;

  // session records, indexed by flit and epoch within one link session
  int                       flit_epoch           [      $];
  bit                       flit_last            [      $];
  int unsigned              epoch_last_time      [      $];
  bit                       epoch_has_mac        [      $];
  int unsigned              first_check_min;
  int unsigned              mac_check_min;
  int unsigned              mac_check_max;
  int                       flit_total;
  bit                       flit_barrier         [      $];
  int                       epoch_start          [      $];
  int unsigned              epoch_ok             [      $];
  bit                       epoch_tainted        [      $];
  int                       checked_total;
  int                       checked_verified;
  logic         [SEQ_W-1:0] checked_last;
  int                       epochs_ended;
  int                       epochs_counted;

  // expectations
  expected_t                expected             [      $];
  int unsigned              switch_due           [STREAMS] [   $];
  bit                       retire_wait          [STREAMS];
  int                       retire_epoch         [STREAMS];
  int                       integrity_count;
  stream_mask_t             integrity_streams;
  int unsigned              integrity_time;
  bit                       bypass_mode;

  // tallies
  int unsigned              errors;
  int unsigned              flits_checked;
  int unsigned              secure_slots;
  int unsigned              switches;
  int unsigned              retires;
  int unsigned              changes;
  int unsigned              changes_at_once;
  int unsigned              late_switches;
  int unsigned              chunk_carries;
  int unsigned              resets_in_flight;
  int unsigned              exchanges;
  int unsigned              detected_kinds;
  int unsigned              epochs_checked_total;
  int unsigned              max_pending;

  initial begin
    int unsigned cycles;
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge i_clk);
      cycles++;
    end
    $fatal(1, "watchdog expired");
  end

  // key engine: follows the switch and retire pulses at the clock edge
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int n = 0; n < STREAMS; n++) begin
        if (o_rx_switch[n]) begin
          i_rx_set[n] <= !i_rx_set[n];
          keep[n] <= 1'b1;
        end else if (o_rx_retire[n]) begin
          keep[n] <= 1'b0;
          i_key_valid[n][!i_rx_set[n]] <= 1'b0;
        end
      end
    end
  end

  function automatic block_t multiply(input block_t x, input block_t y);
    bit [BLOCK_W-1:0] product;
    void'(rd2d_gcm_multiply(x, y, product));
    return product;
  endfunction

  task automatic load_key(input int n, input int s);
    block_t value;
    fixed_t fixed;
    key[n][s] = random_key();
    fixed = fixed_t'($urandom());
    i_schedule[n][s] = key_schedule(key[n][s]);
    i_fixed[n][s] = fixed;
    value = encrypt(key[n][s], '0);
    hash_key[n][s] = value;
    for (int k = 0; k < HASH_POWERS; k++) begin
      i_powers[n][s][k] = value;
      value = multiply(value, hash_key[n][s]);
    end
    i_key_valid[n][s] = 1'b1;
  endtask

  // blocks hold integers most significant byte first
  function automatic block_t counter_block(input int n, input int s, input crypt_ctr_t ctr,
                                           input int unsigned count);
    bit [31:0] head;
    block_t block;
    head = {i_fixed[n][s], 1'(STACK)};
    for (int i = 0; i < 4; i++) block[8*i+:8] = head[31-8*i-:8];
    for (int i = 0; i < 8; i++) block[32+8*i+:8] = ctr[63-8*i-:8];
    for (int i = 0; i < 4; i++) block[96+8*i+:8] = count[31-8*i-:8];
    return block;
  endfunction

  function automatic block_t header_block(input flit_hdr_t hdr);
    block_t block;
    bit [63:0] tags;
    block = '0;
    tags = 64'(hdr.tags);
    block[7:0] = hdr.seq;
    for (int i = 0; i < 8; i++) block[8+8*i+:8] = tags[8*i+:8];
    block[72+:8] = 8'(hdr.crypt);
    return block;
  endfunction

  function automatic block_t length_block(input int headers, input int ciphers);
    bit [63:0] header_bits;
    bit [63:0] cipher_bits;
    block_t block;
    header_bits = 64'(headers) * BLOCK_W;
    cipher_bits = 64'(ciphers) * BLOCK_W;
    for (int i = 0; i < 8; i++) begin
      block[8*i+:8] = header_bits[63-8*i-:8];
      block[64+8*i+:8] = cipher_bits[63-8*i-:8];
    end
    return block;
  endfunction

  function automatic logic [MAC_W-1:0] epoch_mac(input int n);
    bit [GHASH_MAX_BLOCKS*BLOCK_W-1:0] chain;
    bit [BLOCK_W-1:0] ghash;
    int count;
    int s;
    s = tx_set[n];
    chain = '0;
    count = 0;
    for (int b = 0; b < hashed[n].size(); b++) begin
      chain[BLOCK_W*count+:BLOCK_W] = hashed[n][b];
      count++;
    end
    chain[BLOCK_W*count+:BLOCK_W] = length_block(header_count[n], cipher_count[n]);
    count++;
    if (rd2d_ghash(hash_key[n][s], chain, count, ghash) != 0) $fatal(1, "ghash model failed");
    return MAC_W'(ghash ^ encrypt(key[n][s], counter_block(n, s, epoch_ctr[n], 1)));
  endfunction

  // One flit of the sender. The MAC slots due at this flit come first.
  task automatic produce(input bit message, input bit force_end);
    flit_rec_t rec;
    mac_due_t macs;
    int mac_count;
    bit member;
    bit has_message;
    int named;
    stream_mask_t flit_carries;
    logic [TAG_W-1:0] tag;

    rec.hdr = '0;
    rec.hdr.kind = KIND_DATA;
    rec.hdr.seq = SEQ_W'(seq);
    rec.hdr.ack = SEQ_W'($urandom());
    rec.hdr.credit_count = CNT_CREDIT_W'($urandom());
    rec.keystream = '0;
    rec.check_plain = !no_plain;
    rec.epoch = -1;
    rec.mac_epoch = -1;
    rec.plain_end_epoch = -1;
    rec.switch_mask = '0;
    rec.barrier = 1'b0;
    for (int k = 0; k < SLOTS; k++) rec.slots[k] = random_block();

    mac_count = 0;
    if (mac_queue.size() != 0 && mac_queue[0].due == flit_total) begin
      macs = mac_queue.pop_front();
      mac_count = macs.slots.size();
      rec.mac_epoch = macs.epoch;
      for (int i = 0; i < mac_count; i++) begin
        rec.hdr.tags[i] = TAG_W'(TAG_MAC);
        rec.slots[i] = SLOT_W'(macs.slots[i]);
      end
    end

    // messages after the MAC slots
    has_message = 1'b0;
    named = 0;
    if (message || open) begin
      if (!open || !force_end) begin
        named = $urandom_range(3, 0);
        for (int k = mac_count; k < SLOTS; k++) begin
          case ($urandom_range(
              5, 0
          ))
            0: tag = TAG_W'(TAG_EMPTY);
            1, 2: tag = named != 0 ? TAG_W'($urandom_range(12, 10)) : TAG_W'($urandom_range(9, 1));
            default: tag = TAG_W'($urandom_range(9, 1));
          endcase
          rec.hdr.tags[k] = tag;
          has_message |= tag != TAG_W'(TAG_EMPTY);
        end
        if (!has_message) begin
          rec.hdr.tags[SLOTS-1] = TAG_W'($urandom_range(9, 1));
          has_message = 1'b1;
        end
      end
    end
    for (int k = mac_count; k < SLOTS; k++) begin
      if (rec.hdr.tags[k] == TAG_W'(TAG_EMPTY)) rec.slots[k] = '0;
    end
    if (named != 0) begin
      bit any;
      any = 1'b0;
      for (int k = 0; k < SLOTS; k++)
      any |= rec.hdr.tags[k] >= TAG_W'(TAG_S_HDR) && rec.hdr.tags[k] <= TAG_W'(TAG_S_DATA_LAST);
      if (!any) named = 0;
    end

    member = has_message || open;
    if (member && !open) begin
      // a new epoch makes the pending switches
      for (int n = 0; n < STREAMS; n++) begin
        if (switch_req[n]) begin
          tx_set[n] = !tx_set[n];
          tx_ctr[n] = '0;
          switch_req[n] = 1'b0;
        end
        hashed[n].delete();
        header_count[n] = 0;
        cipher_count[n] = 0;
      end
      open = 1'b1;
      index = 0;
      carried = '0;
      target = epoch_len;
      epoch_id = epoch_start.size();
      epoch_start.push_back(flit_total);
      epoch_ok.push_back(NEVER);
      epoch_last_time.push_back(NEVER);
      epoch_has_mac.push_back(1'b0);
      epoch_tainted.push_back(1'b0);
    end else if (member) begin
      index++;
    end

    flit_carries = '0;
    if (member) begin
      rec.epoch = epoch_id;
      rec.hdr.crypt.sstream = 2'(named);
      rec.hdr.crypt.kset0 = cfg_secure[0] ? tx_set[0] : 1'b0;
      rec.hdr.crypt.ksetn = named != 0 && cfg_secure[named] ? tx_set[named] : 1'b0;
      rec.hdr.crypt.eend = index == target - 1 || (force_end && !has_message);
      for (int k = 0; k < SLOTS; k++) begin
        int n;
        n = -1;
        if (rec.hdr.tags[k] >= TAG_W'(TAG_AW) && rec.hdr.tags[k] <= TAG_W'(TAG_R_DATA_LAST)) n = 0;
        if (rec.hdr.tags[k] >= TAG_W'(TAG_S_HDR) && rec.hdr.tags[k] <= TAG_W'(TAG_S_DATA_LAST))
          n = named;
        if (n >= 0 && cfg_secure[n]) flit_carries[n] = 1'b1;
      end
      for (int n = 0; n < STREAMS; n++) begin
        if (flit_carries[n] && !carried[n]) begin
          carried[n]   = 1'b1;
          epoch_ctr[n] = tx_ctr[n];
          if (follow[n] != tx_set[n]) begin
            rec.switch_mask[n] = 1'b1;
            if (n != 0 && index != 0) late_switches++;
            follow[n] = tx_set[n];
            retire_wait[n] = 1'b1;
            retire_epoch[n] = epoch_id;
          end
        end
      end

      // encrypt, then hash the ciphertext
      for (int k = 0; k < SLOTS; k++) begin
        int n;
        n = -1;
        if (rec.hdr.tags[k] >= TAG_W'(TAG_AW) && rec.hdr.tags[k] <= TAG_W'(TAG_R_DATA_LAST)) n = 0;
        if (rec.hdr.tags[k] >= TAG_W'(TAG_S_HDR) && rec.hdr.tags[k] <= TAG_W'(TAG_S_DATA_LAST))
          n = named;
        if (n >= 0 && cfg_secure[n]) begin
          rec.keystream[k] = encrypt(key[n][tx_set[n]],
                                     counter_block(n, tx_set[n], epoch_ctr[n], 2 + 15 * index + k));
          rec.slots[k] ^= rec.keystream[k];
          secure_slots++;
        end
      end
      for (int n = 0; n < STREAMS; n++) begin
        if (cfg_secure[n]) begin
          hashed[n].push_back(header_block(rec.hdr));
          header_count[n]++;
          for (int k = 0; k < SLOTS; k++) begin
            bit mine;
            mine = n == 0 ? rec.hdr.tags[k] >= TAG_W'(TAG_AW)
                && rec.hdr.tags[k] <= TAG_W'(TAG_R_DATA_LAST) :
                named == n && rec.hdr.tags[k] >= TAG_W'(TAG_S_HDR)
                && rec.hdr.tags[k] <= TAG_W'(TAG_S_DATA_LAST);
            if (mine) begin
              hashed[n].push_back(rec.slots[k]);
              cipher_count[n]++;
            end
          end
        end
      end

      // the epoch's MAC slots go twelve flits on
      if (rec.hdr.crypt.eend) begin
        mac_due_t due;
        due.due   = flit_total + MAC_DISTANCE;
        due.epoch = epoch_id;
        due.slots = {};
        for (int n = 0; n < STREAMS; n++) begin
          if (carried[n]) begin
            mac_slot_t slot;
            slot.ctr = epoch_ctr[n][MAC_CTR_W-1:0];
            slot.rsvd = '0;
            slot.stream = 2'(n);
            slot.mac = epoch_mac(n);
            due.slots.push_back(slot);
            if (epoch_ctr[n][15:0] == 16'hFFFF) chunk_carries++;
            tx_ctr[n] = epoch_ctr[n] + 1;
          end
        end
        if (carried == '0) rec.plain_end_epoch = epoch_id;
        else mac_queue.push_back(due);
        epoch_has_mac[epoch_id] = carried != '0;
        open = 1'b0;
        epochs_ended++;
      end
    end

    flit_epoch.push_back(rec.epoch);
    flit_last.push_back(member && rec.hdr.crypt.eend);
    flit_barrier.push_back(1'b0);
    flit_total++;
    seq = (seq + 1) % 256;
    to_drive.push_back(rec);
  endtask

  // outputs, read at the falling edge
  task automatic tick();
    expected_t head;
    @(negedge i_clk);
    if (!i_rst_n) return;

    // plaintext at the fixed latency
    if (o_valid === 1'b1 && !bypass_mode) begin
      if (expected.size() == 0) begin
        $error("flit %0d out with none expected", o_hdr.seq);
        errors++;
      end else begin
        head = expected.pop_front();
        if (head.due != now) begin
          $error("flit %0d out at clock %0d, expected at %0d", o_hdr.seq, now, head.due);
          errors++;
        end
        if (o_hdr !== head.hdr) begin
          $error("flit %0d header %h, expected %h", head.hdr.seq, o_hdr, head.hdr);
          errors++;
        end
        if (head.check_plain) begin
          for (int k = 0; k < SLOTS; k++) begin
            if (o_slots[k] !== head.plain[k]) begin
              $error("flit %0d slot %0d %h, expected %h", head.hdr.seq, k, o_slots[k],
                     head.plain[k]);
              errors++;
            end
          end
          flits_checked++;
        end
      end
    end else if (o_valid !== 1'b0 && !bypass_mode) begin
      $error("valid %b", o_valid);
      errors++;
    end else if (!bypass_mode && expected.size() != 0 && expected[0].due <= now) begin
      $error("flit %0d missing at clock %0d", expected[0].hdr.seq, now);
      errors++;
      void'(expected.pop_front());
    end

    // switch pulses at the flit that follows the new set
    for (int n = 0; n < STREAMS; n++) begin
      bit due;
      due = switch_due[n].size() != 0 && switch_due[n][0] == now;
      if (due) void'(switch_due[n].pop_front());
      if (o_rx_switch[n] !== due) begin
        $error("stream %0d switch %b at clock %0d, expected %b", n, o_rx_switch[n], now, due);
        errors++;
      end
      if (o_rx_switch[n] === 1'b1) switches++;
      if (o_rx_retire[n] === 1'b1) begin
        bit early;
        early = !retire_wait[n];
        for (int e = 0; e < retire_epoch[n] && !early; e++) begin
          if (epoch_ok[e] > now) early = 1'b1;
        end
        if (early) begin
          $error("stream %0d retired at clock %0d before its old epochs checked", n, now);
          errors++;
        end
        retire_wait[n] = 1'b0;
        retires++;
      end
    end

    if (o_integrity === 1'b1) begin
      integrity_count++;
      integrity_streams = o_integrity_stream;
      integrity_time = now;
    end
    if (o_epoch_checked === 1'b1) begin
      epochs_counted++;
      epochs_checked_total++;
    end

    // The pointer never moves back and never passes a flit whose epoch has
    // not had its MAC flit accepted.
    if (i_clear) begin
      checked_last = o_checked_seq;
    end else if (!bypass_mode) begin
      logic [SEQ_W-1:0] step;
      step = o_checked_seq - checked_last;
      if (step >= SEQ_W'(128)) begin
        $error("checked pointer moved back from %0d to %0d", checked_last, o_checked_seq);
        errors++;
      end
      checked_total += int'(step);
      checked_last = o_checked_seq;
      if (checked_total > flit_total) begin
        $error("checked pointer %0d past the %0d flits sent", checked_total, flit_total);
        errors++;
      end
      while (checked_verified < checked_total && checked_verified < flit_total) begin
        int e;
        e = flit_epoch[checked_verified];
        if (flit_barrier[checked_verified] || (e >= 0 && epoch_ok[e] > now)) begin
          $error("flit %0d of epoch %0d checked at clock %0d before its epoch", checked_verified,
                 e, now);
          errors++;
        end
        if (e >= 0 && flit_last[checked_verified] && !epoch_tainted[e]) begin
          int unsigned after_last;
          after_last = now - epoch_last_time[e];
          if (!epoch_has_mac[e] && after_last < first_check_min) first_check_min = after_last;
          if (epoch_has_mac[e]) begin
            int unsigned after_mac;
            after_mac = now - (epoch_ok[e] - 1);
            if (after_mac < mac_check_min) mac_check_min = after_mac;
            if (after_mac > mac_check_max) mac_check_max = after_mac;
          end
        end
        checked_verified++;
      end
    end
  endtask

  task automatic idle();
    i_valid = 1'b0;
    i_hdr   = flit_hdr_t'({$urandom(), $urandom(), $urandom()});
    for (int k = 0; k < SLOTS; k++) i_slots[k] = random_block();
    tick();
  endtask

  task automatic drive_one();
    flit_rec_t rec;
    expected_t want;
    rec = to_drive.pop_front();
    i_valid = 1'b1;
    i_hdr = rec.hdr;
    i_slots = rec.slots;
    want.due = now + LATENCY;
    want.hdr = rec.hdr;
    want.check_plain = rec.check_plain;
    for (int k = 0; k < SLOTS; k++) want.plain[k] = rec.slots[k] ^ rec.keystream[k];
    expected.push_back(want);
    for (int n = 0; n < STREAMS; n++) begin
      if (rec.switch_mask[n]) switch_due[n].push_back(now + 1);
    end
    if (rec.mac_epoch >= 0 && !epoch_tainted[rec.mac_epoch]) epoch_ok[rec.mac_epoch] = now + 1;
    if (rec.epoch >= 0 && rec.hdr.crypt.eend) epoch_last_time[rec.epoch] = now;
    if (rec.plain_end_epoch >= 0 && !epoch_tainted[rec.plain_end_epoch]) begin
      epoch_ok[rec.plain_end_epoch] = now + 1;
    end
    if (mac_queue.size() > max_pending) max_pending = mac_queue.size();
    tick();
  endtask

  task automatic drive_all();
    while (to_drive.size() != 0) begin
      while (gap_weight != 0 && $urandom_range(gap_weight, 0) == 0) idle();
      drive_one();
    end
  endtask

  // A link reset with flits in the pipelines and epochs open drops them all,
  // so nothing of them may come out.
  task automatic reset_in_flight(input int rounds);
    epoch_len  = $urandom_range(12, 2);
    gap_weight = 1;
    link_reset(4'b1111);
    for (int r = 0; r < rounds; r++) begin
      traffic($urandom_range(40, 20), 10);
      repeat ($urandom_range(to_drive.size() - 1, 1)) drive_one();
      resets_in_flight += expected.size() != 0 && open;
      link_reset(stream_mask_t'($urandom()) | 4'b0001);
    end
    traffic(30, 10);
    drive_all();
    drain();
    check_session("link reset in flight", 1'b1);
  endtask

  // ends the open epoch and sends the fillers that carry its MAC slots
  task automatic drain();
    if (open) produce(1'b0, 1'b1);
    repeat (MAC_DISTANCE + 1) produce(1'b0, 1'b0);
    drive_all();
    repeat (LATENCY + 12) idle();
  endtask

  task automatic traffic(input int flits, input int fill_percent);
    repeat (flits) begin
      produce($urandom_range(99, 0) >= fill_percent, early_end && $urandom_range(19, 0) == 0);
    end
  endtask

  // starts a link session: link reset, then the counter exchange
  task automatic link_reset(input stream_mask_t secure);
    for (int n = 0; n < STREAMS; n++) begin
      if (open && carried[n]) tx_ctr[n] = epoch_ctr[n] + 1;
    end
    open = 1'b0;
    seq  = 0;
    mac_queue.delete();
    to_drive.delete();
    expected.delete();
    flit_epoch.delete();
    flit_last.delete();
    epoch_last_time.delete();
    epoch_has_mac.delete();
    flit_barrier.delete();
    epoch_start.delete();
    epoch_ok.delete();
    epoch_tainted.delete();
    flit_total = 0;
    no_plain = 1'b0;
    checked_total = 0;
    checked_verified = 0;
    checked_last = '0;
    integrity_count = 0;
    integrity_streams = '0;
    epochs_ended = 0;
    epochs_counted = 0;
    for (int n = 0; n < STREAMS; n++) begin
      switch_due[n].delete();
      retire_wait[n] = 1'b0;
    end
    i_clear = 1'b1;
    idle();
    idle();
    i_clear = 1'b0;
    cfg_secure = secure;
    i_secure = secure;
    for (int n = 0; n < STREAMS; n++) begin
      i_exchange = '{
          valid: 1'b1,
          link_stack: 1'(STACK),
          stream: 2'(n),
          ctr: tx_ctr[n],
          set: tx_set[n],
          key_valid: 1'b1,
          failure: 1'b0
      };
      if (keep[n] || tx_set[n] != i_rx_set[n]) i_key_valid[n][!tx_set[n]] = 1'b0;
      i_rx_set[n] = tx_set[n];
      keep[n] = 1'b0;
      follow[n] = tx_set[n];
      idle();
      exchanges++;
    end
    i_exchange = '0;
    idle();
    for (int n = 0; n < STREAMS; n++) begin
      if (o_rx_ctr[n] !== tx_ctr[n]) begin
        $error("stream %0d counter %h after the exchange, expected %h", n, o_rx_ctr[n], tx_ctr[n]);
        errors++;
      end
    end
  endtask

  // software: a fresh key into the idle set of both dies, then the request
  task automatic request_switch(input int n);
    int s;
    if (switch_req[n] || keep[n] || i_rx_set[n] != tx_set[n] || follow[n] != tx_set[n]) return;
    s = !tx_set[n];
    load_key(n, s);
    switch_req[n] = 1'b1;
  endtask

  // the agreed setting moves with the announcement, as the training drives it
  task automatic announce(input stream_mask_t secure);
    i_secure = secure;
    i_change_valid = 1'b1;
    i_change_secure = secure;
    i_change_seq = SEQ_W'(seq);
    idle();
    i_change_valid = 1'b0;
    cfg_secure = secure;
    changes++;
  endtask

  task automatic check_session(input string name, input bit clean);
    if (clean) begin
      if (integrity_count != 0) begin
        $error("%s: integrity failure of streams %b at clock %0d", name, integrity_streams,
               integrity_time);
        errors++;
      end
      if (checked_total != flit_total) begin
        $error("%s: %0d of %0d flits checked", name, checked_total, flit_total);
        errors++;
      end
      if (epochs_counted != epochs_ended) begin
        $error("%s: %0d epochs checked, %0d ended", name, epochs_counted, epochs_ended);
        errors++;
      end
      for (int n = 0; n < STREAMS; n++) begin
        if (retire_wait[n]) begin
          $error("%s: stream %0d never retired its old set", name, n);
          errors++;
        end
        if (switch_due[n].size() != 0) begin
          $error("%s: stream %0d switch missing", name, n);
          errors++;
        end
      end
    end
    if (expected.size() != 0) begin
      $error("%s: %0d flits never came out", name, expected.size());
      errors++;
    end
  endtask

  // clean traffic with switches and setting changes
  task automatic clean_session(input string name, input int rounds, input int length,
                               input int gaps, input stream_mask_t secure, input bit switching,
                               input bit changing);
    epoch_len  = length;
    gap_weight = gaps;
    link_reset(secure);
    for (int r = 0; r < rounds; r++) begin
      if (switching && r >= 2 && $urandom_range(2, 0) == 0)
        request_switch($urandom_range(STREAMS - 1, 0));
      if (changing && r % 4 == 3) begin
        stream_mask_t next;
        next = stream_mask_t'($urandom());
        if ($urandom_range(1, 0) == 0) begin
          drive_all();
          repeat (LATENCY) idle();
          announce(next);
          changes_at_once++;
        end else begin
          traffic($urandom_range(6, 1), 10);
          announce(next);
        end
      end
      traffic($urandom_range(40, 10), 15);
      drive_all();
    end
    drain();
    check_session(name, 1'b1);
  endtask

  // the first epoch after now that carries a MAC of the stream, or of any stream
  function automatic int find_mac(input int stream, input int count);
    foreach (mac_queue[i]) begin
      int hits;
      hits = 0;
      foreach (mac_queue[i].slots[s]) begin
        if (stream < 0 || mac_queue[i].slots[s].stream == 2'(stream)) hits++;
      end
      if (hits >= count) return i;
    end
    return -1;
  endfunction

  task automatic taint(input int e);
    if (e >= 0) begin
      epoch_tainted[e] = 1'b1;
      epoch_ok[e] = NEVER;
    end
  endtask

  function automatic int slot_stream(input flit_rec_t rec, input int k);
    logic [TAG_W-1:0] tag;
    tag = rec.hdr.tags[k];
    if (tag >= TAG_W'(TAG_AW) && tag <= TAG_W'(TAG_R_DATA_LAST)) return 0;
    if (tag >= TAG_W'(TAG_S_HDR) && tag <= TAG_W'(TAG_S_DATA_LAST) && rec.hdr.crypt.sstream != 0)
      return rec.hdr.crypt.sstream;
    return -1;
  endfunction

  // One error of the specification's table in an otherwise clean session.
  // The session is sent up to the error and past the MAC slots it affects.
  task automatic error_session(input error_e kind);
    int target_flit;
    int epoch;
    stream_mask_t want;
    bit placed;
    int unsigned sent_at;

    epoch_len  = $urandom_range(8, 2);
    gap_weight = $urandom_range(3, 0);
    switch_req = '0;
    if (kind == ERR_SET_MOVED) begin
      if (!i_key_valid[0][!tx_set[0]]) load_key(0, !tx_set[0]);
    end
    link_reset(kind == ERR_MAC_ORDER ? 4'b1111 : stream_mask_t'($urandom()) | 4'b0001);
    traffic($urandom_range(40, 20), 10);
    want   = '0;
    placed = 1'b0;
    epoch  = -1;

    // build past the point of the error, then alter the flits not yet sent
    if (kind == ERR_EPOCH_LONG) begin
      epoch_len = EPOCH_MAX + 1;
      early_end = 1'b0;
    end
    while (!placed) begin
      traffic(1, 0);
      case (kind)
        ERR_MAC_BIT, ERR_MAC_CTR, ERR_MAC_MISSING: begin
          foreach (to_drive[f]) begin
            if (!placed && to_drive[f].mac_epoch >= 0) begin
              int s;
              s = 0;
              while (to_drive[f].hdr.tags[s] == TAG_W'(TAG_MAC)) s++;
              if (s != 0) begin
                mac_slot_t slot;
                s = $urandom_range(s - 1, 0);
                slot = mac_slot_t'(to_drive[f].slots[s]);
                want[slot.stream] = 1'b1;
                epoch = to_drive[f].mac_epoch;
                if (kind == ERR_MAC_BIT) slot.mac[$urandom_range(MAC_W-1, 0)] ^= 1'b1;
                if (kind == ERR_MAC_CTR) slot.ctr[$urandom_range(MAC_CTR_W-1, 0)] ^= 1'b1;
                to_drive[f].slots[s] = SLOT_W'(slot);
                if (kind == ERR_MAC_MISSING) begin
                  to_drive[f].hdr.tags[s] = TAG_W'(TAG_EMPTY);
                  to_drive[f].slots[s] = '0;
                end
                placed = 1'b1;
              end
            end
          end
        end
        ERR_MAC_ORDER: begin
          foreach (to_drive[f]) begin
            if (!placed && to_drive[f].mac_epoch >= 0
                && to_drive[f].hdr.tags[1] == TAG_W'(TAG_MAC)) begin
              mac_slot_t slot;
              slot_t_swap(f);
              epoch = to_drive[f].mac_epoch;
              slot = mac_slot_t'(to_drive[f].slots[0]);
              want[slot.stream] = 1'b1;
              placed = 1'b1;
            end
          end
        end
        ERR_MAC_EARLY, ERR_MAC_LATE: begin
          for (int f = 1; f + 1 < to_drive.size() && !placed; f++) begin
            int other;
            other = kind == ERR_MAC_EARLY ? f - 1 : f + 1;
            if (to_drive[f].mac_epoch >= 0 && to_drive[other].mac_epoch < 0
                && to_drive[f].hdr.tags[0] == TAG_W'(TAG_MAC)) begin
              // the MAC slot moves one flit, in place of that flit's slot 0
              mac_slot_t slot;
              slot = mac_slot_t'(to_drive[f].slots[0]);
              want[slot.stream] = 1'b1;
              epoch = to_drive[f].mac_epoch;
              to_drive[other].hdr.tags[0] = TAG_W'(TAG_MAC);
              to_drive[other].slots[0] = to_drive[f].slots[0];
              to_drive[other].keystream[0] = '0;
              to_drive[other].check_plain = 1'b0;
              to_drive[f].hdr.tags[0] = TAG_W'(TAG_EMPTY);
              to_drive[f].slots[0] = '0;
              if (to_drive[other].epoch >= 0) taint(to_drive[other].epoch);
              to_drive[other].barrier = 1'b1;
              placed = 1'b1;
            end
          end
        end
        ERR_MAC_STRAY: begin
          for (int f = 0; f < to_drive.size() && !placed; f++) begin
            if (to_drive[f].mac_epoch < 0 && to_drive[f].hdr.tags[SLOTS-1] != TAG_W'(TAG_MAC)) begin
              mac_slot_t slot;
              slot = mac_slot_t'(random_block());
              slot.stream = 2'($urandom_range(3, 0));
              want[slot.stream] = 1'b1;
              to_drive[f].hdr.tags[SLOTS-1] = TAG_W'(TAG_MAC);
              to_drive[f].slots[SLOTS-1] = SLOT_W'(slot);
              to_drive[f].keystream[SLOTS-1] = '0;
              to_drive[f].check_plain = 1'b0;
              epoch = to_drive[f].epoch;
              to_drive[f].barrier = 1'b1;
              placed = 1'b1;
            end
          end
        end
        ERR_CIPHER_BIT: begin
          foreach (to_drive[f]) begin
            for (int k = 0; k < SLOTS && !placed; k++) begin
              if (to_drive[f].keystream[k] != '0) begin
                want[slot_stream(to_drive[f], k)] = 1'b1;
                to_drive[f].slots[k][$urandom_range(SLOT_W-1, 0)] ^= 1'b1;
                epoch  = to_drive[f].epoch;
                placed = 1'b1;
              end
            end
          end
        end
        ERR_SET_INVALID, ERR_SET_MOVED: begin
          foreach (to_drive[f]) begin
            if (!placed && to_drive[f].epoch >= 0 && carries_axi(
                    to_drive[f]
                ) && (kind == ERR_SET_INVALID ||
                      epoch_start[to_drive[f].epoch] != flit_total - to_drive.size() + f)) begin
              if (kind == ERR_SET_INVALID) i_key_valid[0][!tx_set[0]] = 1'b0;
              to_drive[f].hdr.crypt.kset0 = !tx_set[0];
              stop_plain(f);
              want[0] = 1'b1;
              epoch   = to_drive[f].epoch;
              placed  = 1'b1;
            end
          end
        end
        ERR_EPOCH_LONG: begin
          if (epoch_start.size() != 0) begin
            epoch  = epoch_start.size() - 1;
            want   = cfg_secure;
            placed = index >= EPOCH_MAX;
            if (placed) stop_plain(to_drive.size() - 1);
          end
        end
        default: placed = 1'b1;
      endcase
    end

    // an error in a flit of no epoch stops the pointer at that flit
    taint(epoch);
    foreach (to_drive[f]) begin
      if (to_drive[f].barrier) flit_barrier[flit_total-to_drive.size()+f] = 1'b1;
    end
    // Flits keep coming after the failure until the link resets, and more
    // epochs than the unit has records may pass before then.
    early_end = 1'b1;
    epoch_len = 1;
    traffic($urandom_range(100, 40), 0);
    drain();
    if (integrity_count != 1) begin
      $error("%s: %0d integrity failures, expected 1", kind.name(), integrity_count);
      errors++;
    end else if ((integrity_streams & want) == '0) begin
      $error("%s: integrity failure of streams %b, expected %b", kind.name(), integrity_streams,
             want);
      errors++;
    end else begin
      detected_kinds++;
    end
    check_session(kind.name(), 1'b0);

    // both dies drop the stream's keys and software loads fresh ones
    for (int n = 0; n < STREAMS; n++) begin
      if (integrity_streams[n]) begin
        i_key_valid[n] = '0;
        switch_req[n]  = 1'b0;
        load_key(n, tx_set[n]);
      end
    end
    if (!i_key_valid[0][tx_set[0]]) load_key(0, tx_set[0]);
  endtask

  function automatic bit carries_axi(input flit_rec_t rec);
    for (int k = 0; k < SLOTS; k++) begin
      if (rec.keystream[k] != '0 && slot_stream(rec, k) == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A failed key set or epoch leaves the unit's counters undefined, so the
  // plaintext is no longer compared from that flit on.
  task automatic stop_plain(input int f);
    for (int i = f; i < to_drive.size(); i++) to_drive[i].check_plain = 1'b0;
    no_plain = 1'b1;
  endtask

  task automatic slot_t_swap(input int f);
    flit_body_t body;
    body = to_drive[f].slots;
    to_drive[f].slots[0] = body[1];
    to_drive[f].slots[1] = body[0];
  endtask

  // with the pipelines bypassed the unit is a wire
  task automatic bypass_session(input int flits);
    bypass_mode = 1'b1;
    i_bypass = 1'b1;
    link_reset(4'b1111);
    repeat (flits) begin
      i_valid = $urandom_range(3, 0) != 0;
      i_hdr   = flit_hdr_t'({$urandom(), $urandom(), $urandom()});
      for (int k = 0; k < SLOTS; k++) i_slots[k] = random_block();
      #1;
      if (o_valid !== i_valid || o_hdr !== i_hdr || o_slots !== i_slots) begin
        $error("bypass: output differs from the input at clock %0d", now);
        errors++;
      end
      tick();
      if (o_integrity !== 1'b0 || o_rx_switch !== '0 || o_epoch_checked !== 1'b0) begin
        $error("bypass: crypto outputs moved at clock %0d", now);
        errors++;
      end
    end
    i_bypass = 1'b0;
    bypass_mode = 1'b0;
  endtask

  initial begin
    error_e kind;
    errors = 0;
    now = 0;
    i_rst_n = 1'b0;
    i_clear = 1'b0;
    i_bypass = 1'b0;
    i_valid = 1'b0;
    i_hdr = '0;
    i_slots = '0;
    i_secure = '0;
    i_change_valid = 1'b0;
    i_change_secure = '0;
    i_change_seq = '0;
    i_exchange = '0;
    i_key_valid = '0;
    i_rx_set = '0;
    keep = '0;
    bypass_mode = 1'b0;
    tx_set = '0;
    switch_req = '0;
    follow = '0;
    open = 1'b0;
    max_pending = 0;
    first_check_min = NEVER;
    mac_check_min = NEVER;
    mac_check_max = 0;
    changes = 0;
    changes_at_once = 0;
    late_switches = 0;
    chunk_carries = 0;
    resets_in_flight = 0;
    switches = 0;
    retires = 0;
    exchanges = 0;
    secure_slots = 0;
    flits_checked = 0;
    epochs_checked_total = 0;
    early_end = 1'b1;
    detected_kinds = 0;
    for (int n = 0; n < STREAMS; n++) begin
      tx_ctr[n] = n == 0 ?
          {$urandom(), $urandom()} >> $urandom_range(40, 0) : (64'h1 << (16 * n)) - 64'(1);
      for (int s = 0; s < SETS; s++) load_key(n, s);
      retire_wait[n] = 1'b0;
    end
    repeat (3) idle();
    i_rst_n = 1'b1;
    idle();

    clean_session("epochs of 8 with gaps", 20, EPOCH_DEFAULT, 2, 4'b1111, 1'b1, 1'b0);
    clean_session("epochs of 32 back to back", 20, EPOCH_MAX, 0, 4'b1111, 1'b1, 1'b0);
    clean_session("epochs of 1 back to back", 20, 1, 0, 4'b1111, 1'b1, 1'b0);
    clean_session("setting changes", 40, 4, 1, 4'b0101, 1'b1, 1'b1);
    clean_session("random epochs and settings", 30, $urandom_range(EPOCH_MAX, 1), 3,
                  stream_mask_t'($urandom()), 1'b1, 1'b1);

    kind = ERR_MAC_BIT;
    while (kind != ERR_SET_MOVED) begin
      error_session(kind);
      kind = kind.next();
    end
    error_session(ERR_SET_MOVED);

    clean_session("after the errors", 10, EPOCH_DEFAULT, 2, 4'b1111, 1'b1, 1'b0);
    reset_in_flight(8);
    bypass_session(200);
    clean_session("after the bypass", 10, EPOCH_DEFAULT, 1, 4'b0011, 1'b0, 1'b0);

    if (switches == 0 || retires == 0 || late_switches == 0 || changes_at_once == 0
        || chunk_carries < 3 || resets_in_flight == 0
        || changes_at_once == changes || secure_slots == 0) begin
      $error(
          "cases missed: %0d switches (%0d after the epoch's first flit), %0d retires, %0d changes (%0d at once), %0d counter carries, %0d secure slots",
          switches, late_switches, retires, changes, changes_at_once, chunk_carries, secure_slots);
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_crypt_rx failed: %0d errors", errors);
    $display(
        "tb_crypt_rx passed: %0d flits and %0d secure slots checked, %0d epochs checked, %0d switches (%0d after the epoch's first flit), %0d retires, %0d setting changes (%0d at once), %0d counter carries past bit 15, %0d exchanges, %0d link resets in flight, %0d of %0d errors detected, at most %0d epochs waiting for MAC slots, checked pointer past an epoch %0d to %0d clocks after its MAC flit, an epoch without MAC slots at least %0d after its last flit",
        flits_checked, secure_slots, epochs_checked_total, switches, late_switches, retires,
        changes, changes_at_once, chunk_carries, exchanges, resets_in_flight, detected_kinds,
        int'(ERR_SET_MOVED), max_pending, mac_check_min, mac_check_max, first_check_min);
    $finish;
  end

endmodule
