localparam int CRYPT_SIDES = 2;
localparam int CRYPT_TX = 0;
localparam int CRYPT_RX = 1;
localparam int MAX_STACKS = 2;
localparam int SEQ_COUNT = 1 << SEQ_W;

typedef struct {
  int count;
  int stream[CRYPT_STREAMS];
  bit [MAC_CTR_W-1:0] ctr[CRYPT_STREAMS];
  bit [MAC_W-1:0] mac[CRYPT_STREAMS];
  int end_seq;
} crypt_mac_due_t;

// what the monitor follows of one link stack of one sending die
class rd2d_crypt_stack;
  int sender;
  int stack;

  // setting of the flits packed now, and a change announced at a retrain
  stream_mask_t secure = '0;
  int epoch_len = EPOCH_DEFAULT;
  bit change_due = 1'b0;
  int change_seq = 0;

  // open epoch
  bit open = 1'b0;
  int index = 0;
  int length = EPOCH_DEFAULT;
  int first_seq = 0;
  bit carried[CRYPT_STREAMS];
  int kset[CRYPT_STREAMS];
  bit [CRYPT_CTR_W-1:0] epoch_ctr[CRYPT_STREAMS];
  block_t blocks[CRYPT_STREAMS][$];
  int header_blocks[CRYPT_STREAMS];
  int text_blocks[CRYPT_STREAMS];
  logic [DATA_W-1:0] epoch_beats[$];
  bit poisoned = 1'b0;
  int poison_seq = -1;

  // transmit counters and active sets as the flits show them
  bit [CRYPT_CTR_W-1:0] ctr[CRYPT_STREAMS];
  int tx_set[CRYPT_STREAMS];

  crypt_mac_due_t due[int];
  bit [FLIT_W-1:0] sent[int];
  bit [FLIT_W-1:0] plain[int];

  // unpack state: contexts and the beat of each channel being filled
  logic [ID_W-1:0] r_id = '0;
  logic [1:0] r_resp = '0;
  logic [TDEST_W-1:0] s_dest = '0;
  logic [TUSER_W-1:0] s_user = '0;
  logic [STRB_W-1:0] w_strb = '1;
  logic [DATA_W-1:0] beat_data[3];
  int beat_slots[3] = '{0, 0, 0};
  int last_sstream = 0;
  bit matched = 1'b0;

  // the last DATA flit, and whether it held only MAC slots and the remainder of a beat
  int last_seq = -1;
  int alone_stream = -1;
  bit alone_matched = 1'b0;
  bit alone_secure = 1'b0;
  bit alone_kset = 1'b0;

  function new(int sender, int stack);
    this.sender = sender;
    this.stack  = stack;
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      ctr[n] = '0;
      tx_set[n] = 0;
    end
    close();
  endfunction

  function void close();
    open  = 1'b0;
    index = 0;
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      carried[n] = 1'b0;
      kset[n] = -1;
      epoch_ctr[n] = '0;
      blocks[n].delete();
      header_blocks[n] = 0;
      text_blocks[n]   = 0;
    end
    epoch_beats.delete();
  endfunction

  function void forget_link();
    close();
    due.delete();
    sent.delete();
    plain.delete();
    change_due = 1'b0;
    last_seq = -1;
    alone_stream = -1;
    poisoned = 1'b0;
    poison_seq = -1;
    r_id = '0;
    r_resp = '0;
    s_dest = '0;
    s_user = '0;
    w_strb = '1;
    beat_slots = '{0, 0, 0};
  endfunction
endclass

