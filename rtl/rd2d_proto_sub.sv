module rd2d_proto_sub
  import rd2d_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_up,
    input  logic                 i_failed,
    input  logic                 i_active,
    input  logic                 i_s_axi_awvalid,
    output logic                 o_s_axi_awready,
    input  logic    [  ID_W-1:0] i_s_axi_awid,
    input  logic    [ LEN_W-1:0] i_s_axi_awlen,
    input  logic                 i_s_axi_wvalid,
    output logic                 o_s_axi_wready,
    input  logic    [DATA_W-1:0] i_s_axi_wdata,
    input  logic    [STRB_W-1:0] i_s_axi_wstrb,
    input  logic                 i_s_axi_wlast,
    output logic                 o_s_axi_bvalid,
    input  logic                 i_s_axi_bready,
    output logic    [  ID_W-1:0] o_s_axi_bid,
    output logic    [       1:0] o_s_axi_bresp,
    input  logic                 i_s_axi_arvalid,
    output logic                 o_s_axi_arready,
    input  logic    [  ID_W-1:0] i_s_axi_arid,
    input  logic    [ LEN_W-1:0] i_s_axi_arlen,
    output logic                 o_s_axi_rvalid,
    input  logic                 i_s_axi_rready,
    output logic    [  ID_W-1:0] o_s_axi_rid,
    output logic    [DATA_W-1:0] o_s_axi_rdata,
    output logic    [       1:0] o_s_axi_rresp,
    output logic                 o_s_axi_rlast,
    output logic                 o_aw_push,
    input  logic                 i_aw_ready,
    output logic                 o_w_push,
    output w_beat_t              o_w_beat,
    input  logic                 i_w_ready,
    output logic                 o_ar_push,
    input  logic                 i_ar_ready,
    input  logic                 i_b_valid,
    input  b_rsp_t               i_b_rsp,
    output logic                 o_b_pop,
    input  logic                 i_r_valid,
    input  r_beat_t              i_r_beat,
    output logic                 o_r_pop
);

  localparam int unsigned TAB_W = $clog2(MAX_OUTSTANDING);
  localparam int unsigned TAB_PTR_W = TAB_W + 1;
  localparam int unsigned IDS = 1 << ID_W;

  typedef logic [TAB_PTR_W-1:0] tab_ptr_t;

  // outstanding tables in issue order
  logic [MAX_OUTSTANDING-1:0][ID_W-1:0] wr_id_r;
  logic [MAX_OUTSTANDING-1:0][LEN_W-1:0] wr_len_r;
  logic [MAX_OUTSTANDING-1:0][ID_W-1:0] rd_id_r;
  logic [MAX_OUTSTANDING-1:0][LEN_W-1:0] rd_len_r;
  tab_ptr_t wr_head_r;
  tab_ptr_t wr_tail_r;
  tab_ptr_t wr_data_r;
  logic [LEN_W-1:0] wr_beat_r;
  tab_ptr_t rd_head_r;
  tab_ptr_t rd_tail_r;

  // per-id answers not yet retired and beats of the open read
  logic [IDS-1:0][TAB_PTR_W-1:0] b_pend_r;
  logic [IDS-1:0][TAB_PTR_W-1:0] r_pend_r;
  logic [IDS-1:0] b_owed_r;
  logic [IDS-1:0] r_owed_r;
  logic [IDS-1:0][LEN_W-1:0] r_beats_r;

  logic wr_drain_r;
  logic rd_drain_r;
  logic wr_busy;
  logic rd_busy;
  logic wr_empty_r;
  logic rd_empty_r;

  assign wr_busy = wr_head_r != wr_tail_r;
  assign rd_busy = rd_head_r != rd_tail_r;

  // write address
  logic wr_space;
  logic aw_normal;
  logic aw_failed;
  logic aw_take;

  // In FAILED a new write is taken only into an empty table, so writes from before
  // the loss that still owe W beats are answered first. The empty flag lags by a
  // clock because wr_busy sits on the per-id counter path and must take no more load.
  assign wr_space = tab_ptr_t'(wr_tail_r - wr_head_r) != tab_ptr_t'(MAX_OUTSTANDING);
  assign aw_normal = i_up && !wr_drain_r && i_aw_ready && wr_space;
  assign aw_failed = i_failed && wr_drain_r && wr_empty_r;
  assign o_s_axi_awready = aw_normal || aw_failed;
  assign o_aw_push = i_s_axi_awvalid && aw_normal;
  assign aw_take = i_s_axi_awvalid && o_s_axi_awready;

  // write data, only for accepted addresses
  logic w_owed;
  logic w_normal;
  logic w_take;
  logic w_beat_last;

  assign w_owed = wr_data_r != wr_tail_r;
  assign w_normal = i_up && !wr_drain_r && i_w_ready && w_owed;
  assign o_s_axi_wready = w_normal || (wr_drain_r && w_owed);
  assign o_w_push = i_s_axi_wvalid && w_normal;
  assign w_take = i_s_axi_wvalid && o_s_axi_wready;
  assign w_beat_last = wr_beat_r == wr_len_r[TAB_W'(wr_data_r)];
  assign o_w_beat = '{last: i_s_axi_wlast, strb: i_s_axi_wstrb, data: i_s_axi_wdata};

  // read address
  logic rd_space;
  logic ar_normal;
  logic ar_failed;
  logic ar_take;

  assign rd_space = tab_ptr_t'(rd_tail_r - rd_head_r) != tab_ptr_t'(MAX_OUTSTANDING);
  assign ar_normal = i_up && !rd_drain_r && i_ar_ready && rd_space;
  assign ar_failed = i_failed && rd_drain_r && rd_empty_r;
  assign o_s_axi_arready = ar_normal || ar_failed;
  assign o_ar_push = i_s_axi_arvalid && ar_normal;
  assign ar_take = i_s_axi_arvalid && o_s_axi_arready;

  // link responses, gated while draining
  logic b_hold_valid;
  b_rsp_t b_hold_rsp;
  logic b_hold_ready;
  logic r_hold_valid;
  r_beat_t r_hold_beat;
  logic r_hold_ready;

  rd2d_proto_hold #(
      .WIDTH($bits(b_rsp_t))
  ) u_b_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_b_valid && !wr_drain_r),
      .i_data (i_b_rsp),
      .o_pop  (o_b_pop),
      .o_valid(b_hold_valid),
      .o_data (b_hold_rsp),
      .i_ready(b_hold_ready)
  );

  rd2d_proto_hold #(
      .WIDTH($bits(r_beat_t))
  ) u_r_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_r_valid && !rd_drain_r),
      .i_data (i_r_beat),
      .o_pop  (o_r_pop),
      .o_valid(r_hold_valid),
      .o_data (r_hold_beat),
      .i_ready(r_hold_ready)
  );

  // write completion
  logic [ID_W-1:0] wr_head_id;
  logic [ID_W-1:0] wr_head_id_r;
  tab_ptr_t wr_head_next;
  logic wr_head_step;
  logic wr_head_answered;
  logic wr_retire_quiet;
  logic wr_err_valid_r;
  logic [ID_W-1:0] wr_err_id_r;
  logic wr_err_start;
  logic wr_err_done;
  logic b_link_done;

  assign wr_head_id = wr_head_id_r;
  assign wr_head_next = wr_head_r + 1'b1;
  assign wr_head_step = wr_retire_quiet || wr_err_done;
  assign wr_head_answered = b_owed_r[wr_head_id];
  assign wr_retire_quiet = wr_busy && wr_head_answered && !wr_err_valid_r;
  assign wr_err_start = wr_drain_r && wr_busy && !wr_head_answered && !wr_err_valid_r &&
      !b_hold_valid && (wr_head_r != wr_data_r);

  assign o_s_axi_bvalid = b_hold_valid || wr_err_valid_r;
  assign o_s_axi_bid = b_hold_valid ? b_hold_rsp.id : wr_err_id_r;
  assign o_s_axi_bresp = b_hold_valid ? b_hold_rsp.resp : RESP_SLVERR;
  assign b_hold_ready = i_s_axi_bready;
  assign b_link_done = b_hold_valid && i_s_axi_bready;
  assign wr_err_done = wr_err_valid_r && !b_hold_valid && i_s_axi_bready;

  // read completion
  logic [ID_W-1:0] rd_head_id;
  logic [ID_W-1:0] rd_head_id_r;
  tab_ptr_t rd_head_next;
  logic rd_head_step;
  logic [LEN_W-1:0] rd_head_len;
  logic rd_head_answered;
  logic rd_retire_quiet;
  logic rd_err_valid_r;
  logic [ID_W-1:0] rd_err_id_r;
  logic [LEN_W-1:0] rd_err_left_r;
  logic rd_err_start;
  logic rd_err_beat;
  logic rd_err_done;
  logic r_link_done;

  assign rd_head_id = rd_head_id_r;
  assign rd_head_next = rd_head_r + 1'b1;
  assign rd_head_step = rd_retire_quiet || rd_err_done;
  assign rd_head_len = rd_len_r[TAB_W'(rd_head_r)];
  assign rd_head_answered = r_owed_r[rd_head_id];
  assign rd_retire_quiet = rd_busy && rd_head_answered && !rd_err_valid_r;
  assign rd_err_start = rd_drain_r && rd_busy && !rd_head_answered && !rd_err_valid_r &&
      !r_hold_valid;

  assign o_s_axi_rvalid = r_hold_valid || rd_err_valid_r;
  assign o_s_axi_rid = r_hold_valid ? r_hold_beat.id : rd_err_id_r;
  assign o_s_axi_rdata = r_hold_valid ? r_hold_beat.data : '0;
  assign o_s_axi_rresp = r_hold_valid ? r_hold_beat.resp : RESP_SLVERR;
  assign o_s_axi_rlast = r_hold_valid ? r_hold_beat.last : (rd_err_left_r == '0);
  assign r_hold_ready = i_s_axi_rready;
  assign r_link_done = r_hold_valid && i_s_axi_rready;
  assign rd_err_beat = rd_err_valid_r && !r_hold_valid && i_s_axi_rready;
  assign rd_err_done = rd_err_beat && (rd_err_left_r == '0);

  // drain from a link loss until the table is empty and the link is active
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_drain_r <= 1'b0;
      rd_drain_r <= 1'b0;
      wr_empty_r <= 1'b1;
      rd_empty_r <= 1'b1;
    end else begin
      wr_empty_r <= !wr_busy && !aw_take;
      rd_empty_r <= !rd_busy && !ar_take;
      if (!i_up) begin
        wr_drain_r <= 1'b1;
      end else if (i_active && !wr_busy) begin
        wr_drain_r <= 1'b0;
      end
      if (!i_up) begin
        rd_drain_r <= 1'b1;
      end else if (i_active && !rd_busy) begin
        rd_drain_r <= 1'b0;
      end
    end
  end

  // write table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_head_r <= '0;
      wr_tail_r <= '0;
      wr_data_r <= '0;
      wr_beat_r <= '0;
      wr_err_valid_r <= 1'b0;
    end else begin
      if (aw_take) begin
        wr_tail_r <= wr_tail_r + 1'b1;
      end
      if (w_take) begin
        if (w_beat_last) begin
          wr_data_r <= wr_data_r + 1'b1;
          wr_beat_r <= '0;
        end else begin
          wr_beat_r <= wr_beat_r + 1'b1;
        end
      end
      if (wr_head_step) begin
        wr_head_r <= wr_head_next;
      end
      if (wr_err_start) begin
        wr_err_valid_r <= 1'b1;
      end else if (wr_err_done) begin
        wr_err_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      wr_id_r[TAB_W'(wr_tail_r)]  <= i_s_axi_awid;
      wr_len_r[TAB_W'(wr_tail_r)] <= i_s_axi_awlen;
    end
    if (wr_err_start) begin
      wr_err_id_r <= wr_head_id;
    end
  end

  // The head id is kept in a register, loaded from the entry behind the head as
  // it retires, or from the request when that entry is written in the same cycle.
  // This takes the table read off the per-id counter path. Both next ids are
  // formed ahead of the head step, which settles last, behind the per-id lookup.
  // The id is read only while the table is busy, so the request loads it on its
  // valid alone, which keeps the late ready of the send queue off this register.
  logic [ID_W-1:0] wr_id_if_step;
  logic [ID_W-1:0] wr_id_if_stay;

  assign wr_id_if_step = i_s_axi_awvalid && wr_tail_r == wr_head_next ? i_s_axi_awid
      : wr_id_r[TAB_W'(wr_head_next)];
  assign wr_id_if_stay = i_s_axi_awvalid && wr_tail_r == wr_head_r ? i_s_axi_awid : wr_head_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_head_id_r <= '0;
    end else begin
      wr_head_id_r <= wr_head_step ? wr_id_if_step : wr_id_if_stay;
    end
  end

  // read table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_head_r <= '0;
      rd_tail_r <= '0;
      rd_err_valid_r <= 1'b0;
      rd_err_left_r <= '0;
    end else begin
      if (ar_take) begin
        rd_tail_r <= rd_tail_r + 1'b1;
      end
      if (rd_head_step) begin
        rd_head_r <= rd_head_next;
      end
      if (rd_err_start) begin
        rd_err_valid_r <= 1'b1;
        rd_err_left_r  <= rd_head_len - r_beats_r[rd_head_id];
      end else if (rd_err_done) begin
        rd_err_valid_r <= 1'b0;
      end else if (rd_err_beat) begin
        rd_err_left_r <= rd_err_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      rd_id_r[TAB_W'(rd_tail_r)]  <= i_s_axi_arid;
      rd_len_r[TAB_W'(rd_tail_r)] <= i_s_axi_arlen;
    end
    if (rd_err_start) begin
      rd_err_id_r <= rd_head_id;
    end
  end

  // read head id, formed as on the write side
  logic [ID_W-1:0] rd_id_if_step;
  logic [ID_W-1:0] rd_id_if_stay;

  assign rd_id_if_step = i_s_axi_arvalid && rd_tail_r == rd_head_next ? i_s_axi_arid
      : rd_id_r[TAB_W'(rd_head_next)];
  assign rd_id_if_stay = i_s_axi_arvalid && rd_tail_r == rd_head_r ? i_s_axi_arid : rd_head_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_head_id_r <= '0;
    end else begin
      rd_head_id_r <= rd_head_step ? rd_id_if_step : rd_id_if_stay;
    end
  end

  // per-id counters, with a registered non-zero flag for the head test
  logic [IDS-1:0] b_up;
  logic [IDS-1:0] b_down;
  logic [IDS-1:0] r_up;
  logic [IDS-1:0] r_down;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      b_up[id]   = b_link_done && (b_hold_rsp.id == ID_W'(id));
      b_down[id] = wr_retire_quiet && (wr_head_id == ID_W'(id));
      r_up[id]   = r_link_done && r_hold_beat.last && (r_hold_beat.id == ID_W'(id));
      r_down[id] = rd_retire_quiet && (rd_head_id == ID_W'(id));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_pend_r  <= '0;
      r_pend_r  <= '0;
      b_owed_r  <= '0;
      r_owed_r  <= '0;
      r_beats_r <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        b_pend_r[id] <= b_pend_r[id] + tab_ptr_t'(b_up[id]) - tab_ptr_t'(b_down[id]);
        r_pend_r[id] <= r_pend_r[id] + tab_ptr_t'(r_up[id]) - tab_ptr_t'(r_down[id]);
        if (b_up[id] && !b_down[id]) begin
          b_owed_r[id] <= 1'b1;
        end else if (b_down[id] && !b_up[id]) begin
          b_owed_r[id] <= b_pend_r[id] != tab_ptr_t'(1);
        end
        if (r_up[id] && !r_down[id]) begin
          r_owed_r[id] <= 1'b1;
        end else if (r_down[id] && !r_up[id]) begin
          r_owed_r[id] <= r_pend_r[id] != tab_ptr_t'(1);
        end
        if (r_link_done && (r_hold_beat.id == ID_W'(id))) begin
          r_beats_r[id] <= r_hold_beat.last ? '0 : r_beats_r[id] + 1'b1;
        end else if (rd_err_done && (rd_err_id_r == ID_W'(id))) begin
          r_beats_r[id] <= '0;
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_bvalid && !i_s_axi_bready |=> o_s_axi_bvalid && $stable(
      o_s_axi_bid
  ) && $stable(
      o_s_axi_bresp
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_rvalid && !i_s_axi_rready |=> o_s_axi_rvalid && $stable(
      o_s_axi_rid
  ) && $stable(
      o_s_axi_rlast
  ) && $stable(
      o_s_axi_rresp
  ));
  a_wlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_take |-> i_s_axi_wlast == w_beat_last);
  a_wr_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tab_ptr_t'(wr_data_r - wr_head_r) <= tab_ptr_t'(wr_tail_r - wr_head_r));
  a_wr_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tab_ptr_t'(wr_tail_r - wr_head_r) <= tab_ptr_t'(MAX_OUTSTANDING));
  a_rd_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tab_ptr_t'(rd_tail_r - rd_head_r) <= tab_ptr_t'(MAX_OUTSTANDING));
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_link_done |-> wr_busy);
  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_link_done |-> rd_busy);
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_aw_push |-> i_aw_ready) and (o_w_push |-> i_w_ready) and (o_ar_push |-> i_ar_ready));
  a_empty_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_empty_r |-> !wr_busy) and (rd_empty_r |-> !rd_busy));
  a_wr_head_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_busy |-> wr_head_id_r == wr_id_r[TAB_W'(wr_head_r)]);
  a_rd_head_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_busy |-> rd_head_id_r == rd_id_r[TAB_W'(rd_head_r)]);
  logic [IDS-1:0] b_owed_check;
  logic [IDS-1:0] r_owed_check;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      b_owed_check[id] = b_pend_r[id] != '0;
      r_owed_check[id] = r_pend_r[id] != '0;
    end
  end

  a_owed_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_owed_r == b_owed_check && r_owed_r == r_owed_check);
  a_aw_after_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_take && wr_drain_r |-> i_failed && !wr_busy);
  a_ar_after_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_take && rd_drain_r |-> i_failed && !rd_busy);
`endif

endmodule
