module rd2d_proto_mgr
  import rd2d_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_up,
    input  logic                 i_aw_valid,
    input  ax_req_t              i_aw_req,
    output logic                 o_aw_pop,
    input  logic                 i_w_valid,
    input  w_beat_t              i_w_beat,
    output logic                 o_w_pop,
    input  logic                 i_ar_valid,
    input  ax_req_t              i_ar_req,
    output logic                 o_ar_pop,
    output logic                 o_b_push,
    output b_rsp_t               o_b_rsp,
    input  logic                 i_b_ready,
    output logic                 o_r_push,
    output r_beat_t              o_r_beat,
    input  logic                 i_r_ready,
    output logic                 o_m_axi_awvalid,
    input  logic                 i_m_axi_awready,
    output ax_req_t              o_m_axi_aw,
    output logic                 o_m_axi_wvalid,
    input  logic                 i_m_axi_wready,
    output logic    [DATA_W-1:0] o_m_axi_wdata,
    output logic    [STRB_W-1:0] o_m_axi_wstrb,
    output logic                 o_m_axi_wlast,
    input  logic                 i_m_axi_bvalid,
    output logic                 o_m_axi_bready,
    input  logic    [  ID_W-1:0] i_m_axi_bid,
    input  logic    [       1:0] i_m_axi_bresp,
    output logic                 o_m_axi_arvalid,
    input  logic                 i_m_axi_arready,
    output ax_req_t              o_m_axi_ar,
    input  logic                 i_m_axi_rvalid,
    output logic                 o_m_axi_rready,
    input  logic    [  ID_W-1:0] i_m_axi_rid,
    input  logic    [DATA_W-1:0] i_m_axi_rdata,
    input  logic    [       1:0] i_m_axi_rresp,
    input  logic                 i_m_axi_rlast
);

  // bursts whose address went out and whose data is not complete
  localparam int unsigned BURSTS = 16;
  localparam int unsigned BURST_W = $clog2(BURSTS);
  localparam int unsigned OUT_W = 8;

  logic [BURSTS-1:0][LEN_W-1:0] burst_len_r;
  logic [BURST_W:0] burst_head_r;
  logic [BURST_W:0] burst_tail_r;
  logic [BURST_W:0] burst_count;
  logic [LEN_W-1:0] burst_beat_r;
  logic burst_open;
  logic loss_r;
  logic old_due;
  logic [OUT_W-1:0] wr_out_r;
  logic [OUT_W-1:0] wr_stale_r;
  logic [OUT_W-1:0] rd_out_r;
  logic [OUT_W-1:0] rd_stale_r;

  assign burst_count = burst_tail_r - burst_head_r;
  assign burst_open = burst_count != '0;
  assign old_due = (wr_stale_r != '0) || (rd_stale_r != '0);

  // New AW and AR wait for every B and R owed to requests from before a link
  // loss, and for the old requests and bursts still at the port.
  logic aw_allow;
  logic ar_allow;
  logic aw_hold_valid;
  logic aw_done;
  logic ar_hold_valid;
  logic ar_done;

  assign aw_allow = i_up && !loss_r && !old_due && (32'(burst_count) < BURSTS - 1) &&
      (wr_out_r != '1);
  assign ar_allow = i_up && !loss_r && !old_due && (rd_out_r != '1);

  rd2d_proto_hold #(
      .WIDTH(AX_REQ_W)
  ) u_aw_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_aw_valid && aw_allow),
      .i_data (i_aw_req),
      .o_pop  (o_aw_pop),
      .o_valid(aw_hold_valid),
      .o_data (o_m_axi_aw),
      .i_ready(i_m_axi_awready)
  );

  assign o_m_axi_awvalid = aw_hold_valid;
  assign aw_done = aw_hold_valid && i_m_axi_awready;

  // write data inside open bursts only. After a link loss every open burst is closed
  // with zero-strobe beats.
  logic w_hold_valid;
  w_beat_t w_hold_beat;
  logic w_fill;
  logic w_done;
  logic w_last;

  rd2d_proto_hold #(
      .WIDTH($bits(w_beat_t))
  ) u_w_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_w_valid && burst_open && !loss_r),
      .i_data (i_w_beat),
      .o_pop  (o_w_pop),
      .o_valid(w_hold_valid),
      .o_data (w_hold_beat),
      .i_ready(i_m_axi_wready)
  );

  assign w_fill = loss_r && burst_open && !w_hold_valid;
  assign w_last = burst_beat_r == burst_len_r[BURST_W'(burst_head_r)];
  assign o_m_axi_wvalid = w_hold_valid || w_fill;
  assign o_m_axi_wdata = w_hold_valid ? w_hold_beat.data : '0;
  assign o_m_axi_wstrb = w_hold_valid ? w_hold_beat.strb : '0;
  assign o_m_axi_wlast = w_last;
  assign w_done = o_m_axi_wvalid && i_m_axi_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_head_r <= '0;
      burst_tail_r <= '0;
      burst_beat_r <= '0;
      loss_r <= 1'b0;
    end else begin
      if (aw_done) begin
        burst_tail_r <= burst_tail_r + 1'b1;
      end
      if (w_done) begin
        if (w_last) begin
          burst_head_r <= burst_head_r + 1'b1;
          burst_beat_r <= '0;
        end else begin
          burst_beat_r <= burst_beat_r + 1'b1;
        end
      end
      if (!i_up) begin
        loss_r <= 1'b1;
      end else if (!burst_open && !aw_hold_valid && !ar_hold_valid) begin
        loss_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_done) begin
      burst_len_r[BURST_W'(burst_tail_r)] <= o_m_axi_aw.len;
    end
  end

  // Responses to requests from before a link loss are dropped. A request that was
  // still being presented at the loss counts as old when its handshake comes late.
  logic b_drop;
  logic b_done;
  logic [OUT_W-1:0] wr_out_kept;
  logic [OUT_W-1:0] wr_out_less;
  logic [OUT_W-1:0] wr_out_nxt;

  assign b_drop = wr_stale_r != '0;
  assign o_m_axi_bready = b_drop || i_b_ready;
  assign o_b_push = i_m_axi_bvalid && !b_drop && i_b_ready;
  assign o_b_rsp = '{id: i_m_axi_bid, resp: i_m_axi_bresp};
  assign b_done = i_m_axi_bvalid && o_m_axi_bready;

  // The send queue's ready reaches b_done late, so both counts are formed ahead and
  // b_done only selects. A dropped response is counted from the valid alone.
  assign wr_out_kept = wr_out_r + OUT_W'(aw_done);
  assign wr_out_less = wr_out_r - OUT_W'(!aw_done);
  assign wr_out_nxt = b_done ? wr_out_less : wr_out_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_out_r   <= '0;
      wr_stale_r <= '0;
    end else begin
      wr_out_r <= wr_out_nxt;
      if (!i_up) begin
        wr_stale_r <= wr_out_nxt;
      end else begin
        wr_stale_r <= wr_stale_r + OUT_W'(aw_done && loss_r) - OUT_W'(i_m_axi_bvalid && b_drop);
      end
    end
  end

  // read address
  rd2d_proto_hold #(
      .WIDTH(AX_REQ_W)
  ) u_ar_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ar_valid && ar_allow),
      .i_data (i_ar_req),
      .o_pop  (o_ar_pop),
      .o_valid(ar_hold_valid),
      .o_data (o_m_axi_ar),
      .i_ready(i_m_axi_arready)
  );

  assign o_m_axi_arvalid = ar_hold_valid;
  assign ar_done = ar_hold_valid && i_m_axi_arready;

  // read data
  logic r_drop;
  logic r_end;
  logic r_done;
  logic [OUT_W-1:0] rd_out_kept;
  logic [OUT_W-1:0] rd_out_less;
  logic [OUT_W-1:0] rd_out_nxt;

  assign r_drop = rd_stale_r != '0;
  assign o_m_axi_rready = r_drop || i_r_ready;
  assign o_r_push = i_m_axi_rvalid && !r_drop && i_r_ready;
  assign o_r_beat = '{
          last: i_m_axi_rlast,
          resp: i_m_axi_rresp,
          id: i_m_axi_rid,
          data: i_m_axi_rdata
      };
  assign r_end = i_m_axi_rvalid && i_m_axi_rlast;
  assign r_done = r_end && o_m_axi_rready;
  assign rd_out_kept = rd_out_r + OUT_W'(ar_done);
  assign rd_out_less = rd_out_r - OUT_W'(!ar_done);
  assign rd_out_nxt = r_done ? rd_out_less : rd_out_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r   <= '0;
      rd_stale_r <= '0;
    end else begin
      rd_out_r <= rd_out_nxt;
      if (!i_up) begin
        rd_stale_r <= rd_out_nxt;
      end else begin
        rd_stale_r <= rd_stale_r + OUT_W'(ar_done && loss_r) - OUT_W'(r_end && r_drop);
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      o_m_axi_aw
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
      o_m_axi_wlast
  ) && $stable(
      o_m_axi_wstrb
  ));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid && $stable(
      o_m_axi_ar
  ));
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_axi_wvalid |-> burst_open);
  a_burst_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(burst_count) <= BURSTS);
  a_b_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> wr_out_r != '0);
  a_r_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_done |-> rd_out_r != '0);
  a_tunnel_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_done && w_hold_valid |-> w_hold_beat.last == w_last);
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_b_push |-> i_b_ready) and (o_r_push |-> i_r_ready));
  a_stale_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_stale_r <= wr_out_r) && (rd_stale_r <= rd_out_r));
`endif

endmodule