class rd2d_crypt_monitor;
  rd2d_scoreboard sb;
  int stacks = 1;
  int errors = 0;
  int error_prints = 0;

  // keys as software loaded them, by die, side, stream and set
  rd2d_crypt_pkg::key_t key[DIES][CRYPT_SIDES][CRYPT_STREAMS][SETS];
  fixed_t fixed[DIES][CRYPT_SIDES][CRYPT_STREAMS][SETS];
  bit loaded[DIES][CRYPT_SIDES][CRYPT_STREAMS][SETS];

  // sideband view of each sending die
  bit crypto_partner[DIES] = '{1'b1, 1'b1};
  bit seen_crypt[DIES] = '{1'b0, 1'b0};
  int train_epoch[DIES] = '{-1, -1};
  bit fresh[DIES] = '{1'b0, 1'b0};
  bit bypass[DIES] = '{1'b0, 1'b0};
  stream_mask_t announced[DIES];
  bit announced_bypass[DIES];
  int announced_seq[DIES][MAX_STACKS];
  int epoch_setting[DIES] = '{EPOCH_DEFAULT, EPOCH_DEFAULT};
  int exchange_fails[DIES] = '{0, 0};
  bit [31:0] exchange_low[DIES][MAX_STACKS][CRYPT_STREAMS];

  rd2d_crypt_stack st[DIES][MAX_STACKS];

  // every counter block in use, by key, fixed word and counter
  bit used[string];

  // figures
  longint unsigned flits = 0;
  longint unsigned secure_slots = 0;
  longint unsigned clear_flits = 0;
  longint unsigned epochs = 0;
  longint unsigned early_ends = 0;
  longint unsigned macs = 0;
  longint unsigned replays = 0;
  longint unsigned beats = 0;
  longint unsigned orphans = 0;
  longint unsigned keys_used = 0;

  // plaintext entries of DATA flits, DATA flits by sstream, and those that end inside a stream beat
  longint unsigned entries[DIES][MC_COUNT];
  longint unsigned sstream_flits[DIES][CRYPT_STREAMS];
  longint unsigned straddles[DIES] = '{0, 0};

  // At the last setting change, the stream whose setting changed of a beat that straddled the
  // retrain, or -1. Its remainder went alone with MAC slots in the flit before the announced one.
  int change_straddle[DIES] = '{-1, -1};
  longint unsigned alone_flits[DIES][CRYPT_STREAMS];
  longint unsigned sstream_at_change[DIES][CRYPT_STREAMS];

  function new(rd2d_scoreboard sb, int stacks);
    this.sb = sb;
    this.stacks = stacks;
    foreach (entries[d, c]) entries[d][c] = 0;
    foreach (sstream_flits[d, n]) begin
      sstream_flits[d][n] = 0;
      sstream_at_change[d][n] = 0;
      alone_flits[d][n] = 0;
    end
    for (int d = 0; d < DIES; d++) begin
      announced[d] = '0;
      announced_bypass[d] = 1'b0;
      for (int m = 0; m < MAX_STACKS; m++) begin
        st[d][m] = new(d, m);
        announced_seq[d][m] = 0;
      end
      forget_keys(d);
    end
    self_check();
  endfunction

  function void fail(string text);
    errors++;
    if (error_prints < 20) $error("crypt monitor: %s at %0t", text, $time);
    else if (error_prints == 20) $display("crypt monitor: further errors not printed");
    error_prints++;
  endfunction

  function string route(int sender);
    return sender == 0 ? "A->B" : "B->A";
  endfunction

  // keys

  function void note_key(int die, int side, int stream, int set, key_t value, fixed_t field);
    key[die][side][stream][set] = value;
    fixed[die][side][stream][set] = field;
    loaded[die][side][stream][set] = 1'b1;
  endfunction

  // a reset of the die's link domain clears its flags and restarts its counters at 0
  function void forget_keys(int die);
    for (int s = 0; s < CRYPT_SIDES; s++)
    for (int n = 0; n < CRYPT_STREAMS; n++) for (int k = 0; k < SETS; k++) loaded[die][s][n][k] = 1'b0;
  endfunction

  function void link_domain_reset(int die);
    forget_keys(die);
    for (int m = 0; m < MAX_STACKS; m++) begin
      st[die][m].forget_link();
      for (int n = 0; n < CRYPT_STREAMS; n++) begin
        st[die][m].ctr[n] = '0;
        st[die][m].tx_set[n] = 0;
      end
    end
  endfunction

  // blocks

  static function void put(ref block_t block, input int first, input int bytes, input longint unsigned value);
    for (int i = 0; i < bytes; i++) block[8*(first+i)+:8] = value[8*(bytes-1-i)+:8];
  endfunction

  static function block_t counter_block(fixed_t field, int stack, bit [CRYPT_CTR_W-1:0] count, int unsigned number);
    block_t block = '0;
    put(block, 0, 4, longint'({field, 1'b0}) + stack);
    put(block, 4, 8, count);
    put(block, 12, 4, number);
    return block;
  endfunction

  static function block_t header_block(bit [FLIT_W-1:0] content);
    flit_hdr_t hdr = content[HDR_W-1:0];
    block_t block = '0;
    block[0+:8]  = hdr.seq;
    block[8+:64] = 64'(hdr.tags);
    block[72+:8] = 8'(hdr.crypt);
    return block;
  endfunction

  static function int stream_of(int tag, crypt_hdr_t fields);
    if (tag inside {[TAG_AW : TAG_R_DATA_LAST]}) return 0;
    if (tag inside {[TAG_S_HDR : TAG_S_DATA_LAST]}) return fields.sstream;
    return -1;
  endfunction

  function string use_name(int sender, int stack, int stream, int set, bit [CRYPT_CTR_W-1:0] count);
    return $sformatf("%h/%h/%0d/%h", key[sender][CRYPT_TX][stream][set], fixed[sender][CRYPT_TX][stream][set], stack,
                     count);
  endfunction

  // An epoch of one flit whose stream slots are slots 0 to n - 1 is exactly AES-256-GCM with the
  // header block as additional data, so the block layouts are checked against the library first.
  function void self_check();
    rd2d_crypt_pkg::key_t value = random_key();
    fixed_t field = fixed_t'($urandom);
    bit [CRYPT_CTR_W-1:0] count = {$urandom, $urandom};
    int n = $urandom_range(SLOTS, 1);
    block_t header = random_block();
    block_t hash_key = encrypt(value, '0);
    block_t length = '0;
    block_t ghash;
    block_t tag;
    block_t expected_tag;
    bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] plain = '0;
    bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] cipher = '0;
    bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] expected = '0;
    bit [GHASH_MAX_BLOCKS*BLOCK_W-1:0] list = '0;
    for (int k = 0; k < n; k++) begin
      plain[BLOCK_W*k+:BLOCK_W] = random_block();
      cipher[BLOCK_W*k+:BLOCK_W] = plain[BLOCK_W*k+:BLOCK_W] ^ encrypt(value, counter_block(field, 1, count, 2 + k));
      list[BLOCK_W*(k+1)+:BLOCK_W] = cipher[BLOCK_W*k+:BLOCK_W];
    end
    list[0+:BLOCK_W] = header;
    put(length, 0, 8, BLOCK_W);
    put(length, 8, 8, longint'(n) * BLOCK_W);
    list[BLOCK_W*(n+1)+:BLOCK_W] = length;
    if (rd2d_ghash(hash_key, list, n + 2, ghash) != 0) $fatal(1, "GHASH model refused %0d blocks", n + 2);
    tag = ghash ^ encrypt(value, counter_block(field, 1, count, 1));
    if (rd2d_aes256_gcm_encrypt(
            value, counter_block(field, 1, count, 0) [IV_W-1:0], header, plain, n, expected, expected_tag
        ) != 0)
      $fatal(1, "libcrypto aes-256-gcm failed");
    if (cipher != expected || tag != expected_tag)
      $fatal(1, "crypt monitor: counter blocks or GHASH differ from AES-256-GCM on a one-flit epoch of %0d slots", n);
  endfunction

  // sideband frames from sender, as the channel into its partner carries them

  function void note_frame(int sender, logic [SB_FRAME_W-1:0] bits);
    logic [SB_CODE_W-1:0] code = bits[2+:SB_CODE_W];
    logic [SB_PAYLOAD_W-1:0] payload = bits[2+SB_CODE_W+:SB_PAYLOAD_W];
    if (bits[0]) return;
    if (code == SBM_CRYPT) note_crypt(sender, crypt_payload_t'(payload));
    else if (code == SBM_CTR) note_ctr(sender, ctr_payload_t'(payload));
  endfunction

  function void note_crypt(int sender, crypt_payload_t payload);
    if (seen_crypt[sender] && train_epoch[sender] == int'(payload.epoch)) return;
    seen_crypt[sender] = 1'b1;
    train_epoch[sender] = int'(payload.epoch);
    fresh[sender] = 1'b0;
    announced[sender] = payload.secure;
    announced_bypass[sender] = payload.bypass;
    announced_seq[sender][0] = int'(payload.seq0);
    announced_seq[sender][1] = int'(payload.seq1);
    for (int m = 0; m < stacks; m++) begin
      st[sender][m].change_due = 1'b1;
      st[sender][m].change_seq = announced_seq[sender][m];
    end
  endfunction

  // The first SBM_CTR of a training shows that the link layers reset in it. The open epoch's
  // keystream went out, so its counter moves on.
  function void note_ctr(int sender, ctr_payload_t payload);
    int m = int'(payload.link_stack);
    int n = int'(payload.stream);
    rd2d_crypt_stack state = st[sender][m];
    bit [CRYPT_CTR_W-1:0] exchanged;
    if (!fresh[sender]) begin
      fresh[sender]  = 1'b1;
      bypass[sender] = announced_bypass[sender];
      sb.close_orphans(sender);
      if (announced_bypass[sender] != (announced[sender] == '0))
        fail($sformatf(
             "die %s SBM_CRYPT of a link-layer init with bypass %0d and SECURE %04b",
             die_name(
                 sender
             ),
             announced_bypass[sender],
             announced[sender]
             ));
      for (int k = 0; k < stacks; k++) begin
        rd2d_crypt_stack other = st[sender][k];
        if (other.open)
          for (int s = 0; s < CRYPT_STREAMS; s++) if (other.carried[s]) other.ctr[s] = other.epoch_ctr[s] + 1;
        other.forget_link();
        other.secure = bypass[sender] ? '0 : announced[sender];
        other.epoch_len = epoch_setting[sender];
      end
    end
    if (m >= stacks) begin
      fail($sformatf("die %s SBM_CTR for link stack %0d in a build of %0d", die_name(sender), m, stacks));
      return;
    end
    if (payload.failure) exchange_fails[sender]++;
    if (!payload.half) begin
      exchange_low[sender][m][n] = payload.count;
      return;
    end
    exchanged = {payload.count, exchange_low[sender][m][n]};
    if (payload.valid && exchanged < state.ctr[n] && int'(payload.set) == state.tx_set[n])
      fail($sformatf(
           "%s stack %0d stream %0d counter exchange %0d below the %0d the flits have used under set %0d",
           route(
               sender
           ),
           m,
           n,
           exchanged,
           state.ctr[n],
           payload.set
           ));
    state.ctr[n] = exchanged;
    state.tx_set[n] = int'(payload.set);
  endfunction

  // flits, as the PHY model of the receiving die sees them leave the sender

  function void flit(int sender, int stack, bit [FLIT_W-1:0] content, rd2d_phy_model phy);
    flit_hdr_t hdr = content[HDR_W-1:0];
    crypt_hdr_t fields = hdr.crypt;
    rd2d_crypt_stack state = st[sender][stack];
    int seq = int'(hdr.seq);
    bit [FLIT_W-1:0] plain;
    flit_hdr_t first;
    int pending = -1;

    if (hdr.kind == KIND_REPLAY) begin
      replays++;
      if (!state.sent.exists(seq)) return;
      first = state.sent[seq][HDR_W-1:0];
      if (content[HDR_W+:BODY_W] != state.sent[seq][HDR_W+:BODY_W] || hdr.tags != first.tags || hdr.crypt != first.crypt)
        fail($sformatf(
             "%s stack %0d REPLAY seq %0d expected bit-identical to its DATA flit in tags, bits 94:90 and slots",
             route(
                 sender
             ),
             stack,
             seq
             ));
      if (state.plain.exists(seq)) plaintext_log(phy, state.plain[seq]);
      return;
    end

    flits++;
    state.sent[seq] = content;
    if (!seen_crypt[sender] && crypto_partner[sender]) begin
      fail($sformatf("%s DATA flit seq %0d before any SBM_CRYPT from die %s", route(sender), seq, die_name(sender)));
      seen_crypt[sender] = 1'b1;
      bypass[sender] = 1'b1;
    end

    if (state.change_due && seq == state.change_seq) apply_change(state);
    check_macs(state, content);
    plain = bypass[sender] ? bypass_flit(state, content) : secure_flit(state, content);
    state.plain[seq] = plain;
    plaintext_log(phy, plain);
    for (int c = 0; c < 3; c++) if (state.beat_slots[c] != 0) pending = c;
    state.alone_stream = pending < 0 ? -1 : remainder_alone(hdr, pending, BEAT_SLOTS - state.beat_slots[pending]);
    state.matched = 1'b0;
    unpack(state, plain);
    state.alone_matched = state.matched;
    state.alone_secure = state.alone_stream >= 0 && state.secure[state.alone_stream] && !bypass[sender];
    state.alone_kset = state.alone_stream == 0 ? fields.kset0 : fields.ksetn;
    state.last_seq = seq;
    if (state.alone_stream >= 0) alone_flits[sender][state.alone_stream]++;
    sstream_flits[sender][fields.sstream]++;
    if (fields.sstream != 0) state.last_sstream = int'(fields.sstream);
    if (state.beat_slots[2] != 0) straddles[sender]++;
  endfunction

  // the flit was changed on the wire: its epoch and every later one must never commit
  function void flipped(int sender, int stack, bit [FLIT_W-1:0] content);
    flit_hdr_t hdr = content[HDR_W-1:0];
    st[sender][stack].poison_seq = int'(hdr.seq);
  endfunction

  // the deterministic model matches delivered beats against the launched slots
  function void plaintext_log(rd2d_phy_model phy, bit [FLIT_W-1:0] plain);
    rd2d_phy_model owner = phy.owner;
    int last = owner.launches.size() - 1;
    if (!owner.launch_log || last < 0) return;
    owner.launches[last].content[HDR_W+:BODY_W] = plain[HDR_W+:BODY_W];
  endfunction

  // the stream of a flit of MAC slots and the remainder of a channel's beat alone, or -1
  static function int remainder_alone(flit_hdr_t hdr, int chan, int slots);
    crypt_hdr_t fields = hdr.crypt;
    int k = 0;
    while (k < SLOTS && hdr.tags[k] == TAG_MAC) k++;
    for (int i = 0; i < slots; i++, k++) if (k >= SLOTS || beat_channel(int'(hdr.tags[k])) != chan) return -1;
    for (; k < SLOTS; k++) if (hdr.tags[k] != TAG_EMPTY) return -1;
    return chan == 2 ? int'(fields.sstream) : 0;
  endfunction

  static function int beat_channel(int tag);
    if (tag inside {TAG_W_DATA, TAG_W_DATA_LAST}) return 0;
    if (tag inside {TAG_R_DATA, TAG_R_DATA_LAST}) return 1;
    if (tag inside {TAG_S_DATA, TAG_S_DATA_LAST}) return 2;
    return -1;
  endfunction

  // A changed setting applies when both dies announced the same one, and never ends the bypass.
  // EPOCH is part of the same register, so a retrain that keeps the settings keeps it too.
  function void apply_change(rd2d_crypt_stack state);
    int s = state.sender;
    int seq = state.change_seq;
    stream_mask_t old_secure = state.secure;
    int old_length = state.epoch_len;
    stream_mask_t changed;
    bit prior = state.last_seq == (seq + SEQ_COUNT - 1) % SEQ_COUNT;
    bit alone = prior && state.alone_stream >= 0;
    string where = $sformatf("%s stack %0d seq %0d", route(s), state.stack, seq);
    string earlier = $sformatf("%s stack %0d seq %0d", route(s), state.stack, state.last_seq);
    state.change_due = 1'b0;
    for (int n = 0; n < CRYPT_STREAMS; n++) sstream_at_change[s][n] = sstream_flits[s][n];
    if (announced[0] == announced[1] && !(bypass[s] && announced[s] != '0)) begin
      state.secure = announced[s];
      state.epoch_len = epoch_setting[s];
    end
    changed = state.secure ^ old_secure;

    // Flits packed before the retrain but not yet sent go out as DATA after it, and one packed
    // when nothing else was eligible can hold a remainder alone too, so this is not certain.
    change_straddle[s] = alone && changed[state.alone_stream] ? state.alone_stream : -1;
    if (changed == '0 && state.epoch_len == old_length) return;

    // the rule of a setting change at a straddling beat
    if (alone && !state.alone_matched)
      fail($sformatf(
           "%s holds a stream %0d remainder alone before the first flit under the new setting, expected packed under the old setting (stream %0d %s), seen a beat that matches no entry",
           earlier,
           state.alone_stream,
           state.alone_stream,
           state.alone_secure ? "secure" : "clear"
           ));
    if (alone && !state.alone_secure && state.alone_kset)
      fail($sformatf(
           "%s holds a stream %0d remainder alone before the first flit under the new setting, expected in clear as the old setting had it, seen key set 1",
           earlier,
           state.alone_stream
           ));
    for (int c = 0; c < 3; c++)
      if (state.beat_slots[c] != 0)
        fail($sformatf(
             "%s is the first flit under the new setting and holds the remainder of a %s beat begun under the old setting",
             where,
             c == 0 ? "W" : c == 1 ? "R" : "stream"
             ));
  endfunction

  function bit [FLIT_W-1:0] bypass_flit(rd2d_crypt_stack state, bit [FLIT_W-1:0] content);
    flit_hdr_t hdr = content[HDR_W-1:0];
    clear_flits++;
    if (hdr.crypt != '0)
      fail($sformatf(
           "%s stack %0d seq %0d header bits 94:90 expected zero with the crypto pipelines bypassed, seen %05b",
           route(
               state.sender
           ),
           state.stack,
           hdr.seq,
           hdr.crypt
           ));
    for (int k = 0; k < SLOTS; k++)
    if (hdr.tags[k] == TAG_MAC)
      fail($sformatf(
           "%s stack %0d seq %0d TAG_MAC slot %0d with the crypto pipelines bypassed",
           route(
               state.sender
           ),
           state.stack,
           hdr.seq,
           k
           ));
    return content;
  endfunction

  // MAC slots of the epoch that ended 12 flits before, first in the flit and in stream order
  function void check_macs(rd2d_crypt_stack state, bit [FLIT_W-1:0] content);
    flit_hdr_t hdr = content[HDR_W-1:0];
    int seq = int'(hdr.seq);
    int count = 0;
    bit misplaced = 1'b0;
    for (int k = 0; k < SLOTS; k++)
    if (hdr.tags[k] == TAG_MAC) begin
      if (k != count) misplaced = 1'b1;
      count++;
    end
    if (misplaced)
      fail($sformatf(
           "%s stack %0d seq %0d MAC slots expected first in the flit, tags %h",
           route(
               state.sender
           ),
           state.stack,
           seq,
           hdr.tags
           ));
    if (!state.due.exists(seq)) begin
      if (count != 0)
        fail($sformatf(
             "%s stack %0d seq %0d holds %0d MAC slots where no epoch ended %0d flits before",
             route(
                 state.sender
             ),
             state.stack,
             seq,
             count,
             MAC_DISTANCE
             ));
      return;
    end
    begin
      crypt_mac_due_t due = state.due[seq];
      state.due.delete(seq);
      if (count != due.count) begin
        fail($sformatf(
             "%s stack %0d seq %0d expected %0d MAC slots for the epoch ending at seq %0d, seen %0d",
             route(
                 state.sender
             ),
             state.stack,
             seq,
             due.count,
             due.end_seq,
             count
             ));
        return;
      end
      for (int i = 0; i < count; i++) begin
        mac_slot_t slot = content[HDR_W+SLOT_W*i+:SLOT_W];
        macs++;
        if (int'(slot.stream) != due.stream[i] || slot.ctr != due.ctr[i] || slot.rsvd != '0 || slot.mac != due.mac[i])
          fail($sformatf(
               "%s stack %0d seq %0d MAC slot %0d expected stream %0d counter %06h MAC %024h, seen stream %0d counter %06h MAC %024h rsvd %0h (epoch ending at seq %0d)",
               route(
                   state.sender
               ),
               state.stack,
               seq,
               i,
               due.stream[i],
               due.ctr[i],
               due.mac[i],
               slot.stream,
               slot.ctr,
               slot.mac,
               slot.rsvd,
               due.end_seq
               ));
      end
    end
  endfunction

  function bit [FLIT_W-1:0] secure_flit(rd2d_crypt_stack state, bit [FLIT_W-1:0] content);
    flit_hdr_t hdr = content[HDR_W-1:0];
    crypt_hdr_t fields = hdr.crypt;
    int seq = int'(hdr.seq);
    bit message = 1'b0;
    bit stream_slots = 1'b0;
    bit [FLIT_W-1:0] plain = content;
    string where = $sformatf("%s stack %0d seq %0d", route(state.sender), state.stack, seq);

    for (int k = 0; k < SLOTS; k++) begin
      if (hdr.tags[k] inside {[TAG_AW : TAG_S_DATA_LAST]}) message = 1'b1;
      if (hdr.tags[k] inside {[TAG_S_HDR : TAG_S_DATA_LAST]}) stream_slots = 1'b1;
    end

    // flits of no epoch
    if (!message && !(state.open && fields.eend)) begin
      if (state.open) fail($sformatf("%s holds no message in an open epoch without eend", where));
      if (fields != '0) fail($sformatf("%s belongs to no epoch, bits 94:90 expected zero, seen %05b", where, fields));
      return plain;
    end

    if (!state.open) begin
      state.open = 1'b1;
      state.index = 0;
      state.first_seq = seq;
      state.length = state.epoch_len < 1 ? 1 : state.epoch_len > EPOCH_MAX ? EPOCH_MAX : state.epoch_len;
    end
    if (state.poison_seq == seq) begin
      state.poisoned = 1'b1;
      foreach (state.epoch_beats[i]) sb.forbidden[state.sender][state.epoch_beats[i]] = 1'b1;
    end

    // header fields
    if (stream_slots != (fields.sstream != 0))
      fail($sformatf("%s sstream %0d with%s stream slots", where, fields.sstream, stream_slots ? "" : "out"));
    if (!state.secure[0] && fields.kset0) fail($sformatf("%s kset0 expected 0 with stream 0 clear", where));
    if ((fields.sstream == 0 || !state.secure[fields.sstream]) && fields.ksetn)
      fail($sformatf("%s ksetn expected 0 with stream %0d clear or none", where, fields.sstream));
    if (state.index == state.length - 1 && !fields.eend)
      fail($sformatf(
           "%s is flit %0d of an epoch of %0d (from seq %0d), eend expected",
           where,
           state.index + 1,
           state.length,
           state.first_seq
           ));
    if (fields.eend && state.index < state.length - 1 && message)
      fail($sformatf(
           "%s ends its epoch at flit %0d of %0d while holding a message", where, state.index + 1, state.length));

    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      int set = n == 0 ? int'(fields.kset0) : int'(fields.ksetn);
      int slots[$];
      if (!state.secure[n]) continue;
      for (int k = 0; k < SLOTS; k++) if (stream_of(int'(hdr.tags[k]), fields) == n) slots.push_back(k);

      // the first secure slot of the stream in the epoch fixes its set and counter
      if (slots.size() != 0 && !state.carried[n]) begin
        string name;
        if (set != state.tx_set[n]) begin
          state.tx_set[n] = set;
          state.ctr[n] = '0;
        end
        state.carried[n] = 1'b1;
        state.kset[n] = set;
        state.epoch_ctr[n] = state.ctr[n];
        if (!loaded[state.sender][CRYPT_TX][n][set])
          fail($sformatf(
               "%s stream %0d encrypted under transmit set %0d, which software has not loaded since the last reset",
               where,
               n,
               set
               ));
        name = use_name(state.sender, state.stack, n, set, state.epoch_ctr[n]);
        if (used.exists(name))
          fail($sformatf(
               "%s stream %0d set %0d counter %0d of stack %0d used again under the same key and fixed field",
               where,
               n,
               set,
               state.epoch_ctr[n],
               state.stack
               ));
        used[name] = 1'b1;
        keys_used++;
      end else if (slots.size() != 0 && set != state.kset[n])
        fail($sformatf("%s stream %0d key set changes from %0d to %0d inside the epoch", where, n, state.kset[n], set));

      // every flit in which the stream is secure adds its header block to the stream's hash
      state.blocks[n].push_back(header_block(content));
      state.header_blocks[n]++;
      if (slots.size() == 0) continue;
      begin
        bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] counters = '0;
        bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] stream_out;
        key_t value = key[state.sender][CRYPT_TX][n][set];
        fixed_t field = fixed[state.sender][CRYPT_TX][n][set];
        foreach (slots[i])
        counters[BLOCK_W*i+:BLOCK_W] =
            counter_block(field, state.stack, state.epoch_ctr[n], 2 + SLOTS * state.index + slots[i]);
        if (rd2d_aes256_blocks(value, counters, slots.size(), stream_out) != 0) $fatal(1, "libcrypto aes-256 failed");
        foreach (slots[i]) begin
          block_t cipher = content[HDR_W+SLOT_W*slots[i]+:SLOT_W];
          state.blocks[n].push_back(cipher);
          state.text_blocks[n]++;
          plain[HDR_W+SLOT_W*slots[i]+:SLOT_W] = cipher ^ stream_out[BLOCK_W*i+:BLOCK_W];
          secure_slots++;
        end
      end
    end

    state.index++;
    if (fields.eend && state.index < state.length) early_ends++;
    if (fields.eend || state.index >= EPOCH_MAX) end_epoch(state, seq);
    return plain;
  endfunction

  // tags of the epoch's streams, due in flit seq + 12
  function void end_epoch(rd2d_crypt_stack state, int seq);
    crypt_mac_due_t due;
    due.count   = 0;
    due.end_seq = seq;
    epochs++;
    for (int n = 0; n < CRYPT_STREAMS; n++) begin
      key_t value;
      fixed_t field;
      block_t hash_key;
      block_t length = '0;
      block_t ghash;
      block_t tag;
      bit [GHASH_MAX_BLOCKS*BLOCK_W-1:0] list = '0;
      if (!state.carried[n]) continue;
      value = key[state.sender][CRYPT_TX][n][state.kset[n]];
      field = fixed[state.sender][CRYPT_TX][n][state.kset[n]];
      hash_key = encrypt(value, '0);
      put(length, 0, 8, longint'(state.header_blocks[n]) * BLOCK_W);
      put(length, 8, 8, longint'(state.text_blocks[n]) * BLOCK_W);
      state.blocks[n].push_back(length);
      for (int i = 0; i < state.blocks[n].size(); i++) list[BLOCK_W*i+:BLOCK_W] = state.blocks[n][i];
      if (rd2d_ghash(hash_key, list, state.blocks[n].size(), ghash) != 0)
        $fatal(1, "GHASH model refused %0d blocks", state.blocks[n].size());
      tag = ghash ^ encrypt(value, counter_block(field, state.stack, state.epoch_ctr[n], 1));
      due.stream[due.count] = n;
      due.ctr[due.count] = state.epoch_ctr[n][MAC_CTR_W-1:0];
      due.mac[due.count] = tag[MAC_W-1:0];
      due.count++;
      state.ctr[n] = state.epoch_ctr[n] + 1;
    end
    if (due.count != 0) state.due[(seq+MAC_DISTANCE)%SEQ_COUNT] = due;
    state.close();
  endfunction

  // plaintext against the transfers the reference model holds for the sender, and the orphan
  // answers it may still send before its link layer resets

  function bit held(model_chan_e chan, int sender, logic [MODEL_W-1:0] payload, logic [MODEL_W-1:0] mask);
    for (int i = 0; i < sb.model.q[chan][sender].size(); i++)
    if ((sb.model.q[chan][sender][i].payload & mask) === (payload & mask)) return 1'b1;
    return 1'b0;
  endfunction

  function void expect_held(rd2d_crypt_stack state, model_chan_e chan, logic [MODEL_W-1:0] payload,
                            logic [MODEL_W-1:0] mask, int seq, int slot);
    beats++;
    entries[state.sender][chan]++;
    state.matched = 1'b1;
    if (held(chan, state.sender, payload, mask)) return;
    if (sb.take_orphan(chan, state.sender, payload, mask)) orphans++;
    else begin
      state.matched = 1'b0;
      fail($sformatf(
           "%s stack %0d seq %0d slot %0d plaintext %s entry %h is none of the %0d that the model holds",
           route(
               state.sender
           ),
           state.stack,
           seq,
           slot,
           chan.name(),
           payload,
           sb.model.q[chan][state.sender].size()
           ));
    end
  endfunction

  function void unpack(rd2d_crypt_stack state, bit [FLIT_W-1:0] plain);
    flit_hdr_t hdr = plain[HDR_W-1:0];
    int seq = int'(hdr.seq);
    for (int k = 0; k < SLOTS; k++) begin
      logic [SLOT_W-1:0] slot = plain[HDR_W+SLOT_W*k+:SLOT_W];
      slot_tag_e tag = slot_tag_e'(hdr.tags[k]);
      case (tag)
        TAG_AW, TAG_AR: begin
          ax_slot_t request = slot;
          expect_held(state, tag == TAG_AW ? MC_AW : MC_AR, MODEL_W'(request.req), '1, seq, k);
        end
        TAG_B: begin
          b_slot_t responses = slot;
          if (responses.count == 0 || responses.count > B_PER_SLOT)
            fail($sformatf(
                 "%s stack %0d seq %0d slot %0d plaintext B slot with %0d responses",
                 route(
                     state.sender
                 ),
                 state.stack,
                 seq,
                 k,
                 responses.count
                 ));
          else
            for (int i = 0; i < int'(responses.count); i++)
            expect_held(state, MC_B, MODEL_W'(responses.rsp[i]), '1, seq, k);
        end
        TAG_W_STRB: state.w_strb = slot;
        TAG_R_HDR: begin
          r_hdr_slot_t header = slot;
          state.r_id   = header.id;
          state.r_resp = header.resp;
        end
        TAG_S_HDR: begin
          s_hdr_slot_t header = slot;
          state.s_dest = header.dest;
          state.s_user = header.user;
        end
        TAG_W_DATA, TAG_W_DATA_LAST, TAG_R_DATA, TAG_R_DATA_LAST, TAG_S_DATA, TAG_S_DATA_LAST:
        beat_slot(state, tag, slot, seq, k);
        default: ;
      endcase
    end
  endfunction

  function void beat_slot(rd2d_crypt_stack state, slot_tag_e tag, logic [SLOT_W-1:0] slot, int seq, int k);
    int c = tag inside {TAG_W_DATA, TAG_W_DATA_LAST} ? 0 : tag inside {TAG_R_DATA, TAG_R_DATA_LAST} ? 1 : 2;
    bit last = tag inside {TAG_W_DATA_LAST, TAG_R_DATA_LAST, TAG_S_DATA_LAST};
    logic [DATA_W-1:0] data;
    state.beat_data[c][SLOT_W*state.beat_slots[c]+:SLOT_W] = slot;
    if (++state.beat_slots[c] < BEAT_SLOTS) return;
    state.beat_slots[c] = 0;
    data = state.beat_data[c];
    if (state.open || state.poisoned) state.epoch_beats.push_back(data);
    if (state.poisoned) sb.forbidden[state.sender][data] = 1'b1;
    case (c)
      0: begin
        w_beat_t beat = '{last: last, strb: state.w_strb, data: data};
        expect_held(state, MC_W, MODEL_W'(beat), '1, seq, k);
        state.w_strb = '1;
      end
      1: begin
        r_beat_t beat = '{last: last, resp: state.r_resp, id: state.r_id, data: data};
        expect_held(state, MC_R, MODEL_W'(beat), '1, seq, k);
      end
      default: begin
        s_beat_t beat = '{stream: '0, last: last, user: state.s_user, dest: state.s_dest, data: data};
        s_beat_t mask = '1;
        mask.stream = '0;
        expect_held(state, MC_S, MODEL_W'(beat), MODEL_W'(mask), seq, k);
      end
    endcase
  endfunction

  function void report(string test);
    $display(
        "%s: crypt monitor flits %0d (bypassed %0d), secure slots decrypted %0d, epochs %0d, MAC slots checked %0d, replays compared %0d, plaintext entries matched %0d (orphan answers %0d), counter values taken %0d, errors %0d",
        test, flits, clear_flits, secure_slots, epochs, macs, replays, beats, orphans, keys_used, errors);
  endfunction
endclass

// one per PHY model, so that each flit is known by its sender
class rd2d_crypt_port extends rd2d_flit_observer;
  rd2d_crypt_monitor monitor;
  rd2d_phy_model phy;
  int sender;

  function new(rd2d_crypt_monitor monitor, rd2d_phy_model phy, int sender);
    this.monitor = monitor;
    this.phy = phy;
    this.sender = sender;
  endfunction

  virtual function void flit(int stack, bit [FLIT_W-1:0] content);
    monitor.flit(sender, stack, content, phy);
  endfunction

  virtual function void flipped(int stack, bit [FLIT_W-1:0] content);
    monitor.flipped(sender, stack, content);
  endfunction
endclass
