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
  // The crypto build compares stamps for order rather than equality, because an entry can
  // reach the queue after its commit cycle. The extra bit keeps an entry up to 511 link
  // clocks overdue in order.
  localparam int unsigned STAMP_W = CRYPTO != 0 ? 10 : 9;
  localparam int unsigned HOLD_DEPTH = 32;
  localparam int unsigned HOLD_ADDR_W = $clog2(HOLD_DEPTH);
  localparam int unsigned STAGE = 2;
  localparam int unsigned CHECK_CYCLES = 3;
  localparam int unsigned DELAY_W = OFFSET_W + 2;

  typedef logic [NUM_CH-1:0][RXB_PTR_W-1:0] ptr_vec_t;

  typedef struct packed {
    logic               late;
    logic [STAMP_W-1:0] stamp;
    ptr_vec_t           end_wp;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  typedef struct packed {
    logic               late;
    logic [STAMP_W-1:0] stamp;
  } mark_t;

  logic crypt_path;

  assign crypt_path = CRYPTO != 0 && i_crypt_on;

  function automatic logic reached(logic [STAMP_W-1:0] stamp, logic [STAMP_W-1:0] now);
    logic [STAMP_W-1:0] ahead;
    ahead = now - stamp;
    return !ahead[STAMP_W-1];
  endfunction

  function automatic logic on_time(logic crypt, logic [STAMP_W-1:0] stamp, logic [STAMP_W-1:0] now);
    return crypt ? reached(stamp, now) : stamp == now;
  endfunction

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

  // accepted flits awaiting their writes
  logic  [STAMP_W-1:0] stamp;
  mark_t               hold_out;
  logic                hold_empty;
  logic                hold_full;

  // In the crypto path a flit is stamped at its accept and enters the queue once its
  // plaintext writes are done. Low-latency mode marks every flit late, so that it is
  // due as soon as it has checked.
  assign late  = i_replay || too_small_r || (crypt_path && !i_lat_det);
  assign stamp = now_r + STAMP_W'(delay_r);

  if (CRYPTO != 0) begin : g_hold
    logic                    hold_push;
    logic                    hold_pop;
    mark_t [ HOLD_DEPTH-1:0] hold_r;
    logic  [HOLD_ADDR_W-1:0] hold_wr_r;
    logic  [HOLD_ADDR_W-1:0] hold_rd_r;
    logic  [  HOLD_ADDR_W:0] hold_count_r;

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

    assign hold_push = crypt_path && i_accept;
    assign hold_pop  = crypt_path && i_written;

    always_ff @(posedge i_clk) begin
      if (hold_push) begin
        hold_r[hold_wr_r] <= '{late: late, stamp: stamp};
      end
    end

    assign hold_out   = hold_r[hold_rd_r];
    assign hold_empty = hold_count_r == '0;
    assign hold_full  = hold_count_r == (HOLD_ADDR_W + 1)'(HOLD_DEPTH);
  end else begin : g_no_hold
    assign hold_out   = '0;
    assign hold_empty = 1'b1;
    assign hold_full  = 1'b0;
  end

  // entry entering the release logic
  logic               enter;
  logic               enter_late;
  logic [STAMP_W-1:0] enter_stamp;
  logic               enter_due;
  logic               enter_due_next;

  assign enter = crypt_path ? i_written : i_accept;
  assign enter_late = crypt_path ? hold_out.late : late;
  assign enter_stamp = crypt_path ? hold_out.stamp : stamp;
  assign enter_due = enter_late || (crypt_path ? reached(enter_stamp, now_r) : delay_r == '0);
  assign enter_due_next = enter_late || (crypt_path ? reached(
      enter_stamp, next_time_r
  ) : delay_r == DELAY_W'(1));

  // The head of the crypto path is the next flit in sequence order, so it has checked
  // when the checked pointer has passed the count of released flits.
  logic [SEQ_W-1:0] release_seq_r;
  logic             checked;

  assign checked = !crypt_path || i_checked_seq != release_seq_r;

  // A flit due at once skips the queue when nothing is held, which keeps the accept
  // off the queue logic. Everything else enters the queue one cycle after its accept.
  assign direct = enter && checked && ((!crypt_path && !i_lat_det) || (enter_due && !pending));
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
      in_r.stamp  <= enter_stamp;
      in_r.end_wp <= i_end_wp;
      in_due_r    <= enter_due_next;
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
  assign head_free   = !head_valid_r || (head_due_r && checked);
  assign bypass      = !head_valid_r && in_valid_r && in_due_r && checked;
  assign pop         = head_free && cand_count != '0;
  assign advance     = pop && !bypass;
  assign release_now = (head_valid_r && head_due_r && checked) || bypass;

  // first candidate and its due flag for the next cycle
  entry_t first;
  logic   stage_due_next;
  logic   ram_due_next;
  logic   in_due_next;
  logic   first_due_next;
  logic   head_due_next;

  assign first = stage_count_r != '0 ? stage_r[0] : inflight_r ? ram_rdata : in_r;
  assign stage_due_next = stage_r[0].late || on_time(crypt_path, stage_r[0].stamp, next_time_r);
  assign ram_due_next = ram_rdata.late || on_time(crypt_path, ram_rdata.stamp, next_time_r);
  assign in_due_next = in_r.late || on_time(crypt_path, in_r.stamp, next_time_r);
  assign first_due_next = stage_count_r != '0 ? stage_due_next : inflight_r ? ram_due_next : in_due_next;
  assign head_due_next = head_r.late || on_time(crypt_path, head_r.stamp, next_time_r);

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      release_seq_r <= '0;
    end else if (crypt_path && (direct || release_now)) begin
      release_seq_r <= release_seq_r + 1'b1;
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
  logic crypt_late;

  assign released_late = direct ? enter_late || enter_stamp != now_r :
      head_valid_r ? head_r.late || head_r.stamp != now_r : in_r.late || in_r.stamp != now_r;
  assign crypt_late = (direct || release_now) && released_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_late_r <= 1'b0;
    end else begin
      ev_late_r <= i_lat_det && (crypt_path ? crypt_late : i_accept && late);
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
    head_valid_r |-> head_due_r == (head_r.late || on_time(
      crypt_path, head_r.stamp, now_r
  )));

  a_in_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_valid_r |-> in_due_r == (in_r.late || on_time(
      crypt_path, in_r.stamp, now_r
  )));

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

  // every written flit was stamped at its accept, and no more wait than the hold keeps
  a_hold_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    crypt_path && i_accept |-> !hold_full || i_written);

  a_hold_stamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    crypt_path && i_written |-> !hold_empty);

  // the written path is used only in the crypto build
  a_written_crypt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_written |-> crypt_path);
`endif

endmodule
