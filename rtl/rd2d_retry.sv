module rd2d_retry
  import rd2d_pkg::*;
#(
    parameter int unsigned DEPTH = REPLAY_DEPTH,
    parameter int unsigned SEQ_BITS = SEQ_W,
    parameter int unsigned CRYPTO = 0
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_flit_en,
    input  logic       [     15:0]            i_replay_timer,
    input  logic       [      3:0]            i_timer_retrain,
    /* verilator lint_off UNUSEDSIGNAL */
    // failed needs no action here because active is low in that state
    input  ll_ctrl_t                          i_ll_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              i_pack_valid,
    input  logic       [SLOTS-1:0][TAG_W-1:0] i_pack_tags,
    input  flit_body_t                        i_pack_slots,
    output logic                              o_pack_ready,
    output flit_kind_e                        o_body_kind,
    output logic       [SEQ_W-1:0]            o_body_seq,
    output logic       [SLOTS-1:0][TAG_W-1:0] o_body_tags,
    output flit_body_t                        o_body_slots,
    output logic       [SEQ_W-1:0]            o_hdr_ack,
    output logic                              o_hdr_nak,
    input  logic                              i_chk_valid,
    input  logic                              i_chk_crc_ok,
    input  flit_kind_e                        i_chk_kind,
    input  logic       [SEQ_W-1:0]            i_chk_seq,
    input  logic       [SEQ_W-1:0]            i_chk_ack,
    input  logic                              i_chk_nak,
    input  logic                              i_chk_drop,
    input  logic                              i_chk_force,
    output logic                              o_chk_accept,
    output logic       [SEQ_W-1:0]            o_exp_seq,
    output logic                              o_retrain_req,
    output logic                              o_empty,
    output logic                              o_ev_replay,
    output logic                              o_ev_timer,
    input  crypt_hdr_t                        i_pack_crypt,
    output crypt_hdr_t                        o_body_crypt
);

  localparam int unsigned BUF_ADDR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAGS_W = SLOTS * TAG_W;
  localparam int unsigned CRYPT_W = CRYPTO != 0 ? $bits(crypt_hdr_t) : 0;
  localparam int unsigned ENTRY_W = CRYPT_W + TAGS_W + BODY_W;
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned EXPIRY_W = 4;
  localparam logic [SEQ_BITS-1:0] SEQ_LAST = '1;
  localparam logic [SEQ_BITS-1:0] DUP_FIRST = SEQ_BITS'((2 ** SEQ_BITS) - DEPTH);

  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [CNT_W-1:0] count_t;

  // link state
  logic live;
  logic resume;
  logic link_reset;

  assign link_reset = i_ll_ctrl.link_reset;
  assign live = i_ll_ctrl.active && !link_reset;
  assign resume = i_ll_ctrl.resume && !link_reset;

  // ack stage
  logic ack_valid_r;
  logic ack_take_r;
  logic ack_take_nxt;
  seq_t ack_seq_r;
  logic ack_nak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_reset) begin
      ack_valid_r <= 1'b0;
      ack_take_r  <= 1'b0;
    end else begin
      ack_valid_r <= i_chk_valid && i_chk_crc_ok;
      ack_take_r  <= ack_take_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ack_seq_r <= i_chk_ack[SEQ_BITS-1:0];
    ack_nak_r <= i_chk_nak;
  end

  // send side state
  seq_t   next_seq_r;
  seq_t   next_seq_nxt;
  seq_t   acked_r;
  seq_t   acked_nxt;
  count_t count_r;
  count_t count_nxt;
  logic   replay_r;
  logic   replay_nxt;
  seq_t   replay_ptr_r;
  seq_t   replay_ptr_nxt;
  logic   pack_ready_r;
  logic   pack_ready_nxt;

  logic   pack_fire;
  logic   replay_read;
  seq_t   ack_step;
  logic   ack_take;
  logic   ack_progress;
  logic   nak_take;
  seq_t   ptr_adv[2];
  logic   overtaken[2];
  logic   expiry;
  logic   timer_due;
  logic   replay_start;

  assign pack_fire = i_flit_en && i_pack_valid && pack_ready_r;
  assign replay_read = i_flit_en && live && replay_r;

  // An ack is tested against the window as it enters the ack stage, on the
  // acked sequence and count that it will meet there, so the take is a register.
  assign ack_step = ack_seq_r - acked_r;
  assign ack_take = ack_take_r;
  assign ack_progress = ack_take && (ack_step != '0);
  assign nak_take = ack_take && ack_nak_r;

  // A replay pointer overtaken by the ack skips to the first unacked entry.
  // Both pointer steps are tested, so that the flit enable only picks one.
  always_comb begin
    for (int read = 0; read < 2; read++) begin
      ptr_adv[read]   = replay_ptr_r + seq_t'(read);
      overtaken[read] = ack_take && replay_r && (seq_t'(ptr_adv[read] - acked_r) <= ack_step);
    end
  end

  assign replay_start = resume || (live && (nak_take || expiry));

  always_comb begin
    next_seq_nxt = next_seq_r + seq_t'(pack_fire);
    acked_nxt = ack_take ? ack_seq_r : acked_r;
    count_nxt = count_r + count_t'(pack_fire) - (ack_take ? CNT_W'(ack_step) : '0);

    replay_ptr_nxt = ptr_adv[replay_read];
    if (replay_start || overtaken[replay_read]) begin
      replay_ptr_nxt = acked_nxt + 1'b1;
    end
  end

  // Replay, pack ready, the replay event and the next ack's window test are
  // worked out ahead for each value of the late terms (the ack take, the flit
  // step and the link state) and picked by them at the end, because the serial
  // form missed the clock from i_ll_ctrl and from the ack registers. The step
  // candidates assume a live link.
  seq_t   take_acked[2];
  count_t take_count[2];
  logic   take_start[2];
  logic   resume_replay[2][2];
  logic   start_event[2][2];
  logic   step_replay[2][2][2];
  logic   step_room[2][2];
  logic   next_in_window[2][2];
  logic   step_read;
  logic   step_fire;
  logic   ev_replay_nxt;

  assign take_acked[0] = acked_r;
  assign take_acked[1] = ack_seq_r;
  assign take_count[0] = count_r;
  assign take_count[1] = count_r - CNT_W'(ack_step);
  assign take_start[0] = timer_due;
  assign take_start[1] = ack_nak_r || timer_due;

  always_comb begin
    for (int take = 0; take < 2; take++) begin
      for (int fire = 0; fire < 2; fire++) begin
        seq_t next_seq;
        seq_t restart_ptr;
        next_seq = next_seq_r + seq_t'(fire);
        restart_ptr = take_acked[take] + 1'b1;
        resume_replay[take][fire] = restart_ptr != next_seq;
        start_event[take][fire] = take_start[take] && resume_replay[take][fire];
        step_room[take][fire] = (take_count[take] + count_t'(fire)) < count_t'(DEPTH);
        next_in_window[take][fire] = seq_t'(i_chk_ack[SEQ_BITS-1:0] - take_acked[take]) <=
            seq_t'(take_count[take] + count_t'(fire));

        for (int read = 0; read < 2; read++) begin
          seq_t ptr;
          logic jump;
          ptr = read != 0 ? replay_ptr_r + 1'b1 : replay_ptr_r;
          jump = take_start[take] || (take != 0 && replay_r && (seq_t'(ptr - acked_r) <= ack_step));
          step_replay[take][read][fire] = (replay_r || take_start[take]) &&
              ((jump ? restart_ptr : ptr) != next_seq);
        end
      end
    end
  end

  assign step_read = i_flit_en && replay_r;
  assign step_fire = i_flit_en && i_pack_valid && pack_ready_r;

  always_comb begin
    if (resume) begin
      replay_nxt = resume_replay[ack_take][step_fire];
      ev_replay_nxt = resume_replay[ack_take][step_fire];
    end else if (live) begin
      replay_nxt = step_replay[ack_take][step_read][step_fire];
      ev_replay_nxt = start_event[ack_take][step_fire];
    end else begin
      replay_nxt = 1'b0;
      ev_replay_nxt = 1'b0;
    end
    pack_ready_nxt = live && !replay_nxt && step_room[ack_take][step_fire];
    ack_take_nxt   = i_chk_valid && i_chk_crc_ok && next_in_window[ack_take][step_fire];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_reset) begin
      next_seq_r <= '0;
      acked_r <= SEQ_LAST;
      count_r <= '0;
      replay_r <= 1'b0;
      replay_ptr_r <= '0;
      pack_ready_r <= 1'b0;
    end else begin
      next_seq_r <= next_seq_nxt;
      acked_r <= acked_nxt;
      count_r <= count_nxt;
      replay_r <= replay_nxt;
      replay_ptr_r <= replay_ptr_nxt;
      pack_ready_r <= pack_ready_nxt;
    end
  end

  assign o_pack_ready = pack_ready_r;
  assign o_empty = count_r == '0;

  // replay timer, counting down
  logic [TIMER_W-1:0] timer_r;
  logic [EXPIRY_W-1:0] expiry_count_r;
  logic [EXPIRY_W-1:0] expiry_count_nxt;
  logic timer_run;
  logic timer_restart;
  logic retrain_req_r;

  assign timer_run = live && (count_r != '0) && (i_replay_timer != '0);
  assign timer_due = (count_r != '0) && (i_replay_timer != '0) && (timer_r <= TIMER_W'(1));
  assign expiry = live && timer_due;
  assign timer_restart = !timer_run || ack_progress || replay_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
    end else if (timer_restart) begin
      timer_r <= i_replay_timer;
    end else begin
      timer_r <= timer_r - 1'b1;
    end
  end

  always_comb begin
    expiry_count_nxt = expiry_count_r;
    if (resume || ack_progress) begin
      expiry_count_nxt = '0;
    end else if (expiry && (expiry_count_r != '1)) begin
      expiry_count_nxt = expiry_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_reset) begin
      expiry_count_r <= '0;
      retrain_req_r  <= 1'b0;
    end else begin
      expiry_count_r <= expiry_count_nxt;
      retrain_req_r  <= live && (i_timer_retrain != '0) && (expiry_count_nxt >= i_timer_retrain);
    end
  end

  assign o_retrain_req = retrain_req_r;

  // events
  logic ev_replay_r;
  logic ev_timer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_replay_r <= 1'b0;
      ev_timer_r  <= 1'b0;
    end else begin
      ev_replay_r <= ev_replay_nxt;
      ev_timer_r  <= expiry;
    end
  end

  assign o_ev_replay = ev_replay_r;
  assign o_ev_timer  = ev_timer_r;

  // replay buffer
  logic ram_en;
  logic [BUF_ADDR_W-1:0] ram_addr;
  logic [ENTRY_W-1:0] ram_wdata;
  logic [ENTRY_W-1:0] ram_rdata;

  assign ram_en = pack_fire || replay_read;
  assign ram_addr = replay_read ? replay_ptr_r[BUF_ADDR_W-1:0] : next_seq_r[BUF_ADDR_W-1:0];
  if (CRYPTO != 0) begin : g_crypt_entry
    assign ram_wdata = {i_pack_crypt, i_pack_tags, i_pack_slots};
  end else begin : g_entry
    /* verilator lint_off UNUSEDSIGNAL */
    crypt_hdr_t unused_crypt;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_crypt = i_pack_crypt;
    assign ram_wdata = {i_pack_tags, i_pack_slots};
  end

  rd2d_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (pack_fire),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // body stage
  flit_kind_e body_kind_r;
  seq_t body_seq_r;
  logic body_from_ram_r;
  logic [SLOTS-1:0][TAG_W-1:0] body_tags_r;
  flit_body_t body_slots_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_reset) begin
      body_kind_r <= KIND_IDLE;
      body_from_ram_r <= 1'b0;
    end else if (i_flit_en) begin
      body_from_ram_r <= replay_read;
      if (replay_read) begin
        body_kind_r <= KIND_REPLAY;
      end else if (pack_fire) begin
        body_kind_r <= KIND_DATA;
      end else begin
        body_kind_r <= KIND_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_flit_en) begin
      body_seq_r <= replay_read ? replay_ptr_r : next_seq_r;
      if (pack_fire) begin
        body_tags_r  <= i_pack_tags;
        body_slots_r <= i_pack_slots;
      end
    end
  end

  assign o_body_kind  = body_kind_r;
  assign o_body_seq   = SEQ_W'(body_seq_r);
  assign o_body_tags  = body_from_ram_r ? ram_rdata[TAGS_W+BODY_W-1-:TAGS_W] : body_tags_r;
  assign o_body_slots = body_from_ram_r ? ram_rdata[BODY_W-1:0] : body_slots_r;

  // crypt header bits, stored with the flit
  if (CRYPTO != 0) begin : g_body_crypt
    crypt_hdr_t body_crypt_r;

    always_ff @(posedge i_clk) begin
      if (i_flit_en && pack_fire) begin
        body_crypt_r <= i_pack_crypt;
      end
    end

    always_comb begin
      o_body_crypt = '0;
      if (body_kind_r == KIND_REPLAY) begin
        o_body_crypt = ram_rdata[ENTRY_W-1-:CRYPT_W];
      end else if (body_kind_r == KIND_DATA) begin
        o_body_crypt = body_crypt_r;
      end
    end
  end else begin : g_no_body_crypt
    assign o_body_crypt = '0;
  end

  // receive check
  seq_t exp_r;
  seq_t hdr_ack_r;
  logic nak_sent_r;
  logic nak_req_r;
  seq_t chk_ahead;
  logic chk_is_flit;
  logic chk_dup;
  logic in_order;
  logic accept;
  logic nak_cause;
  logic nak_event;

  assign chk_ahead = i_chk_seq[SEQ_BITS-1:0] - exp_r;
  assign chk_is_flit = (i_chk_kind == KIND_DATA) || (i_chk_kind == KIND_REPLAY);
  assign chk_dup = chk_ahead >= DUP_FIRST;

  // A forced drop is refused and answered like a bad crc, but its ack still counts. The
  // force is kept off the accept output, which returns to the receiver in the same clock,
  // because the receiver made the force and refuses the flit itself.
  assign in_order = i_chk_valid && i_chk_crc_ok && !i_chk_drop && chk_is_flit &&
      (chk_ahead == '0) && !link_reset;
  assign accept = in_order && !i_chk_force;
  assign nak_cause = i_chk_valid && !i_chk_drop &&
      (!i_chk_crc_ok || i_chk_force || (chk_is_flit && (chk_ahead != '0) && !chk_dup));
  assign nak_event = nak_cause && !nak_sent_r && !link_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_reset) begin
      exp_r <= '0;
      hdr_ack_r <= SEQ_LAST;
    end else if (accept) begin
      exp_r <= exp_r + 1'b1;
      hdr_ack_r <= exp_r;
    end
  end

  // one nak per loss, held until a flit carries it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_reset || resume) begin
      nak_sent_r <= 1'b0;
      nak_req_r  <= 1'b0;
    end else begin
      if (accept) begin
        nak_sent_r <= 1'b0;
      end else if (nak_event) begin
        nak_sent_r <= 1'b1;
      end
      nak_req_r <= nak_event || (nak_req_r && !i_flit_en);
    end
  end

  assign o_chk_accept = in_order;
  assign o_exp_seq = SEQ_W'(exp_r);
  assign o_hdr_ack = SEQ_W'(hdr_ack_r);
  assign o_hdr_nak = nak_req_r;

`ifndef SYNTHESIS
  if ((DEPTH & (DEPTH - 1)) != 0 || DEPTH < 2) begin : g_depth_check
    $error("rd2d_retry: DEPTH %0d must be a power of two", DEPTH);
  end
  if (2 * DEPTH > 2 ** SEQ_BITS || SEQ_BITS > SEQ_W) begin : g_seq_check
    $error("rd2d_retry: DEPTH %0d needs at most half of %0d sequence bits", DEPTH, SEQ_BITS);
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_window_depth :
  assert property (count_r <= count_t'(DEPTH));

  a_window_count :
  assert property (CNT_W'(seq_t'(next_seq_r - acked_r - 1'b1)) == count_r);

  a_pack_needs_ready :
  assert property (pack_fire |-> count_r < count_t'(DEPTH) && !replay_r);

  a_ready_only_live :
  assert property (pack_ready_r |-> $past(live));

  a_one_port :
  assert property (!(pack_fire && replay_read));

  a_replay_inside_window :
  assert property (replay_r |-> (seq_t'(replay_ptr_r - acked_r) >= seq_t'(1)) &&
      (CNT_W'(seq_t'(replay_ptr_r - acked_r)) <= count_r));

  a_free_after_ack :
  assert property (!$past(
      link_reset
  ) && acked_r != $past(
      acked_r
  ) |-> $past(
      i_chk_valid && i_chk_crc_ok, 2
  ) && acked_r == $past(
      i_chk_ack[SEQ_BITS-1:0], 2
  ));

  a_ack_inside_window :
  assert property (ack_valid_r && !link_reset |-> ack_take);

  a_window_ahead :
  assert property (ack_take == (ack_valid_r && (ack_step <= seq_t'(count_r))));

  a_replay_event :
  assert property (ev_replay_nxt == (replay_start && (seq_t'(acked_nxt + 1'b1) != next_seq_nxt)));

  a_nak_one_shot :
  assert property (nak_event |-> !nak_sent_r);

  a_nak_one_flit :
  assert property (o_hdr_nak && i_flit_en |=> !o_hdr_nak || $past(nak_event));

  a_accept_once :
  assert property (accept |-> !i_chk_drop && !i_chk_force && i_chk_crc_ok &&
      i_chk_seq[SEQ_BITS-1:0] == exp_r);
`endif

endmodule
