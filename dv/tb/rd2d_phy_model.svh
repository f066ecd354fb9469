typedef struct {
  realtime at;
  int kind;
  int seq;
  bit x32;
  bit corrupt;
  bit [FLIT_W-1:0] content;
  int stack;
} flit_launch_t;

typedef struct {
  realtime at;
  bit x32;
  int ack;
} ack_seen_t;

// DATA and REPLAY flits as sent, and those changed on the wire with a good CRC
virtual class rd2d_flit_observer;
  pure virtual function void flit(int stack, bit [FLIT_W-1:0] content);
  pure virtual function void flipped(int stack, bit [FLIT_W-1:0] content);
endclass

class rd2d_phy_model;
  string name;
  virtual rd2d_phy_if vif;
  rd2d_phy_cfg cfg;

  lane_word_t hist[LANES][HIST_WORDS];
  longint unsigned cycle = 0;
  dcode_t code_ring[5][LANES];
  ccode_t ccode_ring[5];
  int drift = 0;
  int drift_count = 0;

  // retiming stage: unwrapped code and its value at the last re-centring, per lane
  int unwrapped[LANES];
  int recentred[LANES];
  bit out_of_range[LANES];
  bit recentre_all = 1'b1;
  int retime_range = int'(PHY_RETIME_UI * DCODES);

  int unsigned ber_threshold;
  int unsigned flit_threshold;
  int unsigned tag_threshold;

  // rate and calibrate handshake
  int rate = -1;
  int ready_wait;
  bit ready = 1'b0;
  bit cal_req_prev = 1'b0;
  int cal_wait = 0;
  bit cal_done = 1'b0;

  // flit monitor on the transmit side
  logic [PRBS_W-1:0] prbs_state[LANES];
  bit flit_lane[LANES];
  int pattern_run[LANES];
  bit [FLIT_W-1:0] last_flit;
  bit last_flit_valid = 1'b0;
  bit last_half = 1'b0;
  int last_lane_count = 0;
  int flit_lanes[LOG_LANES];
  bit x64_now = 1'b0;
  bit x32_now = 1'b0;
  bit [HALF_FLIT_W-1:0] first_half;
  bit half_valid = 1'b0;
  bit x32_locked = 1'b0;
  bit x32_second = 1'b0;
  bit crc_check_en = 1'b0;
  int last_credit_ch = -1;
  int last_data_seq = -1;

  // bonded build: the module this model carries, the placement of its direction and the
  // deskew word 0 that the slot rule counts from. Stack history lives in the module 0
  // model of the direction (owner), so a stack keeps it when the placement changes.
  int module_index = 0;
  bit bonded = 1'b0;
  rd2d_phy_model owner;
  place_e place = PLACE_SPLIT;
  longint unsigned head_cycle = 0;
  int stack1_credit_ch = -1;
  int stack1_data_seq = -1;
  int last_flit_stack = 0;

  // acks that the sender's receiver gives each stack, logged while the reverse direction logs
  // its launches, so that the deterministic model can tell which copy of a flit was taken
  rd2d_phy_model reverse;
  ack_seen_t ack_log[2][$];
  int ack_last[2] = '{-1, -1};

  // crypto build: header bits 94:90 and DATA flits that hold no message are allowed
  bit crypto_fields = 1'b0;
  rd2d_flit_observer observer;

  // DATA and REPLAY flits with a good crc, logged one cycle after their last word
  bit launch_log = 1'b0;
  flit_launch_t launches[$];
  bit flit_corrupt = 1'b0;

  // statistics
  longint unsigned flits_checked = 0;
  longint unsigned crc_errors = 0;
  longint unsigned format_errors = 0;
  longint unsigned kind_count[4];
  longint unsigned naks = 0;
  longint unsigned tag_count[16];
  longint unsigned injected = 0;
  longint unsigned corrupted = 0;
  longint unsigned tx_unknown = 0;
  longint unsigned x64_cycles = 0;
  longint unsigned down_crossings = 0;
  longint unsigned code_jumps = 0;
  longint unsigned range_errors = 0;
  // B responses in DATA flits, and the last credit report seen for each channel
  longint unsigned b_packed = 0;
  longint unsigned stack_flits[2];
  longint unsigned stack_kind[2][4];
  longint unsigned stack_naks[2];
  longint unsigned stack_injected[2];
  longint unsigned slot_errors = 0;
  int credit_report[NUM_CH];
  int pattern_lanes = 0;
  int error_prints = 0;
  int errors = 0;

  function new(string name, virtual rd2d_phy_if vif, rd2d_phy_cfg cfg);
    this.name = name;
    this.vif  = vif;
    this.cfg  = cfg;
    owner = this;
    for (int s = 0; s < 2; s++) begin
      stack_flits[s] = 0;
      stack_naks[s] = 0;
      stack_injected[s] = 0;
      for (int k = 0; k < 4; k++) stack_kind[s][k] = 0;
    end
    foreach (prbs_state[l]) begin
      prbs_state[l]  = '0;
      flit_lane[l]   = 1'b0;
      pattern_run[l] = 0;
    end
    foreach (kind_count[k]) kind_count[k] = 0;
    foreach (tag_count[k]) tag_count[k] = 0;
    foreach (credit_report[c]) credit_report[c] = 0;
    ready_wait = $urandom_range(500, 100);
  endfunction

  function int true_centre(int lane);
    return mod(int'(cfg.centre[lane]) + drift, DCODES);
  endfunction

  function int unwrapped_centre(int lane);
    return int'(cfg.centre[lane]) + drift;
  endfunction

  // bits by which the retiming stage has moved the lane's stream (k)
  function int retime_offset(int lane);
    return floor_div(unwrapped_centre(lane) - unwrapped[lane] + DCODES / 2 - 1, DCODES);
  endfunction

  // unwrapped code taken as the value nearest the centre, from centre - 32 to centre + 31
  function void recentre(int lane, int code);
    int centre = unwrapped_centre(lane);
    unwrapped[lane] = centre + mod(code - centre + DCODES / 2, DCODES) - DCODES / 2;
    recentred[lane] = unwrapped[lane];
    out_of_range[lane] = 1'b0;
  endfunction

  function void report_error(string text);
    errors++;
    if (error_prints < 10) $error("%s: %s", name, text);
    else if (error_prints == 10) $display("%s: further flit errors not printed", name);
    error_prints++;
  endfunction

  function void update_rates();
    ber_threshold  = rate_threshold(cfg.ber * WORD_W);
    flit_threshold = rate_threshold(cfg.flit_error_rate);
    tag_threshold  = rate_threshold(cfg.tag_error_rate);
  endfunction

  // stack of the flit whose first word was seen in cycle start, k words long
  function int stack_at(longint unsigned start, int words);
    if (!bonded) return 0;
    if (place == PLACE_SPLIT) return module_index;
    return int'(((start - head_cycle) % 32) / longint'(words)) % 2;
  endfunction

  function int data_seq(int stack);
    return stack == 0 ? owner.last_data_seq : owner.stack1_data_seq;
  endfunction

  function void set_data_seq(int stack, int value);
    if (stack == 0) owner.last_data_seq = value;
    else owner.stack1_data_seq = value;
  endfunction

  function int credit_ch(int stack);
    return stack == 0 ? owner.last_credit_ch : owner.stack1_credit_ch;
  endfunction

  function void set_credit_ch(int stack, int value);
    if (stack == 0) owner.last_credit_ch = value;
    else owner.stack1_credit_ch = value;
  endfunction

  // only the stacks this module carries, since the other module may be carrying the rest
  function void forget_credit_ch();
    if (!bonded) set_credit_ch(0, -1);
    else if (place == PLACE_SPLIT) set_credit_ch(module_index, -1);
    else if ((place == PLACE_M0) == (module_index == 0)) begin
      set_credit_ch(0, -1);
      set_credit_ch(1, -1);
    end
  endfunction

  task run();
    update_rates();
    vif.rx_data <= '0;
    vif.rx_track <= '0;
    vif.rx_edge <= '0;
    vif.cal_done <= 1'b0;
    vif.ready <= 1'b0;
    forever begin
      @(posedge vif.rx_clk);
      step();
    end
  endtask

  function void step();
    lane_word_t tx[LANES];
    int slot = int'(cycle % 5);

    for (int l = 0; l < LANES; l++) begin
      if ($isunknown(vif.tx_data[l])) begin
        tx[l] = '0;
        tx_unknown++;
      end else tx[l] = vif.tx_data[l];
    end

    monitor(tx);
    inject(tx);
    for (int l = 0; l < LANES; l++) hist[l][cycle%HIST_WORDS] = tx[l];

    for (int l = 0; l < LANES; l++) code_ring[slot][l] = vif.dcode[l];
    ccode_ring[slot] = vif.ccode;

    receive();
    track();
    control();

    if (cfg.drift_period > 0) drift_count++;
    if (cfg.drift_period > 0 && drift_count >= cfg.drift_period) begin
      drift_count = 0;
      drift += cfg.drift_sign;
    end
    cycle++;
  endfunction

  // received words
  function void receive();
    logic [LANES-1:0][WORD_W-1:0] rx;
    int applied = int'((cycle + 2) % 5);
    int previous = int'((cycle + 1) % 5);
    bit codes_valid = cycle >= 4;

    for (int l = 0; l < LANES; l++) begin
      int source = l;
      int c = true_centre(l);
      int d = codes_valid ? int'(code_ring[applied][l]) : 0;
      int move = codes_valid ? mod(d - int'(code_ring[previous][l]) + DCODES / 2, DCODES) - DCODES / 2 : 0;
      int w = int'(cfg.width[l]);
      int low = c - w / 2;
      int pos = mod(d - low, DCODES);
      int delay;
      int words;
      int bits;
      lane_word_t word;
      bit in_eye;

      if (l == cfg.cross_a) source = cfg.cross_b;
      else if (l == cfg.cross_b) source = cfg.cross_a;
      if (l == cfg.copy_lane) source = cfg.copy_from;

      // one-step moves keep the stream in place, a jump re-centres the stage
      if (codes_valid) begin
        if (move > 1 || move < -1) code_jumps++;
        if (recentre_all || move > 1 || move < -1) recentre(l, d);
        else unwrapped[l] += move;
        if (!out_of_range[l] && (unwrapped[l] - recentred[l] > retime_range ||
                                 recentred[l] - unwrapped[l] > retime_range)) begin
          out_of_range[l] = 1'b1;
          range_errors++;
          report_error($sformatf("lane %0d code moved %0d steps from its last re-centring, beyond the retiming range of %0d UI",
                                 l, unwrapped[l] - recentred[l], PHY_RETIME_UI));
        end
      end

      delay = PHY_LAT_WORDS * WORD_W + int'(cfg.skew[l]) + (codes_valid ? retime_offset(l) : 0);
      if (l == cfg.copy_lane) delay += cfg.copy_shift;
      words = delay / WORD_W;
      bits  = delay % WORD_W;
      if (cycle < longint'(words + 1) || delay < 0 || words + 1 >= HIST_WORDS || out_of_range[l]) word = $urandom;
      else begin
        logic [2*WORD_W-1:0] pair = {hist[source][(cycle-words)%HIST_WORDS], hist[source][(cycle-words-1)%HIST_WORDS]};
        word = pair[WORD_W-bits+:WORD_W];
      end

      // window with jitter on its edge codes
      if (pos >= 1 && pos <= w - 2) in_eye = 1'b1;
      else if (pos >= w + 1 && pos <= DCODES - 2) in_eye = 1'b0;
      else if (cfg.jitter) in_eye = mod(pos + int'($urandom_range(2, 0)) - 1, DCODES) < w;
      else in_eye = pos < w;

      if (crc_check_en && codes_valid && d == DCODES - 1 && code_ring[previous][l] == 0) down_crossings++;

      if (cfg.dead[l] || !ready) word = $urandom;
      else begin
        if (!in_eye) word ^= $urandom;
        if (codes_valid && circ_dist(d, int'(code_ring[previous][l]), DCODES) > 1) word ^= $urandom;
        if (ber_threshold != 0 && $urandom < ber_threshold) word ^= WORD_W'(1) << ($urandom % WORD_W);
      end
      rx[l] = word;
    end
    if (codes_valid) recentre_all = 1'b0;
    vif.rx_data <= rx;
  endfunction

  // track lane sampled at the clock code
  function void track();
    int applied = int'((cycle + 2) % 5);
    int cc = cycle >= 4 ? int'(ccode_ring[applied]) : 0;
    int jitter = cfg.jitter ? int'($urandom_range(2, 0)) - 1 : 0;
    int phase = mod(cc - int'(cfg.track_phase) - drift + jitter, CCODES);
    int edge_phase = mod(phase + DCODES / 2, CCODES);
    vif.rx_track <= cfg.track_stuck ? '0 : track_samples(phase);
    vif.rx_edge  <= cfg.track_stuck ? '0 : track_samples(edge_phase);
  endfunction

  function lane_word_t track_samples(int phase);
    if (!ready) return $urandom;
    if (phase % DCODES == 0) return $urandom;
    return phase >= DCODES ? 32'hAAAA_AAAA : 32'h5555_5555;
  endfunction

  function void control();
    int selected = $isunknown(vif.rate) ? int'(RATE_17G07) : int'(vif.rate);
    bit req = vif.cal_req === 1'b1;

    if (rate >= 0 && selected != rate) begin
      ready = 1'b0;
      ready_wait = $urandom_range(500, 100);
    end
    rate = selected;
    if (ready_wait > 0) begin
      ready_wait--;
      if (ready_wait == 0) ready = 1'b1;
    end

    if (req && !cal_req_prev) begin
      if (cal_done) report_error("calibrate request raised while done is still high");
      cal_wait = $urandom_range(1500, 200);
    end
    if (!req) begin
      cal_done = 1'b0;
      cal_wait = 0;
    end else if (cal_wait > 0) begin
      cal_wait--;
      if (cal_wait == 0) begin
        cal_done = 1'b1;
        recentre_all = 1'b1;
      end
    end
    if (cal_req_prev && !req && !cal_done && cal_wait != 0) report_error("calibrate request dropped before done");
    cal_req_prev = req;

    vif.ready <= ready;
    vif.cal_done <= cal_done;
  endfunction

  // lane modes, flit assembly and the crc check
  function void monitor(const ref lane_word_t tx[LANES]);
    int count = 0;
    int heads = 0;
    int lanes_now[LANES];
    bit pattern_now[LANES];
    bit clean_next = 1'b0;

    for (int l = 0; l < LANES; l++) begin
      logic [PRBS_W+WORD_W-1:0] window = {tx[l], prbs_state[l]};
      bit follows = window[PRBS_W+:WORD_W] == (window[PRBS_W-PRBS_TAP+:WORD_W] ^ window[0+:WORD_W]);
      pattern_now[l] = (tx[l] != '0 && follows) || tx[l] == LANE_HEAD[l];
      prbs_state[l]  = window[WORD_W+:PRBS_W];
      if (tx[l] == LANE_HEAD[l]) heads++;
      if (!pattern_now[l]) begin
        pattern_run[l] = 0;
        flit_lane[l]   = 1'b1;
      end else begin
        pattern_run[l]++;
        if (pattern_run[l] >= 4) flit_lane[l] = 1'b0;
      end
      if (flit_lane[l]) begin
        lanes_now[count] = l;
        count++;
      end
    end

    pattern_lanes = LANES - count;
    if (bonded && heads >= LANES / 2) head_cycle = cycle;

    // a flit before a pattern is dropped only when every lane of it starts the pattern. The sender
    // leaves flit mode on all lanes in one cycle, while a flit word follows the PRBS by chance.
    if (last_flit_valid) begin
      for (int i = 0; i < last_lane_count; i++) if (!pattern_now[flit_lanes[i]]) clean_next = 1'b1;
      if (!clean_next) set_credit_ch(last_flit_stack, -1);
      else if (check_flit(last_flit, last_half && !x32_locked, last_flit_stack) && last_half && !x32_locked) begin
        x32_locked = 1'b1;
        x32_second = 1'b0;
      end
    end

    last_flit_valid = 1'b0;
    flit_corrupt = 1'b0;
    x64_now = count == LOG_LANES;
    x32_now = count == HALF_LANES;
    if (x64_now) begin
      x64_cycles++;
      x32_locked = 1'b0;
      half_valid = 1'b0;
      for (int i = 0; i < LOG_LANES; i++) begin
        flit_lanes[i] = lanes_now[i];
        last_flit[WORD_W*i+:WORD_W] = tx[lanes_now[i]];
      end
      last_lane_count = LOG_LANES;
      last_half = 1'b0;
      last_flit_valid = 1'b1;
      last_flit_stack = stack_at(cycle, 1);
    end else if (count == HALF_LANES) begin
      // x32 halves pair up once one pair has passed its crc
      bit [HALF_FLIT_W-1:0] half;
      for (int i = 0; i < HALF_LANES; i++) begin
        flit_lanes[i] = lanes_now[i];
        half[WORD_W*i+:WORD_W] = tx[lanes_now[i]];
      end
      if (half_valid && (!x32_locked || x32_second)) begin
        last_flit = {half, first_half};
        last_lane_count = HALF_LANES;
        last_half = 1'b1;
        last_flit_valid = 1'b1;
        last_flit_stack = stack_at(cycle - 1, 2);
      end
      first_half = half;
      half_valid = 1'b1;
      x32_second = !x32_second;
    end else begin
      half_valid = 1'b0;
      x32_locked = 1'b0;
      forget_credit_ch();
    end
  endfunction

  // every flit in x64 flit mode is checked while the sender reports ACTIVE.
  // sequence and credit rotation are followed on every good flit, so that
  // flits sent before the status poll sees ACTIVE keep the history intact.
  function bit check_flit(bit [FLIT_W-1:0] flit, bit probe, int stack = 0);
    flit_hdr_t hdr = flit[HDR_W-1:0];
    int last_credit = credit_ch(stack);
    int last_seq = data_seq(stack);
    int unsigned expected = rd2d_flit_crc(flit[CRC_COVER_W-1:0]);
    int unsigned seen = flit[FLIT_W-1-:CRC_W];
    bit any_tag = 1'b0;

    if (expected != seen) begin
      set_credit_ch(stack, -1);
      if (!crc_check_en || probe) return 1'b0;
      flits_checked++;
      crc_errors++;
      report_error($sformatf(
                   "flit CRC expected %08h (zlib crc32 of bytes 0..251), seen %08h, kind %0d seq %0d",
                   expected,
                   seen,
                   hdr.kind,
                   hdr.seq
                   ));
      return 1'b0;
    end

    if (crc_check_en && last_credit >= 0 && int'(hdr.credit_ch) != (last_credit + 1) % NUM_CH)
      format_error($sformatf(
                   "credit report channel expected %0d, seen %0d", (last_credit + 1) % NUM_CH, hdr.credit_ch), hdr,
                   stack);
    set_credit_ch(stack, int'(hdr.credit_ch));
    if (owner.launch_log && !probe && (hdr.kind == KIND_DATA || hdr.kind == KIND_REPLAY))
      owner.launches.push_back('{$realtime, int'(hdr.kind), int'(hdr.seq), last_half, flit_corrupt, flit, stack});
    if (bonded && reverse != null && reverse.launch_log && !probe && int'(hdr.ack) != owner.ack_last[stack]) begin
      owner.ack_last[stack] = int'(hdr.ack);
      owner.ack_log[stack].push_back('{$realtime, last_half, int'(hdr.ack)});
    end
    if (!probe && hdr.credit_ch < NUM_CH) credit_report[hdr.credit_ch] = int'(hdr.credit_count);
    if (!probe && hdr.kind == KIND_DATA)
      for (int s = 0; s < SLOTS; s++)
        if (hdr.tags[s] == TAG_B) begin
          b_slot_t responses = flit[HDR_W+SLOT_W*s+:SLOT_W];
          b_packed += responses.count;
        end
    if (observer != null && !probe && (hdr.kind == KIND_DATA || hdr.kind == KIND_REPLAY)) observer.flit(stack, flit);
    if (hdr.kind == KIND_DATA) begin
      if (crc_check_en && last_seq >= 0 && int'(hdr.seq) != (last_seq + 1) % 256)
        format_error($sformatf("DATA sequence expected %0d, seen %0d", (last_seq + 1) % 256, hdr.seq), hdr, stack);
      set_data_seq(stack, int'(hdr.seq));
    end
    if (!crc_check_en) return 1'b1;

    // at x32 a flit starts at an even transmit word count, two cycles before this check
    if (bonded && last_half && ((cycle - 2 - head_cycle) % 32) % 2 != 0) begin
      slot_errors++;
      format_error("x32 flit whose first half is at an odd transmit word count", hdr, stack);
    end

    flits_checked++;
    kind_count[hdr.kind]++;
    if (hdr.nak) naks++;
    stack_flits[stack]++;
    stack_kind[stack][hdr.kind]++;
    if (hdr.nak) stack_naks[stack]++;
    for (int s = 0; s < SLOTS; s++) begin
      tag_count[hdr.tags[s]]++;
      if (hdr.tags[s] != TAG_EMPTY) any_tag = 1'b1;
    end
    if (hdr.rsvd != '0 || (hdr.crypt != '0 && !crypto_fields)) format_error("reserved header bits set", hdr);
    if ((hdr.kind == KIND_IDLE || hdr.kind == KIND_MARKER) && (any_tag || hdr.seq != '0 || flit[HDR_W+:BODY_W] != '0))
      format_error("IDLE or MARKER flit with a tag, a slot or a sequence number", hdr);
    if (hdr.kind == KIND_DATA && !any_tag && !crypto_fields) format_error("DATA flit with every slot EMPTY", hdr);
    return 1'b1;
  endfunction

  function void format_error(string what, flit_hdr_t hdr, int stack = 0);
    format_errors++;
    if (bonded)
      report_error($sformatf("stack %0d: %s (kind %0d seq %0d credit_ch %0d) at %0t", stack, what, hdr.kind, hdr.seq,
                             hdr.credit_ch, $time));
    else
      report_error($sformatf("%s (kind %0d seq %0d credit_ch %0d) at %0t", what, hdr.kind, hdr.seq, hdr.credit_ch,
                             $time));
  endfunction

  // the flit just assembled is one the test asked to corrupt
  function bit corrupt_match();
    flit_hdr_t hdr = last_flit[HDR_W-1:0];
    if (cfg.corrupt_flits == 0) return 1'b0;
    if (cfg.corrupt_kind >= 0 && int'(hdr.kind) != cfg.corrupt_kind) return 1'b0;
    if (cfg.corrupt_nak_only && !hdr.nak) return 1'b0;
    if (cfg.corrupt_tag >= 0) begin
      bit holds = 1'b0;
      for (int s = 0; s < SLOTS; s++) if (int'(hdr.tags[s]) == cfg.corrupt_tag) holds = 1'b1;
      if (!holds) return 1'b0;
    end
    if (cfg.corrupt_skip > 0) begin
      cfg.corrupt_skip--;
      return 1'b0;
    end
    cfg.corrupt_flits--;
    injected++;
    corrupted++;
    return 1'b1;
  endfunction

  // The lane and bit are drawn into variables before the flip. Verilator evaluates the index of a
  // compound assignment once for the read and again for the write, so a $urandom index there
  // writes a different bit than it inverts, and often leaves the flit intact.
  function void flip_bit(ref lane_word_t tx[LANES], input int unsigned lanes);
    int unsigned lane = flit_lanes[$urandom % lanes];
    int unsigned bit_index = $urandom % WORD_W;
    tx[lane][bit_index] = ~tx[lane][bit_index];
  endfunction

  // One bit of the first message slot is flipped and the CRC word rewritten, so the receiver
  // accepts the flit and only its integrity check can catch the change.
  function bit flip_message_slot(ref lane_word_t tx[LANES]);
    bit [FLIT_W-1:0] flit = last_flit;
    flit_hdr_t hdr = flit[HDR_W-1:0];
    int slot = -1;
    int bit_index;
    if (hdr.kind != KIND_DATA) return 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) if (hdr.tags[s] inside {[TAG_AW : TAG_S_DATA_LAST]}) slot = s;
    if (slot < 0) return 1'b0;
    bit_index = HDR_W + SLOT_W * slot + int'($urandom % SLOT_W);
    flit[bit_index] = ~flit[bit_index];
    flit[FLIT_W-1-:CRC_W] = rd2d_flit_crc(flit[CRC_COVER_W-1:0]);
    for (int i = 0; i < LOG_LANES; i++) tx[flit_lanes[i]] = flit[WORD_W*i+:WORD_W];
    cfg.cipher_flips--;
    injected++;
    if (observer != null) observer.flipped(last_flit_stack, last_flit);
    return 1'b1;
  endfunction

  // faults injected on flit lanes before the channel, after the monitor
  function void inject(ref lane_word_t tx[LANES]);
    longint unsigned injected_before = injected;
    if (!crc_check_en) return;
    if (cfg.error_stack >= 0 && last_flit_stack != cfg.error_stack) return;
    inject_flit(tx);
    stack_injected[last_flit_stack] += injected - injected_before;
  endfunction

  function void inject_flit(ref lane_word_t tx[LANES]);
    bit [FLIT_W-1:0] flit;
    flit_hdr_t hdr;
    bit has_hdr_tag = 1'b0;

    // at x32 a flit is hit on its second half, once the halves pair up
    if (x32_now && last_flit_valid && x32_locked) begin
      if (corrupt_match()) begin
        flip_bit(tx, HALF_LANES);
        flit_corrupt = 1'b1;
      end else if (flit_threshold != 0 && $urandom < flit_threshold) begin
        flip_bit(tx, HALF_LANES);
        injected++;
        flit_corrupt = 1'b1;
      end
      return;
    end

    if (!x64_now) return;
    if (cfg.cipher_flips != 0 && flip_message_slot(tx)) return;
    if (corrupt_match()) begin
      flip_bit(tx, LOG_LANES);
      flit_corrupt = 1'b1;
      return;
    end
    if (flit_threshold != 0 && $urandom < flit_threshold) begin
      flip_bit(tx, LOG_LANES);
      injected++;
      flit_corrupt = 1'b1;
    end
    if (tag_threshold == 0) return;
    flit = last_flit;
    hdr  = flit[HDR_W-1:0];
    if (hdr.kind != KIND_DATA && hdr.kind != KIND_REPLAY) return;
    for (int s = 0; s < SLOTS; s++) if (hdr.tags[s] == TAG_R_HDR || hdr.tags[s] == TAG_S_HDR) has_hdr_tag = 1'b1;
    if (cfg.tag_error_hdr_only && !has_hdr_tag) return;
    // Flip distinct bits. Two flips of one bit cancel and leave a good flit that is
    // logged as corrupt, and the scoreboard would then treat an accepted flit as dropped.
    if ($urandom < tag_threshold) begin
      int flips = $urandom_range(3, 1);
      bit flipped[int];
      while (flipped.num() < flips) begin
        int bit_index = 30 + int'($urandom % (SLOTS * TAG_W));
        if (flipped.exists(bit_index)) continue;
        flipped[bit_index] = 1'b1;
        tx[flit_lanes[bit_index/WORD_W]][bit_index%WORD_W] ^= 1'b1;
      end
      injected++;
      flit_corrupt = 1'b1;
    end
  endfunction
endclass
