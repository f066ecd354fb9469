module rd2d_flit_rx_release
  import rd2d_pkg::*;
#(
    parameter int unsigned CRYPTO = 0
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_clear,
    input  logic                               i_rx_enable,
    input  logic                               i_lat_det,
    input  logic [OFFSET_W-1:0]                i_offset,
    input  logic [    MF_W-1:0]                i_latency,
    input  logic                               i_marker_seen,
    input  logic                               i_accept,
    input  logic                               i_replay,
    input  logic [  NUM_CH-1:0][RXB_PTR_W-1:0] i_end_wp,
    input  logic                               i_crypt_on,
    input  logic                               i_written,
    input  logic [   SEQ_W-1:0]                i_checked_seq,
    output logic [  NUM_CH-1:0][RXB_PTR_W-1:0] o_commit,
    output logic                               o_offset_small,
    output logic                               o_ev_late
);

  localparam int unsigned DEPTH = 256;
  localparam int unsigned QUEUE_ADDR_W = $clog2(DEPTH);
  localparam int unsigned STAMP_W = 9;
  localparam int unsigned STAGE = 2;
  localparam int unsigned CHECK_CYCLES = 3;
  localparam int unsigned DELAY_W = OFFSET_W + 2;
  localparam int unsigned HOLD_DEPTH = 32;
  localparam int unsigned HOLD_ADDR_W = $clog2(HOLD_DEPTH);
  localparam int unsigned TAP_W = OFFSET_W;
  localparam int unsigned HISTORY = 2 ** TAP_W;
  localparam int unsigned COUNT_W = SEQ_W + 2;

  typedef logic [NUM_CH-1:0][RXB_PTR_W-1:0] ptr_vec_t;

  typedef struct packed {
    logic               late;
    logic [STAMP_W-1:0] stamp;
    ptr_vec_t           end_wp;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // release time
  logic   [STAMP_W-1:0] now_r;
  logic   [STAMP_W-1:0] next_time_r;
  logic   [DELAY_W-1:0] delay;
  logic   [DELAY_W-1:0] delay_r;
  logic                 too_small;
  logic                 too_small_r;
  logic                 late;
  logic                 pending;
  logic                 direct;
  logic                 push;
  entry_t               in_r;
  logic                 in_valid_r;
  logic                 in_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r       <= '0;
      next_time_r <= STAMP_W'(1);
    end else begin
      now_r       <= next_time_r;
      next_time_r <= next_time_r + 1'b1;
    end
  end

  // The accept comes two cycles after arrival and the pop one cycle before the commit
  // shows, so a flit waits OFFSET - D - 3 cycles from its accept.
  assign delay     = DELAY_W'(i_offset) - DELAY_W'(i_latency) - DELAY_W'(CHECK_CYCLES);
  assign too_small = delay[DELAY_W-1];

  // offset and D change only between trainings, so their difference is taken a cycle early
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r     <= '0;
      too_small_r <= 1'b0;
    end else begin
      delay_r     <= delay;
      too_small_r <= too_small;
    end
  end

  // crypto path
  logic               crypt_path;
  logic               enter;
  logic               enter_late;
  logic               hold_late;
  logic [COUNT_W-1:0] release_count_r;
  logic               commit;
  logic               count_due;
  logic               count_fresh;
  logic               checked;

  assign crypt_path = CRYPTO != 0 && i_crypt_on;
  assign enter = crypt_path ? i_written : i_accept;

  // The head of the crypto path is the next flit in sequence order, so it has checked
  // once the checked pointer differs from the count of committed flits.
  assign checked = i_checked_seq != release_count_r[SEQ_W-1:0];

  // In the crypto path low-latency mode marks every flit late, so that it is due as soon
  // as it has checked. So does a delay below 3, which the crypto path can never meet.
  assign late = i_replay || too_small_r || (crypt_path && (!i_lat_det || delay_r < DELAY_W'(3)));
  assign enter_late = crypt_path ? hold_late : late;

  if (CRYPTO != 0) begin : g_crypt
    logic                   hold_push;
    logic                   hold_pop;
    logic [ HOLD_DEPTH-1:0] hold_r;
    logic [HOLD_ADDR_W-1:0] hold_wr_r;
    logic [HOLD_ADDR_W-1:0] hold_rd_r;
    logic [  HOLD_ADDR_W:0] hold_count_r;
    logic [    HISTORY-1:0] history_r;
    logic [      TAP_W-1:0] tap;
    logic [      TAP_W-1:0] tap_r;
    logic                   due_now_r;
    logic                   window_empty_r;
    logic [    COUNT_W-1:0] accept_count_r;
    logic [    COUNT_W-1:0] due_ahead_r;
    logic [    COUNT_W-1:0] due_ahead_nxt;
    logic                   count_due_r;
    logic                   count_fresh_r;

    // late flags of accepted flits awaiting their writes
    assign hold_push = crypt_path && i_accept;
    assign hold_pop  = crypt_path && i_written;
    assign hold_late = hold_r[hold_rd_r];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        hold_wr_r    <= '0;
        hold_rd_r    <= '0;
        hold_count_r <= '0;
      end else begin
        if (hold_push) begin
          hold_wr_r <= hold_wr_r + 1'b1;
        end
        if (hold_pop) begin
          hold_rd_r <= hold_rd_r + 1'b1;
        end
        hold_count_r <= hold_count_r + (HOLD_ADDR_W + 1)'(hold_push) - (HOLD_ADDR_W + 1)'(hold_pop);
      end
    end

    always_ff @(posedge i_clk) begin
      if (hold_push) begin
        hold_r[hold_wr_r] <= late;
      end
    end

    // A flit can wait for its check without bound, across a retrain at the worst, so its
    // commit cycle is not kept as a stamp. The accepts of the last 256 cycles are kept
    // instead, and a flit is due once its accept reaches its delay in the window. The tap
    // and the window bit are registered, which is why a delay below 3 counts as too small,
    // and an empty window means every accepted flit is due. The tap is taken only while
    // the window is empty, because a training loads new settings within a few clocks of
    // the last accept, and the flits held then keep the delay they were accepted with.
    assign tap = too_small_r || delay_r < DELAY_W'(3) ? '0 : TAP_W'(delay_r - DELAY_W'(3));

    // The commit of this cycle is applied last, through selects only, because it comes
    // from the checked pointer and the release decision.
    logic [COUNT_W-1:0] due_base;
    logic               base_over_0;
    logic               base_over_1;

    assign due_base = window_empty_r ? accept_count_r - release_count_r : due_ahead_r + COUNT_W'(due_now_r);
    assign base_over_0 = !due_base[COUNT_W-1] && due_base != '0;
    assign base_over_1 = !due_base[COUNT_W-1] && due_base[COUNT_W-2:1] != '0;
    assign due_ahead_nxt = commit ? due_base - 1'b1 : due_base;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        history_r      <= '0;
        window_empty_r <= 1'b1;
        tap_r          <= '0;
        due_now_r      <= 1'b0;
        accept_count_r <= '0;
        due_ahead_r    <= '0;
        count_due_r    <= 1'b0;
        count_fresh_r  <= 1'b0;
      end else begin
        history_r <= {history_r[HISTORY-2:0], hold_push};
        window_empty_r <= history_r[HISTORY-2:0] == '0 && !hold_push;
        tap_r <= window_empty_r ? tap : tap_r;
        due_now_r <= history_r[tap_r];
        accept_count_r <= accept_count_r + COUNT_W'(hold_push);
        due_ahead_r <= due_ahead_nxt;
        count_due_r <= commit ? base_over_1 : base_over_0;
        count_fresh_r  <= !window_empty_r && due_now_r &&
            (commit ? due_base == COUNT_W'(2) : due_base == COUNT_W'(1));
      end
    end

    // a flit is on time when it commits in the cycle in which it became due
    assign count_due   = count_due_r;
    assign count_fresh = count_fresh_r;
  end else begin : g_plain
    assign hold_late   = 1'b0;
    assign count_due   = 1'b0;
    assign count_fresh = 1'b0;
  end

  // A flit due at once skips the queue when nothing is held, which keeps the accept
  // off the queue logic. Everything else enters the queue one cycle after its accept.
  assign direct = crypt_path ? i_written && !pending && checked && (hold_late || count_due) :
      i_accept && (!i_lat_det || ((late || delay_r == '0) && !pending));
  assign push = enter && !direct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      in_r.late   <= enter_late;
      in_r.stamp  <= now_r + STAMP_W'(delay_r);
      in_r.end_wp <= i_end_wp;
      in_due_r    <= enter_late || delay_r == DELAY_W'(1);
    end
  end

  // queue state
  entry_t [       STAGE-1:0] stage_r;
  logic   [             1:0] stage_count_r;
  logic                      inflight_r;
  logic   [QUEUE_ADDR_W-1:0] wr_ptr_r;
  logic   [QUEUE_ADDR_W-1:0] rd_ptr_r;
  logic   [  QUEUE_ADDR_W:0] ram_count_r;
  entry_t                    ram_rdata;
  entry_t                    head_r;
  logic                      head_valid_r;
  logic                      head_due_r;

  assign pending = head_valid_r || stage_count_r != '0 || inflight_r || ram_count_r != '0 || in_valid_r;

  // Candidates in sequence order: stage, read data, then the newest entry. The newest
  // entry joins only if the stage has room without the pop, which keeps the pop off
  // the write pointer.
  entry_t [STAGE:0] cand;
  logic   [    1:0] cand_count;
  logic             in_listed;
  logic             head_ready;
  logic             in_ready;
  logic             head_free;
  logic             bypass;
  logic             advance;
  logic             pop;
  logic             release_now;
  logic             ram_read;
  logic             ram_write;
  logic   [    1:0] kept;

  always_comb begin
    cand = '0;
    cand_count = '0;
    for (int i = 0; i < STAGE; i++) begin
      if (2'(i) < stage_count_r) begin
        cand[cand_count] = stage_r[i];
        cand_count = cand_count + 1'b1;
      end
    end
    if (inflight_r) begin
      cand[cand_count] = ram_rdata;
      cand_count = cand_count + 1'b1;
    end
    in_listed = in_valid_r && ram_count_r == '0 && ({1'b0, stage_count_r} + {2'b0, inflight_r}) <= 3'd1;
    if (in_listed) begin
      cand[cand_count] = in_r;
      cand_count = cand_count + 1'b1;
    end
  end

  // The head holds the oldest entry and its due flag, both set a cycle ahead, so the
  // commit sees neither the candidate select nor a stamp compare. With the head empty
  // only the newest entry can be held, and it is released from its own register.
  // In the crypto path an entry is due by the count of due flits, and released only
  // once it has checked.
  assign head_ready  = crypt_path ? (head_r.late || count_due) && checked : head_due_r;
  assign in_ready    = crypt_path ? (in_r.late || count_due) && checked : in_due_r;
  assign head_free   = !head_valid_r || head_ready;
  assign bypass      = !head_valid_r && in_valid_r && in_ready;
  assign pop         = head_free && cand_count != '0;
  assign advance     = pop && !bypass;
  assign release_now = (head_valid_r && head_ready) || bypass;

  // first candidate and its due flag for the next cycle
  entry_t first;
  logic   stage_due_next;
  logic   ram_due_next;
  logic   in_due_next;
  logic   first_due_next;
  logic   head_due_next;

  assign first = stage_count_r != '0 ? stage_r[0] : inflight_r ? ram_rdata : in_r;
  assign stage_due_next = stage_r[0].late || stage_r[0].stamp == next_time_r;
  assign ram_due_next = ram_rdata.late || ram_rdata.stamp == next_time_r;
  assign in_due_next = in_r.late || in_r.stamp == next_time_r;
  assign first_due_next = stage_count_r != '0 ? stage_due_next : inflight_r ? ram_due_next : in_due_next;
  assign head_due_next = head_r.late || head_r.stamp == next_time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_valid_r <= 1'b0;
      head_due_r   <= 1'b0;
    end else if (advance) begin
      head_valid_r <= 1'b1;
      head_due_r   <= first_due_next;
    end else if (head_free) begin
      head_valid_r <= 1'b0;
      head_due_r   <= 1'b0;
    end else begin
      head_due_r <= head_due_next;
    end
  end

  // A free head loads the first candidate whether or not one is queued, and the valid
  // flag alone says whether it counts. This keeps the queue counts off the wide load.
  always_ff @(posedge i_clk) begin
    if (head_free) begin
      head_r <= first;
    end
  end

  // a read is issued only when its data will find room in the stage
  assign ram_read = ram_count_r != '0 && ({1'b0, stage_count_r} + {2'b0, inflight_r}) <= 3'd1;
  assign kept = cand_count - {1'b0, pop};
  assign ram_write = in_valid_r && !in_listed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stage_count_r <= '0;
      inflight_r    <= 1'b0;
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      ram_count_r   <= '0;
    end else begin
      stage_count_r <= kept;
      inflight_r    <= ram_read;
      if (ram_write) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + (QUEUE_ADDR_W + 1)'(ram_write) - (QUEUE_ADDR_W + 1)'(ram_read);
    end
  end

  // The stage loads cand[i + pop] through one select per source and slot, built from
  // the queue counts alone. The selects take head_free in place of pop, which differs
  // only with no candidate, when every select is off anyway.
  entry_t [STAGE-1:0] stage_nxt;

  always_comb begin
    int unsigned held;
    held = 0;
    for (int j = 0; j < STAGE; j++) begin
      if (2'(j) < stage_count_r) begin
        held++;
      end
    end
    for (int i = 0; i < STAGE; i++) begin
      int unsigned slot;
      slot = i + 32'(head_free);
      stage_nxt[i] = '0;
      for (int j = 0; j < STAGE; j++) begin
        if (2'(j) < stage_count_r && j == slot) begin
          stage_nxt[i] = stage_nxt[i] | stage_r[j];
        end
      end
      if (inflight_r && held == slot) begin
        stage_nxt[i] = stage_nxt[i] | ram_rdata;
      end
      if (in_listed && held + 32'(inflight_r) == slot) begin
        stage_nxt[i] = stage_nxt[i] | in_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r <= stage_nxt;
  end

  rd2d_ram_2c #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_wr_clk(i_clk),
      .i_we    (ram_write),
      .i_waddr (wr_ptr_r),
      .i_wdata (in_r),
      .i_rd_clk(i_clk),
      .i_re    (ram_read),
      .i_raddr (rd_ptr_r),
      .o_rdata (ram_rdata)
  );

  // commit
  logic [NUM_CH-1:0][RXB_PTR_W-1:0] commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      commit_r <= '0;
    end else if (direct) begin
      commit_r <= i_end_wp;
    end else if (release_now) begin
      commit_r <= head_valid_r ? head_r.end_wp : in_r.end_wp;
    end
  end

  assign o_commit = commit_r;

  // a link reset discards the flit that would commit in its first clock, uncounted
  assign commit   = crypt_path && !i_clear && (direct || release_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      release_count_r <= '0;
    end else if (commit) begin
      release_count_r <= release_count_r + 1'b1;
    end
  end

  // late flits and the offset check
  logic offset_small_r;
  logic ev_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_rx_enable) begin
      offset_small_r <= 1'b0;
    end else if (i_marker_seen) begin
      offset_small_r <= i_lat_det && too_small;
    end
  end

  // The crypto path counts a late flit when it commits, because only then is it known
  // whether its epoch had checked by its commit cycle.
  logic released_late;

  assign released_late = direct ? enter_late : head_valid_r ? head_r.late : in_r.late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_late_r <= 1'b0;
    end else if (crypt_path) begin
      ev_late_r <= i_lat_det && commit && (released_late || !count_fresh);
    end else begin
      ev_late_r <= i_accept && i_lat_det && late;
    end
  end

  assign o_offset_small = offset_small_r;
  assign o_ev_late = ev_late_r;

`ifndef SYNTHESIS
  logic               oldest_late;
  logic [STAMP_W-1:0] overdue;

  assign oldest_late = head_valid_r ? head_r.late : in_r.late;
  assign overdue = now_r - (head_valid_r ? head_r.stamp : in_r.stamp);

  // an on-time entry is released no later than its release cycle, unless it waits for its check
  a_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || crypt_path)
    (head_valid_r || in_valid_r) && !oldest_late |-> overdue == '0 || overdue[STAMP_W-1]);

  a_head_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    head_valid_r |-> head_due_r == (head_r.late || head_r.stamp == now_r));

  a_in_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_valid_r |-> in_due_r == (in_r.late || in_r.stamp == now_r));

  a_first_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) advance |-> first == cand[0]);

  a_stage_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    stage_nxt == (pop ? cand[STAGE:1] : cand[STAGE-1:0]));

  // with the head empty, the newest entry is the only one held
  a_head_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    !head_valid_r |-> stage_count_r == '0 && !inflight_r && ram_count_r == '0);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    ram_write |-> ram_count_r < (QUEUE_ADDR_W + 1)'(DEPTH));

  a_read_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    {1'b0, stage_count_r} + {2'b0, inflight_r} <= 3'(STAGE));

  // the mode changes only at a retrain, after the queue has drained
  a_one_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || crypt_path)
    i_accept && !i_lat_det |-> !pending);

  a_direct_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) direct |-> !release_now);

  if (CRYPTO != 0) begin : g_crypt_checks
    logic [COUNT_W-1:0] undue;
    logic [COUNT_W-1:0] held;

    assign undue = g_crypt.accept_count_r - release_count_r - g_crypt.due_ahead_r;
    assign held  = g_crypt.accept_count_r - release_count_r;

    a_hold_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      g_crypt.hold_push |-> g_crypt.hold_count_r != (HOLD_ADDR_W + 1)'(HOLD_DEPTH) || g_crypt.hold_pop);

    a_hold_stamped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      g_crypt.hold_pop |-> g_crypt.hold_count_r != '0);

    // OFFSET and D change only in a training, so every accept in the window has one delay
    a_delay_steady :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      crypt_path && i_accept && !late && !g_crypt.window_empty_r |-> g_crypt.tap == g_crypt.tap_r);

    // the checked pointer is told from the committed count by its low bits alone
    a_checked_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) held < COUNT_W'(2 ** SEQ_W));

    // no flit is due before it is accepted, and none commits before it is due
    a_due_accepted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !undue[COUNT_W-1]);

    a_commit_due :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      commit |-> released_late || count_due);
  end

  // the written path is used only in the crypto build
  a_written_crypt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_written |-> crypt_path);
`endif

endmodule
