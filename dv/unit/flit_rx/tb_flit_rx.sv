module tb_flit_rx;
  import rd2d_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RDPTR_SYNC_LAG = 3;
  localparam int unsigned CREDIT_LAG = 14;
  localparam int unsigned ACK_LAG = 12;
  localparam int unsigned NAK_DELAY_MIN = 18;
  localparam int unsigned NAK_DELAY_MAX = 30;
  localparam int unsigned TIMER_CYCLES = 120;
  localparam int unsigned REPLAY_WINDOW = 64;
  localparam int unsigned SEQ_SPACE = 256;
  localparam int unsigned ENTRY_W = RXB_PTR_W - 1;
  localparam int unsigned OFFSET = 64;
  localparam int unsigned CHECK_CYCLES = 3;
  localparam int unsigned WRITE_CYCLES = 3;
  localparam int unsigned EPOCH_LONGEST = 8;
  localparam int unsigned EPOCH_IDLE_END = 24;
  localparam int unsigned LONG_CHECK_CYCLES = 700;

`ifdef TB_CRYPTO
  localparam int unsigned CRYPTO = 1;
`else
  localparam int unsigned CRYPTO = 0;
`endif

  localparam int unsigned DEPTH[NUM_CH] = '{
      RXB_DEPTH_AW,
      RXB_DEPTH_W,
      RXB_DEPTH_B,
      RXB_DEPTH_AR,
      RXB_DEPTH_R,
      RXB_DEPTH_S
  };

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // dut ports
  logic i_rst_n;
  logic i_rx_enable;
  ll_ctrl_t i_ll_ctrl;
  logic [MF_W-1:0] i_mf_cnt;
  logic i_rx_flit_valid;
  flit_t i_rx_flit;
  logic o_chk_valid;
  logic o_chk_crc_ok;
  flit_kind_e o_chk_kind;
  logic [SEQ_W-1:0] o_chk_seq;
  logic [SEQ_W-1:0] o_chk_ack;
  logic o_chk_nak;
  logic o_chk_drop;
  logic i_chk_accept;
  logic [SEQ_W-1:0] i_exp_seq;
  logic o_credit_ret_valid;
  chan_e o_credit_ret_ch;
  logic [CNT_CREDIT_W-1:0] o_credit_ret_count;
  logic o_marker_seen;
  logic [MF_W-1:0] o_marker_latency;
  logic o_offset_small;
  logic [MSG_PER_FLIT-1:0] o_rxb_aw_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] o_rxb_aw_addr;
  ax_req_t [MSG_PER_FLIT-1:0] o_rxb_aw_data;
  logic [MSG_PER_FLIT-1:0] o_rxb_w_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] o_rxb_w_addr;
  w_beat_t [MSG_PER_FLIT-1:0] o_rxb_w_data;
  logic [B_PER_SLOT-1:0] o_rxb_b_we;
  logic [B_PER_SLOT-1:0][ENTRY_W-1:0] o_rxb_b_addr;
  b_rsp_t [B_PER_SLOT-1:0] o_rxb_b_data;
  logic [MSG_PER_FLIT-1:0] o_rxb_ar_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] o_rxb_ar_addr;
  ax_req_t [MSG_PER_FLIT-1:0] o_rxb_ar_data;
  logic [MSG_PER_FLIT-1:0] o_rxb_r_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] o_rxb_r_addr;
  r_beat_t [MSG_PER_FLIT-1:0] o_rxb_r_data;
  logic [MSG_PER_FLIT-1:0] o_rxb_s_we;
  logic [MSG_PER_FLIT-1:0][ENTRY_W-1:0] o_rxb_s_addr;
  s_beat_t [MSG_PER_FLIT-1:0] o_rxb_s_data;
  logic [NUM_CH-1:0][RXB_PTR_W-1:0] o_rxb_commit;
  logic [NUM_CH-1:0][RXB_PTR_W-1:0] i_rxb_rdptr;
  logic o_ev_crc;
  logic o_ev_late;
  logic crypt_on;
  logic lat_det;
  logic o_acc_valid;
  flit_hdr_t o_acc_hdr;
  flit_body_t o_acc_slots;
  logic i_plain_valid;
  flit_hdr_t i_plain_hdr;
  flit_body_t i_plain_slots;
  logic [SEQ_W-1:0] i_checked_seq;

  rd2d_flit_rx #(
      .CRYPTO(CRYPTO)
  ) dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rx_enable       (i_rx_enable),
      .i_half_rate       (1'b0),
      .i_ll_ctrl         (i_ll_ctrl),
      .i_lat_det         (lat_det),
      .i_offset          (OFFSET_W'(OFFSET)),
      .i_mf_cnt          (i_mf_cnt),
      .i_rx_flit_valid   (i_rx_flit_valid),
      .i_rx_flit         (i_rx_flit),
      .o_chk_valid       (o_chk_valid),
      .o_chk_crc_ok      (o_chk_crc_ok),
      .o_chk_kind        (o_chk_kind),
      .o_chk_seq         (o_chk_seq),
      .o_chk_ack         (o_chk_ack),
      .o_chk_nak         (o_chk_nak),
      .o_chk_drop        (o_chk_drop),
      .i_chk_accept      (i_chk_accept),
      .i_exp_seq         (i_exp_seq),
      .i_lock_en         (1'b0),
      .i_lock_drop       (1'b0),
      .i_crypt_on        (crypt_on),
      .o_acc_valid       (o_acc_valid),
      .o_acc_hdr         (o_acc_hdr),
      .o_acc_slots       (o_acc_slots),
      .i_plain_valid     (i_plain_valid),
      .i_plain_hdr       (i_plain_hdr),
      .i_plain_slots     (i_plain_slots),
      .i_checked_seq     (i_checked_seq),
      .o_credit_ret_valid(o_credit_ret_valid),
      .o_credit_ret_ch   (o_credit_ret_ch),
      .o_credit_ret_count(o_credit_ret_count),
      .o_marker_seen     (o_marker_seen),
      .o_marker_latency  (o_marker_latency),
      .o_offset_small    (o_offset_small),
      .o_rxb_aw_we       (o_rxb_aw_we),
      .o_rxb_aw_addr     (o_rxb_aw_addr),
      .o_rxb_aw_data     (o_rxb_aw_data),
      .o_rxb_w_we        (o_rxb_w_we),
      .o_rxb_w_addr      (o_rxb_w_addr),
      .o_rxb_w_data      (o_rxb_w_data),
      .o_rxb_b_we        (o_rxb_b_we),
      .o_rxb_b_addr      (o_rxb_b_addr),
      .o_rxb_b_data      (o_rxb_b_data),
      .o_rxb_ar_we       (o_rxb_ar_we),
      .o_rxb_ar_addr     (o_rxb_ar_addr),
      .o_rxb_ar_data     (o_rxb_ar_data),
      .o_rxb_r_we        (o_rxb_r_we),
      .o_rxb_r_addr      (o_rxb_r_addr),
      .o_rxb_r_data      (o_rxb_r_data),
      .o_rxb_s_we        (o_rxb_s_we),
      .o_rxb_s_addr      (o_rxb_s_addr),
      .o_rxb_s_data      (o_rxb_s_data),
      .o_rxb_commit      (o_rxb_commit),
      .i_rxb_rdptr       (i_rxb_rdptr),
      .i_rxb_open        ('1),
      .o_ev_crc          (o_ev_crc),
      .o_ev_late         (o_ev_late)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;

  // crc model, table driven, zlib conventions
  logic [31:0] crc_table[256];

  function automatic void build_crc_table();
    for (int n = 0; n < 256; n++) begin
      logic [31:0] c;
      c = 32'(n);
      for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
      crc_table[n] = c;
    end
  endfunction

  function automatic logic [31:0] crc_model(input logic [CRC_COVER_W-1:0] data);
    logic [31:0] c;
    c = '1;
    for (int i = 0; i < CRC_COVER_W / 8; i++) begin
      c = crc_table[(c[7:0]^data[8*i+:8])] ^ (c >> 8);
    end
    return ~c;
  endfunction

  function automatic logic is_data_kind(input flit_kind_e kind);
    return kind == KIND_DATA || kind == KIND_REPLAY;
  endfunction

  // retry accept rule, played by the testbench
  int exp_count;
  logic [SEQ_W-1:0] exp_seq_r;

  assign i_exp_seq = exp_seq_r;
  assign i_chk_accept = o_chk_valid && o_chk_crc_ok && !o_chk_drop && is_data_kind(
      o_chk_kind
  ) && o_chk_seq == i_exp_seq;

  // sender model

  typedef struct {
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] data;
    int comp_ch;
    int comp_n;
  } slot_item_t;

  typedef struct {
    logic [SLOTS-1:0][TAG_W-1:0] tags;
    flit_body_t slots;
    int comp[NUM_CH];
    logic hdr_late_straddle;
  } stored_flit_t;

  stored_flit_t store[SEQ_SPACE];
  slot_item_t open_q[$];

  int next_seq;
  int send_ptr;
  int acked;
  int consumed[NUM_CH];
  localparam int unsigned R_CTX_W_TB = 2 + ID_W;
  localparam int unsigned S_CTX_W_TB = TUSER_W + TDEST_W;
  logic [R_CTX_W_TB-1:0] tx_r_ctx;
  logic [S_CTX_W_TB-1:0] tx_s_ctx;

  // expected receive-buffer contents, in order per channel
  ax_req_t exp_aw[$];
  w_beat_t exp_w[$];
  b_rsp_t exp_b[$];
  ax_req_t exp_ar[$];
  r_beat_t exp_r[$];
  s_beat_t exp_s[$];

  // traffic knobs
  int unsigned weight[NUM_CH] = '{1, 1, 1, 1, 1, 1};
  int unsigned ctx_change_pct = 20;
  int unsigned err_pct = 0;
  int unsigned idle_pct = 10;
  int unsigned drain_pct = 60;
  logic traffic_on = 1'b0;
  logic x32 = 1'b0;
  logic timer_on = 1'b1;
  logic no_new = 1'b0;
  logic force_data = 1'b0;

  // receiver side positions
  int rd_pos[NUM_CH];
  int exp_commit[NUM_CH];
  int freed_hist[$];
  int rdptr_hist[$];
  int ack_hist[$];

  function automatic int credit_view(input int ch);
    return freed_hist.size() >= CREDIT_LAG * NUM_CH ? freed_hist[ch] : 0;
  endfunction

  function automatic int credit_avail(input int ch);
    return int'(DEPTH[ch]) - (consumed[ch] - credit_view(ch));
  endfunction

  function automatic logic [SLOT_W-1:0] rand_slot();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [DATA_W-1:0] rand_beat();
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 32; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  // build one message, return its slots
  function automatic void build_message(input int ch, input int b_max, ref slot_item_t items[$]);
    slot_item_t it;
    items = {};
    it.comp_ch = ch;
    it.comp_n = 0;
    case (ch)
      CH_AW, CH_AR: begin
        ax_req_t req;
        req = ax_req_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        it.tag = ch == CH_AW ? TAG_AW : TAG_AR;
        it.data = SLOT_W'(req);
        it.comp_n = 1;
        items.push_back(it);
        if (ch == CH_AW) exp_aw.push_back(req);
        else exp_ar.push_back(req);
      end
      CH_B: begin
        int n;
        logic [SLOT_W-1:0] s;
        n = $urandom_range(b_max, 1);
        s = '0;
        s[B_CNT_W-1:0] = B_CNT_W'(n);
        for (int k = 0; k < n; k++) begin
          b_rsp_t rsp;
          rsp = b_rsp_t'($urandom());
          s[B_CNT_W+k*$bits(b_rsp_t)+:$bits(b_rsp_t)] = rsp;
          exp_b.push_back(rsp);
        end
        it.tag = TAG_B;
        it.data = s;
        it.comp_n = n;
        items.push_back(it);
      end
      CH_W: begin
        w_beat_t beat;
        beat.data = rand_beat();
        beat.last = 1'($urandom_range(1));
        beat.strb = '1;
        if ($urandom_range(99) < 30) begin
          beat.strb = {$urandom(), $urandom(), $urandom(), $urandom()};
          beat.strb[$urandom_range(STRB_W-1)] = 1'b0;
          it.tag = TAG_W_STRB;
          it.data = beat.strb;
          items.push_back(it);
        end
        for (int m = 0; m < BEAT_SLOTS; m++) begin
          it.tag = m == BEAT_SLOTS - 1 && beat.last ? TAG_W_DATA_LAST : TAG_W_DATA;
          it.data = beat.data[SLOT_W*m+:SLOT_W];
          it.comp_n = m == BEAT_SLOTS - 1 ? 1 : 0;
          items.push_back(it);
        end
        exp_w.push_back(beat);
      end
      CH_R: begin
        r_beat_t beat;
        beat.data = rand_beat();
        beat.last = 1'($urandom_range(1));
        {beat.resp, beat.id} = tx_r_ctx;
        if ($urandom_range(99) < ctx_change_pct) begin
          {beat.resp, beat.id} = R_CTX_W_TB'($urandom_range(15));
        end
        if ({beat.resp, beat.id} != tx_r_ctx) begin
          it.tag = TAG_R_HDR;
          it.data = '0;
          it.data[R_CTX_W_TB-1:0] = {beat.resp, beat.id};
          items.push_back(it);
          tx_r_ctx = {beat.resp, beat.id};
        end
        for (int m = 0; m < BEAT_SLOTS; m++) begin
          it.tag = m == BEAT_SLOTS - 1 && beat.last ? TAG_R_DATA_LAST : TAG_R_DATA;
          it.data = beat.data[SLOT_W*m+:SLOT_W];
          it.comp_n = m == BEAT_SLOTS - 1 ? 1 : 0;
          items.push_back(it);
        end
        exp_r.push_back(beat);
      end
      default: begin
        s_beat_t beat;
        beat.stream = '0;
        beat.data = rand_beat();
        beat.last = 1'($urandom_range(1));
        {beat.user, beat.dest} = tx_s_ctx;
        if ($urandom_range(99) < ctx_change_pct) begin
          beat.dest = TDEST_W'($urandom_range(3));
          beat.user = $urandom_range(1) ? $urandom() : 32'd0;
        end
        if ({beat.user, beat.dest} != tx_s_ctx) begin
          it.tag = TAG_S_HDR;
          it.data = '0;
          it.data[S_CTX_W_TB-1:0] = {beat.user, beat.dest};
          items.push_back(it);
          tx_s_ctx = {beat.user, beat.dest};
        end
        for (int m = 0; m < BEAT_SLOTS; m++) begin
          it.tag = m == BEAT_SLOTS - 1 && beat.last ? TAG_S_DATA_LAST : TAG_S_DATA;
          it.data = beat.data[SLOT_W*m+:SLOT_W];
          it.comp_n = m == BEAT_SLOTS - 1 ? 1 : 0;
          items.push_back(it);
        end
        exp_s.push_back(beat);
      end
    endcase
  endfunction

  // pack a new data flit into the store; returns 0 when nothing waits
  function automatic logic pack_flit(input int seq);
    stored_flit_t f;
    int i;
    int starts[NUM_CH];
    logic b_used;
    logic hdr_seen;
    slot_item_t items[$];
    f.tags = '0;
    f.slots = '0;
    f.hdr_late_straddle = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      f.comp[c] = 0;
      starts[c] = 0;
    end
    b_used = 1'b0;
    hdr_seen = 1'b0;
    i = 0;

    while (open_q.size() > 0 && i < SLOTS) begin
      slot_item_t it;
      it = open_q.pop_front();
      f.tags[i] = it.tag;
      f.slots[i] = it.data;
      f.comp[it.comp_ch] += it.comp_n;
      i++;
    end

    while (i < SLOTS && !no_new) begin
      int ch;
      int total;
      int pick;
      int need;
      int eligible[$];
      if (i > 0 && $urandom_range(99) < 3) break;
      total = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        if (weight[c] > 0 && starts[c] < MSG_PER_FLIT && credit_avail(
                c
            ) > 0 && !(c == CH_B && b_used)) begin
          eligible.push_back(c);
          total += weight[c];
        end
      end
      if (total == 0) break;
      pick = $urandom_range(total - 1);
      ch   = eligible[0];
      foreach (eligible[k]) begin
        if (pick >= 0 && pick < int'(weight[eligible[k]])) ch = eligible[k];
        pick -= weight[eligible[k]];
      end
      need = credit_avail(ch) < B_PER_SLOT ? credit_avail(ch) : B_PER_SLOT;
      build_message(ch, need, items);
      consumed[ch] += ch == CH_B ? items[0].comp_n : 1;
      starts[ch]++;
      if (ch == CH_B) b_used = 1'b1;
      foreach (items[k]) begin
        if (i < SLOTS) begin
          if (items[k].tag == TAG_R_HDR || items[k].tag == TAG_S_HDR) hdr_seen = 1'b1;
          f.tags[i]  = items[k].tag;
          f.slots[i] = items[k].data;
          f.comp[items[k].comp_ch] += items[k].comp_n;
          i++;
        end else begin
          open_q.push_back(items[k]);
        end
      end
    end

    if (i == 0) return 1'b0;
    f.hdr_late_straddle  = hdr_seen && open_q.size() > 0;
    store[seq%SEQ_SPACE] = f;
    return 1'b1;
  endfunction

  // stand-in cipher, the same pad at both ends
  function automatic flit_body_t keystream(input logic [SEQ_W-1:0] seq);
    flit_body_t pad;
    for (int k = 0; k < SLOTS; k++) begin
      for (int w = 0; w < SLOT_W / 32; w++) begin
        pad[k][32*w+:32] = (32'(seq) * 32'h9E37_79B1) ^ (32'(k * 4 + w) * 32'h85EB_CA77) ^ 32'h5BD1_E995;
      end
    end
    return pad;
  endfunction

  function automatic flit_t make_flit(input flit_kind_e kind, input int seq,
                                      input logic [SLOTS-1:0][TAG_W-1:0] tags,
                                      input flit_body_t slots);
    flit_t f;
    f.hdr.kind = kind;
    f.hdr.seq = is_data_kind(kind) ? SEQ_W'(seq) : '0;
    f.hdr.ack = SEQ_W'($urandom());
    f.hdr.nak = 1'($urandom_range(7) == 0);
    f.hdr.credit_ch = CHAN_W'($urandom_range(NUM_CH - 1));
    f.hdr.credit_count = CNT_CREDIT_W'($urandom());
    f.hdr.tags = tags;
    f.hdr.rsvd = '0;
    f.hdr.crypt = '0;
    f.slots = crypt_on && is_data_kind(kind) ? slots ^ keystream(f.hdr.seq) : slots;
    f.crc = crc_model(f[CRC_COVER_W-1:0]);
    return f;
  endfunction

  // corruption, each keeps the crc field of the clean flit
  function automatic flit_t corrupt(input flit_t f, input int mode);
    flit_t g;
    int unsigned slot;
    int unsigned index;
    g = f;

    // positions are drawn apart from the flip, because Verilator evaluates the index of a
    // compound assignment twice
    case (mode)
      0: begin
        slot = $urandom_range(SLOTS - 1);
        index = $urandom_range(SLOT_W - 1);
        g.slots[slot][index] = ~g.slots[slot][index];
      end
      1: begin
        slot = $urandom_range(SLOTS - 1);
        index = $urandom_range(TAG_W - 1);
        g.hdr.tags[slot][index] = ~g.hdr.tags[slot][index];
      end
      2: begin
        index = $urandom_range(SEQ_W + 1);
        g.hdr[index] = ~g.hdr[index];
      end
      3: begin
        index = $urandom_range(CRC_W - 1);
        g.crc[index] = ~g.crc[index];
      end
      default: begin
        for (int i = 0; i < SLOTS; i++) g.hdr.tags[i] = TAG_W'($urandom_range(15));
      end
    endcase
    return g;
  endfunction

  // receive pipeline reference from the contract
  typedef struct {
    flit_t flit;
    logic crc_ok;
    logic unpacked;
    logic doomed;
    int arrival;
    int mf;
  } inflight_t;

  inflight_t inflight[$];
  int credit_due[$];
  int unsigned cnt_accept = 0;
  int unsigned cnt_crc_bad = 0;
  int unsigned cnt_forced = 0;
  int unsigned cnt_forced_good_e = 0;
  int unsigned cnt_dup = 0;
  int unsigned cnt_gated = 0;
  int unsigned cnt_late_hdr = 0;
  int unsigned cnt_late_hdr_bad = 0;
  int unsigned cnt_marker = 0;
  int unsigned cnt_reset = 0;
  int unsigned ev_crc_seen = 0;
  int unsigned ev_crc_expected = 0;
  int unsigned case_dup_ahead = 0;
  int unsigned case_corrupt_idle = 0;
  int unsigned case_replay_in_drop = 0;

  logic nak_sent;
  int nak_at;
  int last_progress;

  // flit driven in the current cycle
  logic cur_valid;
  flit_t cur_flit;
  int cur_seq_sent;
  int directed;
  int directed_step;
  int marker_pending;

  // receive buffers
  ax_req_t buf_aw[RXB_DEPTH_AW];
  w_beat_t buf_w[RXB_DEPTH_W];
  b_rsp_t buf_b[RXB_DEPTH_B];
  ax_req_t buf_ar[RXB_DEPTH_AR];
  r_beat_t buf_r[RXB_DEPTH_R];
  s_beat_t buf_s[RXB_DEPTH_S];

  // receive crypto unit and release, played by the testbench
  typedef struct {
    flit_hdr_t  hdr;
    flit_body_t slots;
    int         due;
  } plain_t;

  typedef struct {
    int   accepted_at;
    int   on_time_at;
    logic late;
    int   plain_at;
    int   checked_at;
    int   ends[NUM_CH];
  } held_flit_t;

  typedef struct {
    int at;
    int count;
  } check_t;

  plain_t plain_q[$];
  held_flit_t held[$];
  check_t check_q[$];
  int unsigned plain_delay;
  int committed_end[NUM_CH];
  int released;
  int plain_count;
  int last_commit;
  int checked_count;
  int epoch_left;
  int epoch_count;
  int epoch_last_accept;
  int latency_prev;
  int unsigned cnt_commit_on_time = 0;
  int unsigned cnt_commit_late = 0;
  int unsigned cnt_ev_late = 0;
  int unsigned case_held_by_check = 0;
  int unsigned case_held_by_write = 0;
  int unsigned case_held_by_order = 0;
  int unsigned case_long_check = 0;
  logic long_check = 1'b0;

  function automatic int visible(input int ch);
    return crypt_on ? committed_end[ch] : exp_commit[ch];
  endfunction

  function automatic int max2(input int a, input int b);
    return a > b ? a : b;
  endfunction

  // the check of an epoch is due after a random wait, never ahead of the epoch before it
  function automatic void end_epoch();
    check_t c;
    int wait_cycles;
    wait_cycles = $urandom_range(99) < 10 ? $urandom_range(90, 30) :
        $urandom_range(plain_delay + 12, 0);
    if (long_check) begin
      wait_cycles = LONG_CHECK_CYCLES;
      long_check  = 1'b0;
      case_long_check++;
    end
    c.at = int'(cycle) + wait_cycles;
    if (check_q.size() > 0) c.at = max2(c.at, check_q[check_q.size()-1].at);
    c.count = exp_count;
    check_q.push_back(c);
    epoch_count = 0;
    epoch_left  = $urandom_range(EPOCH_LONGEST, 1);
  endfunction

  function automatic void check_write(input int ch, input logic [ENTRY_W-1:0] addr);
    int unread;
    int offset;
    unread = visible(ch) - rd_pos[ch];
    offset = (int'(addr) - rd_pos[ch] % int'(DEPTH[ch]) + int'(DEPTH[ch])) % int'(DEPTH[ch]);
    if (int'(addr) >= int'(DEPTH[ch]) || offset < unread) begin
      $error(
          "cycle %0d: write on channel %0d entry %0d, which holds an unread entry (read %0d, commit %0d)",
          cycle, ch, addr, rd_pos[ch], exp_commit[ch]);
      errors++;
    end
  endfunction

  task automatic take_writes();
    for (int p = 0; p < MSG_PER_FLIT; p++) begin
      if (o_rxb_aw_we[p]) begin
        check_write(CH_AW, o_rxb_aw_addr[p]);
        buf_aw[o_rxb_aw_addr[p]] = o_rxb_aw_data[p];
      end
      if (o_rxb_w_we[p]) begin
        check_write(CH_W, o_rxb_w_addr[p]);
        buf_w[o_rxb_w_addr[p]] = o_rxb_w_data[p];
      end
      if (o_rxb_ar_we[p]) begin
        check_write(CH_AR, o_rxb_ar_addr[p]);
        buf_ar[o_rxb_ar_addr[p]] = o_rxb_ar_data[p];
      end
      if (o_rxb_r_we[p]) begin
        check_write(CH_R, o_rxb_r_addr[p]);
        buf_r[o_rxb_r_addr[p]] = o_rxb_r_data[p];
      end
      if (o_rxb_s_we[p]) begin
        check_write(CH_S, o_rxb_s_addr[p]);
        buf_s[o_rxb_s_addr[p]] = o_rxb_s_data[p];
      end
      if (o_rxb_w_we[p] && o_rxb_w_addr[p][0] != 1'(p) || o_rxb_r_we[p] && o_rxb_r_addr[p][0] != 1'(p) ||
          o_rxb_s_we[p] && o_rxb_s_addr[p][0] != 1'(p)) begin
        $error("cycle %0d: port %0d wrote an entry of the other bank", cycle, p);
        errors++;
      end
    end
    for (int k = 0; k < B_PER_SLOT; k++) begin
      if (o_rxb_b_we[k]) begin
        check_write(CH_B, o_rxb_b_addr[k]);
        buf_b[o_rxb_b_addr[k]] = o_rxb_b_data[k];
      end
    end
  endtask

  // fabric side reads committed entries in order
  task automatic drain(input int ch);
    int e;
    e = rd_pos[ch] % int'(DEPTH[ch]);
    case (ch)
      CH_AW: if (buf_aw[e] !== exp_aw[0]) mismatch(ch);
      CH_W: if (buf_w[e] !== exp_w[0]) mismatch(ch);
      CH_B: if (buf_b[e] !== exp_b[0]) mismatch(ch);
      CH_AR: if (buf_ar[e] !== exp_ar[0]) mismatch(ch);
      CH_R: if (buf_r[e] !== exp_r[0]) mismatch(ch);
      default: if (buf_s[e] !== exp_s[0]) mismatch(ch);
    endcase
    case (ch)
      CH_AW: void'(exp_aw.pop_front());
      CH_W: void'(exp_w.pop_front());
      CH_B: void'(exp_b.pop_front());
      CH_AR: void'(exp_ar.pop_front());
      CH_R: void'(exp_r.pop_front());
      default: void'(exp_s.pop_front());
    endcase
    rd_pos[ch]++;
  endtask

  function automatic void mismatch(input int ch);
    $error("cycle %0d: channel %0d entry %0d (message %0d) differs from the message sent", cycle,
           ch, rd_pos[ch] % int'(DEPTH[ch]), rd_pos[ch]);
    if (ch == CH_R)
      $display(
          "  got id %0h resp %0h last %0b, expected id %0h resp %0h last %0b",
          buf_r[rd_pos[ch]%int'(DEPTH[ch])].id,
          buf_r[rd_pos[ch]%int'(DEPTH[ch])].resp,
          buf_r[rd_pos[ch]%int'(DEPTH[ch])].last,
          exp_r[0].id,
          exp_r[0].resp,
          exp_r[0].last
      );
    errors++;
  endfunction

  function automatic void link_reset_model();
    plain_q = {};
    held = {};
    check_q = {};
    released = 0;
    plain_count = 0;
    last_commit = -1000;
    checked_count = 0;
    epoch_count = 0;
    epoch_left = crypt_on ? $urandom_range(EPOCH_LONGEST, 1) : 0;
    epoch_last_accept = 0;
    for (int c = 0; c < NUM_CH; c++) committed_end[c] = 0;
    next_seq = 0;
    send_ptr = 0;
    acked = 0;
    exp_count = 0;
    tx_r_ctx = '0;
    tx_s_ctx = '0;
    open_q = {};
    inflight = {};
    credit_due = {};
    nak_sent = 1'b0;
    nak_at = -1;
    for (int c = 0; c < NUM_CH; c++) begin
      consumed[c] = 0;
      rd_pos[c] = 0;
      exp_commit[c] = 0;
    end
    freed_hist = {};
    rdptr_hist = {};
    ack_hist = {};
    exp_aw = {};
    exp_w = {};
    exp_b = {};
    exp_ar = {};
    exp_r = {};
    exp_s = {};
  endfunction

  // choose the flit for the next cycle
  function automatic void next_flit(output flit_t f);
    logic quiet;
    cur_seq_sent = -1;

    // directed cases start when no data flit is in flight
    quiet = send_ptr == next_seq && exp_count == next_seq && open_q.size() == 0 && exp_count >= 2;
    foreach (inflight[k]) if (is_data_kind(inflight[k].flit.hdr.kind)) quiet = 1'b0;
    if (directed != 0 && directed_step == 0 && !quiet) begin
      f = make_flit(KIND_IDLE, 0, '0, '0);
      return;
    end
    case (directed)
      1: begin
        // duplicates E-2 and E-1, then E in the next clock
        directed_step++;
        if (directed_step <= 2) begin
          int s;
          s = exp_count - 3 + directed_step;
          f = make_flit(KIND_REPLAY, s, store[s%SEQ_SPACE].tags, store[s%SEQ_SPACE].slots);
          return;
        end
        directed = 0;
        directed_step = 0;
        force_data = 1'b1;
        case_dup_ahead++;
      end
      2: begin
        // an idle flit corrupted into DATA with sequence E, then E itself
        f = make_flit(KIND_IDLE, 0, '0, '0);
        f.hdr.kind = KIND_DATA;
        f.hdr.seq = SEQ_W'(exp_count);
        for (int i = 0; i < SLOTS; i++) f.hdr.tags[i] = i < 9 ? TAG_R_DATA : TAG_S_DATA;
        directed   = 0;
        force_data = 1'b1;
        case_corrupt_idle++;
        return;
      end
      3: begin
        // corrupted E, then E+1, then E again so it arrives in the drop cycle
        directed_step++;
        if (!pack_flit(next_seq)) begin
          directed_step--;
          f = make_flit(KIND_IDLE, 0, '0, '0);
          return;
        end
        f = make_flit(KIND_DATA, next_seq, store[next_seq%SEQ_SPACE].tags,
                      store[next_seq%SEQ_SPACE].slots);
        if (directed_step == 1) f = corrupt(f, 0);
        next_seq++;
        send_ptr = next_seq;
        if (directed_step == 2) begin
          send_ptr = exp_count;
          directed = 0;
          directed_step = 0;
          case_replay_in_drop++;
        end
        return;
      end
      default: ;
    endcase

    // deterministic mode keeps D small so that on-time flits remain
    if (marker_pending != 0 && (!lat_det || i_mf_cnt < 6)) begin
      marker_pending = 0;
      f = make_flit(KIND_MARKER, 0, '0, '0);
      return;
    end

    if (send_ptr < next_seq) begin
      f = make_flit(KIND_REPLAY, send_ptr, store[send_ptr%SEQ_SPACE].tags,
                    store[send_ptr%SEQ_SPACE].slots);
      cur_seq_sent = send_ptr;
      send_ptr++;
    end else if ((traffic_on || open_q.size() > 0) && next_seq - acked < int'(REPLAY_WINDOW) &&
                 (force_data || $urandom_range(
            99
        ) >= idle_pct) && pack_flit(
            next_seq
        )) begin
      f = make_flit(KIND_DATA, next_seq, store[next_seq%SEQ_SPACE].tags,
                    store[next_seq%SEQ_SPACE].slots);
      cur_seq_sent = next_seq;
      next_seq++;
      send_ptr = next_seq;
    end else begin
      f = make_flit(KIND_IDLE, 0, '0, '0);
    end
    force_data = 1'b0;

    if ($urandom_range(99) < err_pct) f = corrupt(f, $urandom_range(4));
  endfunction

  logic link_reset;
  logic x32_phase;
  int   reset_cycles;
  int   marker_check_at;
  int   marker_expect;

  // The oldest held flit commits in the cycle after the last of: its commit cycle in
  // deterministic mode, its check, its writes and the commit of the flit before it.
  task automatic check_release();
    logic late_expected;
    late_expected = 1'b0;
    if (held.size() > 0 && held[0].plain_at >= 0 && held[0].checked_at >= 0) begin
      int checked_ready;
      int written_ready;
      int order_ready;
      int ready;
      checked_ready = held[0].checked_at + 1;
      written_ready = held[0].plain_at + WRITE_CYCLES;
      order_ready = last_commit + 1;
      ready = max2(max2(held[0].on_time_at, checked_ready), max2(written_ready, order_ready));
      if (ready < int'(cycle)) begin
        $error("cycle %0d: flit %0d missed its commit in cycle %0d", cycle, released, ready);
        errors++;
      end
      if (ready <= int'(cycle)) begin
        late_expected = lat_det && (held[0].late || ready != held[0].on_time_at);
        if (ready > held[0].on_time_at) begin
          if (ready == checked_ready && ready > written_ready && ready > order_ready)
            case_held_by_check++;
          if (ready == written_ready && ready > checked_ready && ready > order_ready)
            case_held_by_write++;
          if (ready == order_ready && ready > checked_ready && ready > written_ready)
            case_held_by_order++;
        end
        if (lat_det && late_expected) cnt_commit_late++;
        else if (lat_det) cnt_commit_on_time++;
        for (int c = 0; c < NUM_CH; c++) committed_end[c] = held[0].ends[c];
        last_commit = cycle;
        released++;
        void'(held.pop_front());
      end
    end
    if (o_ev_late) cnt_ev_late++;
    if (o_ev_late != late_expected) begin
      $error("cycle %0d: late event %0b, expected %0b", cycle, o_ev_late, late_expected);
      errors++;
    end
  endtask

  // check outputs registered after the previous cycle's check
  task automatic check_registered();
    if (crypt_on) check_release();
    for (int c = 0; c < NUM_CH; c++) begin
      if (o_rxb_commit[c] != RXB_PTR_W'(visible(c))) begin
        $error("cycle %0d: channel %0d commit %0d, expected %0d", cycle, c, o_rxb_commit[c],
               unsigned'(RXB_PTR_W'(visible(c))));
        errors++;
      end
    end

    if (credit_due.size() > 0) begin
      int due;
      due = credit_due.pop_front();
      if (due < 0) begin
        if (o_credit_ret_valid) begin
          $error("cycle %0d: credit report from a bad flit", cycle);
          errors++;
        end
      end else if (!o_credit_ret_valid || o_credit_ret_ch != chan_e'(due / 256) ||
                   o_credit_ret_count != CNT_CREDIT_W'(due % 256)) begin
        $error("cycle %0d: credit report %0b %0d %0d, expected channel %0d count %0d", cycle,
               o_credit_ret_valid, o_credit_ret_ch, o_credit_ret_count, due / 256, due % 256);
        errors++;
      end
    end else if (o_credit_ret_valid) begin
      $error("cycle %0d: unexpected credit report", cycle);
      errors++;
    end

    if (o_offset_small || (o_ev_late && !crypt_on)) begin
      $error("cycle %0d: deterministic-release output in low-latency mode", cycle);
      errors++;
    end

    if (int'(cycle) == marker_check_at) begin
      if (!o_marker_seen || o_marker_latency != MF_W'(marker_expect)) begin
        $error("cycle %0d: marker seen %0b latency %0d, expected %0d", cycle, o_marker_seen,
               o_marker_latency, marker_expect);
        errors++;
      end
    end else if (o_marker_seen) begin
      $error("cycle %0d: unexpected marker", cycle);
      errors++;
    end
  endtask

  // end of the check pipeline, returns the drop event
  function automatic logic resolve(input inflight_t r);
    logic accept_model;
    if (!o_chk_valid || o_chk_crc_ok != r.crc_ok || o_chk_drop != r.doomed ||
        o_chk_kind != r.flit.hdr.kind || o_chk_seq != r.flit.hdr.seq ||
        o_chk_ack != r.flit.hdr.ack || o_chk_nak != r.flit.hdr.nak) begin
      $error(
          "cycle %0d: check output valid %0b crc_ok %0b drop %0b kind %0d seq %0d, expected crc_ok %0b drop %0b kind %0d seq %0d",
          cycle, o_chk_valid, o_chk_crc_ok, o_chk_drop, o_chk_kind, o_chk_seq, r.crc_ok, r.doomed,
          r.flit.hdr.kind, r.flit.hdr.seq);
      errors++;
    end
    accept_model = r.crc_ok && !r.doomed && is_data_kind(r.flit.hdr.kind) &&
        r.flit.hdr.seq == SEQ_W'(exp_count);
    if (accept_model != i_chk_accept) begin
      $error("cycle %0d: accept differs from the model", cycle);
      errors++;
    end
    if (accept_model && !r.unpacked) begin
      $error("cycle %0d: flit %0d accepted but never unpacked", cycle, exp_count);
      errors++;
    end
    if (o_acc_valid != (crypt_on && accept_model)) begin
      $error("cycle %0d: accepted-flit output %0b, expected %0b", cycle, o_acc_valid,
             crypt_on && accept_model);
      errors++;
    end
    if (o_acc_valid && (o_acc_hdr != r.flit.hdr || o_acc_slots != r.flit.slots)) begin
      $error("cycle %0d: flit %0d offered to the crypto unit differs from the flit received",
             cycle, exp_count);
      errors++;
    end
    if (o_acc_valid) begin
      plain_t pl;
      pl.hdr   = o_acc_hdr;
      pl.slots = o_acc_slots ^ keystream(o_acc_hdr.seq);
      pl.due   = cycle + plain_delay;
      plain_q.push_back(pl);
    end
    if (r.doomed) begin
      cnt_forced++;
      if (r.crc_ok && is_data_kind(r.flit.hdr.kind) && r.flit.hdr.seq == SEQ_W'(exp_count))
        cnt_forced_good_e++;
    end
    credit_due.push_back(
        r.crc_ok && r.flit.hdr.credit_ch < NUM_CH ?
                         256 * int'(r.flit.hdr.credit_ch) + int'(r.flit.hdr.credit_count) : -1);
    if (!r.crc_ok) begin
      cnt_crc_bad++;
      ev_crc_expected++;
    end
    if (r.crc_ok && r.flit.hdr.kind == KIND_MARKER) begin
      cnt_marker++;
      marker_check_at = cycle + 1;
      marker_expect   = r.mf;
    end
    if (accept_model) begin
      stored_flit_t sf;
      sf = store[exp_count%SEQ_SPACE];
      for (int c = 0; c < NUM_CH; c++) exp_commit[c] += sf.comp[c];
      if (sf.hdr_late_straddle) cnt_late_hdr++;
      exp_count++;
      if (crypt_on) begin
        held_flit_t h;
        int delay;
        delay = int'(OFFSET) - latency_prev - int'(CHECK_CYCLES);
        h.accepted_at = cycle;
        h.late = r.flit.hdr.kind == KIND_REPLAY || delay < 0;
        h.on_time_at = lat_det && !h.late ? int'(cycle) + delay + 1 : 0;
        h.plain_at = -1;
        h.checked_at = -1;
        for (int c = 0; c < NUM_CH; c++) h.ends[c] = exp_commit[c];
        held.push_back(h);
        epoch_last_accept = cycle;
        epoch_count++;
        epoch_left--;
        if (epoch_left == 0) end_epoch();
      end
      nak_sent = 1'b0;
      last_progress = cycle;
      cnt_accept++;
    end else begin
      logic dup;
      dup = r.crc_ok && is_data_kind(r.flit.hdr.kind) &&
          SEQ_W'(SEQ_W'(exp_count) - r.flit.hdr.seq - 1'b1) < SEQ_W'(REPLAY_WINDOW);
      if (dup) cnt_dup++;
      if (!r.doomed && !dup && (!r.crc_ok || is_data_kind(r.flit.hdr.kind)) && !nak_sent) begin
        nak_sent = 1'b1;
        nak_at   = cycle + $urandom_range(NAK_DELAY_MAX, NAK_DELAY_MIN);
      end
      if (!r.crc_ok && r.unpacked && exp_count < next_seq &&
          store[exp_count%SEQ_SPACE].hdr_late_straddle)
        cnt_late_hdr_bad++;
    end
    return r.unpacked && !accept_model;
  endfunction

  // crypto unit outputs for the next clock
  task automatic drive_crypto();
    logic valid;
    valid = 1'b0;
    if (crypt_on && i_rst_n && !link_reset) begin
      if (epoch_count > 0 && int'(cycle) - epoch_last_accept > int'(EPOCH_IDLE_END)) end_epoch();
      while (check_q.size() > 0 && check_q[0].at <= int'(cycle)) begin
        for (int i = checked_count; i < check_q[0].count; i++) begin
          held[i-released].checked_at = cycle + 1;
        end
        checked_count = check_q[0].count;
        void'(check_q.pop_front());
      end
      if (plain_q.size() > 0 && plain_q[0].due == int'(cycle) + 1) begin
        valid = 1'b1;
        i_plain_hdr   <= plain_q[0].hdr;
        i_plain_slots <= plain_q[0].slots;
        held[plain_count-released].plain_at = cycle + 1;
        plain_count++;
        void'(plain_q.pop_front());
      end
    end
    i_plain_valid <= valid;
    i_checked_seq <= SEQ_W'(checked_count);
    latency_prev = int'(o_marker_latency);
  endtask

  // one link clock of the model, then the stimulus for the next clock
  always @(posedge i_clk) begin
    inflight_t arrival;
    logic have_arrival;
    logic drop_event;
    int pred;
    flit_t f;
    logic v;
    cycle++;

    // the event of a flit checked just before a reset of the unit shows in its first clock
    if ((i_rst_n || (reset_cycles == 0 && cnt_reset > 0)) && o_ev_crc) ev_crc_seen++;
    if (!i_rst_n) begin
      // a reset of the unit discards the link-layer state like a link reset
      if (reset_cycles == 0) begin
        link_reset_model();
        cnt_reset++;
      end
      reset_cycles++;
    end else if (link_reset) begin
      // the link layer discards everything, and so does the model
      if (reset_cycles == 0) begin
        link_reset_model();
        cnt_reset++;
      end else if (o_chk_valid || o_credit_ret_valid || |{o_rxb_aw_we, o_rxb_w_we, o_rxb_b_we,
                                                          o_rxb_ar_we, o_rxb_r_we, o_rxb_s_we}) begin
        $error("cycle %0d: check, credit or write output during link reset", cycle);
        errors++;
      end
      reset_cycles++;
    end else begin
      reset_cycles = 0;
      check_registered();
      take_writes();
      if (dut.gated) cnt_gated++;

      // fabric side reads what was committed before this clock
      for (int c = 0; c < NUM_CH; c++) begin
        if (rd_pos[c] < visible(c) && $urandom_range(99) < drain_pct) drain(c);
      end

      // arrival, predicted from the state before this clock's accept
      have_arrival = cur_valid && i_rx_enable;
      if (have_arrival) begin
        pred = exp_count;
        foreach (inflight[k]) if (inflight[k].unpacked) pred++;
        arrival.flit = cur_flit;
        arrival.crc_ok = crc_model(cur_flit[CRC_COVER_W-1:0]) == cur_flit.crc;
        arrival.unpacked = is_data_kind(cur_flit.hdr.kind) && cur_flit.hdr.seq == SEQ_W'(pred);
        arrival.doomed = 1'b0;
        arrival.arrival = cycle;
        arrival.mf = int'(i_mf_cnt);
      end

      drop_event = 1'b0;
      if (inflight.size() > 0 && inflight[0].arrival == int'(cycle) - 2) begin
        drop_event = resolve(inflight.pop_front());
      end else if (o_chk_valid || o_acc_valid) begin
        $error("cycle %0d: check output with no flit due", cycle);
        errors++;
      end

      // every flit behind a dropped unpacked flit is dropped
      if (drop_event) begin
        foreach (inflight[k]) begin
          inflight[k].unpacked = 1'b0;
          inflight[k].doomed   = 1'b1;
        end
        arrival.unpacked = 1'b0;
        arrival.doomed   = 1'b1;
      end
      if (have_arrival) inflight.push_back(arrival);
    end

    // lagged views: read pointer through the synchronizer, credits and acks
    for (int c = 0; c < NUM_CH; c++) rdptr_hist.push_back(rd_pos[c]);
    while (rdptr_hist.size() > RDPTR_SYNC_LAG * NUM_CH) void'(rdptr_hist.pop_front());
    for (int c = 0; c < NUM_CH; c++) i_rxb_rdptr[c] <= RXB_PTR_W'(rdptr_hist[c]);
    for (int c = 0; c < NUM_CH; c++) freed_hist.push_back(rd_pos[c]);
    while (freed_hist.size() > CREDIT_LAG * NUM_CH) void'(freed_hist.pop_front());
    ack_hist.push_back(exp_count);
    while (ack_hist.size() > ACK_LAG) void'(ack_hist.pop_front());
    if (ack_hist.size() == ACK_LAG && ack_hist[0] > acked) acked = ack_hist[0];
    if (send_ptr < acked) send_ptr = acked;

    // go back on nak or timer
    if (nak_at >= 0 && int'(cycle) >= nak_at) begin
      nak_at   = -1;
      send_ptr = exp_count;
    end
    if (timer_on && acked < next_seq && int'(cycle) - last_progress > int'(TIMER_CYCLES)) begin
      last_progress = cycle;
      send_ptr = acked;
    end

    x32_phase = !x32_phase;
    v = 1'b0;
    f = cur_flit;
    if (!link_reset && i_rst_n && !(x32 && x32_phase)) begin
      v = 1'b1;
      next_flit(f);
    end
    cur_valid <= v;
    cur_flit  <= f;
    i_mf_cnt  <= i_mf_cnt + 1'b1;
    exp_seq_r <= SEQ_W'(exp_count);
    drive_crypto();
  end

  assign i_rx_flit_valid = cur_valid;
  assign i_rx_flit = cur_flit;
  assign i_ll_ctrl = '{link_reset: link_reset, failed: 1'b0, active: 1'b1, resume: 1'b0};

  // watchdog
  always @(posedge i_clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  logic verbose;

  task automatic run(input int n);
    repeat (n) @(posedge i_clk);
    if (verbose)
      $display(
          "cycle %0d: E %0d next %0d send %0d acked %0d pending %0d open %0d accepted %0d",
          cycle,
          exp_count,
          next_seq,
          send_ptr,
          acked,
          pending_messages(),
          open_q.size(),
          cnt_accept
      );
  endtask

  function automatic int pending_messages();
    return exp_aw.size() + exp_w.size() + exp_b.size() + exp_ar.size() + exp_r.size() +
        exp_s.size();
  endfunction

  // finish open messages, wait for every flit to be accepted and read
  task automatic settle();
    int waited;
    traffic_on = 1'b0;
    no_new = 1'b1;
    drain_pct = 100;
    waited = 0;
    while ((exp_count < next_seq || open_q.size() > 0 || pending_messages() > 0) && waited < 20000) begin
      @(posedge i_clk);
      waited++;
    end
    no_new = 1'b0;
    drain_pct = 60;
    run(20);
  endtask

  initial begin
    build_crc_table();
    verbose = $test$plusargs("verbose");
    crypt_on = CRYPTO != 0 && !$test$plusargs("crypt_off");
    lat_det = crypt_on && $test$plusargs("lat_det");
    plain_delay = crypt_on ? $urandom_range(20, 4) : 0;
    latency_prev = 0;
    i_plain_valid = 1'b0;
    i_plain_hdr = '0;
    i_plain_slots = '0;
    i_checked_seq = '0;
    i_rst_n = 1'b0;
    i_rx_enable = 1'b0;
    link_reset = 1'b0;
    i_mf_cnt = '0;
    cur_valid = 1'b0;
    cur_flit = '0;
    exp_seq_r = '0;
    x32_phase = 1'b0;
    directed = 0;
    directed_step = 0;
    marker_pending = 0;
    marker_check_at = -1;
    marker_expect = 0;
    reset_cycles = 0;
    link_reset_model();
    last_progress = 0;
    // the first flit arrives in the first cycle after reset
    traffic_on = 1'b1;
    i_rx_enable = 1'b1;
    repeat (8) @(negedge i_clk);
    i_rst_n = 1'b1;

    // clean mixed traffic
    run(1500);

    // marker between data flits, or on a quiet link in deterministic mode, where D
    // changes only in a training
    if (lat_det) begin
      settle();
      run(300);
    end
    marker_pending = 1;
    run(200);
    if (lat_det) begin
      wait (marker_pending == 0);
      run(300);
      traffic_on = 1'b1;
    end

    // one epoch checked far later than any commit cycle, as across a retrain
    if (crypt_on) begin
      long_check = 1'b1;
      run(3000);
    end

    // random errors and timer replays
    err_pct = 5;
    run(4000);

    // review cases
    err_pct = 0;
    settle();
    traffic_on = 1'b1;
    directed   = 1;
    wait (directed == 0);
    run(300);
    settle();
    traffic_on = 1'b1;
    directed   = 2;
    wait (directed == 0);
    run(300);
    settle();
    traffic_on = 1'b1;
    directed   = 3;
    wait (directed == 0);
    run(400);

    // r and stream only, frequent header changes with errors
    weight = '{0, 0, 0, 0, 3, 3};
    ctx_change_pct = 50;
    err_pct = 6;
    run(3000);

    // buffers full under backpressure while errors and replays arrive
    weight = '{1, 1, 1, 1, 1, 1};
    drain_pct = 0;
    err_pct = 10;
    run(2000);
    drain_pct = 50;
    run(1000);

    // x32 pacing
    x32 = 1'b1;
    err_pct = 4;
    run(3000);
    x32 = 1'b0;

    // link reset under traffic
    @(negedge i_clk);
    link_reset = 1'b1;
    repeat (6) @(negedge i_clk);
    link_reset = 1'b0;
    err_pct = 3;
    ctx_change_pct = 20;
    run(2500);

    // reset of the unit under traffic
    @(negedge i_clk);
    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    run(1500);

    // wind down and read everything
    err_pct = 0;
    settle();

    if (pending_messages() != 0 || exp_count != next_seq) begin
      $error("%0d messages never delivered, %0d flits never accepted", pending_messages(),
             next_seq - exp_count);
      errors++;
    end
    if (ev_crc_seen != ev_crc_expected) begin
      $error("crc events %0d, expected %0d", ev_crc_seen, ev_crc_expected);
      errors++;
    end
    if (crypt_on && (held.size() != 0 || cnt_gated != 0 || case_long_check == 0 || case_held_by_check == 0 ||
                     case_held_by_write == 0 || case_held_by_order == 0 ||
                     lat_det && (cnt_commit_on_time == 0 || cnt_commit_late == 0))) begin
      $error(
          "crypto path: %0d flits never committed, %0d gated cycles, %0d long checks, held by check %0d, by writes %0d, by order %0d, %0d on time, %0d late",
          held.size(), cnt_gated, case_long_check, case_held_by_check, case_held_by_write,
          case_held_by_order, cnt_commit_on_time, cnt_commit_late);
      errors++;
    end
    if (case_dup_ahead == 0 || case_corrupt_idle == 0 || case_replay_in_drop == 0 ||
        cnt_forced_good_e == 0 || (cnt_gated == 0 && !crypt_on) || cnt_late_hdr == 0 ||
        cnt_late_hdr_bad == 0 || cnt_marker == 0) begin
      $error(
          "a directed case did not occur: dup %0d idle %0d drop %0d forced_e %0d gated %0d hdr %0d hdr_bad %0d marker %0d",
          case_dup_ahead, case_corrupt_idle, case_replay_in_drop, cnt_forced_good_e, cnt_gated,
          cnt_late_hdr, cnt_late_hdr_bad, cnt_marker);
      errors++;
    end
    $display(
        "tb_flit_rx: %0s, %0d cycles, %0d accepted, %0d bad crc, %0d duplicates, %0d forced drops (%0d of E), %0d gated cycles, %0d late headers (%0d with an error), %0d resets, %0d errors",
        errors == 0 ? "PASS" : "FAIL", cycle, cnt_accept, cnt_crc_bad, cnt_dup, cnt_forced,
        cnt_forced_good_e, cnt_gated, cnt_late_hdr, cnt_late_hdr_bad, cnt_reset, errors);
    if (crypt_on) begin
      $display(
          "tb_flit_rx: crypto path, %0s mode, plaintext %0d clocks after the accept, %0d committed (%0d on time, %0d late, %0d late events), held by check %0d, by writes %0d, by order %0d",
          lat_det ? "deterministic" : "low-latency", plain_delay, released, cnt_commit_on_time,
          cnt_commit_late, cnt_ev_late, case_held_by_check, case_held_by_write, case_held_by_order);
    end
    if (errors != 0) $fatal(1, "tb_flit_rx failed");
    $finish;
  end

endmodule
