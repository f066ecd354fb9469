module tb_flit_rx_lock;
  import rd2d_pkg::*;

  localparam int unsigned STACKS = 2;
  localparam int unsigned WATCHDOG_CYCLES = 800000;
  localparam int unsigned SEQ_SPACE = 256;
  localparam int unsigned WINDOW = REPLAY_DEPTH;
  localparam int unsigned DUP_FIRST = SEQ_SPACE - REPLAY_DEPTH;
  localparam int unsigned RDPTR_LAG = 3;
  localparam int unsigned CREDIT_LAG = 14;
  localparam int unsigned ACK_LAG = 10;
  localparam int unsigned TIMER_CYCLES = 700;
  localparam int unsigned SETTLE_LIMIT = 20000;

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

  // shared inputs
  logic                                         i_rst_n;
  logic                                         rx_enable;
  logic                                         lat_det;
  logic       [    OFFSET_W-1:0]                offset;
  logic       [        MF_W-1:0]                mf_cnt;
  logic                                         shared;
  ll_ctrl_t                                     ll_ctrl;

  // per stack
  logic       [      STACKS-1:0]                rx_valid;
  flit_t                                        rx_flit          [STACKS];
  logic       [      STACKS-1:0]                rev_en;
  logic       [      STACKS-1:0]                chk_valid;
  logic       [      STACKS-1:0]                chk_crc_ok;
  flit_kind_e                                   chk_kind         [STACKS];
  logic       [       SEQ_W-1:0]                chk_seq          [STACKS];
  logic       [       SEQ_W-1:0]                chk_ack          [STACKS];
  logic       [      STACKS-1:0]                chk_nak;
  logic       [      STACKS-1:0]                chk_drop;
  logic       [      STACKS-1:0]                chk_force;
  logic       [      STACKS-1:0]                chk_accept;
  logic       [       SEQ_W-1:0]                exp_seq          [STACKS];
  logic       [      STACKS-1:0]                lock_drop;
  logic       [      STACKS-1:0]                credit_ret_valid;
  logic       [      STACKS-1:0]                marker_seen;
  logic       [        MF_W-1:0]                marker_latency   [STACKS];
  logic       [      STACKS-1:0]                offset_small;
  logic       [      STACKS-1:0]                ev_crc;
  logic       [      STACKS-1:0]                ev_late;
  logic       [      NUM_CH-1:0][RXB_PTR_W-1:0] rxb_commit       [STACKS];
  logic       [      NUM_CH-1:0][RXB_PTR_W-1:0] rxb_rdptr        [STACKS];
  logic       [      STACKS-1:0]                hdr_nak;
  logic       [       SEQ_W-1:0]                hdr_ack          [STACKS];
  logic       [      STACKS-1:0]                nak_event;
  logic       [      STACKS-1:0]                ack_taken;
  logic       [MSG_PER_FLIT-1:0]                aw_we            [STACKS];
  logic       [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] aw_addr          [STACKS];
  ax_req_t    [MSG_PER_FLIT-1:0]                aw_data          [STACKS];
  logic       [MSG_PER_FLIT-1:0]                ar_we            [STACKS];
  logic       [MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] ar_addr          [STACKS];
  ax_req_t    [MSG_PER_FLIT-1:0]                ar_data          [STACKS];
  logic       [  B_PER_SLOT-1:0]                b_we             [STACKS];
  logic       [  B_PER_SLOT-1:0][RXB_PTR_W-2:0] b_addr           [STACKS];
  b_rsp_t     [  B_PER_SLOT-1:0]                b_data           [STACKS];

  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    rd2d_flit_rx #(
        .STACK(s)
    ) u_rx (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_rx_enable       (rx_enable),
        .i_half_rate       (shared),
        .i_ll_ctrl         (ll_ctrl),
        .i_lat_det         (lat_det),
        .i_offset          (offset),
        .i_mf_cnt          (mf_cnt),
        .i_rx_flit_valid   (rx_valid[s]),
        .i_rx_flit         (rx_flit[s]),
        .o_chk_valid       (chk_valid[s]),
        .o_chk_crc_ok      (chk_crc_ok[s]),
        .o_chk_kind        (chk_kind[s]),
        .o_chk_seq         (chk_seq[s]),
        .o_chk_ack         (chk_ack[s]),
        .o_chk_nak         (chk_nak[s]),
        .o_chk_drop        (chk_drop[s]),
        .o_chk_force       (chk_force[s]),
        .i_chk_accept      (chk_accept[s]),
        .i_exp_seq         (exp_seq[s]),
        .i_lock_en         (1'b1),
        .i_lock_drop       (lock_drop[STACKS-1-s]),
        .o_lock_drop       (lock_drop[s]),
        .i_crypt_on        (1'b0),
        .o_acc_valid       (),
        .o_acc_hdr         (),
        .o_acc_slots       (),
        .i_plain_valid     (1'b0),
        .i_plain_hdr       ('0),
        .i_plain_slots     ('0),
        .i_checked_seq     ('0),
        .o_credit_ret_valid(credit_ret_valid[s]),
        .o_credit_ret_ch   (),
        .o_credit_ret_count(),
        .o_marker_seen     (marker_seen[s]),
        .o_marker_latency  (marker_latency[s]),
        .o_offset_small    (offset_small[s]),
        .o_rxb_aw_we       (aw_we[s]),
        .o_rxb_aw_addr     (aw_addr[s]),
        .o_rxb_aw_data     (aw_data[s]),
        .o_rxb_w_we        (),
        .o_rxb_w_addr      (),
        .o_rxb_w_data      (),
        .o_rxb_b_we        (b_we[s]),
        .o_rxb_b_addr      (b_addr[s]),
        .o_rxb_b_data      (b_data[s]),
        .o_rxb_ar_we       (ar_we[s]),
        .o_rxb_ar_addr     (ar_addr[s]),
        .o_rxb_ar_data     (ar_data[s]),
        .o_rxb_r_we        (),
        .o_rxb_r_addr      (),
        .o_rxb_r_data      (),
        .o_rxb_s_we        (),
        .o_rxb_s_addr      (),
        .o_rxb_s_data      (),
        .o_rxb_commit      (rxb_commit[s]),
        .i_rxb_rdptr       (rxb_rdptr[s]),
        .i_rxb_open        ('1),
        .o_ev_crc          (ev_crc[s]),
        .o_ev_late         (ev_late[s])
    );

    // the retry unit plays only its receive check here; its own send side stays empty
    rd2d_retry u_retry (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_flit_en      (rev_en[s]),
        .i_replay_timer (16'd0),
        .i_timer_retrain(4'd0),
        .i_ll_ctrl      (ll_ctrl),
        .i_pack_valid   (1'b0),
        .i_pack_tags    ('0),
        .i_pack_slots   ('0),
        .o_pack_ready   (),
        .o_body_kind    (),
        .o_body_seq     (),
        .o_body_tags    (),
        .o_body_slots   (),
        .o_hdr_ack      (hdr_ack[s]),
        .o_hdr_nak      (hdr_nak[s]),
        .i_chk_valid    (chk_valid[s]),
        .i_chk_crc_ok   (chk_crc_ok[s]),
        .i_chk_kind     (chk_kind[s]),
        .i_chk_seq      (chk_seq[s]),
        .i_chk_ack      (chk_ack[s]),
        .i_chk_nak      (chk_nak[s]),
        .i_chk_drop     (chk_drop[s]),
        .i_chk_force    (chk_force[s]),
        .o_chk_accept   (chk_accept[s]),
        .o_exp_seq      (exp_seq[s]),
        .o_retrain_req  (),
        .o_empty        (),
        .o_ev_replay    (),
        .o_ev_timer     ()
    );

    assign nak_event[s] = u_retry.nak_event;
    assign ack_taken[s] = u_retry.ack_valid_r;
  end

  // The merge-hold count of the bonded build, fed by both stacks' commit pointers. Only AW, AR
  // and B run here, and the sender below deals each of them in turn like the partner's deal
  // turn, so the k-th entry of a channel on stack 0 comes before the k-th on stack 1.
  localparam int unsigned HELD_LAG = 2;
  localparam int HELD_CH[3] = '{CH_AW, CH_B, CH_AR};

  logic [2:0][1:0][1:0] dut_held;

  for (genvar h = 0; h < 3; h++) begin : g_held
    rd2d_proto_held #(
        .BEATS      (1'b0),
        .DEPTH      (h == 1 ? RXB_DEPTH_B : RXB_DEPTH_AW),
        .WRITE_PORTS(MSG_PER_FLIT)
    ) u_held (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_open  (2'b11),
        .i_we    ('0),
        .i_addr  ('0),
        .i_last  ('1),
        .i_commit({rxb_commit[1][HELD_CH[h]], rxb_commit[0][HELD_CH[h]]}),
        .o_held  (dut_held[h])
    );
  end

  int unsigned errors = 0;
  int cycle = 0;

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // crc model, zlib conventions
  logic [31:0] crc_table[256];

  initial begin
    for (int n = 0; n < 256; n++) begin
      logic [31:0] c;
      c = 32'(n);
      for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
      crc_table[n] = c;
    end
  end

  function automatic logic [31:0] crc_model(input logic [CRC_COVER_W-1:0] data);
    logic [31:0] c;
    c = '1;
    for (int i = 0; i < CRC_COVER_W / 8; i++) c = crc_table[(c[7:0]^data[8*i+:8])] ^ (c >> 8);
    return ~c;
  endfunction

  function automatic bit is_data_kind(input flit_kind_e kind);
    return kind == KIND_DATA || kind == KIND_REPLAY;
  endfunction

  // placement of the direction under test and the knobs of the sender
  bit          x32         [STACKS];
  int unsigned d_delay;
  int unsigned nak_delay   [STACKS];
  int unsigned rev_pattern;
  int unsigned err_pct     [STACKS];
  int unsigned dup_pct;
  int unsigned rate_pct;
  bit          traffic;
  bit          tx_off;
  bit          marker_want [STACKS];
  bit          inject_pair;
  int          lose_seq    [STACKS];
  int          lose_count  [STACKS];

  // a flit leaves stack s in link clock t when its first word falls in the stack's slot
  function automatic bit slot_of(input int s, input int t);
    if (shared) return x32[0] ? (t % 4) == 2 * s : (t % 2) == s;
    return x32[s] ? (t % 2) == 0 : 1'b1;
  endfunction

  function automatic int launch_count(input int s);
    return shared ? s * (x32[0] ? 2 : 1) : 0;
  endfunction

  function automatic bit rev_slot(input int s, input int t);
    case (rev_pattern)
      0: return 1'b1;
      1: return (t % 2) == s;
      default: return (t % 2) == 0;
    endcase
  endfunction

  // sender of each stack on the partner die
  typedef struct {
    logic [SLOTS-1:0][TAG_W-1:0] tags;
    flit_body_t slots;
    int ent[NUM_CH];
    ax_req_t aw[MSG_PER_FLIT];
    ax_req_t ar[MSG_PER_FLIT];
    b_rsp_t b[4];
  } stored_t;

  typedef struct {
    int arrive;
    int launch;
    flit_t flit;
    bit crc_ok;
    int ent[NUM_CH];
  } wire_t;

  stored_t store[STACKS][SEQ_SPACE];
  wire_t chan_q[STACKS][$];
  int next_seq[STACKS];
  int send_ptr[STACKS];
  int acked[STACKS];
  int last_progress[STACKS];
  int consumed[STACKS][NUM_CH];
  int dealt[STACKS][NUM_CH];
  localparam int unsigned DEAL_LEAD = 4;
  int nak_due[STACKS][$];
  int nak_ptr[STACKS][$];
  int ack_hist[STACKS][$];
  int freed_hist[STACKS][$];
  int cnt_timer[STACKS];
  int cnt_sent_replay[STACKS];
  int first_replay_arrival[STACKS];
  int first_launch[STACKS][$];

  function automatic flit_t make_flit(input flit_kind_e kind, input int seq,
                                      input logic [SLOTS-1:0][TAG_W-1:0] tags,
                                      input flit_body_t slots);
    flit_t f;
    f.hdr.kind = kind;
    f.hdr.seq = is_data_kind(kind) ? SEQ_W'(seq) : '0;
    // the retry units here hold nothing, so only their own acked value is inside the window
    f.hdr.ack = '1;
    f.hdr.nak = 1'b0;
    f.hdr.credit_ch = CHAN_W'($urandom_range(NUM_CH - 1));
    f.hdr.credit_count = CNT_CREDIT_W'($urandom());
    f.hdr.tags = is_data_kind(kind) ? tags : '0;
    f.hdr.rsvd = '0;
    f.hdr.crypt = '0;
    f.slots = is_data_kind(kind) ? slots : '0;
    f.crc = crc_model(f[CRC_COVER_W-1:0]);
    return f;
  endfunction

  function automatic int credit_left(input int s, input int ch);
    int freed;
    freed = freed_hist[s].size() >= int'(CREDIT_LAG * NUM_CH) ? freed_hist[s][ch] : 0;
    return int'(DEPTH[ch]) - (consumed[s][ch] - freed);
  endfunction

  // a new DATA flit of write and read requests and write responses, within the credits
  function automatic bit pack_flit(input int s);
    stored_t f;
    int used;
    int n_aw;
    int n_ar;
    int n_b;
    n_aw = $urandom_range(2);
    n_ar = $urandom_range(2);
    n_b  = $urandom_range(3) == 0 ? $urandom_range(4, 1) : 0;
    if (n_aw > credit_left(s, CH_AW)) n_aw = 0;
    if (n_ar > credit_left(s, CH_AR)) n_ar = 0;
    if (n_b > credit_left(s, CH_B)) n_b = 0;
    // a channel's entries are dealt in turn, so neither stack runs far ahead of the other
    if (dealt[s][CH_AW] + n_aw > dealt[STACKS-1-s][CH_AW] + int'(DEAL_LEAD)) n_aw = 0;
    if (dealt[s][CH_AR] + n_ar > dealt[STACKS-1-s][CH_AR] + int'(DEAL_LEAD)) n_ar = 0;
    if (dealt[s][CH_B] + n_b > dealt[STACKS-1-s][CH_B] + int'(DEAL_LEAD)) n_b = 0;
    if (n_aw + n_ar + n_b == 0) return 1'b0;
    f.tags  = '0;
    f.slots = '0;
    for (int c = 0; c < NUM_CH; c++) f.ent[c] = 0;
    used = 0;
    for (int k = 0; k < n_aw; k++) begin
      f.aw[k] = ax_req_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      f.tags[used] = TAG_AW;
      f.slots[used] = SLOT_W'(f.aw[k]);
      used++;
    end
    for (int k = 0; k < n_ar; k++) begin
      f.ar[k] = ax_req_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      f.tags[used] = TAG_AR;
      f.slots[used] = SLOT_W'(f.ar[k]);
      used++;
    end
    if (n_b != 0) begin
      b_slot_t slot;
      slot = '0;
      slot.count = B_CNT_W'(n_b);
      for (int k = 0; k < n_b; k++) begin
        f.b[k] = b_rsp_t'($urandom());
        slot.rsp[k] = f.b[k];
      end
      f.tags[used]  = TAG_B;
      f.slots[used] = slot;
    end
    f.ent[CH_AW] = n_aw;
    f.ent[CH_AR] = n_ar;
    f.ent[CH_B]  = n_b;
    consumed[s][CH_AW] += n_aw;
    consumed[s][CH_AR] += n_ar;
    consumed[s][CH_B] += n_b;
    dealt[s][CH_AW] += n_aw;
    dealt[s][CH_AR] += n_ar;
    dealt[s][CH_B] += n_b;
    store[s][next_seq[s]%SEQ_SPACE] = f;
    return 1'b1;
  endfunction

  // corruption keeps the crc field of the clean flit
  function automatic flit_t corrupt(input flit_t f);
    flit_t g;
    int unsigned slot;
    int unsigned index;
    g = f;
    if ($urandom_range(3) == 0) begin
      index = $urandom_range(SEQ_W + 1);
      g.hdr[index] = ~g.hdr[index];
    end else begin
      slot = $urandom_range(SLOTS - 1);
      index = $urandom_range(SLOT_W - 1);
      g.slots[slot][index] = ~g.slots[slot][index];
    end
    return g;
  endfunction

  // the flit of stack s launched in link clock t
  function automatic void launch(input int s, input int t);
    wire_t w;
    flit_kind_e kind;
    int seq;
    kind = KIND_IDLE;
    seq  = 0;
    for (int c = 0; c < NUM_CH; c++) w.ent[c] = 0;
    if (marker_want[s] && send_ptr[s] == next_seq[s] && (t % 256) == launch_count(s)) begin
      kind = KIND_MARKER;
      marker_want[s] = 1'b0;
    end else if (send_ptr[s] < next_seq[s]) begin
      kind = KIND_REPLAY;
      seq  = send_ptr[s];
      send_ptr[s]++;
      cnt_sent_replay[s]++;
    end else if (traffic && next_seq[s] - acked[s] < int'(WINDOW) && $urandom_range(
            99
        ) < rate_pct && pack_flit(
            s
        )) begin
      kind = KIND_DATA;
      seq  = next_seq[s];
      first_launch[s].push_back(t);
      next_seq[s]++;
      send_ptr[s] = next_seq[s];
    end
    if (is_data_kind(kind)) begin
      w.flit = make_flit(kind, seq, store[s][seq%SEQ_SPACE].tags, store[s][seq%SEQ_SPACE].slots);
      w.ent  = store[s][seq%SEQ_SPACE].ent;
    end else begin
      w.flit = make_flit(kind, 0, '0, '0);
    end
    w.crc_ok = 1'b1;
    if (is_data_kind(kind) && seq == lose_seq[s] && lose_count[s] > 0) begin
      lose_count[s]--;
      w.flit   = corrupt(w.flit);
      w.crc_ok = crc_model(w.flit[CRC_COVER_W-1:0]) == w.flit.crc;
    end else if ($urandom_range(999) < 10 * err_pct[s]) begin
      w.flit   = corrupt(w.flit);
      w.crc_ok = crc_model(w.flit[CRC_COVER_W-1:0]) == w.flit.crc;
    end
    w.launch = t;
    w.arrive = t + int'(d_delay);
    chan_q[s].push_back(w);
  endfunction

  // receiver reference model
  typedef struct {
    flit_t flit;
    bit crc_ok;
    bit unpacked;
    bit doomed;
    int arrival;
    int launch;
    int ent[NUM_CH];
  } inflight_t;

  typedef struct {
    int due;
    int ptr[NUM_CH];
    int launch;
    bit late;
  } commit_t;

  inflight_t inflight[STACKS][$];
  commit_t commit_q[STACKS][$];
  int exp_count[STACKS];
  bit nak_sent[STACKS];
  bit behind[STACKS];
  bit replaying[STACKS];
  int last_due[STACKS];
  int com_ptr[STACKS][NUM_CH];
  int shown[STACKS][NUM_CH];
  int rd_pos[STACKS][NUM_CH];
  int rdptr_hist[STACKS][$];
  ax_req_t exp_aw[STACKS][$];
  ax_req_t exp_ar[STACKS][$];
  b_rsp_t exp_b[STACKS][$];
  ax_req_t buf_aw[STACKS][RXB_DEPTH_AW];
  ax_req_t buf_ar[STACKS][RXB_DEPTH_AR];
  b_rsp_t buf_b[STACKS][RXB_DEPTH_B];
  bit due_credit[STACKS];
  bit due_ack[STACKS];
  bit due_crc[STACKS];
  bit due_marker[STACKS];
  bit due_late[STACKS];

  // coverage of the lockstep cases
  int unsigned cnt_accept = 0;
  int unsigned cnt_read = 0;
  int unsigned cnt_bad_crc = 0;
  int unsigned cnt_late = 0;
  int unsigned cnt_force_split = 0;
  int unsigned cnt_force_shared = 0;
  int unsigned cnt_force_nak = 0;
  int unsigned cnt_force_quiet = 0;
  int unsigned cnt_force_behind = 0;
  int unsigned cnt_spared_replay = 0;
  int unsigned cnt_spared_other = 0;
  int unsigned cnt_dup_quiet = 0;
  int unsigned cnt_lock_behind = 0;
  int unsigned cnt_lock_unexpected = 0;
  int unsigned cnt_lock_alone = 0;
  int unsigned cnt_markers = 0;
  int unsigned cnt_gap_one = 0;
  int unsigned cnt_force_later = 0;
  int unsigned cnt_on_time_checked = 0;
  int unsigned cnt_tail_wait = 0;
  int unsigned cnt_merge_wait = 0;
  int committed[STACKS];
  int on_time_launch[STACKS][$];
  int last_own[STACKS];

  // Merge holds, by the rule of the interface document: each stack publishes one entry of AW,
  // AR and B per clock as its commit pointer allows. Entry j of stack 1 is held when stack 0
  // has published no more than j entries by the end of its publish clock, and entry j of
  // stack 0 when stack 1 has published fewer than j. The count of the unit must equal this in
  // every clock, HELD_LAG clocks later.
  int pub_pos[STACKS][NUM_CH];
  int held_hist[STACKS][$];
  int unsigned cnt_held[STACKS] = '{0, 0};
  int unsigned cnt_held_det = 0;
  int unsigned cnt_held_unequal = 0;
  int unsigned cnt_held_checked = 0;

  function automatic void check_merge_holds();
    int step[STACKS];
    int held[STACKS];
    int seen;
    for (int s = 0; s < STACKS; s++) held[s] = 0;
    foreach (HELD_CH[h]) begin
      int c;
      c = HELD_CH[h];
      for (int s = 0; s < STACKS; s++) begin
        step[s] = shown[s][c] != pub_pos[s][c] ? 1 : 0;
        pub_pos[s][c] += step[s];
      end
      if (step[1] != 0 && pub_pos[0][c] <= pub_pos[1][c] - 1) held[1]++;
      if (step[0] != 0 && pub_pos[1][c] < pub_pos[0][c] - 1) held[0]++;
    end
    for (int s = 0; s < STACKS; s++) begin
      held_hist[s].push_back(held[s]);
      if (held_hist[s].size() > int'(HELD_LAG)) begin
        seen = 0;
        foreach (HELD_CH[h]) seen += int'(dut_held[h][s]);
        if (seen != held_hist[s][0])
          fail($sformatf("stack %0d: %0d entries counted as held by the merge, expected %0d", s,
                         seen, held_hist[s][0]));
        cnt_held_checked++;
        void'(held_hist[s].pop_front());
      end
      cnt_held[s] += held[s];
      if (lat_det) cnt_held_det += held[s];
      if (lat_det && !shared && x32[0] != x32[1]) cnt_held_unequal += held[s];
    end
  endfunction

  // on-time commits of this clock that the merge would hold behind an uncommitted flit of the
  // other stack launched no later
  function automatic void count_merge_waits();
    for (int s = 0; s < STACKS; s++) begin
      int o;
      o = STACKS - 1 - s;
      foreach (on_time_launch[s][k]) begin
        if (lat_det && committed[o] < next_seq[o] && first_launch[o][committed[o]] <= on_time_launch[s][k])
          cnt_merge_wait++;
      end
    end
    for (int s = 0; s < STACKS; s++) on_time_launch[s] = {};
  endfunction

  function automatic void reset_model();
    for (int s = 0; s < STACKS; s++) begin
      chan_q[s] = {};
      inflight[s] = {};
      commit_q[s] = {};
      nak_due[s] = {};
      nak_ptr[s] = {};
      ack_hist[s] = {};
      freed_hist[s] = {};
      rdptr_hist[s] = {};
      next_seq[s] = 0;
      send_ptr[s] = 0;
      acked[s] = 0;
      last_progress[s] = 0;
      exp_count[s] = 0;
      exp_aw[s] = {};
      exp_ar[s] = {};
      exp_b[s] = {};
      nak_sent[s] = 1'b0;
      behind[s] = 1'b0;
      replaying[s] = 1'b0;
      first_launch[s] = {};
      committed[s] = 0;
      on_time_launch[s] = {};
      last_own[s] = -1000;
      held_hist[s] = {};
      last_due[s] = 0;
      due_credit[s] = 1'b0;
      due_ack[s] = 1'b0;
      due_crc[s] = 1'b0;
      due_marker[s] = 1'b0;
      due_late[s] = 1'b0;
      marker_want[s] = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        consumed[s][c] = 0;
        dealt[s][c] = 0;
        pub_pos[s][c] = 0;
        com_ptr[s][c] = 0;
        shown[s][c] = 0;
        rd_pos[s][c] = 0;
      end
    end
  endfunction

  // outputs registered after the check of the clock before
  function automatic void check_registered(input int s);
    if (credit_ret_valid[s] !== due_credit[s])
      fail($sformatf("stack %0d credit report %0b", s, credit_ret_valid[s]));
    if (ack_taken[s] !== due_ack[s]) fail($sformatf("stack %0d ack taken %0b", s, ack_taken[s]));
    if (ev_crc[s] !== due_crc[s]) fail($sformatf("stack %0d crc event %0b", s, ev_crc[s]));
    if (ev_late[s] !== due_late[s]) fail($sformatf("stack %0d late event %0b", s, ev_late[s]));
    if (marker_seen[s] !== due_marker[s]) begin
      fail($sformatf("stack %0d marker seen %0b", s, marker_seen[s]));
    end else if (due_marker[s]) begin
      cnt_markers++;
      if (marker_latency[s] != MF_W'(d_delay))
        fail($sformatf(
             "stack %0d measured D %0d, the channel has %0d", s, marker_latency[s], d_delay));
    end
    if (offset_small[s] !== 1'b0) fail($sformatf("stack %0d offset reported small", s));
  endfunction

  // receive-buffer writes of the clock that just ended
  function automatic void take_writes(input int s);
    for (int p = 0; p < MSG_PER_FLIT; p++) begin
      if (aw_we[s][p]) buf_aw[s][aw_addr[s][p]%RXB_DEPTH_AW] = aw_data[s][p];
      if (ar_we[s][p]) buf_ar[s][ar_addr[s][p]%RXB_DEPTH_AR] = ar_data[s][p];
    end
    for (int k = 0; k < B_PER_SLOT; k++) begin
      if (b_we[s][k]) buf_b[s][b_addr[s][k]%RXB_DEPTH_B] = b_data[s][k];
    end
  endfunction

  // the fabric side reads one committed entry of a channel
  function automatic void read_entry(input int s, input int c);
    int e;
    e = rd_pos[s][c] % int'(DEPTH[c]);
    unique case (c)
      CH_AW: begin
        if (exp_aw[s].size() == 0 || buf_aw[s][e] !== exp_aw[s][0])
          fail($sformatf("stack %0d write request %0d differs", s, rd_pos[s][c]));
        if (exp_aw[s].size() != 0) void'(exp_aw[s].pop_front());
      end
      CH_AR: begin
        if (exp_ar[s].size() == 0 || buf_ar[s][e] !== exp_ar[s][0])
          fail($sformatf("stack %0d read request %0d differs", s, rd_pos[s][c]));
        if (exp_ar[s].size() != 0) void'(exp_ar[s].pop_front());
      end
      default: begin
        if (exp_b[s].size() == 0 || buf_b[s][e] !== exp_b[s][0])
          fail($sformatf("stack %0d write response %0d differs", s, rd_pos[s][c]));
        if (exp_b[s].size() != 0) void'(exp_b[s].pop_front());
      end
    endcase
    rd_pos[s][c]++;
    cnt_read++;
  endfunction

  // commit pointers in the clock that just ended
  function automatic void check_commit(input int s);
    while (commit_q[s].size() != 0 && commit_q[s][0].due <= cycle) begin
      if (commit_q[s][0].due < cycle) fail($sformatf("stack %0d commit slipped", s));
      shown[s] = commit_q[s][0].ptr;
      if (!commit_q[s][0].late) on_time_launch[s].push_back(commit_q[s][0].launch);
      committed[s]++;
      void'(commit_q[s].pop_front());
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (rxb_commit[s][c] !== RXB_PTR_W'(shown[s][c]))
        fail($sformatf(
             "stack %0d channel %0d commit %0d, expected %0d",
             s,
             c,
             rxb_commit[s][c],
             RXB_PTR_W'(shown[s][c])
             ));
    end
  endfunction

  // the check stage of both stacks in one clock
  task automatic check_stage();
    bit have[STACKS];
    bit own[STACKS];
    bit unexpected[STACKS];
    bit dup[STACKS];
    bit force_drop[STACKS];
    bit accept[STACKS];
    bit nak[STACKS];
    bit drop_ev[STACKS];
    bit in_order[STACKS];
    bit lock_out[STACKS];
    bit on_time[STACKS];
    bit req[STACKS];
    bit lock_on;
    inflight_t r[STACKS];

    // i_lock_en is tied high, as in the bonded build
    lock_on = lat_det;
    for (int s = 0; s < STACKS; s++) begin
      logic [SEQ_W-1:0] ahead;
      have[s] = inflight[s].size() != 0 && inflight[s][0].arrival == cycle - 2;
      unexpected[s] = 1'b0;
      dup[s] = 1'b0;
      if (have[s]) begin
        r[s] = inflight[s][0];
        ahead = r[s].flit.hdr.seq - SEQ_W'(exp_count[s]);
        unexpected[s] = is_data_kind(r[s].flit.hdr.kind) && ahead != '0 &&
            ahead < SEQ_W'(DUP_FIRST);
        dup[s] = r[s].crc_ok && is_data_kind(r[s].flit.hdr.kind) && ahead >= SEQ_W'(DUP_FIRST);
      end
      own[s] = have[s] && (r[s].doomed || !r[s].crc_ok || unexpected[s]);
      in_order[s] = have[s] && r[s].crc_ok && !r[s].doomed && is_data_kind(r[s].flit.hdr.kind) &&
          r[s].flit.hdr.seq == SEQ_W'(exp_count[s]);
      lock_out[s] = lock_on && (own[s] || (behind[s] && !in_order[s]));
    end

    // a stack that dropped a flit holds the other one off until it accepts again
    for (int s = 0; s < STACKS; s++) begin
      req[s] = lock_out[STACKS-1-s];
      force_drop[s] = lock_on && req[s] && have[s] && r[s].crc_ok && r[s].unpacked &&
          r[s].flit.hdr.kind == KIND_DATA;
      accept[s] = have[s] && r[s].crc_ok && !r[s].doomed && is_data_kind(r[s].flit.hdr.kind) &&
          r[s].flit.hdr.seq == SEQ_W'(exp_count[s]) && !force_drop[s];
      nak[s] = have[s] && !r[s].doomed && (!r[s].crc_ok || force_drop[s] || unexpected[s]) && !nak_sent[s];
      drop_ev[s] = have[s] && r[s].unpacked && !accept[s];

      if (chk_valid[s] !== have[s]) fail($sformatf("stack %0d check valid %0b", s, chk_valid[s]));
      if (have[s] && (chk_crc_ok[s] !== r[s].crc_ok || chk_drop[s] !== r[s].doomed ||
                      chk_kind[s] !== r[s].flit.hdr.kind || chk_seq[s] !== r[s].flit.hdr.seq))
        fail($sformatf("stack %0d check output differs", s));
      if (exp_seq[s] !== SEQ_W'(exp_count[s]))
        fail($sformatf("stack %0d expects %0d", s, exp_seq[s]));
      if (lock_drop[s] !== lock_out[s])
        fail($sformatf("stack %0d lock drop %0b, expected %0b", s, lock_drop[s], lock_out[s]));
      if (chk_force[s] !== force_drop[s])
        fail($sformatf("stack %0d forced %0b, expected %0b", s, chk_force[s], force_drop[s]));
      if (chk_accept[s] !== in_order[s])
        fail($sformatf("stack %0d accept %0b, expected %0b", s, chk_accept[s], in_order[s]));
      if (nak_event[s] !== nak[s])
        fail($sformatf("stack %0d nak %0b, expected %0b", s, nak_event[s], nak[s]));
      if (chk_force[s] && lock_drop[s]) fail($sformatf("stack %0d forced and forcing", s));

      // cases seen
      if (force_drop[s]) begin
        if (shared) cnt_force_shared++;
        else cnt_force_split++;
        if (nak[s]) cnt_force_nak++;
        else cnt_force_quiet++;
        if (inflight[s].size() > 1) cnt_force_behind++;
        if (!own[STACKS-1-s] && last_own[STACKS-1-s] < cycle - (!shared ? 0 : x32[0] ? 2 : 1))
          cnt_force_later++;
      end
      if (lock_on && req[s] && have[s] && !force_drop[s]) begin
        if (r[s].crc_ok && r[s].unpacked && r[s].flit.hdr.kind == KIND_REPLAY) cnt_spared_replay++;
        else cnt_spared_other++;
      end
      if (lock_on && dup[s] && !own[s]) cnt_dup_quiet++;
      if (lock_on && own[s] && have[s] && r[s].doomed) cnt_lock_behind++;
      if (lock_on && own[s] && have[s] && r[s].crc_ok && unexpected[s]) cnt_lock_unexpected++;
      if (lock_on && own[s] && !shared && !have[STACKS-1-s]) cnt_lock_alone++;
      if (have[s] && !r[s].crc_ok) cnt_bad_crc++;
    end

    for (int s = 0; s < STACKS; s++) begin
      due_credit[s] = have[s] && r[s].crc_ok;
      due_ack[s] = have[s] && r[s].crc_ok;
      due_crc[s] = have[s] && !r[s].crc_ok;
      due_marker[s] = have[s] && r[s].crc_ok && r[s].flit.hdr.kind == KIND_MARKER;
      due_late[s] = 1'b0;
      on_time[s] = 1'b0;
      if (have[s]) void'(inflight[s].pop_front());
      if (accept[s]) begin
        commit_t entry;
        bit late;
        late = lat_det && (r[s].flit.hdr.kind == KIND_REPLAY || int'(offset) < int'(d_delay) + 3);
        if (!lat_det) entry.due = cycle + 1;
        else if (!late) entry.due = r[s].launch + int'(offset);
        else entry.due = cycle + 1 > last_due[s] + 1 ? cycle + 1 : last_due[s] + 1;
        if (entry.due <= last_due[s] || entry.due < cycle + 1)
          fail($sformatf("stack %0d commit out of order", s));
        last_due[s] = entry.due;
        for (int c = 0; c < NUM_CH; c++) com_ptr[s][c] += r[s].ent[c];
        begin
          stored_t sent;
          sent = store[s][exp_count[s]%SEQ_SPACE];
          for (int k = 0; k < r[s].ent[CH_AW]; k++) exp_aw[s].push_back(sent.aw[k]);
          for (int k = 0; k < r[s].ent[CH_AR]; k++) exp_ar[s].push_back(sent.ar[k]);
          for (int k = 0; k < r[s].ent[CH_B]; k++) exp_b[s].push_back(sent.b[k]);
        end
        entry.ptr = com_ptr[s];
        entry.launch = r[s].launch;
        entry.late = late;
        commit_q[s].push_back(entry);
        due_late[s] = late;
        on_time[s]  = !late;
        if (late) cnt_late++;
        exp_count[s]++;
        nak_sent[s] = 1'b0;
        cnt_accept++;
      end
      if (nak[s]) nak_sent[s] = 1'b1;
      if (drop_ev[s]) begin
        for (int k = 0; k < inflight[s].size(); k++) begin
          inflight[s][k].unpacked = 1'b0;
          inflight[s][k].doomed   = 1'b1;
        end
      end
      if (own[s]) last_own[s] = cycle;
      if (!rx_enable || !lock_on) behind[s] = 1'b0;
      else if (own[s] || force_drop[s]) behind[s] = 1'b1;
      else if (accept[s]) behind[s] = 1'b0;
      if (own[s] || force_drop[s]) replaying[s] = 1'b0;
      else if (accept[s] && r[s].flit.hdr.kind == KIND_REPLAY) replaying[s] = 1'b1;
    end

    // The merge would hold an on-time flit behind any flit of the other stack launched no
    // later and not yet accepted. That is allowed only once the other stack's replay has
    // begun to arrive, for the rest of that replay.
    for (int s = 0; s < STACKS; s++) begin
      int o;
      o = STACKS - 1 - s;
      if (lock_on && on_time[s] && exp_count[o] < next_seq[o] &&
          first_launch[o][exp_count[o]] <= r[s].launch) begin
        if (replaying[o]) cnt_tail_wait++;
        else
          fail($sformatf(
               "stack %0d took the flit launched at %0d on time, while stack %0d still misses %0d launched at %0d",
               s,
               r[s].launch,
               o,
               exp_count[o],
               first_launch[o][exp_count[o]]
               ));
      end
      if (lock_on && on_time[s]) cnt_on_time_checked++;
    end

    // arrivals in this clock, predicted from the state before this clock's accept
    for (int s = 0; s < STACKS; s++) begin
      if (rx_valid[s] && rx_enable) begin
        inflight_t a;
        wire_t w;
        int pred;
        w = chan_q[s].pop_front();
        if (w.arrive != cycle) fail($sformatf("stack %0d channel out of step", s));
        pred = exp_count[s];
        for (int k = 0; k < inflight[s].size(); k++) if (inflight[s][k].unpacked) pred++;
        a.flit = w.flit;
        a.crc_ok = w.crc_ok;
        a.unpacked = is_data_kind(w.flit.hdr.kind) && w.flit.hdr.seq == SEQ_W'(pred) && !drop_ev[s];
        a.doomed = drop_ev[s];
        a.arrival = cycle;
        a.launch = w.launch;
        a.ent = w.ent;
        if (w.flit.hdr.kind == KIND_REPLAY && first_replay_arrival[s] < 0)
          first_replay_arrival[s] = cycle;
        inflight[s].push_back(a);
      end else if (rx_valid[s]) begin
        void'(chan_q[s].pop_front());
      end
    end
  endtask

  // the clocked model; the stimulus of the next clock is driven at its end
  int unsigned drain_pct = 70;

  always @(posedge i_clk) begin
    int e_before[STACKS];
    cycle++;
    if (!i_rst_n) begin
      reset_model();
    end else begin
      for (int s = 0; s < STACKS; s++) begin
        e_before[s] = exp_count[s];
        take_writes(s);
        check_registered(s);
        check_commit(s);
      end
      count_merge_waits();
      check_merge_holds();
      check_stage();

      for (int s = 0; s < STACKS; s++) begin
        // the nak leaves in this stack's next reverse flit and names E
        if (rev_en[s] && hdr_nak[s]) begin
          if (hdr_ack[s] !== SEQ_W'(e_before[s] - 1))
            fail($sformatf("stack %0d nak ack %0d", s, hdr_ack[s]));
          nak_due[s].push_back(cycle + int'(nak_delay[s]));
          nak_ptr[s].push_back(e_before[s]);
        end

        // fabric side reads what is committed
        for (int c = 0; c < NUM_CH; c++) begin
          if (rd_pos[s][c] < shown[s][c] && $urandom_range(99) < drain_pct) read_entry(s, c);
        end
        for (int c = 0; c < NUM_CH; c++) rdptr_hist[s].push_back(rd_pos[s][c]);
        while (rdptr_hist[s].size() > int'(RDPTR_LAG * NUM_CH)) void'(rdptr_hist[s].pop_front());
        for (int c = 0; c < NUM_CH; c++) rxb_rdptr[s][c] <= RXB_PTR_W'(rdptr_hist[s][c]);
        for (int c = 0; c < NUM_CH; c++) freed_hist[s].push_back(rd_pos[s][c]);
        while (freed_hist[s].size() > int'(CREDIT_LAG * NUM_CH)) void'(freed_hist[s].pop_front());

        // acks, naks and the replay timer at the sender
        ack_hist[s].push_back(exp_count[s]);
        while (ack_hist[s].size() > int'(ACK_LAG)) void'(ack_hist[s].pop_front());
        if (ack_hist[s].size() == ACK_LAG && ack_hist[s][0] > acked[s]) begin
          acked[s] = ack_hist[s][0];
          last_progress[s] = cycle;
        end
        if (send_ptr[s] < acked[s]) send_ptr[s] = acked[s];
        while (nak_due[s].size() != 0 && nak_due[s][0] <= cycle) begin
          int go_back;
          go_back = nak_ptr[s].pop_front();
          void'(nak_due[s].pop_front());
          if (go_back < acked[s]) go_back = acked[s];
          if (go_back < next_seq[s]) begin
            send_ptr[s] = go_back;
            last_progress[s] = cycle;
          end
        end
        if (acked[s] < next_seq[s] && cycle - last_progress[s] > int'(TIMER_CYCLES)) begin
          send_ptr[s] = acked[s];
          last_progress[s] = cycle;
          cnt_timer[s]++;
        end
        if (dup_pct != 0 && $urandom_range(999) < dup_pct && acked[s] < send_ptr[s])
          send_ptr[s] = acked[s];

        if (!tx_off && slot_of(s, cycle + 1)) launch(s, cycle + 1);
        rx_valid[s] <= chan_q[s].size() != 0 && chan_q[s][0].arrive == cycle + 1;
        if (chan_q[s].size() != 0) rx_flit[s] <= chan_q[s][0].flit;
        rev_en[s] <= rev_slot(s, cycle + 1);
      end

      // a bad crc on stack 0's DATA flit whose lockstep partner on stack 1 is DATA too
      if (inject_pair && chan_q[1].size() != 0 && chan_q[1][$].launch == cycle + 1 &&
          chan_q[1][$].flit.hdr.kind == KIND_DATA) begin
        int lead;
        lead = shared ? (x32[0] ? 2 : 1) : 0;
        for (int k = 0; k < chan_q[0].size(); k++) begin
          if (inject_pair && chan_q[0][k].launch == cycle + 1 - lead &&
              chan_q[0][k].arrive > cycle + 1 && chan_q[0][k].flit.hdr.kind == KIND_DATA) begin
            chan_q[0][k].flit.slots[0][0] = ~chan_q[0][k].flit.slots[0][0];
            chan_q[0][k].crc_ok = 1'b0;
            inject_pair = 1'b0;
          end
        end
      end
    end
    mf_cnt <= MF_W'(cycle + 1);
  end

  initial begin
    int n;
    n = 0;
    while (n < int'(WATCHDOG_CYCLES)) begin
      @(posedge i_clk);
      n++;
    end
    $fatal(1, "watchdog expired");
  end

  // sequence
  function automatic bit quiet();
    for (int s = 0; s < STACKS; s++) begin
      if (exp_count[s] != next_seq[s] || send_ptr[s] != next_seq[s]) return 1'b0;
      for (int k = 0; k < chan_q[s].size(); k++) begin
        if (chan_q[s][k].flit.hdr.kind != KIND_IDLE) return 1'b0;
      end
      for (int k = 0; k < inflight[s].size(); k++) begin
        if (inflight[s][k].flit.hdr.kind != KIND_IDLE) return 1'b0;
      end
      for (int c = 0; c < NUM_CH; c++) if (rd_pos[s][c] != com_ptr[s][c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic settle(input string where);
    int waited;
    traffic = 1'b0;
    err_pct = '{0, 0};
    dup_pct = 0;
    drain_pct = 100;
    waited = 0;
    while (!quiet() && waited < int'(SETTLE_LIMIT)) begin
      @(negedge i_clk);
      waited++;
    end
    if (waited >= int'(SETTLE_LIMIT)) fail($sformatf("%s: traffic never settled", where));
    drain_pct = 70;
  endtask

  // a retrain onto a new placement: receivers off, markers measured, then traffic
  task automatic place(input bit share, input bit wide0_x32, input bit wide1_x32, input bit det);
    settle("before the placement change");
    @(negedge i_clk);
    rx_enable = 1'b0;
    tx_off = 1'b1;
    repeat (d_delay + 8) @(negedge i_clk);
    shared = share;
    x32 = '{wide0_x32, share ? wide0_x32 : wide1_x32};
    d_delay = $urandom_range(40, 12);
    rev_pattern = $urandom_range(2);
    nak_delay[0] = $urandom_range(30, 10);
    nak_delay[1] = nak_delay[0] + $urandom_range(2);
    lat_det = det;
    offset = OFFSET_W'(d_delay + 3 + $urandom_range(12));
    tx_off = 1'b0;
    repeat (d_delay + 8) @(negedge i_clk);
    rx_enable = 1'b1;
    repeat (4) @(negedge i_clk);
    marker_want = '{1'b1, 1'b1};
    while (marker_want[0] || marker_want[1]) @(negedge i_clk);
    repeat (d_delay + 8) @(negedge i_clk);
    $display("cycle %0d: %s x%0d/x%0d, D %0d, offset %0d, nak delays %0d and %0d, %0s", cycle,
             share ? "shared" : "split", x32[0] ? 32 : 64, x32[1] ? 32 : 64, d_delay, offset,
             nak_delay[0], nak_delay[1], det ? "deterministic" : "low latency");
  endtask

  task automatic run_traffic(input int cycles, input int unsigned err0, input int unsigned err1,
                             input int unsigned dups);
    traffic  = 1'b1;
    rate_pct = $urandom_range(100, 50);
    err_pct  = '{err0, err1};
    dup_pct  = dups;
    repeat (cycles) @(negedge i_clk);
    settle("after traffic");
  endtask

  // One error on stack 0 with both stacks busy and stack 1's nak a clock later, so that the
  // replays arrive a clock apart. Both stacks must catch up without the replay timer.
  task automatic replays_apart();
    int timer_before [STACKS];
    int replay_before[STACKS];
    int gap;
    nak_delay[1] = nak_delay[0] + 1;
    rev_pattern = 0;
    traffic = 1'b1;
    rate_pct = 100;
    repeat (300) @(negedge i_clk);
    timer_before = cnt_timer;
    replay_before = cnt_sent_replay;
    first_replay_arrival = '{-1, -1};
    inject_pair = 1'b1;
    while (inject_pair) @(negedge i_clk);
    repeat (6 * (d_delay + nak_delay[1] + 16)) @(negedge i_clk);
    traffic = 1'b0;
    settle("after the replays a clock apart");
    if (cnt_timer != timer_before) fail("the replay timer was needed after one error");
    if (first_replay_arrival[0] >= 0 && first_replay_arrival[1] >= 0) begin
      gap = first_replay_arrival[1] - first_replay_arrival[0];
      if (gap == 1 || gap == -1) cnt_gap_one++;
    end
    $display("cycle %0d: one error, first replays at %0d and %0d, %0d and %0d flits replayed",
             cycle, first_replay_arrival[0], first_replay_arrival[1],
             cnt_sent_replay[0] - replay_before[0], cnt_sent_replay[1] - replay_before[1]);
  endtask

  // A DATA flit of stack 0 and then its first replay are lost under light traffic, so stack 0
  // waits for the replay timer with mostly IDLE flits arriving. Stack 1 keeps sending and must
  // drop its DATA flits all that time, not only in the clocks of stack 0's own drops.
  task automatic replay_lost();
    int timer_before [STACKS];
    int later_before;
    int late_before;
    timer_before = cnt_timer;
    later_before = cnt_force_later;
    late_before = cnt_late;
    rev_pattern = 0;
    traffic = 1'b1;
    rate_pct = 25;
    repeat (200) @(negedge i_clk);
    lose_seq[0]   = next_seq[0];
    lose_count[0] = 2;
    while (lose_count[0] != 0) @(negedge i_clk);
    repeat (TIMER_CYCLES + 4 * (d_delay + nak_delay[0] + 16)) @(negedge i_clk);
    traffic = 1'b0;
    settle("after the lost replay");
    lose_seq[0] = -1;
    if (cnt_timer[0] == timer_before[0]) fail("stack 0 expected to recover by the replay timer");
    if (cnt_force_later == later_before)
      fail("stack 1 expected to drop in lockstep after the clock of stack 0's drop");
    $display("cycle %0d: lost replay, %0d timer replays, %0d forced after the drop clock, %0d late",
             cycle, cnt_timer[0] - timer_before[0], cnt_force_later - later_before,
             cnt_late - late_before);
  endtask

  initial begin
    int unsigned phase_cycles;
    if (!$value$plusargs("cycles=%d", phase_cycles)) phase_cycles = 3000;
    i_rst_n = 1'b0;
    rx_enable = 1'b0;
    lat_det = 1'b1;
    offset = OFFSET_W'(64);
    mf_cnt = '0;
    shared = 1'b0;
    x32 = '{1'b0, 1'b0};
    d_delay = 20;
    nak_delay = '{20, 20};
    rev_pattern = 0;
    err_pct = '{0, 0};
    dup_pct = 0;
    rate_pct = 80;
    traffic = 1'b0;
    tx_off = 1'b0;
    inject_pair = 1'b0;
    lose_seq = '{-1, -1};
    lose_count = '{0, 0};
    rx_valid = '0;
    rx_flit = '{default: '0};
    rev_en = '0;
    for (int s = 0; s < STACKS; s++) rxb_rdptr[s] = '0;
    ll_ctrl = '{link_reset: 1'b0, failed: 1'b0, active: 1'b1, resume: 1'b0};
    cnt_timer = '{0, 0};
    cnt_sent_replay = '{0, 0};
    first_replay_arrival = '{-1, -1};
    reset_model();
    repeat (6) @(negedge i_clk);
    i_rst_n = 1'b1;

    // each placement: errors on one stack, on both, with duplicates, and replays a clock apart
    place(1'b0, 1'b0, 1'b0, 1'b1);
    run_traffic(phase_cycles, 3, 0, 0);
    run_traffic(phase_cycles, 2, 2, 3);
    replays_apart();
    replay_lost();

    place(1'b0, 1'b0, 1'b1, 1'b1);
    run_traffic(phase_cycles, 0, 3, 0);
    run_traffic(phase_cycles, 2, 2, 3);

    place(1'b1, 1'b0, 1'b0, 1'b1);
    run_traffic(phase_cycles, 3, 0, 0);
    run_traffic(phase_cycles, 2, 2, 3);
    replays_apart();
    replay_lost();

    place(1'b1, 1'b1, 1'b1, 1'b1);
    run_traffic(phase_cycles, 0, 3, 0);
    run_traffic(phase_cycles, 2, 2, 3);

    place(1'b0, 1'b1, 1'b1, 1'b1);
    run_traffic(phase_cycles, 2, 2, 3);
    replays_apart();

    // low-latency mode replays each stack on its own
    place(1'b1, 1'b0, 1'b0, 1'b0);
    run_traffic(phase_cycles, 2, 2, 3);

    settle("at the end");
    if (cnt_force_split == 0 || cnt_force_shared == 0 || cnt_force_nak == 0 ||
        cnt_force_quiet == 0 || cnt_force_behind == 0 || cnt_spared_replay == 0 ||
        cnt_dup_quiet == 0 || cnt_lock_behind == 0 || cnt_lock_unexpected == 0 ||
        cnt_lock_alone == 0 || cnt_gap_one == 0 || cnt_late == 0 || cnt_force_later == 0)
      fail($sformatf(
           "a case did not occur: forced split %0d shared %0d with nak %0d quiet %0d behind %0d after the drop clock %0d, spared replay %0d, quiet duplicate %0d, lock from behind %0d unexpected %0d alone %0d, replays a clock apart %0d, late %0d",
           cnt_force_split,
           cnt_force_shared,
           cnt_force_nak,
           cnt_force_quiet,
           cnt_force_behind,
           cnt_force_later,
           cnt_spared_replay,
           cnt_dup_quiet,
           cnt_lock_behind,
           cnt_lock_unexpected,
           cnt_lock_alone,
           cnt_gap_one,
           cnt_late
           ));
    if (cnt_markers != 12) fail($sformatf("%0d markers measured, expected 12", cnt_markers));
    if (cnt_held_det == 0 || cnt_held_unequal == 0)
      fail($sformatf("merge holds did not occur: %0d in deterministic mode, %0d at unequal widths",
                     cnt_held_det, cnt_held_unequal));
    for (int s = 0; s < STACKS; s++) begin
      if (exp_aw[s].size() + exp_ar[s].size() + exp_b[s].size() != 0)
        fail($sformatf("stack %0d: messages never read", s));
    end
    $display(
        "tb_flit_rx_lock: merge holds %0d and %0d entries (stack 0 and 1), %0d of them in deterministic mode and %0d at unequal widths, counted by the unit in each of %0d stack clocks",
        cnt_held[0], cnt_held[1], cnt_held_det, cnt_held_unequal, cnt_held_checked);
    $display(
        "tb_flit_rx_lock: %0s, %0d cycles, %0d accepted (%0d late, %0d on time checked against the other stack, %0d of them during its replay and %0d held by the merge), %0d entries read, %0d bad crc, forced %0d split and %0d shared (%0d with a nak, %0d quiet, %0d with flits behind, %0d after the drop clock), %0d replays and %0d others spared, %0d quiet duplicates, %0d timer replays, %0d errors",
        errors == 0 ? "PASS" : "FAIL", cycle, cnt_accept, cnt_late, cnt_on_time_checked,
        cnt_tail_wait, cnt_merge_wait, cnt_read, cnt_bad_crc, cnt_force_split, cnt_force_shared,
        cnt_force_nak, cnt_force_quiet, cnt_force_behind, cnt_force_later, cnt_spared_replay,
        cnt_spared_other, cnt_dup_quiet, cnt_timer[0] + cnt_timer[1], errors);
    if (errors != 0) $fatal(1, "tb_flit_rx_lock failed");
    $finish;
  end

endmodule
