`timescale 1ns / 1ps
module tb_proto;
  import rd2d_pkg::*;

  // transaction record shared by both ends of the loopback
  class txn_t;
    int unsigned serial;
    bit write;
    logic [ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    int unsigned len;
    bit reset_flag;
    int unsigned delivered;
    bit got_err;
    int unsigned mgr_beats;
    bit mgr_fill;
    bit w_done;
    bit sub_old;
    bit mgr_old;
  endclass

  typedef struct {
    int unsigned pkt;
    int unsigned idx;
    bit last;
    logic [TDEST_W-1:0] dest;
    logic [TUSER_W-1:0] user;
    bit maybe_lost;
  } sbeat_t;

  localparam int unsigned IDS_USED = 4;

`ifdef RD2D_PROTO_STACKS2
  localparam int unsigned STACKS = 2;
`else
  localparam int unsigned STACKS = 1;
`endif

`ifdef RD2D_PROTO_CRYPTO
  localparam int unsigned CRYPTO = 1;
`else
  localparam int unsigned CRYPTO = 0;
`endif

  // clocks and resets
  realtime fab_period = 1.875ns;
  realtime link_period = 2.0ns;
  logic fab_clk = 1'b0;
  logic link_clk = 1'b0;
  logic fab_rst_n = 1'b0;
  logic link_rst_n = 1'b0;
  ll_ctrl_t ll_ctrl;
  crypt_match_t crypt_match = CRYPT_MATCH_DEFAULT;

  always #(fab_period / 2) fab_clk = !fab_clk;
  always #(link_period / 2) link_clk = !link_clk;

  // dut ports
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_wlast, s_bvalid, s_bready;
  logic s_arvalid, s_arready, s_rvalid, s_rready, s_rlast;
  logic [ID_W-1:0] s_awid, s_arid, s_bid, s_rid;
  logic [ADDR_W-1:0] s_awaddr, s_araddr;
  logic [LEN_W-1:0] s_awlen, s_arlen;
  logic [DATA_W-1:0] s_wdata, s_rdata;
  logic [STRB_W-1:0] s_wstrb;
  logic [1:0] s_bresp, s_rresp;
  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  logic [ID_W-1:0] m_awid, m_arid, m_bid, m_rid;
  logic [ADDR_W-1:0] m_awaddr, m_araddr;
  logic [LEN_W-1:0] m_awlen, m_arlen;
  logic [DATA_W-1:0] m_wdata, m_rdata;
  logic [STRB_W-1:0] m_wstrb;
  logic [1:0] m_bresp, m_rresp;
  logic ti_valid, ti_ready, ti_last, to_valid, to_ready, to_last;
  logic [DATA_W-1:0] ti_data, to_data;
  logic [TDEST_W-1:0] ti_dest, to_dest;
  logic [TUSER_W-1:0] ti_user, to_user;
  logic [STACKS-1:0][MSG_PER_FLIT-1:0]
      txq_aw_valid, txq_w_valid, txq_b_valid, txq_ar_valid, txq_r_valid, txq_s_valid;
  ax_req_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_aw, txq_ar;
  w_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_w;
  b_rsp_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_b;
  r_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_r;
  s_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_s;
  logic [NUM_CH-1:0][STACKS-1:0][1:0] txq_pop;
  logic [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_aw_we, rxb_w_we, rxb_ar_we, rxb_r_we, rxb_s_we;
  logic [STACKS-1:0][B_PER_SLOT-1:0] rxb_b_we;
  logic [STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0]
      rxb_aw_addr, rxb_w_addr, rxb_ar_addr, rxb_r_addr, rxb_s_addr;
  logic [STACKS-1:0][B_PER_SLOT-1:0][RXB_PTR_W-2:0] rxb_b_addr;
  ax_req_t [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_aw_data, rxb_ar_data;
  w_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_w_data;
  b_rsp_t [STACKS-1:0][B_PER_SLOT-1:0] rxb_b_data;
  r_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_r_data;
  s_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_s_data;
  logic [STACKS-1:0][NUM_CH-1:0][RXB_PTR_W-1:0] rxb_commit;
  logic [STACKS-1:0][NUM_CH-1:0][RXB_PTR_W-1:0] rxb_rdptr;
  logic [31:0] cnt_stream_drop;
  logic fab_down;

  logic [STACKS-1:0][HELD_W-1:0] ev_held;

  rd2d_proto #(
      .STACKS(STACKS),
      .CRYPTO(CRYPTO)
  ) u_dut (
      .i_fab_clk        (fab_clk),
      .i_fab_rst_n      (fab_rst_n),
      .i_link_clk       (link_clk),
      .i_link_rst_n     (link_rst_n),
      .i_ll_ctrl        (ll_ctrl),
      .i_crypt_match    (crypt_match),
      .i_s_axi_awvalid  (s_awvalid),
      .o_s_axi_awready  (s_awready),
      .i_s_axi_awid     (s_awid),
      .i_s_axi_awaddr   (s_awaddr),
      .i_s_axi_awlen    (s_awlen),
      .i_s_axi_awsize   (3'd7),
      .i_s_axi_awburst  (2'd1),
      .i_s_axi_awlock   (1'b0),
      .i_s_axi_awcache  (4'd3),
      .i_s_axi_awprot   (3'd2),
      .i_s_axi_awqos    (4'd5),
      .i_s_axi_awregion (4'd1),
      .i_s_axi_wvalid   (s_wvalid),
      .o_s_axi_wready   (s_wready),
      .i_s_axi_wdata    (s_wdata),
      .i_s_axi_wstrb    (s_wstrb),
      .i_s_axi_wlast    (s_wlast),
      .o_s_axi_bvalid   (s_bvalid),
      .i_s_axi_bready   (s_bready),
      .o_s_axi_bid      (s_bid),
      .o_s_axi_bresp    (s_bresp),
      .i_s_axi_arvalid  (s_arvalid),
      .o_s_axi_arready  (s_arready),
      .i_s_axi_arid     (s_arid),
      .i_s_axi_araddr   (s_araddr),
      .i_s_axi_arlen    (s_arlen),
      .i_s_axi_arsize   (3'd7),
      .i_s_axi_arburst  (2'd1),
      .i_s_axi_arlock   (1'b0),
      .i_s_axi_arcache  (4'd3),
      .i_s_axi_arprot   (3'd2),
      .i_s_axi_arqos    (4'd6),
      .i_s_axi_arregion (4'd2),
      .o_s_axi_rvalid   (s_rvalid),
      .i_s_axi_rready   (s_rready),
      .o_s_axi_rid      (s_rid),
      .o_s_axi_rdata    (s_rdata),
      .o_s_axi_rresp    (s_rresp),
      .o_s_axi_rlast    (s_rlast),
      .o_m_axi_awvalid  (m_awvalid),
      .i_m_axi_awready  (m_awready),
      .o_m_axi_awid     (m_awid),
      .o_m_axi_awaddr   (m_awaddr),
      .o_m_axi_awlen    (m_awlen),
      .o_m_axi_awsize   (),
      .o_m_axi_awburst  (),
      .o_m_axi_awlock   (),
      .o_m_axi_awcache  (),
      .o_m_axi_awprot   (),
      .o_m_axi_awqos    (),
      .o_m_axi_awregion (),
      .o_m_axi_wvalid   (m_wvalid),
      .i_m_axi_wready   (m_wready),
      .o_m_axi_wdata    (m_wdata),
      .o_m_axi_wstrb    (m_wstrb),
      .o_m_axi_wlast    (m_wlast),
      .i_m_axi_bvalid   (m_bvalid),
      .o_m_axi_bready   (m_bready),
      .i_m_axi_bid      (m_bid),
      .i_m_axi_bresp    (m_bresp),
      .o_m_axi_arvalid  (m_arvalid),
      .i_m_axi_arready  (m_arready),
      .o_m_axi_arid     (m_arid),
      .o_m_axi_araddr   (m_araddr),
      .o_m_axi_arlen    (m_arlen),
      .o_m_axi_arsize   (),
      .o_m_axi_arburst  (),
      .o_m_axi_arlock   (),
      .o_m_axi_arcache  (),
      .o_m_axi_arprot   (),
      .o_m_axi_arqos    (),
      .o_m_axi_arregion (),
      .i_m_axi_rvalid   (m_rvalid),
      .o_m_axi_rready   (m_rready),
      .i_m_axi_rid      (m_rid),
      .i_m_axi_rdata    (m_rdata),
      .i_m_axi_rresp    (m_rresp),
      .i_m_axi_rlast    (m_rlast),
      .i_s_axis_tvalid  (ti_valid),
      .o_s_axis_tready  (ti_ready),
      .i_s_axis_tdata   (ti_data),
      .i_s_axis_tlast   (ti_last),
      .i_s_axis_tdest   (ti_dest),
      .i_s_axis_tuser   (ti_user),
      .o_m_axis_tvalid  (to_valid),
      .i_m_axis_tready  (to_ready),
      .o_m_axis_tdata   (to_data),
      .o_m_axis_tlast   (to_last),
      .o_m_axis_tdest   (to_dest),
      .o_m_axis_tuser   (to_user),
      .o_txq_aw_valid   (txq_aw_valid),
      .o_txq_aw         (txq_aw),
      .i_txq_aw_pop     (txq_pop[CH_AW]),
      .o_txq_w_valid    (txq_w_valid),
      .o_txq_w          (txq_w),
      .i_txq_w_pop      (txq_pop[CH_W]),
      .o_txq_b_valid    (txq_b_valid),
      .o_txq_b          (txq_b),
      .i_txq_b_pop      (txq_pop[CH_B]),
      .o_txq_ar_valid   (txq_ar_valid),
      .o_txq_ar         (txq_ar),
      .i_txq_ar_pop     (txq_pop[CH_AR]),
      .o_txq_r_valid    (txq_r_valid),
      .o_txq_r          (txq_r),
      .i_txq_r_pop      (txq_pop[CH_R]),
      .o_txq_s_valid    (txq_s_valid),
      .o_txq_s          (txq_s),
      .i_txq_s_pop      (txq_pop[CH_S]),
      .i_rxb_aw_we      (rxb_aw_we),
      .i_rxb_aw_addr    (rxb_aw_addr),
      .i_rxb_aw_data    (rxb_aw_data),
      .i_rxb_w_we       (rxb_w_we),
      .i_rxb_w_addr     (rxb_w_addr),
      .i_rxb_w_data     (rxb_w_data),
      .i_rxb_b_we       (rxb_b_we),
      .i_rxb_b_addr     (rxb_b_addr),
      .i_rxb_b_data     (rxb_b_data),
      .i_rxb_ar_we      (rxb_ar_we),
      .i_rxb_ar_addr    (rxb_ar_addr),
      .i_rxb_ar_data    (rxb_ar_data),
      .i_rxb_r_we       (rxb_r_we),
      .i_rxb_r_addr     (rxb_r_addr),
      .i_rxb_r_data     (rxb_r_data),
      .i_rxb_s_we       (rxb_s_we),
      .i_rxb_s_addr     (rxb_s_addr),
      .i_rxb_s_data     (rxb_s_data),
      .i_rxb_commit     (rxb_commit),
      .o_rxb_rdptr      (rxb_rdptr),
      .o_rxb_open       (),
      .o_ev_held        (ev_held),
      .o_cnt_stream_drop(cnt_stream_drop),
      .o_fab_down       (fab_down)
  );

  // payload functions
  function automatic logic [DATA_W-1:0] wdata_of(txn_t t, int unsigned k);
    return {32{t.serial[15:0] ^ 16'(k), 8'(k), 8'h5A}};
  endfunction

  function automatic logic [STRB_W-1:0] wstrb_of(txn_t t, int unsigned k);
    return {16{8'(t.serial) ^ 8'(k * 3) | 8'h01}};
  endfunction

  function automatic logic [DATA_W-1:0] rdata_of(txn_t t, int unsigned k);
    return {32{t.addr[31:0] ^ 32'(k * 32'h0101_0001)}};
  endfunction

  function automatic logic [1:0] resp_of(txn_t t);
    return (t.serial % 5 == 0) ? RESP_EXOKAY : RESP_OKAY;
  endfunction

  function automatic logic [DATA_W-1:0] sdata_of(int unsigned pkt, int unsigned idx);
    return {30{pkt[15:0] ^ 16'hC3A5, 16'(idx)}} | DATA_W'({pkt, idx});
  endfunction

  // test state
  int unsigned errors = 0;
  int unsigned serial = 1;
  bit issue_writes = 1'b1;
  bit issue_reads = 1'b1;
  bit issue_stream = 1'b1;
  bit long_bursts = 1'b0;
  int unsigned ready_pct = 70;
  bit event_window = 1'b0;
  bit event_saw_down = 1'b0;
  bit in_failed = 1'b0;
  txn_t wr_exp[IDS_USED][$];
  txn_t rd_exp[IDS_USED][$];
  txn_t mgr_aw_exp[$];
  txn_t mgr_ar_exp[$];
  txn_t w_send[$];
  txn_t slv_w[$];
  txn_t slv_b[$];
  txn_t slv_r[$];
  sbeat_t s_exp[$];
  int unsigned wr_done = 0;
  int unsigned rd_done = 0;
  int unsigned wr_err = 0;
  int unsigned rd_err = 0;
  int unsigned s_beats_rx = 0;
  int unsigned s_closed = 0;
  int unsigned fills = 0;
  int unsigned fab_cycles = 0;
  int unsigned first_after_fab = 0;
  int unsigned first_after_link = 0;
  bit force_link_reset = 1'b0;
  int unsigned open_bursts = 0;
  int unsigned partial_reads = 0;
  int unsigned max_commit_step = 0;
  int unsigned mgr_w_beats = 0;
  int unsigned sub_r_beats = 0;
  bit sub_mark_due = 1'b1;
  bit sub_wait_active = 1'b0;
  bit sub_saw_inactive = 1'b0;
  bit mgr_mark_due = 1'b0;
  bit mgr_aw_old_presented = 1'b0;
  bit mgr_ar_old_presented = 1'b0;
  bit retrain = 1'b0;
  int unsigned sub_waits = 0;
  int unsigned mgr_waits = 0;
  int unsigned stream_waits = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  function automatic bit new_txn_flag();
    return event_window || in_failed;
  endfunction

  task automatic mark_event();
    if (slv_w.size() != 0 && slv_w[0].mgr_beats != 0) open_bursts++;
    for (int i = 0; i < IDS_USED; i++) begin
      if (rd_exp[i].size() != 0 && rd_exp[i][0].delivered != 0) partial_reads++;
      for (int j = 0; j < wr_exp[i].size(); j++) wr_exp[i][j].reset_flag = 1'b1;
      for (int j = 0; j < rd_exp[i].size(); j++) rd_exp[i][j].reset_flag = 1'b1;
    end
    foreach (mgr_aw_exp[j]) mgr_aw_exp[j].reset_flag = 1'b1;
    foreach (mgr_ar_exp[j]) mgr_ar_exp[j].reset_flag = 1'b1;
    foreach (s_exp[j]) s_exp[j].maybe_lost = 1'b1;
    event_window   = 1'b1;
    event_saw_down = 1'b0;
    sub_mark_due   = 1'b1;
    mgr_mark_due   = 1'b1;
  endtask

  always @(posedge fab_clk) begin
    fab_cycles++;
    if (event_window) begin
      if (!u_dut.fab_up) event_saw_down = 1'b1;
      else if (event_saw_down && !in_failed) event_window = 1'b0;
    end
  end

  // subordinate port agent
  int unsigned w_beat = 0;
  txn_t aw_cur;

  always @(negedge fab_clk) begin
    #0.1ns;
    if (!fab_rst_n) begin
      s_awvalid = 1'b0;
      s_wvalid  = 1'b0;
      s_arvalid = 1'b0;
      s_bready  = 1'b0;
      s_rready  = 1'b0;
    end else begin
      if (!s_awvalid && issue_writes && chance(long_bursts ? 100 : 30)) begin
        automatic txn_t t = new();
        t.serial = serial++;
        t.write = 1'b1;
        t.id = ID_W'($urandom_range(0, IDS_USED - 1));
        t.addr = {32'(t.serial), 32'h0};
        t.len = long_bursts ? 15 : (chance(20) ? $urandom_range(8, 15) : $urandom_range(0, 3));
        s_awvalid = 1'b1;
        s_awid = t.id;
        s_awaddr = t.addr;
        s_awlen = LEN_W'(t.len);
        w_send.push_back(t);
        aw_cur = t;
      end
      if (w_send.size() != 0 && (s_wvalid || chance(long_bursts ? 100 : 80))) begin
        s_wvalid = 1'b1;
        s_wdata  = wdata_of(w_send[0], w_beat);
        s_wstrb  = wstrb_of(w_send[0], w_beat);
        s_wlast  = w_beat == w_send[0].len;
      end else begin
        s_wvalid = 1'b0;
      end
      if (!s_arvalid && issue_reads && chance(long_bursts ? 100 : 25)) begin
        s_arvalid = 1'b1;
        s_arid = ID_W'($urandom_range(0, IDS_USED - 1));
        s_araddr = {32'(serial), 32'h8000_0000};
        s_arlen =
            LEN_W'(long_bursts ? 15 : (chance(20) ? $urandom_range(8, 15) : $urandom_range(0, 3)));
        serial++;
      end
      s_bready = chance(ready_pct);
      s_rready = chance(ready_pct);
    end
  end

  function automatic int unsigned sub_open(bit write, bit old_only);
    int unsigned n = 0;
    for (int i = 0; i < IDS_USED; i++) begin
      if (write) begin
        for (int j = 0; j < wr_exp[i].size(); j++) if (!old_only || wr_exp[i][j].sub_old) n++;
      end else begin
        for (int j = 0; j < rd_exp[i].size(); j++) if (!old_only || rd_exp[i][j].sub_old) n++;
      end
    end
    return n;
  endfunction

  // Requests accepted before the port has seen the loss belong to the old link.
  task automatic sub_mark_loss();
    for (int i = 0; i < IDS_USED; i++) begin
      for (int j = 0; j < wr_exp[i].size(); j++) wr_exp[i][j].sub_old = 1'b1;
      for (int j = 0; j < rd_exp[i].size(); j++) rd_exp[i][j].sub_old = 1'b1;
    end
    sub_wait_active  = 1'b1;
    sub_saw_inactive = 1'b0;
  endtask

  task automatic sub_check_accept(bit write);
    string kind = write ? "AW" : "AR";
    int unsigned old_open = sub_open(write, 1'b1);
    int unsigned all_open = sub_open(write, 1'b0);
    if (old_open != 0)
      fail($sformatf("%s accepted with %0d requests from before the loss open", kind, old_open));
    if (sub_wait_active && !in_failed)
      fail($sformatf("%s accepted after a link loss before the link is active", kind));
    if (sub_wait_active && in_failed && all_open != 0)
      fail($sformatf("%s accepted in FAILED with %0d of its class open", kind, all_open));
  endtask

  always @(posedge link_clk) begin
    if (sub_wait_active) begin
      if (!ll_ctrl.active) sub_saw_inactive = 1'b1;
      else if (sub_saw_inactive) sub_wait_active = 1'b0;
    end
  end

  always @(posedge fab_clk) begin
    if (fab_rst_n) begin
      if (first_after_fab == 1 && (s_awready || s_wready || s_arready || ti_ready || s_bvalid ||
                                   s_rvalid || to_valid || m_awvalid || m_wvalid || m_arvalid))
        fail("a fabric port is open in the first cycle after the fabric reset");
      if (sub_mark_due && !u_dut.fab_up) begin
        sub_mark_loss();
        sub_mark_due = 1'b0;
      end
      if (sub_wait_active && (s_awvalid || s_arvalid)) sub_waits++;
      if (s_awvalid && s_awready) begin
        automatic txn_t t = aw_cur;
        sub_check_accept(1'b1);
        t.reset_flag = new_txn_flag();
        wr_exp[t.id].push_back(t);
        mgr_aw_exp.push_back(t);
        s_awvalid <= 1'b0;
      end
      if (s_wvalid && s_wready) begin
        if (w_beat == w_send[0].len) begin
          w_send[0].w_done = 1'b1;
          void'(w_send.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (s_bvalid && s_bready) check_b();
      if (s_arvalid && s_arready) begin
        automatic txn_t t = new();
        sub_check_accept(1'b0);
        t.serial = s_araddr[63:32];
        t.id = s_arid;
        t.addr = s_araddr;
        t.len = s_arlen;
        t.reset_flag = new_txn_flag();
        rd_exp[t.id].push_back(t);
        mgr_ar_exp.push_back(t);
        s_arvalid <= 1'b0;
      end
      if (s_rvalid && s_rready) check_r();
    end
  end

  task automatic check_b();
    txn_t t;
    if (s_bid >= IDS_USED || wr_exp[s_bid].size() == 0) begin
      fail($sformatf("write response for id %0d with nothing outstanding", s_bid));
      return;
    end
    t = wr_exp[s_bid].pop_front();
    if (!t.w_done) fail($sformatf("write %0d answered before its data was taken", t.serial));
    if (s_bresp == RESP_SLVERR) begin
      if (!t.reset_flag) fail($sformatf("write %0d got SLVERR without a link loss", t.serial));
      wr_err++;
    end else if (s_bresp != resp_of(t)) begin
      fail($sformatf("write %0d response %0d", t.serial, s_bresp));
    end
    wr_done++;
  endtask

  task automatic check_r();
    txn_t t;
    if (s_rid >= IDS_USED || rd_exp[s_rid].size() == 0) begin
      fail($sformatf("read beat for id %0d with nothing outstanding", s_rid));
      return;
    end
    t = rd_exp[s_rid][0];
    if (s_rresp == RESP_SLVERR) begin
      if (!t.reset_flag) fail($sformatf("read %0d got SLVERR without a link loss", t.serial));
      if (s_rdata != '0) fail($sformatf("read %0d error beat carries data", t.serial));
      if (!t.got_err) rd_err++;
      t.got_err = 1'b1;
    end else begin
      if (t.got_err) fail($sformatf("read %0d real beat after an error beat", t.serial));
      if (s_rdata != rdata_of(t, t.delivered) || s_rresp != resp_of(t))
        fail($sformatf("read %0d beat %0d data or response wrong", t.serial, t.delivered));
    end
    if (s_rlast != (t.delivered == t.len))
      fail($sformatf("read %0d rlast wrong at beat %0d of %0d", t.serial, t.delivered, t.len));
    t.delivered++;
    if (s_rlast) begin
      void'(rd_exp[s_rid].pop_front());
      rd_done++;
    end
  endtask

  // manager port target, answering in order
  int unsigned b_delay = 0;
  int unsigned r_beat = 0;

  // Old responses wait until a new request is queued behind them, so that the
  // hold-back at the manager port is exercised.
  int unsigned old_rsp_wait = 0;
  bit r_start;

  function automatic bit old_rsp_held(txn_t t);
    return t.mgr_old && !(u_dut.m_aw_valid || u_dut.m_ar_valid) && old_rsp_wait < 400;
  endfunction

  always @(negedge fab_clk) begin
    #0.1ns;
    if (!fab_rst_n) begin
      m_awready = 1'b0;
      m_wready  = 1'b0;
      m_arready = 1'b0;
      m_bvalid  = 1'b0;
      m_rvalid  = 1'b0;
    end else begin
      m_awready = long_bursts || chance(ready_pct);
      m_wready  = long_bursts || chance(ready_pct);
      m_arready = long_bursts || chance(ready_pct);
      if (!m_bvalid && slv_b.size() != 0 && !old_rsp_held(slv_b[0]) && chance(50)) begin
        m_bvalid = 1'b1;
        m_bid = slv_b[0].id;
        m_bresp = resp_of(slv_b[0]);
      end
      r_start = !m_rvalid && slv_r.size() != 0 && !old_rsp_held(slv_r[0]) &&
          (long_bursts || chance(80));
      if (slv_r.size() != 0 && (m_rvalid || r_start)) begin
        m_rvalid = 1'b1;
        m_rid = slv_r[0].id;
        m_rdata = rdata_of(slv_r[0], r_beat);
        m_rresp = resp_of(slv_r[0]);
        m_rlast = r_beat == slv_r[0].len;
      end else begin
        m_rvalid = 1'b0;
      end
    end
  end

  function automatic txn_t match_request(ref txn_t queue[$], input logic [ADDR_W-1:0] addr,
                                         input logic [ID_W-1:0] id, input int unsigned len);
    while (queue.size() != 0 && queue[0].addr != addr) begin
      if (!queue[0].reset_flag) begin
        fail($sformatf("request %0d lost on the link", queue[0].serial));
      end
      void'(queue.pop_front());
    end
    if (queue.size() == 0) begin
      fail($sformatf("unexpected request at address %h", addr));
      return null;
    end
    if (queue[0].id != id || queue[0].len != len)
      fail($sformatf("request %0d changed", queue[0].serial));
    return queue.pop_front();
  endfunction

  function automatic bit mgr_old_due();
    foreach (slv_w[j]) if (slv_w[j].mgr_old) return 1'b1;
    foreach (slv_b[j]) if (slv_b[j].mgr_old) return 1'b1;
    foreach (slv_r[j]) if (slv_r[j].mgr_old) return 1'b1;
    return 1'b0;
  endfunction

  // An address still presented when the port sees the loss is an old request too.
  task automatic mgr_mark_loss();
    foreach (slv_w[j]) slv_w[j].mgr_old = 1'b1;
    foreach (slv_b[j]) slv_b[j].mgr_old = 1'b1;
    foreach (slv_r[j]) slv_r[j].mgr_old = 1'b1;
    mgr_aw_old_presented = m_awvalid;
    mgr_ar_old_presented = m_arvalid;
  endtask

  task automatic mgr_check_issue(bit write, txn_t t);
    if (write ? mgr_aw_old_presented : mgr_ar_old_presented) begin
      t.mgr_old = 1'b1;
      if (write) mgr_aw_old_presented = 1'b0;
      else mgr_ar_old_presented = 1'b0;
    end else if (mgr_old_due()) begin
      fail(
          $sformatf(
          "manager %s issued while responses from before the link loss are due", write ? "AW" : "AR"
          ));
    end
  endtask

  always @(posedge fab_clk) begin
    if (fab_rst_n) begin
      if (mgr_mark_due && !u_dut.fab_up) begin
        mgr_mark_loss();
        mgr_mark_due = 1'b0;
      end
      if (mgr_old_due() && (u_dut.m_aw_valid || u_dut.m_ar_valid)) mgr_waits++;
      old_rsp_wait = mgr_old_due() ? old_rsp_wait + 1 : 0;
      if (m_awvalid && m_awready) begin
        automatic txn_t t = match_request(mgr_aw_exp, m_awaddr, m_awid, m_awlen);
        if (t == null) begin
          t = new();
          t.len = m_awlen;
        end
        mgr_check_issue(1'b1, t);
        t.mgr_beats = 0;
        slv_w.push_back(t);
      end
      if (m_wvalid && m_wready) begin
        if (slv_w.size() == 0) begin
          fail("write data ahead of its address");
        end else begin
          automatic txn_t t = slv_w[0];
          if (m_wstrb == '0 && m_wdata == '0) begin
            if (!t.reset_flag) fail($sformatf("write %0d filled without a link loss", t.serial));
            t.mgr_fill = 1'b1;
            fills++;
          end else begin
            if (t.mgr_fill) fail($sformatf("write %0d data after fill beats", t.serial));
            if (m_wdata != wdata_of(t, t.mgr_beats) || m_wstrb != wstrb_of(t, t.mgr_beats))
              fail($sformatf("write %0d beat %0d wrong at the manager port", t.serial, t.mgr_beats
                   ));
          end
          if (m_wlast != (t.mgr_beats == t.len)) fail($sformatf("write %0d wlast wrong", t.serial));
          t.mgr_beats++;
          if (m_wlast) begin
            void'(slv_w.pop_front());
            slv_b.push_back(t);
          end
        end
      end
      if (m_bvalid && m_bready) begin
        void'(slv_b.pop_front());
        m_bvalid <= 1'b0;
      end
      if (m_arvalid && m_arready) begin
        automatic txn_t t = match_request(mgr_ar_exp, m_araddr, m_arid, m_arlen);
        if (t == null) begin
          t = new();
          t.len = m_arlen;
        end
        mgr_check_issue(1'b0, t);
        slv_r.push_back(t);
      end
      if (m_rvalid && m_rready) begin
        if (m_rlast) begin
          void'(slv_r.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
    end
  end

  // stream source and sink
  int unsigned s_pkt = 0;
  int unsigned s_idx = 0;
  int unsigned s_len = 0;
  bit to_open = 1'b0;
  sbeat_t to_prev;

  always @(negedge fab_clk) begin
    #0.1ns;
    if (!fab_rst_n) begin
      ti_valid = 1'b0;
      to_ready = 1'b0;
    end else begin
      if (!ti_valid && issue_stream && chance(long_bursts ? 100 : 40)) begin
        if (s_idx == 0) s_len = long_bursts ? 16 : $urandom_range(1, 6);
        ti_valid = 1'b1;
        ti_data  = sdata_of(s_pkt, s_idx);
        ti_last  = s_idx == s_len - 1;
        ti_dest  = CRYPTO != 0 ? crypto_dest() : TDEST_W'(s_pkt * 7);
        ti_user  = TUSER_W'(s_pkt * 13 + s_idx);
      end
      to_ready = long_bursts || chance(ready_pct);
    end
  end

  always @(posedge fab_clk) begin
    if (fab_rst_n) begin
      if (sub_wait_active && !in_failed && u_dut.fab_up && ti_valid && !ti_ready && s_idx == 0)
        stream_waits++;
      if (ti_valid && ti_ready) begin
        if (sub_wait_active && !in_failed && s_idx == 0)
          fail($sformatf("stream packet %0d taken after a link loss before the link is active",
                         s_pkt));
        s_exp.push_back('{pkt: s_pkt, idx: s_idx, last: ti_last, dest: ti_dest, user: ti_user,
                        maybe_lost: new_txn_flag()});
        if (ti_last) begin
          s_pkt++;
          s_idx = 0;
        end else begin
          s_idx++;
        end
        ti_valid <= 1'b0;
      end
      if (to_valid && to_ready) check_stream();
    end
  end

  task automatic check_stream();
    bit closure;
    closure = to_open && to_last && to_data == '0 && to_dest == to_prev.dest;
    if (closure) begin
      while (s_exp.size() != 0 && s_exp[0].pkt == to_prev.pkt) begin
        if (!s_exp[0].maybe_lost)
          fail($sformatf("stream packet %0d closed without a link loss", to_prev.pkt));
        void'(s_exp.pop_front());
      end
      s_closed++;
      to_open = 1'b0;
      return;
    end
    while (s_exp.size() != 0 && s_exp[0].maybe_lost && !(to_data == sdata_of(
        s_exp[0].pkt, s_exp[0].idx
    ))) begin
      void'(s_exp.pop_front());
    end
    if (s_exp.size() == 0 || to_data != sdata_of(s_exp[0].pkt, s_exp[0].idx)) begin
      fail("stream beat out of order or unknown");
      return;
    end
    if (to_last != s_exp[0].last || to_dest != s_exp[0].dest || to_user != s_exp[0].user)
      fail($sformatf("stream packet %0d beat %0d sideband wrong", s_exp[0].pkt, s_exp[0].idx));
    if (to_open && s_exp[0].pkt != to_prev.pkt) fail("stream packets interleaved");
    if (!to_open && s_exp[0].idx != 0) fail("stream packet received without its head");
    to_prev = s_exp.pop_front();
    to_open = !to_last;
    s_beats_rx++;
  endtask

  // secure stream classes
  localparam int unsigned STREAM_SETS = 1 << CRYPT_STREAM_W;

  typedef logic [STREAM_SETS-1:0] stream_set_t;

  logic [TDEST_W-1:0] dest_choices[5] = '{8'h00, 8'h03, 8'h15, 8'h2A, 8'hFF};
  crypt_match_t match_old[$];
  realtime match_replaced_at[$];
  realtime match_changed_at = 0;
  realtime match_lag_max = 0;
  bit match_lag_open = 1'b0;
  bit match_changes_on = 1'b0;
  int unsigned match_changes = 0;
  bit head_open = 1'b0;
  stream_set_t packet_streams;
  int unsigned off_class_beats = 0;
  int unsigned lag_heads = 0;
  int unsigned streams_seen[STACKS][STREAM_SETS] = '{default: 0};
  int unsigned reset_streams[STREAM_SETS] = '{default: 0};
  stream_set_t dealt_streams[STACKS][$];

  // The fabric copy of the matchers may lag a change by one crossing, so in that time a first beat
  // may take any value that was replaced within it, and a link-domain reset holds that time open
  // until it ends. After that the packet keeps what its first beat was given.
  function automatic realtime match_lag();
    return 12 * link_period + 16 * fab_period;
  endfunction

  function automatic logic [CRYPT_STREAM_W-1:0] classify(crypt_match_t match,
                                                         logic [TDEST_W-1:0] dest);
    if ((dest & match.mask2) == match.value2) return CRYPT_STREAM_W'(2);
    if ((dest & match.mask3) == match.value3) return CRYPT_STREAM_W'(3);
    return CRYPT_STREAM_W'(1);
  endfunction

  function automatic stream_set_t head_streams(logic [TDEST_W-1:0] dest);
    stream_set_t allowed;
    if (CRYPTO == 0) return stream_set_t'(1);
    allowed = stream_set_t'(1) << classify(crypt_match, dest);
    while (match_replaced_at.size() != 0 && $realtime - match_replaced_at[0] >= match_lag()) begin
      void'(match_old.pop_front());
      void'(match_replaced_at.pop_front());
    end
    foreach (match_old[i]) allowed |= stream_set_t'(1) << classify(match_old[i], dest);
    if (!$onehot(allowed)) lag_heads++;
    return allowed;
  endfunction

  function automatic logic [TDEST_W-1:0] crypto_dest();
    if (s_idx != 0 && chance(50)) return ti_dest;
    return chance(50) ? dest_choices[$urandom_range(0, 4)] : TDEST_W'($urandom);
  endfunction

  // matchers of every kind: the reset value, all, exact, low bits, sparse, and a value bit outside
  // the mask, which never matches
  function automatic logic [2*TDEST_W-1:0] random_matcher();
    logic [TDEST_W-1:0] pick;
    logic [TDEST_W-1:0] mask;
    pick = dest_choices[$urandom_range(0, 4)];
    case ($urandom_range(0, 5))
      0: return {8'h00, 8'hFF};
      1: return {8'h00, 8'h00};
      2: return {8'hFF, pick};
      3: return {8'h0F, pick & 8'h0F};
      4: begin
        mask = TDEST_W'($urandom) & TDEST_W'($urandom);
        return {mask, pick & mask};
      end
      default: begin
        mask = TDEST_W'($urandom) & 8'h7F;
        return {mask, (pick & mask) | 8'h80};
      end
    endcase
  endfunction

  function automatic crypt_match_t random_match();
    crypt_match_t match;
    {match.mask2, match.value2} = random_matcher();
    {match.mask3, match.value3} = random_matcher();
    return match;
  endfunction

  task automatic change_match(crypt_match_t match);
    if (match == crypt_match) return;
    match_old.push_back(crypt_match);
    match_replaced_at.push_back($realtime);
    crypt_match = match;
    match_changed_at = $realtime;
    match_lag_open = 1'b1;
    match_changes++;
  endtask

  // streams allowed for the beat at the stream input, and the model's packet state after it
  function automatic stream_set_t beat_streams();
    stream_set_t allowed;
    if (!fab_rst_n) begin
      head_open = 1'b0;
      return '0;
    end
    if (!(ti_valid && ti_ready)) return '0;
    if (!head_open) begin
      packet_streams = head_streams(ti_dest);
    end else if (CRYPTO != 0 && !packet_streams[classify(crypt_match, ti_dest)]) begin
      off_class_beats++;
    end
    allowed = packet_streams;
    if (u_dut.st_tx_push && packet_streams[u_dut.st_tx_beat.stream])
      packet_streams = stream_set_t'(1) << u_dut.st_tx_beat.stream;
    head_open = !ti_last;
    return allowed;
  endfunction

  function automatic void check_stream_class(int s, s_beat_t beat);
    stream_set_t allowed;
    if (dealt_streams[s].size() == 0) begin
      fail($sformatf("stack %0d: stream beat at the send queue without a class record", s));
      return;
    end
    allowed = dealt_streams[s].pop_front();
    if (!allowed[beat.stream])
      fail($sformatf("stack %0d: stream beat with tdest %h in stream %0d, expected one of %b", s,
                     beat.dest, beat.stream, allowed));
    streams_seen[s][beat.stream]++;
  endfunction

  // link model in loopback, one in-order link per stack
  typedef logic [$bits(w_beat_t)-1:0] entry_t;

  int unsigned depth[NUM_CH] = '{
      RXB_DEPTH_AW,
      RXB_DEPTH_W,
      RXB_DEPTH_B,
      RXB_DEPTH_AR,
      RXB_DEPTH_R,
      RXB_DEPTH_S
  };
  entry_t flight[STACKS][NUM_CH][$];
  int unsigned flight_due[STACKS][NUM_CH][$];
  int unsigned commit_due[STACKS][NUM_CH][$];
  logic [RXB_PTR_W-1:0] wpos[STACKS][NUM_CH];
  int unsigned link_cycles = 0;
  int unsigned link_quiet = 0;
  int unsigned link_fast = 0;
  logic [STACKS-1:0][NUM_CH-1:0][1:0] write_count;

  // extra flight time and pauses of each stack's link
  int unsigned stack_delay[STACKS] = '{default: 0};
  bit stack_paused[STACKS] = '{default: 1'b0};

  function automatic bit link_running();
    return link_rst_n && !ll_ctrl.link_reset && !ll_ctrl.failed && ll_ctrl.active &&
        link_quiet == 0;
  endfunction

  function automatic int unsigned credit(int s, int ch);
    return depth[ch] - 32'(RXB_PTR_W'(wpos[s][ch] - rxb_rdptr[s][ch])) - flight[s][ch].size();
  endfunction

  function automatic logic [MSG_PER_FLIT-1:0] txq_valid(int s, int ch);
    case (ch)
      CH_AW: return txq_aw_valid[s];
      CH_W: return txq_w_valid[s];
      CH_B: return txq_b_valid[s];
      CH_AR: return txq_ar_valid[s];
      CH_R: return txq_r_valid[s];
      default: return txq_s_valid[s];
    endcase
  endfunction

  function automatic entry_t txq_entry(int s, int ch, int k);
    case (ch)
      CH_AW: return entry_t'({txq_aw[s][k]});
      CH_W: return entry_t'({txq_w[s][k]});
      CH_B: return entry_t'({txq_b[s][k]});
      CH_AR: return entry_t'({txq_ar[s][k]});
      CH_R: return entry_t'({txq_r[s][k]});
      default: return entry_t'({txq_s[s][k]});
    endcase
  endfunction

  // Merge holds (interface document, Merge holds): each stack's crossing publishes one entry of
  // AW, AR and B and two of W, R and S per link clock as the commit allows. The merge order
  // takes stack 0's group j, then stack 1's group j, where a group is one entry, or up to two
  // beats ending at LAST. A beat of stack 1 in group j is held when stack 0 has completed no
  // more than j groups by the end of its publish clock, and a beat of stack 0 in group j when
  // stack 1 has completed fewer than j. The unit's count must equal this in every clock.
  localparam int unsigned HELD_LAG = 3;
  bit held_last_q[STACKS][NUM_CH][$];
  logic [RXB_PTR_W-1:0] held_pub[STACKS][NUM_CH];
  int held_groups[STACKS][NUM_CH];
  bit held_second[STACKS][NUM_CH];
  int held_exp[STACKS][$];
  bit held_valid[$];
  int unsigned held_run_streak = 0;
  int unsigned held_total[STACKS] = '{default: 0};
  int unsigned held_checked = 0;

  function automatic bit entry_last(int ch, entry_t value);
    w_beat_t w_beat;
    r_beat_t r_beat;
    s_beat_t s_beat;
    w_beat = value[$bits(w_beat_t)-1:0];
    r_beat = value[$bits(r_beat_t)-1:0];
    s_beat = value[$bits(s_beat_t)-1:0];
    case (ch)
      CH_W: return w_beat.last;
      CH_R: return r_beat.last;
      CH_S: return s_beat.last;
      default: return 1'b1;
    endcase
  endfunction

`ifdef RD2D_PROTO_STACKS2
  logic [NUM_CH-1:0] held_run;

  assign held_run = {
    u_dut.u_bond.g_held.u_held_s.run,
    u_dut.u_bond.g_held.u_held_r.run,
    u_dut.u_bond.g_held.u_held_ar.run,
    u_dut.u_bond.g_held.u_held_b.run,
    u_dut.u_bond.g_held.u_held_w.run,
    u_dut.u_bond.g_held.u_held_aw.run
  };

  always @(posedge link_clk) begin
    int held[STACKS];
    int groups_before[STACKS][2];
    int n[STACKS];
    bit ends[STACKS][2];
    for (int s = 0; s < STACKS; s++) held[s] = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!held_run[ch] || !link_rst_n || ll_ctrl.link_reset) begin
        for (int s = 0; s < STACKS; s++) begin
          held_pub[s][ch] = '0;
          held_groups[s][ch] = 0;
          held_second[s][ch] = 1'b0;
        end
      end else begin
        for (int s = 0; s < STACKS; s++) begin
          int ahead;
          ahead = int'(RXB_PTR_W'(rxb_commit[s][ch] - held_pub[s][ch]));
          n[s] = ahead < ((ch == CH_W || ch == CH_R || ch == CH_S) ? 2 : 1) ? ahead :
              ((ch == CH_W || ch == CH_R || ch == CH_S) ? 2 : 1);
          held_pub[s][ch] = held_pub[s][ch] + RXB_PTR_W'(n[s]);
          for (int k = 0; k < n[s]; k++) begin
            bit last;
            if (held_last_q[s][ch].size() == 0) begin
              fail($sformatf("stack %0d %s: an entry published that was never written", s,
                             channel_name(ch)));
              last = 1'b1;
            end else begin
              last = held_last_q[s][ch].pop_front();
            end
            groups_before[s][k] = held_groups[s][ch];
            ends[s][k] = last || held_second[s][ch];
            if (ends[s][k]) held_groups[s][ch]++;
            held_second[s][ch] = !ends[s][k];
          end
        end
        for (int k = 0; k < n[1]; k++) if (held_groups[0][ch] <= groups_before[1][k]) held[1]++;
        for (int k = 0; k < n[0]; k++) if (held_groups[1][ch] < groups_before[0][k]) held[0]++;
      end
    end
    held_run_streak = &held_run ? held_run_streak + 1 : 0;
    for (int s = 0; s < STACKS; s++) begin
      held_exp[s].push_back(held[s]);
      held_total[s] += held[s];
    end
    held_valid.push_back(&held_run);
    if (held_valid.size() > HELD_LAG) begin
      if (held_valid[0] && held_run_streak > HELD_LAG) begin
        for (int s = 0; s < STACKS; s++) begin
          if (int'(ev_held[s]) != held_exp[s][0])
            fail($sformatf("stack %0d: %0d entries counted as held by the merge, expected %0d", s,
                           ev_held[s], held_exp[s][0]));
        end
        held_checked++;
      end
      void'(held_valid.pop_front());
      for (int s = 0; s < STACKS; s++) void'(held_exp[s].pop_front());
    end
  end
`else
  // the x64 build has no merge and never counts a hold
  always @(posedge link_clk) begin
    if (link_rst_n && ev_held !== '0) fail("the x64 build counted a merge hold");
  end
`endif

  always @(negedge link_clk) begin
    #0.1ns;
    txq_pop = '0;
    rxb_aw_we = '0;
    rxb_w_we = '0;
    rxb_b_we = '0;
    rxb_ar_we = '0;
    rxb_r_we = '0;
    rxb_s_we = '0;
    write_count = '0;
    for (int s = 0; s < STACKS; s++) begin
      if (link_running() && !stack_paused[s]) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          int unsigned want;
          logic [MSG_PER_FLIT-1:0] valid;
          valid = txq_valid(s, ch);
          want  = chance(link_fast ? 100 : 60) ? 2 : $urandom_range(0, 1);
          if (want > 32'(valid[0]) + 32'(valid[1])) want = 32'(valid[0]) + 32'(valid[1]);
          if (want > credit(s, ch)) want = credit(s, ch);
          txq_pop[ch][s] = 2'(want);
          for (int k = 0; k < 2; k++) begin
            if (32'(write_count[s][ch]) == k && flight[s][ch].size() > k &&
                flight_due[s][ch][k] <= link_cycles) begin
              write_count[s][ch] = 2'(k + 1);
            end
          end
          for (int k = 0; k < 32'(write_count[s][ch]); k++) drive_write(s, ch, k, flight[s][ch][k]);
          // a speculative write that a later flit overwrites before it is committed
          if (write_count[s][ch] < 2 && chance(
                  10
              ) && 32'(RXB_PTR_W'(wpos[s][ch] + RXB_PTR_W'(write_count[s][ch]) - rxb_rdptr[s][ch]))
                  < depth[ch]) begin
            drive_write(s, ch, 32'(write_count[s][ch]), {$urandom, $urandom, $urandom});
          end
        end
      end
    end
  end

  task automatic drive_write(int s, int ch, int k, entry_t value);
    logic [RXB_PTR_W-2:0] entry;
    entry = (RXB_PTR_W - 1)'(32'(RXB_PTR_W'(wpos[s][ch] + RXB_PTR_W'(k))) % depth[ch]);
    case (ch)
      CH_AW: begin
        rxb_aw_we[s][k]   = 1'b1;
        rxb_aw_addr[s][k] = entry;
        rxb_aw_data[s][k] = value[AX_REQ_W-1:0];
      end
      CH_W: begin
        rxb_w_we[s][k]   = 1'b1;
        rxb_w_addr[s][k] = entry;
        rxb_w_data[s][k] = value[$bits(w_beat_t)-1:0];
      end
      CH_B: begin
        rxb_b_we[s][k]   = 1'b1;
        rxb_b_addr[s][k] = entry;
        rxb_b_data[s][k] = value[$bits(b_rsp_t)-1:0];
      end
      CH_AR: begin
        rxb_ar_we[s][k]   = 1'b1;
        rxb_ar_addr[s][k] = entry;
        rxb_ar_data[s][k] = value[AX_REQ_W-1:0];
      end
      CH_R: begin
        rxb_r_we[s][k]   = 1'b1;
        rxb_r_addr[s][k] = entry;
        rxb_r_data[s][k] = value[$bits(r_beat_t)-1:0];
      end
      default: begin
        rxb_s_we[s][k]   = 1'b1;
        rxb_s_addr[s][k] = entry;
        rxb_s_data[s][k] = value[$bits(s_beat_t)-1:0];
      end
    endcase
  endtask

  always @(posedge link_clk) begin
    int unsigned due;
    int unsigned commits;
    link_cycles++;
    if (link_quiet != 0) link_quiet--;
    if (first_after_link == 1 && link_rst_n && (txq_aw_valid || txq_w_valid || txq_b_valid ||
                                                txq_ar_valid || txq_r_valid || txq_s_valid))
      fail("a send queue is valid in the first cycle after the link reset");
    if (first_after_link != 0 && link_rst_n) first_after_link--;
    for (int s = 0; s < STACKS; s++) begin
      if (!link_rst_n || ll_ctrl.link_reset) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          flight[s][ch].delete();
          flight_due[s][ch].delete();
          held_last_q[s][ch].delete();
          commit_due[s][ch].delete();
          wpos[s][ch] = '0;
          rxb_commit[s][ch] <= '0;
        end
      end else begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          for (int k = 0; k < 32'(write_count[s][ch]); k++) begin
            held_last_q[s][ch].push_back(entry_last(ch, flight[s][ch][0]));
            void'(flight[s][ch].pop_front());
            void'(flight_due[s][ch].pop_front());
            // now and then a commit is held back, so that several entries commit at once
            due = link_cycles + (link_fast ? 0 : (chance(3) ? 16 : $urandom_range(0, 3)));
            if (commit_due[s][ch].size() != 0 &&
                commit_due[s][ch][commit_due[s][ch].size()-1] > due)
              due = commit_due[s][ch][commit_due[s][ch].size()-1];
            commit_due[s][ch].push_back(due);
          end
          wpos[s][ch] = wpos[s][ch] + RXB_PTR_W'(write_count[s][ch]);
          for (int k = 0; k < 32'(txq_pop[ch][s]); k++) begin
            flight[s][ch].push_back(txq_entry(s, ch, k));
            check_dealt(s, ch, txq_entry(s, ch, k));
            if (ch == CH_S) check_stream_class(s, txq_s[s][k]);
            due = link_cycles + (link_fast ? 1 : $urandom_range(1, 8)) + stack_delay[s];
            if (flight_due[s][ch].size() != 0 &&
                flight_due[s][ch][flight_due[s][ch].size()-1] > due)
              due = flight_due[s][ch][flight_due[s][ch].size()-1];
            flight_due[s][ch].push_back(due);
          end
          commits = 0;
          while (commit_due[s][ch].size() != 0 && commit_due[s][ch][0] <= link_cycles) begin
            void'(commit_due[s][ch].pop_front());
            commits++;
          end
          rxb_commit[s][ch] <= rxb_commit[s][ch] + RXB_PTR_W'(commits);
          if (commits > max_commit_step) max_commit_step = commits;
        end
      end
    end
  end

  // Every entry that the fabric side pushes is recorded on the stack whose turn it is,
  // and the stack's link must pop exactly those entries in order. The turns restart
  // while the fabric view of the link is down, and the records of entries that the
  // link-reset handshake discards are dropped while the link side is held in reset.
  entry_t dealt[STACKS][NUM_CH][$];
  int unsigned deal_turn[NUM_CH] = '{default: 0};
  bit deal_second[NUM_CH] = '{default: 1'b0};
  int unsigned dealt_checked[STACKS][NUM_CH];

  function automatic void deal_record(int ch, bit push, entry_t value, bit beats, bit last);
    if (!push) return;
    dealt[deal_turn[ch]][ch].push_back(value);
    if (!beats || last || deal_second[ch]) begin
      deal_turn[ch]   = (deal_turn[ch] + 1) % STACKS;
      deal_second[ch] = 1'b0;
    end else begin
      deal_second[ch] = 1'b1;
    end
  endfunction

  function automatic string channel_name(int ch);
    chan_e channel = chan_e'(ch);
    return channel.name();
  endfunction

  function automatic void check_dealt(int s, int ch, entry_t value);
    string name = channel_name(ch);
    if (dealt[s][ch].size() == 0) begin
      fail($sformatf("stack %0d %s queue gave an entry that was not dealt to it", s, name));
    end else begin
      if (dealt[s][ch][0] != value)
        fail($sformatf("stack %0d %s queue gave an entry out of the deal turn", s, name));
      void'(dealt[s][ch].pop_front());
      dealt_checked[s][ch]++;
    end
  endfunction

  always @(posedge fab_clk) begin
    stream_set_t streams;
    streams = beat_streams();
    if (u_dut.st_tx_push) dealt_streams[deal_turn[CH_S]].push_back(streams);
    deal_record(CH_AW, u_dut.s_aw_push, entry_t'(u_dut.s_aw_req), 1'b0, 1'b1);
    deal_record(CH_W, u_dut.s_w_push, entry_t'(u_dut.s_w_beat), 1'b1, u_dut.s_w_beat.last);
    deal_record(CH_B, u_dut.m_b_push, entry_t'(u_dut.m_b_rsp), 1'b0, 1'b1);
    deal_record(CH_AR, u_dut.s_ar_push, entry_t'(u_dut.s_ar_req), 1'b0, 1'b1);
    deal_record(CH_R, u_dut.m_r_push, entry_t'(u_dut.m_r_beat), 1'b1, u_dut.m_r_beat.last);
    deal_record(CH_S, u_dut.st_tx_push, entry_t'(u_dut.st_tx_beat), 1'b1, u_dut.st_tx_beat.last);
    if (!u_dut.fab_up) begin
      deal_turn   = '{default: 0};
      deal_second = '{default: 1'b0};
    end
  end

  always @(posedge link_clk) begin
    if (!u_dut.link_side_rst_n) begin
      for (int s = 0; s < STACKS; s++) begin
        for (int ch = 0; ch < NUM_CH; ch++) dealt[s][ch].delete();
        dealt_streams[s].delete();
      end
    end
  end

  // each stack's link runs at its own speed, which changes, and pauses now and then
  bit stack_skew = 1'b0;
  int unsigned stack_pauses = 0;

  always @(posedge link_clk) begin
    if (STACKS > 1 && stack_skew) begin
      if (link_cycles % 500 == 0)
        for (int s = 0; s < STACKS; s++) stack_delay[s] = $urandom_range(0, s == 0 ? 4 : 24);
      for (int s = 0; s < STACKS; s++) begin
        if (stack_paused[s]) begin
          stack_paused[s] = !chance(2);
        end else if ($urandom_range(0, 999) < 2) begin
          stack_paused[s] = 1'b1;
          stack_pauses++;
        end
      end
    end else begin
      stack_paused = '{default: 1'b0};
    end
  end

  // A channel is held when the turn's send queue is full or the turn's receive buffer
  // is empty, even while the other stack could take or give an entry.
  int unsigned deal_holds = 0;
  int unsigned merge_holds = 0;
  int unsigned down_accepts = 0;
  logic [NUM_CH-1:0] deal_hold;
  logic [NUM_CH-1:0] merge_hold;

  assign deal_hold[CH_AW]  = |u_dut.u_bond.u_deal_aw.i_stack_ready && !u_dut.s_aw_ready;
  assign deal_hold[CH_W]   = |u_dut.u_bond.u_deal_w.i_stack_ready && !u_dut.s_w_ready;
  assign deal_hold[CH_B]   = |u_dut.u_bond.u_deal_b.i_stack_ready && !u_dut.m_b_ready;
  assign deal_hold[CH_AR]  = |u_dut.u_bond.u_deal_ar.i_stack_ready && !u_dut.s_ar_ready;
  assign deal_hold[CH_R]   = |u_dut.u_bond.u_deal_r.i_stack_ready && !u_dut.m_r_ready;
  assign deal_hold[CH_S]   = |u_dut.u_bond.u_deal_s.i_stack_ready && !u_dut.st_tx_ready;
  assign merge_hold[CH_AW] = |u_dut.u_bond.u_merge_aw.i_stack_valid && !u_dut.m_aw_valid;
  assign merge_hold[CH_W]  = |u_dut.u_bond.u_merge_w.i_stack_valid && !u_dut.m_w_valid;
  assign merge_hold[CH_B]  = |u_dut.u_bond.u_merge_b.i_stack_valid && !u_dut.s_b_valid;
  assign merge_hold[CH_AR] = |u_dut.u_bond.u_merge_ar.i_stack_valid && !u_dut.m_ar_valid;
  assign merge_hold[CH_R]  = |u_dut.u_bond.u_merge_r.i_stack_valid && !u_dut.s_r_valid;
  assign merge_hold[CH_S]  = |u_dut.u_bond.u_merge_s.i_stack_valid && !u_dut.st_rx_valid;

  always @(posedge fab_clk) begin
    if (fab_rst_n) begin
      if (deal_hold != '0) deal_holds++;
      if (merge_hold != '0) merge_holds++;
      if (ti_valid && ti_ready && u_dut.fab_up && !ll_ctrl.active && !ll_ctrl.failed)
        down_accepts++;
    end
  end

  // the link layer answers a lost fabric with a link reset
  always @(posedge link_clk) begin
    if (fab_down && !ll_ctrl.link_reset) begin
      ll_ctrl.link_reset <= 1'b1;
      link_quiet <= 80;
    end else if (ll_ctrl.link_reset && link_quiet < 40 && !force_link_reset) begin
      ll_ctrl.link_reset <= 1'b0;
    end
  end

  // training after every link reset, and a retrain on request
  int unsigned train_left = 0;

  always @(posedge link_clk) begin
    if (!link_rst_n || ll_ctrl.link_reset || ll_ctrl.failed || retrain) begin
      ll_ctrl.active <= 1'b0;
      train_left = $urandom_range(20, 150);
    end else if (train_left != 0) begin
      train_left--;
    end else begin
      ll_ctrl.active <= 1'b1;
    end
  end

  // phases
  task automatic run_fab(int unsigned cycles);
    repeat (cycles) @(posedge fab_clk);
  endtask

  task automatic link_reset_event(int unsigned cycles);
    @(posedge link_clk);
    mark_event();
    force_link_reset = 1'b1;
    ll_ctrl.link_reset <= 1'b1;
    repeat (cycles) @(posedge link_clk);
    force_link_reset = 1'b0;
    ll_ctrl.link_reset <= 1'b0;
    link_quiet = 40;
  endtask

  int unsigned measure_start;
  int unsigned measure_cycles;

  task automatic saturate(string name, bit writes, bit reads, bit stream,
                          output int unsigned beats);
    int unsigned w0, r0, s0, fab0;
    issue_writes = writes;
    issue_reads = reads;
    issue_stream = stream;
    long_bursts = 1'b1;
    ready_pct = 100;
    link_fast = 1;
    stack_skew = 1'b0;
    stack_delay[STACKS-1] = 12;
    run_fab(400);
    w0   = mgr_w_beats;
    r0   = sub_r_beats;
    s0   = s_beats_rx;
    fab0 = fab_cycles;
    run_fab(3000);
    beats = (mgr_w_beats - w0) + (sub_r_beats - r0) + (s_beats_rx - s0);
    $display("tb_proto: saturated %s %0d beats in %0d fabric cycles", name, beats,
             fab_cycles - fab0);
    if (beats * 100 < (fab_cycles - fab0) * 90)
      fail($sformatf("saturated %s below 0.9 beats per clock", name));
  endtask

  always @(posedge fab_clk) begin
    if (fab_rst_n && m_wvalid && m_wready) mgr_w_beats++;
    if (fab_rst_n && s_rvalid && s_rready) sub_r_beats++;
  end

  task automatic clear_fabric_model();
    for (int i = 0; i < IDS_USED; i++) begin
      wr_exp[i].delete();
      rd_exp[i].delete();
    end
    mgr_aw_exp.delete();
    mgr_ar_exp.delete();
    w_send.delete();
    slv_w.delete();
    slv_b.delete();
    slv_r.delete();
    s_exp.delete();
    w_beat  = 0;
    r_beat  = 0;
    s_idx   = 0;
    to_open = 1'b0;
    s_pkt += 100;
  endtask

  task automatic drain(int unsigned cycles);
    issue_writes = 1'b0;
    issue_reads = 1'b0;
    issue_stream = 1'b0;
    long_bursts = 1'b0;
    ready_pct = 70;
    link_fast = 0;
    run_fab(cycles);
    for (int i = 0; i < IDS_USED; i++) begin
      if (wr_exp[i].size() != 0)
        fail($sformatf("%0d writes of id %0d never answered", wr_exp[i].size(), i));
      if (rd_exp[i].size() != 0)
        fail($sformatf("%0d reads of id %0d never answered", rd_exp[i].size(), i));
    end
    foreach (s_exp[j])
      if (!s_exp[j].maybe_lost)
        fail($sformatf("stream packet %0d beat %0d lost", s_exp[j].pkt, s_exp[j].idx));
    s_exp.delete();
  endtask

  initial begin
    int unsigned beats;
    ll_ctrl = '{link_reset: 1'b1, failed: 1'b0, active: 1'b0, resume: 1'b0};
    txq_pop = '0;
    rxb_commit = '0;
    for (int s = 0; s < STACKS; s++) for (int ch = 0; ch < NUM_CH; ch++) wpos[s][ch] = '0;
    if ($test$plusargs("slow_link")) link_period = 3.75ns;
    stack_skew = 1'b1;
    repeat (4) @(posedge fab_clk);
    fab_rst_n = 1'b1;
    repeat (3) @(posedge link_clk);
    link_rst_n <= 1'b1;
    repeat (40) @(posedge link_clk);
    ll_ctrl.link_reset <= 1'b0;

    // mixed traffic with backpressure, the matchers at their reset value
    run_fab(6000);
    for (int st = 0; st < STACKS; st++) begin
      for (int n = 0; n < STREAM_SETS; n++) reset_streams[n] += streams_seen[st][n];
    end
    match_changes_on = 1'b1;

    // link reset with bursts open in both ports
    issue_writes = 1'b1;
    long_bursts  = 1'b0;
    run_fab(50);
    link_reset_event(60);
    run_fab(4000);

    // link domain reset alone
    @(negedge link_clk);
    mark_event();
    link_rst_n = 1'b0;
    ll_ctrl.link_reset <= 1'b1;
    force_link_reset = 1'b1;
    repeat ($urandom_range(3, 20)) @(negedge link_clk);
    link_rst_n = 1'b1;
    first_after_link = 1;
    repeat (50) @(posedge link_clk);
    force_link_reset = 1'b0;
    ll_ctrl.link_reset <= 1'b0;
    link_quiet = 40;
    run_fab(4000);

    // fabric domain reset alone
    @(negedge fab_clk);
    fab_rst_n = 1'b0;
    mark_event();
    repeat ($urandom_range(1, 12)) @(negedge fab_clk);
    clear_fabric_model();
    fab_rst_n = 1'b1;
    first_after_fab = 1;
    @(posedge fab_clk);
    #0.2ns first_after_fab = 0;
    run_fab(5000);

    // failed, then a fresh link
    @(posedge link_clk);
    mark_event();
    in_failed = 1'b1;
    ll_ctrl.failed <= 1'b1;
    run_fab(3000);
    @(posedge link_clk);
    ll_ctrl.failed <= 1'b0;
    link_reset_event(60);
    in_failed = 1'b0;
    run_fab(4000);

    // retrain that keeps the link layer
    @(posedge link_clk);
    retrain = 1'b1;
    repeat (300) @(posedge link_clk);
    retrain = 1'b0;
    run_fab(3000);

    // Whether a loss above met a stream packet open at the output is left to chance, so
    // where none did, further losses are timed to meet one.
    for (int attempt = 0; attempt < 8 && s_closed == 0; attempt++) begin
      for (int waited = 0; waited < 3000 && !to_open; waited++) run_fab(1);
      link_reset_event(60);
      run_fab(3000);
    end

    // saturated single channels
    drain(3000);
    saturate("write data", 1'b1, 1'b0, 1'b0, beats);
    drain(2000);
    saturate("read data", 1'b0, 1'b1, 1'b0, beats);
    drain(2000);
    saturate("stream", 1'b0, 1'b0, 1'b1, beats);
    drain(3000);

    if (wr_done < 200 || rd_done < 200 || s_beats_rx < 200)
      fail($sformatf(
           "too little traffic: %0d writes, %0d reads, %0d stream beats",
           wr_done,
           rd_done,
           s_beats_rx
           ));
    if (wr_err == 0 || rd_err == 0 || fills == 0 || s_closed == 0)
      fail($sformatf(
           "a link loss completion was not exercised: %0d %0d %0d %0d",
           wr_err,
           rd_err,
           fills,
           s_closed
           ));
    if (open_bursts == 0 || partial_reads == 0)
      fail($sformatf(
           "no link loss met an open burst (%0d) or a partly delivered read (%0d)",
           open_bursts,
           partial_reads
           ));
    if (cnt_stream_drop < s_closed)
      fail($sformatf("stream drop count %0d below %0d closures", cnt_stream_drop, s_closed));
    $display("tb_proto: link losses met %0d open bursts and %0d partly delivered reads",
             open_bursts, partial_reads);
    $display("tb_proto: largest commit step %0d entries", max_commit_step);
    $display("tb_proto: requests held after a link loss for %0d subordinate and %0d manager cycles",
             sub_waits, mgr_waits);
    if (sub_waits == 0 || mgr_waits == 0)
      fail("no request was held back after a link loss at one of the ports");
    $display("tb_proto: stream packets held after a link loss for %0d cycles", stream_waits);
    if (stream_waits == 0) fail("no stream packet was held back after a link loss");
    if (max_commit_step < 4) fail("commits never jumped by several entries");
    $display("tb_proto: %0d stream beats taken while the link was not active", down_accepts);
    if (down_accepts == 0) fail("no stream beat was taken while the link was not active");
    if (STACKS > 1) begin
      $display(
          "tb_proto: %0d stack pauses, channels held %0d cycles at a deal turn and %0d at a merge turn",
          stack_pauses, deal_holds, merge_holds);
      for (int s = 0; s < STACKS; s++) begin
        $display("tb_proto: stack %0d carried AW %0d W %0d B %0d AR %0d R %0d S %0d", s,
                 dealt_checked[s][CH_AW], dealt_checked[s][CH_W], dealt_checked[s][CH_B],
                 dealt_checked[s][CH_AR], dealt_checked[s][CH_R], dealt_checked[s][CH_S]);
      end
      if (stack_pauses == 0 || deal_holds == 0 || merge_holds == 0)
        fail("no stack pause, or no channel held at a deal or merge turn");
      $display("tb_proto: merge holds %0d and %0d entries (stack 0 and 1), counted by the unit in each of %0d clocks",
               held_total[0], held_total[1], held_checked);
      if (held_total[0] == 0 || held_total[1] == 0 || held_checked == 0)
        fail("the merge held no entry of one stack");
      for (int s = 0; s < STACKS; s++) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (dealt_checked[s][ch] == 0)
            fail($sformatf("stack %0d never carried %s", s, channel_name(ch)));
        end
      end
    end
    for (int st = 0; st < STACKS; st++) begin
      $display("tb_proto: stack %0d sent stream beats in classes 0 to 3: %0d %0d %0d %0d", st,
               streams_seen[st][0], streams_seen[st][1], streams_seen[st][2], streams_seen[st][3]);
    end
    if (CRYPTO != 0) begin
      $display("tb_proto: %0d matcher changes, %0d beats before the first, in classes 0 to 3: %0d %0d %0d %0d",
               match_changes, reset_streams[0] + reset_streams[1] + reset_streams[2] +
               reset_streams[3], reset_streams[0], reset_streams[1], reset_streams[2],
               reset_streams[3]);
      $display("tb_proto: %0d beats whose own tdest would classify elsewhere, %0d first beats in a matcher change",
               off_class_beats, lag_heads);
      $display("tb_proto: matchers reached the fabric side at most %.1f ns after a change (window %.1f ns)",
               match_lag_max / 1ns, match_lag() / 1ns);
      if (reset_streams[1] == 0 || reset_streams[0] + reset_streams[2] + reset_streams[3] != 0)
        fail("the reset matchers did not put every beat of the first phase in stream 1");
      for (int st = 0; st < STACKS; st++) begin
        for (int n = 1; n < STREAM_SETS; n++) begin
          if (streams_seen[st][n] == 0) fail($sformatf("stack %0d never sent stream %0d", st, n));
        end
      end
      if (match_changes < 4) fail($sformatf("only %0d matcher changes", match_changes));
      if (off_class_beats == 0) fail("no packet changed its tdest to another class");
      if (match_lag_max > match_lag()) fail("the matchers crossed later than the window allows");
    end else begin
      for (int st = 0; st < STACKS; st++) begin
        if (streams_seen[st][0] == 0) fail($sformatf("stack %0d sent no stream beat", st));
      end
    end
    $display(
        "tb_proto: %s, %0d writes (%0d SLVERR), %0d reads (%0d SLVERR), %0d stream beats, %0d fills, %0d closures, %0d drops counted",
        errors == 0 ? "PASS" : "FAIL", wr_done, wr_err, rd_done, rd_err, s_beats_rx, fills,
        s_closed, cnt_stream_drop);
    if (errors != 0) $fatal(1, "tb_proto: %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "tb_proto: watchdog");
  end

  // The matchers change only while the link is not active, and a link-domain reset returns them to
  // the reset value. The first phase keeps the reset value throughout. These processes stay at the
  // end of the module, so that the random streams of the processes above do not move.
  always @(negedge link_clk) begin
    if (CRYPTO != 0) begin
      if (!link_rst_n) begin
        change_match(CRYPT_MATCH_DEFAULT);
        match_changed_at = $realtime;
        foreach (match_replaced_at[i]) begin
          if ($realtime - match_replaced_at[i] < match_lag()) match_replaced_at[i] = $realtime;
        end
      end else if (match_changes_on && !ll_ctrl.active && chance(3)) begin
        change_match(random_match());
      end
    end
  end

  always @(posedge fab_clk) begin
    if (CRYPTO != 0 && match_lag_open && u_dut.fab_match_valid) begin
      if (u_dut.fab_match == crypt_match) begin
        if ($realtime - match_changed_at > match_lag_max)
          match_lag_max = $realtime - match_changed_at;
        match_lag_open = 1'b0;
      end
    end
  end

endmodule
