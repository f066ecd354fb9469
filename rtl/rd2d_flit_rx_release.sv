module rd2d_flit_rx_release
  import rd2d_pkg::*;
(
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

  typedef logic [NUM_CH-1:0][RXB_PTR_W-1:0] ptr_vec_t;

  typedef struct packed {
    logic               late;
    logic [STAMP_W-1:0] stamp;
    ptr_vec_t           end_wp;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // release time
  logic   [STAMP_W-1:0] now_r;
  logic   [DELAY_W-1:0] delay;
  logic                 too_small;
  logic                 push;
  entry_t               incoming;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // The entry is popped one cycle before its commit shows, and the check pipeline has
  // already taken two of the three cycles from arrival, hence the three.
  assign delay = DELAY_W'(i_offset) - DELAY_W'(i_latency) - DELAY_W'(CHECK_CYCLES);
  assign too_small = delay[DELAY_W-1];
  assign push = i_accept && i_lat_det;

  assign incoming.late = i_replay || too_small;
  assign incoming.stamp = now_r + STAMP_W'(delay);
  assign incoming.end_wp = i_end_wp;

  // queue state
  entry_t [STAGE-1:0] stage_r;
  logic [1:0] stage_count_r;
  logic inflight_r;
  logic [QUEUE_ADDR_W-1:0] wr_ptr_r;
  logic [QUEUE_ADDR_W-1:0] rd_ptr_r;
  logic [QUEUE_ADDR_W:0] ram_count_r;
  entry_t ram_rdata;

  // candidates in sequence order: stage, read data, then the new entry
  entry_t [STAGE+1:0] cand;
  logic [2:0] cand_count;
  logic incoming_listed;
  entry_t head;
  logic due;
  logic pop;
  logic ram_read;
  logic ram_write;
  logic [2:0] kept;

  always_comb begin
    cand = '0;
    cand_count = '0;
    for (int i = 0; i < STAGE; i++) begin
      if (2'(i) < stage_count_r) begin
        cand[cand_count[1:0]] = stage_r[i];
        cand_count = cand_count + 1'b1;
      end
    end
    if (inflight_r) begin
      cand[cand_count[1:0]] = ram_rdata;
      cand_count = cand_count + 1'b1;
    end
    incoming_listed = push && ram_count_r == '0;
    if (incoming_listed) begin
      cand[cand_count[1:0]] = incoming;
      cand_count = cand_count + 1'b1;
    end
  end

  assign head = cand[0];
  assign due = head.late || head.stamp == now_r;
  assign pop = cand_count != '0 && due;

  // The read is issued only when its data is sure to find room in the stage, whatever
  // the pop does, so no read is ever lost.
  assign ram_read = ram_count_r != '0 && ({1'b0, stage_count_r} + {2'b0, inflight_r}) <= 3'd1;
  assign kept = cand_count - {2'b0, pop};
  assign ram_write = push && (!incoming_listed || kept > 3'(STAGE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stage_count_r <= '0;
      inflight_r    <= 1'b0;
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      ram_count_r   <= '0;
    end else begin
      stage_count_r <= (kept > 3'(STAGE)) ? 2'(STAGE) : kept[1:0];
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

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < STAGE; i++) begin
      stage_r[i] <= pop ? cand[i+1] : cand[i];
    end
  end

  rd2d_ram_2c #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_wr_clk(i_clk),
      .i_we    (ram_write),
      .i_waddr (wr_ptr_r),
      .i_wdata (incoming),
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
    end else if (i_accept && !i_lat_det) begin
      commit_r <= i_end_wp;
    end else if (pop) begin
      commit_r <= head.end_wp;
    end
  end

  assign o_commit = commit_r;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_late_r <= 1'b0;
    end else begin
      ev_late_r <= push && incoming.late;
    end
  end

  assign o_offset_small = offset_small_r;
  assign o_ev_late = ev_late_r;

`ifndef SYNTHESIS
  logic [STAMP_W-1:0] overdue;
  assign overdue = now_r - head.stamp;

  // an on-time entry reaches the head no later than its release cycle
  a_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    cand_count != '0 && !head.late |-> overdue == '0 || overdue[STAMP_W-1]);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    ram_write |-> ram_count_r < (QUEUE_ADDR_W + 1)'(DEPTH));

  a_read_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    {1'b0, stage_count_r} + {2'b0, inflight_r} <= 3'(STAGE));

  // the mode changes only at a retrain, after the queue has drained
  a_one_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_accept && !i_lat_det |-> cand_count == '0 && ram_count_r == '0);
`endif

endmodule
