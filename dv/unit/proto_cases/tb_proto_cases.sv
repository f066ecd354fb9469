`timescale 1ps / 1ps

module tb_proto_cases;
  import rd2d_pkg::*;

  localparam int FAB_PS = 1876;
  localparam int LINK_PS = 1931;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RESET_CYCLES = 80;

`ifdef RD2D_PROTO_STACKS2
  localparam int STACKS = 2;
`else
  localparam int STACKS = 1;
`endif

  typedef struct {
    logic [ID_W-1:0]  id;
    logic [LEN_W-1:0] len;
    int               done;
    bit               lost;
    bit               local_err;
  } sub_txn_t;

  typedef struct {
    logic [ID_W-1:0]  id;
    logic [LEN_W-1:0] len;
    int               done;
    int               session;
  } mgr_txn_t;

  string test_name;
  int fab_cycles = 0;
  int errors = 0;
  int checks = 0;

  `define FAIL(msg) begin errors++; $error("%s @%0t: %s", test_name, $time, msg); end
  `define CHECK(cond, msg) begin checks++; if (!(cond)) `FAIL(msg) end
  `define WAIT_FAB(cond, limit, what) \
    begin \
      int waited = 0; \
      while (!(cond)) begin \
        @(posedge fab_clk); \
        waited++; \
        if (waited > (limit)) begin \
          dump_state(); \
          $fatal(1, "%s @%0t: hang, %0d fabric cycles waiting for %s", test_name, $time, limit, what); \
        end \
      end \
    end

  // clocks and resets
  logic fab_clk = 1'b0;
  logic link_clk = 1'b0;
  logic fab_rst_n = 1'b0;
  logic link_rst_n = 1'b0;
  ll_ctrl_t ll_ctrl = '0;

  initial begin
    #($urandom_range(FAB_PS - 1));
    forever #(FAB_PS / 2) fab_clk = ~fab_clk;
  end

  initial begin
    #($urandom_range(LINK_PS - 1));
    forever #(LINK_PS / 2) link_clk = ~link_clk;
  end

  // subordinate port, driven by the local manager
  logic s_awvalid = 1'b0;
  ax_req_t s_aw = '0;
  logic s_wvalid = 1'b0;
  w_beat_t s_w = '0;
  logic s_bready = 1'b0;
  logic s_arvalid = 1'b0;
  ax_req_t s_ar = '0;
  logic s_rready = 1'b0;

  logic o_s_axi_awready, o_s_axi_wready, o_s_axi_bvalid, o_s_axi_arready, o_s_axi_rvalid;
  logic [ID_W-1:0] o_s_axi_bid, o_s_axi_rid;
  logic [1:0] o_s_axi_bresp, o_s_axi_rresp;
  logic [DATA_W-1:0] o_s_axi_rdata;
  logic o_s_axi_rlast;

  // manager port, answered by the local subordinate
  logic m_awready = 1'b0;
  logic m_wready = 1'b0;
  logic m_bvalid = 1'b0;
  b_rsp_t m_b = '0;
  logic m_arready = 1'b0;
  logic m_rvalid = 1'b0;
  r_beat_t m_r = '0;

  logic o_m_axi_awvalid, o_m_axi_wvalid, o_m_axi_bready, o_m_axi_arvalid, o_m_axi_rready;
  ax_req_t m_aw_out, m_ar_out;
  logic [DATA_W-1:0] o_m_axi_wdata;
  logic [STRB_W-1:0] o_m_axi_wstrb;
  logic o_m_axi_wlast;

  // stream ports
  logic si_valid = 1'b0;
  s_beat_t si = '0;
  logic so_ready = 1'b0;
  logic o_s_axis_tready, o_m_axis_tvalid, o_m_axis_tlast;
  logic [ DATA_W-1:0] o_m_axis_tdata;
  logic [TDEST_W-1:0] o_m_axis_tdest;
  logic [TUSER_W-1:0] o_m_axis_tuser;

  // link side
  logic [STACKS-1:0][MSG_PER_FLIT-1:0] txq_aw_valid, txq_w_valid, txq_b_valid, txq_ar_valid;
  logic [STACKS-1:0][MSG_PER_FLIT-1:0] txq_r_valid, txq_s_valid;
  ax_req_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_aw, txq_ar;
  w_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_w;
  b_rsp_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_b;
  r_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_r;
  s_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] txq_s;
  logic [STACKS-1:0][NUM_CH-1:0] pop_en = '0;
  logic [STACKS-1:0][1:0] txq_aw_pop, txq_w_pop, txq_b_pop, txq_ar_pop, txq_r_pop, txq_s_pop;

  logic [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_aw_we = '0, rxb_w_we = '0, rxb_ar_we = '0;
  logic [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_r_we = '0, rxb_s_we = '0;
  logic [STACKS-1:0][B_PER_SLOT-1:0] rxb_b_we = '0;
  logic [STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] rxb_aw_addr = '0, rxb_w_addr = '0;
  logic [STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] rxb_ar_addr = '0, rxb_r_addr = '0;
  logic [STACKS-1:0][MSG_PER_FLIT-1:0][RXB_PTR_W-2:0] rxb_s_addr = '0;
  logic [STACKS-1:0][  B_PER_SLOT-1:0][RXB_PTR_W-2:0] rxb_b_addr = '0;
  ax_req_t [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_aw_data = '0, rxb_ar_data = '0;
  w_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_w_data = '0;
  b_rsp_t [STACKS-1:0][B_PER_SLOT-1:0] rxb_b_data = '0;
  r_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_r_data = '0;
  s_beat_t [STACKS-1:0][MSG_PER_FLIT-1:0] rxb_s_data = '0;
  logic [STACKS-1:0][NUM_CH-1:0][RXB_PTR_W-1:0] rxb_commit = '0;
  logic [STACKS-1:0][NUM_CH-1:0][RXB_PTR_W-1:0] rxb_commit_next = '0;
  logic [STACKS-1:0][NUM_CH-1:0][RXB_PTR_W-1:0] rxb_rdptr;
  logic [31:0] cnt_stream_drop;
  logic fab_down;

  rd2d_proto #(
      .STACKS(STACKS)
  ) dut (
      .i_fab_clk        (fab_clk),
      .i_fab_rst_n      (fab_rst_n),
      .i_link_clk       (link_clk),
      .i_link_rst_n     (link_rst_n),
      .i_ll_ctrl        (ll_ctrl),
      .i_crypt_match    (CRYPT_MATCH_DEFAULT),
      .i_s_axi_awvalid  (s_awvalid),
      .o_s_axi_awready  (o_s_axi_awready),
      .i_s_axi_awid     (s_aw.id),
      .i_s_axi_awaddr   (s_aw.addr),
      .i_s_axi_awlen    (s_aw.len),
      .i_s_axi_awsize   (s_aw.size),
      .i_s_axi_awburst  (s_aw.burst),
      .i_s_axi_awlock   (s_aw.lock),
      .i_s_axi_awcache  (s_aw.cache),
      .i_s_axi_awprot   (s_aw.prot),
      .i_s_axi_awqos    (s_aw.qos),
      .i_s_axi_awregion (s_aw.region),
      .i_s_axi_wvalid   (s_wvalid),
      .o_s_axi_wready   (o_s_axi_wready),
      .i_s_axi_wdata    (s_w.data),
      .i_s_axi_wstrb    (s_w.strb),
      .i_s_axi_wlast    (s_w.last),
      .o_s_axi_bvalid   (o_s_axi_bvalid),
      .i_s_axi_bready   (s_bready),
      .o_s_axi_bid      (o_s_axi_bid),
      .o_s_axi_bresp    (o_s_axi_bresp),
      .i_s_axi_arvalid  (s_arvalid),
      .o_s_axi_arready  (o_s_axi_arready),
      .i_s_axi_arid     (s_ar.id),
      .i_s_axi_araddr   (s_ar.addr),
      .i_s_axi_arlen    (s_ar.len),
      .i_s_axi_arsize   (s_ar.size),
      .i_s_axi_arburst  (s_ar.burst),
      .i_s_axi_arlock   (s_ar.lock),
      .i_s_axi_arcache  (s_ar.cache),
      .i_s_axi_arprot   (s_ar.prot),
      .i_s_axi_arqos    (s_ar.qos),
      .i_s_axi_arregion (s_ar.region),
      .o_s_axi_rvalid   (o_s_axi_rvalid),
      .i_s_axi_rready   (s_rready),
      .o_s_axi_rid      (o_s_axi_rid),
      .o_s_axi_rdata    (o_s_axi_rdata),
      .o_s_axi_rresp    (o_s_axi_rresp),
      .o_s_axi_rlast    (o_s_axi_rlast),
      .o_m_axi_awvalid  (o_m_axi_awvalid),
      .i_m_axi_awready  (m_awready),
      .o_m_axi_awid     (m_aw_out.id),
      .o_m_axi_awaddr   (m_aw_out.addr),
      .o_m_axi_awlen    (m_aw_out.len),
      .o_m_axi_awsize   (m_aw_out.size),
      .o_m_axi_awburst  (m_aw_out.burst),
      .o_m_axi_awlock   (m_aw_out.lock),
      .o_m_axi_awcache  (m_aw_out.cache),
      .o_m_axi_awprot   (m_aw_out.prot),
      .o_m_axi_awqos    (m_aw_out.qos),
      .o_m_axi_awregion (m_aw_out.region),
      .o_m_axi_wvalid   (o_m_axi_wvalid),
      .i_m_axi_wready   (m_wready),
      .o_m_axi_wdata    (o_m_axi_wdata),
      .o_m_axi_wstrb    (o_m_axi_wstrb),
      .o_m_axi_wlast    (o_m_axi_wlast),
      .i_m_axi_bvalid   (m_bvalid),
      .o_m_axi_bready   (o_m_axi_bready),
      .i_m_axi_bid      (m_b.id),
      .i_m_axi_bresp    (m_b.resp),
      .o_m_axi_arvalid  (o_m_axi_arvalid),
      .i_m_axi_arready  (m_arready),
      .o_m_axi_arid     (m_ar_out.id),
      .o_m_axi_araddr   (m_ar_out.addr),
      .o_m_axi_arlen    (m_ar_out.len),
      .o_m_axi_arsize   (m_ar_out.size),
      .o_m_axi_arburst  (m_ar_out.burst),
      .o_m_axi_arlock   (m_ar_out.lock),
      .o_m_axi_arcache  (m_ar_out.cache),
      .o_m_axi_arprot   (m_ar_out.prot),
      .o_m_axi_arqos    (m_ar_out.qos),
      .o_m_axi_arregion (m_ar_out.region),
      .i_m_axi_rvalid   (m_rvalid),
      .o_m_axi_rready   (o_m_axi_rready),
      .i_m_axi_rid      (m_r.id),
      .i_m_axi_rdata    (m_r.data),
      .i_m_axi_rresp    (m_r.resp),
      .i_m_axi_rlast    (m_r.last),
      .i_s_axis_tvalid  (si_valid),
      .o_s_axis_tready  (o_s_axis_tready),
      .i_s_axis_tdata   (si.data),
      .i_s_axis_tlast   (si.last),
      .i_s_axis_tdest   (si.dest),
      .i_s_axis_tuser   (si.user),
      .o_m_axis_tvalid  (o_m_axis_tvalid),
      .i_m_axis_tready  (so_ready),
      .o_m_axis_tdata   (o_m_axis_tdata),
      .o_m_axis_tlast   (o_m_axis_tlast),
      .o_m_axis_tdest   (o_m_axis_tdest),
      .o_m_axis_tuser   (o_m_axis_tuser),
      .o_txq_aw_valid   (txq_aw_valid),
      .o_txq_aw         (txq_aw),
      .i_txq_aw_pop     (txq_aw_pop),
      .o_txq_w_valid    (txq_w_valid),
      .o_txq_w          (txq_w),
      .i_txq_w_pop      (txq_w_pop),
      .o_txq_b_valid    (txq_b_valid),
      .o_txq_b          (txq_b),
      .i_txq_b_pop      (txq_b_pop),
      .o_txq_ar_valid   (txq_ar_valid),
      .o_txq_ar         (txq_ar),
      .i_txq_ar_pop     (txq_ar_pop),
      .o_txq_r_valid    (txq_r_valid),
      .o_txq_r          (txq_r),
      .i_txq_r_pop      (txq_r_pop),
      .o_txq_s_valid    (txq_s_valid),
      .o_txq_s          (txq_s),
      .i_txq_s_pop      (txq_s_pop),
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
      .o_ev_held        (),
      .o_cnt_stream_drop(cnt_stream_drop),
      .o_fab_down       (fab_down)
  );

  // model state
  sub_txn_t sub_rd[$];
  sub_txn_t sub_wr[$];
  r_beat_t exp_r[$];
  b_rsp_t exp_b[$];
  ax_req_t exp_txq_aw[$];
  ax_req_t exp_txq_ar[$];
  w_beat_t exp_txq_w[$];
  s_beat_t exp_txq_s[$];
  bit sub_wait_up = 1'b0;
  bit failed_mode = 1'b0;

  mgr_txn_t mgr_wr[$];
  mgr_txn_t mgr_rd[$];
  ax_req_t exp_m_aw[$];
  ax_req_t exp_m_ar[$];
  w_beat_t exp_m_w[$];
  b_rsp_t exp_txq_b[$];
  r_beat_t exp_txq_r[$];
  int session = 0;
  int m_aw_old_presented = 0;
  int m_ar_old_presented = 0;

  s_beat_t exp_m_s[$];
  bit s_in_open = 1'b0;
  bit s_in_dropping = 1'b0;
  bit s_out_open = 1'b0;
  s_beat_t s_out_last_beat;
  int drop_expected = 0;
  bit s_loss_due = 1'b0;
  bit s_wait_up = 1'b0;
  int s_heads_held = 0;
  int s_cut_losses = 0;

  // agent queues and knobs
  ax_req_t drv_aw[$];
  ax_req_t drv_ar[$];
  w_beat_t drv_w[$];
  s_beat_t drv_s[$];
  bit s_steady = 1'b0;
  b_rsp_t m_b_todo[$];
  r_beat_t m_r_todo[$];
  bit auto_b = 1'b1;
  bit auto_r = 1'b1;
  bit rready_hold = 1'b0;
  int ready_pct = 70;

  // outstanding-limit check, counted per class (writes, reads)
  bit limit_check = 1'b0;
  int limit_below[2] = '{0, 0};
  int limit_at[2] = '{0, 0};
  int limit_misses = 0;

  // Entries of every channel are carried in one width. W, R and stream beats keep
  // their LAST flag in the top bit.
  typedef logic [$bits(w_beat_t)-1:0] entry_t;

  entry_t rxq[STACKS][NUM_CH][$];
  int rx_wpos[STACKS][NUM_CH];
  bit rx_stop = 1'b0;
  bit pop_stop = 1'b0;
  bit link_auto = 1'b1;
  ax_req_t link_aw_seen[$];
  int link_w_count = 0;

  // requests the link has taken and left for a test to answer
  ax_req_t link_b_owed[$];
  ax_req_t link_r_owed[$];

  function automatic void dump_state();
    $display(
        "state: sub_rd %0d sub_wr %0d exp_r %0d exp_b %0d txq aw %0d w %0d ar %0d s %0d b %0d r %0d",
        sub_rd.size(), sub_wr.size(), exp_r.size(), exp_b.size(), exp_txq_aw.size(),
        exp_txq_w.size(), exp_txq_ar.size(), exp_txq_s.size(), exp_txq_b.size(), exp_txq_r.size());
    $display(
        "state: mgr_wr %0d mgr_rd %0d m_aw %0d m_ar %0d m_w %0d m_s %0d drv aw %0d w %0d ar %0d s %0d",
        mgr_wr.size(), mgr_rd.size(), exp_m_aw.size(), exp_m_ar.size(), exp_m_w.size(),
        exp_m_s.size(), drv_aw.size(), drv_w.size(), drv_ar.size(), drv_s.size());
    foreach (sub_wr[i])
    $display(
        "state: write %0d id %0d len %0d taken %0d lost %0d",
        i,
        sub_wr[i].id,
        sub_wr[i].len,
        sub_wr[i].done,
        sub_wr[i].lost
    );
    foreach (sub_rd[i])
    $display(
        "state: read %0d id %0d len %0d delivered %0d lost %0d",
        i,
        sub_rd[i].id,
        sub_rd[i].len,
        sub_rd[i].done,
        sub_rd[i].lost
    );
    foreach (mgr_wr[i])
    $display(
        "state: manager write %0d id %0d len %0d beats %0d session %0d of %0d",
        i,
        mgr_wr[i].id,
        mgr_wr[i].len,
        mgr_wr[i].done,
        mgr_wr[i].session,
        session
    );
  endfunction

  bit verbose = 1'b0;

  function automatic void note(string what);
    if (verbose) $display("%0t %s", $time, what);
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int i = 0; i < DATA_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function automatic ax_req_t make_req(logic [ID_W-1:0] id, logic [LEN_W-1:0] len);
    ax_req_t req;
    req.addr = {$urandom, $urandom & 32'hFFFF_F000};
    req.id = id;
    req.len = len;
    req.size = 3'd7;
    req.burst = 2'b01;
    req.lock = 1'b0;
    req.cache = 4'($urandom);
    req.prot = 3'($urandom);
    req.qos = 4'($urandom);
    req.region = 4'($urandom);
    return req;
  endfunction

  function automatic w_beat_t make_w(bit last, bit partial);
    w_beat_t beat;
    beat.data = random_data();
    beat.strb = '1;
    if (partial) for (int i = 0; i < STRB_W / 32; i++) beat.strb[32*i+:32] = $urandom | 32'h1;
    beat.last = last;
    return beat;
  endfunction

  function automatic r_beat_t make_r(logic [ID_W-1:0] id, logic [1:0] resp, bit last);
    r_beat_t beat;
    beat.data = random_data();
    beat.id   = id;
    beat.resp = resp;
    beat.last = last;
    return beat;
  endfunction

  function automatic s_beat_t make_s(logic [TDEST_W-1:0] dest, logic [TUSER_W-1:0] user, bit last);
    s_beat_t beat;
    beat.stream = '0;
    beat.data = random_data();
    beat.dest = dest;
    beat.user = user;
    beat.last = last;
    return beat;
  endfunction

  function automatic int count_lost(ref sub_txn_t txns[$]);
    int n = 0;
    foreach (txns[i]) if (txns[i].lost) n++;
    return n;
  endfunction

  function automatic bit mgr_old_pending();
    foreach (mgr_wr[i]) if (mgr_wr[i].session != session) return 1'b1;
    foreach (mgr_rd[i]) if (mgr_rd[i].session != session) return 1'b1;
    return 1'b0;
  endfunction

  // subordinate port model
  function automatic void sub_aw_accept(ax_req_t req);
    sub_txn_t txn;
    `CHECK(count_lost(sub_wr) == 0, $sformatf(
           "AW id %0d accepted while writes from before the link loss are open", req.id))
    `CHECK(!sub_wait_up || failed_mode, $sformatf(
           "AW id %0d accepted after a link loss before the link is up", req.id))
    txn = '{id: req.id, len: req.len, done: 0, lost: 1'b0, local_err: failed_mode};
    sub_wr.push_back(txn);
    if (failed_mode) exp_b.push_back('{id: req.id, resp: RESP_SLVERR});
    else exp_txq_aw.push_back(req);
  endfunction

  function automatic void sub_w_accept(w_beat_t beat);
    int idx = -1;
    foreach (sub_wr[i]) if (idx < 0 && sub_wr[i].done < int'(sub_wr[i].len) + 1) idx = i;
    checks++;
    if (idx < 0) begin
      `FAIL("W beat accepted before the AW of its write")
      return;
    end
    sub_wr[idx].done++;
    if (!sub_wr[idx].lost && !sub_wr[idx].local_err) exp_txq_w.push_back(beat);
  endfunction

  function automatic void sub_ar_accept(ax_req_t req);
    sub_txn_t txn;
    `CHECK(count_lost(sub_rd) == 0, $sformatf(
           "AR id %0d accepted while reads from before the link loss are open", req.id))
    `CHECK(!sub_wait_up || failed_mode, $sformatf(
           "AR id %0d accepted after a link loss before the link is up", req.id))
    txn = '{id: req.id, len: req.len, done: 0, lost: 1'b0, local_err: failed_mode};
    sub_rd.push_back(txn);
    if (failed_mode)
      for (int beat = 0; beat <= int'(req.len); beat++)
      exp_r.push_back('{last: beat == int'(req.len), resp: RESP_SLVERR, id: req.id, data: '0});
    else exp_txq_ar.push_back(req);
  endfunction

  function automatic void sub_b_seen(b_rsp_t rsp);
    int idx = -1;
    checks++;
    if (exp_b.size() == 0) begin
      `FAIL($sformatf("unexpected B id %0d resp %0d", rsp.id, rsp.resp))
      return;
    end
    `CHECK(
        rsp == exp_b[0], $sformatf(
        "B id %0d resp %0d, expected id %0d resp %0d", rsp.id, rsp.resp, exp_b[0].id, exp_b[0].resp
        ))
    void'(exp_b.pop_front());
    foreach (sub_wr[i]) if (idx < 0 && sub_wr[i].id == rsp.id) idx = i;
    if (idx < 0) return;
    `CHECK(sub_wr[idx].done == int'(sub_wr[idx].len) + 1, $sformatf(
           "B id %0d given after %0d of %0d W beats", rsp.id, sub_wr[idx].done, sub_wr[idx].len + 1
           ))
    sub_wr.delete(idx);
  endfunction

  function automatic void sub_r_seen(r_beat_t beat);
    int idx = -1;
    checks++;
    if (exp_r.size() == 0) begin
      `FAIL($sformatf("unexpected R id %0d resp %0d last %0d", beat.id, beat.resp, beat.last))
      return;
    end
    if (beat != exp_r[0])
      `FAIL($sformatf(
            "R id %0d resp %0d last %0d data %0s, expected id %0d resp %0d last %0d data %0s",
            beat.id,
            beat.resp,
            beat.last,
            beat.data == exp_r[0].data ? "same" : "differs",
            exp_r[0].id,
            exp_r[0].resp,
            exp_r[0].last,
            exp_r[0].data == '0 ? "zero" : "given"
            ))
    void'(exp_r.pop_front());
    foreach (sub_rd[i]) if (idx < 0 && sub_rd[i].id == beat.id) idx = i;
    if (idx < 0) return;
    sub_rd[idx].done++;
    if (beat.last) sub_rd.delete(idx);
  endfunction

  // manager port model
  function automatic void mgr_aw_seen(ax_req_t req);
    mgr_txn_t txn;
    checks++;
    if (exp_m_aw.size() == 0) begin
      `FAIL($sformatf("unexpected AW id %0d at the manager port", req.id))
      return;
    end
    `CHECK(req == exp_m_aw[0], $sformatf(
           "manager AW id %0d len %0d, expected id %0d len %0d",
           req.id,
           req.len,
           exp_m_aw[0].id,
           exp_m_aw[0].len
           ))
    void'(exp_m_aw.pop_front());
    txn = '{id: req.id, len: req.len, done: 0, session: session};
    if (m_aw_old_presented > 0) begin
      m_aw_old_presented--;
      txn.session = session - 1;
    end else begin
      `CHECK(!mgr_old_pending(), $sformatf(
             "manager AW id %0d issued before the responses from before the link loss", req.id))
    end
    mgr_wr.push_back(txn);
  endfunction

  function automatic void mgr_w_seen(w_beat_t beat);
    int idx = -1;
    bit last;
    checks++;
    foreach (mgr_wr[i]) if (idx < 0 && mgr_wr[i].done < int'(mgr_wr[i].len) + 1) idx = i;
    if (idx < 0) begin
      `FAIL("manager W beat presented before the AW handshake of its write")
      return;
    end
    mgr_wr[idx].done++;
    last = mgr_wr[idx].done == int'(mgr_wr[idx].len) + 1;
    if (exp_m_w.size() == 0) begin
      `FAIL($sformatf("unexpected manager W beat %0d of write id %0d", mgr_wr[idx].done,
                      mgr_wr[idx].id))
    end else begin
      `CHECK(beat.data == exp_m_w[0].data && beat.strb == exp_m_w[0].strb, $sformatf(
             "manager W beat %0d of write id %0d: data or strobes differ (strobes %0s, expected %0s)",
             mgr_wr[idx].done,
             mgr_wr[idx].id,
             beat.strb == '0 ? "zero" : "set",
             exp_m_w[0].strb == '0 ? "zero" : "set"
             ))
      void'(exp_m_w.pop_front());
    end
    `CHECK(beat.last == last, $sformatf(
           "manager WLAST %0d on beat %0d of %0d", beat.last, mgr_wr[idx].done, mgr_wr[idx].len + 1
           ))
    if (last && auto_b) m_b_todo.push_back('{id: mgr_wr[idx].id, resp: RESP_OKAY});
  endfunction

  function automatic void mgr_ar_seen(ax_req_t req);
    mgr_txn_t txn;
    checks++;
    if (exp_m_ar.size() == 0) begin
      `FAIL($sformatf("unexpected AR id %0d at the manager port", req.id))
      return;
    end
    `CHECK(req == exp_m_ar[0], $sformatf(
           "manager AR id %0d len %0d, expected id %0d len %0d",
           req.id,
           req.len,
           exp_m_ar[0].id,
           exp_m_ar[0].len
           ))
    void'(exp_m_ar.pop_front());
    txn = '{id: req.id, len: req.len, done: 0, session: session};
    if (m_ar_old_presented > 0) begin
      m_ar_old_presented--;
      txn.session = session - 1;
    end else begin
      `CHECK(!mgr_old_pending(), $sformatf(
             "manager AR id %0d issued before the responses from before the link loss", req.id))
    end
    mgr_rd.push_back(txn);
    if (auto_r)
      for (int beat = 0; beat <= int'(req.len); beat++)
      m_r_todo.push_back(make_r(req.id, RESP_OKAY, beat == int'(req.len)));
  endfunction

  function automatic void mgr_b_taken(b_rsp_t rsp);
    int idx = -1;
    foreach (mgr_wr[i]) if (idx < 0 && mgr_wr[i].id == rsp.id) idx = i;
    if (idx < 0) return;
    if (mgr_wr[idx].session == session) exp_txq_b.push_back(rsp);
    mgr_wr.delete(idx);
  endfunction

  function automatic void mgr_r_taken(r_beat_t beat);
    int idx = -1;
    foreach (mgr_rd[i]) if (idx < 0 && mgr_rd[i].id == beat.id) idx = i;
    if (idx < 0) return;
    if (mgr_rd[idx].session == session) exp_txq_r.push_back(beat);
    if (beat.last) mgr_rd.delete(idx);
  endfunction

  // stream model
  function automatic void stream_in_taken(s_beat_t beat);
    if (!s_in_open && !s_in_dropping && !failed_mode)
      `CHECK(!s_wait_up, $sformatf(
             "stream packet to dest %0d taken after a link loss before the link is active",
             beat.dest))
    if (failed_mode || s_in_dropping) begin
      if (beat.last) begin
        drop_expected++;
        s_in_dropping = 1'b0;
      end
    end else begin
      exp_txq_s.push_back(beat);
      s_in_open = !beat.last;
    end
  endfunction

  function automatic void stream_out_seen(s_beat_t beat);
    checks++;
    if (exp_m_s.size() == 0) begin
      `FAIL($sformatf("unexpected stream output beat dest %0d last %0d", beat.dest, beat.last))
      return;
    end
    `CHECK(beat == exp_m_s[0], $sformatf(
           "stream output dest %0d user %0h last %0d, expected dest %0d user %0h last %0d",
           beat.dest,
           beat.user,
           beat.last,
           exp_m_s[0].dest,
           exp_m_s[0].user,
           exp_m_s[0].last
           ))
    void'(exp_m_s.pop_front());
    s_out_open = !beat.last;
    s_out_last_beat = beat;
  endfunction

  // completions owed at a link loss
  function automatic void model_link_loss();
    exp_r.delete();
    exp_b.delete();
    foreach (sub_rd[i]) begin
      sub_rd[i].lost = 1'b1;
      for (int beat = sub_rd[i].done; beat <= int'(sub_rd[i].len); beat++)
      exp_r.push_back('{last: beat == int'(sub_rd[i].len), resp: RESP_SLVERR, id: sub_rd[i].id,
                      data: '0});
    end
    foreach (sub_wr[i]) begin
      sub_wr[i].lost = 1'b1;
      exp_b.push_back('{id: sub_wr[i].id, resp: RESP_SLVERR});
    end
    exp_txq_aw.delete();
    exp_txq_ar.delete();
    exp_txq_w.delete();
    sub_wait_up = 1'b1;

    exp_m_w.delete();
    foreach (mgr_wr[i])
    for (int beat = mgr_wr[i].done; beat <= int'(mgr_wr[i].len); beat++)
    exp_m_w.push_back('{last: beat == int'(mgr_wr[i].len), strb: '0, data: '0});
    if (o_m_axi_awvalid && exp_m_aw.size() > 0) begin
      ax_req_t kept = exp_m_aw[0];
      exp_m_aw.delete();
      exp_m_aw.push_back(kept);
      m_aw_old_presented = 1;
      for (int beat = 0; beat <= int'(kept.len); beat++)
      exp_m_w.push_back('{last: beat == int'(kept.len), strb: '0, data: '0});
    end else exp_m_aw.delete();
    if (o_m_axi_arvalid && exp_m_ar.size() > 0) begin
      ax_req_t kept = exp_m_ar[0];
      exp_m_ar.delete();
      exp_m_ar.push_back(kept);
      m_ar_old_presented = 1;
    end else exp_m_ar.delete();
    exp_txq_b.delete();
    exp_txq_r.delete();
    link_aw_seen.delete();
    link_w_count = 0;
    link_b_owed.delete();
    link_r_owed.delete();
    session++;

    s_loss_due = 1'b1;
    exp_m_s.delete();
    if (s_out_open) begin
      exp_m_s.push_back('{stream: '0, last: 1'b1, user: s_out_last_beat.user,
                        dest: s_out_last_beat.dest, data: '0});
      drop_expected++;
    end
  endfunction

  // The stream input sees the loss when the fabric view of the link goes down. Every beat
  // taken before that is flushed with the send queues, and a packet still open is cut.
  function automatic void stream_in_loss();
    s_loss_due = 1'b0;
    if (s_in_open) begin
      s_in_dropping = 1'b1;
      s_cut_losses++;
    end
    s_in_open = 1'b0;
    exp_txq_s.delete();
    s_wait_up = 1'b1;
  endfunction

  // the local agents are reset with the fabric domain
  function automatic void model_fab_reset();
    sub_rd.delete();
    sub_wr.delete();
    exp_r.delete();
    exp_b.delete();
    sub_wait_up = 1'b0;
    mgr_wr.delete();
    mgr_rd.delete();
    exp_m_aw.delete();
    exp_m_ar.delete();
    exp_m_w.delete();
    m_aw_old_presented = 0;
    m_ar_old_presented = 0;
    exp_m_s.delete();
    s_in_open = 1'b0;
    s_in_dropping = 1'b0;
    s_out_open = 1'b0;
    drv_aw.delete();
    drv_ar.delete();
    drv_w.delete();
    drv_s.delete();
    m_b_todo.delete();
    m_r_todo.delete();
  endfunction

  // The partner deals what it sends to the stacks in turn, and restarts its turns at
  // a link reset together with the entries it has not yet written.
  int rx_turn  [NUM_CH];
  bit rx_second[NUM_CH];

  function automatic bit beats_channel(int ch);
    return ch == CH_W || ch == CH_R || ch == CH_S;
  endfunction

  // the stream field sits above LAST in a stream beat, so the field is taken by name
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

  function automatic void step_turn(int ch, entry_t value, ref int turn[NUM_CH],
                                    ref bit second[NUM_CH]);
    if (!beats_channel(ch) || entry_last(ch, value) || second[ch]) begin
      turn[ch]   = (turn[ch] + 1) % STACKS;
      second[ch] = 1'b0;
    end else begin
      second[ch] = 1'b1;
    end
  endfunction

  function automatic void link_deal(int ch, entry_t value);
    rxq[rx_turn[ch]][ch].push_back(value);
    step_turn(ch, value, rx_turn, rx_second);
  endfunction

  // link-side pushes into the receive buffers
  function automatic void link_send_aw(ax_req_t req);
    link_deal(CH_AW, entry_t'(req));
    exp_m_aw.push_back(req);
  endfunction

  function automatic void link_send_w(w_beat_t beat);
    link_deal(CH_W, entry_t'(beat));
    exp_m_w.push_back(beat);
  endfunction

  function automatic void link_send_ar(ax_req_t req);
    link_deal(CH_AR, entry_t'(req));
    exp_m_ar.push_back(req);
  endfunction

  function automatic void link_send_b(b_rsp_t rsp);
    link_deal(CH_B, entry_t'(rsp));
    exp_b.push_back(rsp);
  endfunction

  function automatic void link_send_r(r_beat_t beat);
    link_deal(CH_R, entry_t'(beat));
    exp_r.push_back(beat);
  endfunction

  function automatic void link_send_s(s_beat_t beat);
    link_deal(CH_S, entry_t'(beat));
    exp_m_s.push_back(beat);
  endfunction

  // fabric agents
  always @(posedge fab_clk) begin
    if (s_awvalid && o_s_axi_awready && fab_rst_n) s_awvalid <= 1'b0;
    if ((!s_awvalid || (o_s_axi_awready && fab_rst_n)) && drv_aw.size() > 0 && $urandom_range(
            3
        ) != 0) begin
      s_aw <= drv_aw.pop_front();
      s_awvalid <= 1'b1;
    end
    if (s_wvalid && o_s_axi_wready && fab_rst_n) s_wvalid <= 1'b0;
    if ((!s_wvalid || (o_s_axi_wready && fab_rst_n)) && drv_w.size() > 0 && $urandom_range(
            3
        ) != 0) begin
      s_w <= drv_w.pop_front();
      s_wvalid <= 1'b1;
    end
    if (s_arvalid && o_s_axi_arready && fab_rst_n) s_arvalid <= 1'b0;
    if ((!s_arvalid || (o_s_axi_arready && fab_rst_n)) && drv_ar.size() > 0 && $urandom_range(
            3
        ) != 0) begin
      s_ar <= drv_ar.pop_front();
      s_arvalid <= 1'b1;
    end
    if (si_valid && o_s_axis_tready && fab_rst_n) si_valid <= 1'b0;
    if ((!si_valid || (o_s_axis_tready && fab_rst_n)) && drv_s.size() > 0 &&
        (s_steady || $urandom_range(3) != 0)) begin
      si <= drv_s.pop_front();
      si_valid <= 1'b1;
    end
    if (m_bvalid && o_m_axi_bready && fab_rst_n) m_bvalid <= 1'b0;
    if ((!m_bvalid || (o_m_axi_bready && fab_rst_n)) && m_b_todo.size() > 0 && $urandom_range(
            3
        ) != 0) begin
      m_b <= m_b_todo.pop_front();
      m_bvalid <= 1'b1;
    end
    if (m_rvalid && o_m_axi_rready && fab_rst_n) m_rvalid <= 1'b0;
    if ((!m_rvalid || (o_m_axi_rready && fab_rst_n)) && m_r_todo.size() > 0 && $urandom_range(
            3
        ) != 0) begin
      m_r <= m_r_todo.pop_front();
      m_rvalid <= 1'b1;
    end
    s_bready  <= $urandom_range(99) < ready_pct;
    s_rready  <= $urandom_range(99) < ready_pct && !rready_hold;
    m_awready <= $urandom_range(99) < ready_pct;
    m_wready  <= $urandom_range(99) < ready_pct;
    m_arready <= $urandom_range(99) < ready_pct;
    so_ready  <= $urandom_range(99) < ready_pct;
  end

  // fabric handshakes into the model
  always @(posedge fab_clk) begin
    if (fab_rst_n) begin
      if (limit_check) check_outstanding_limit();
      if (s_awvalid && o_s_axi_awready) note($sformatf("sub AW id %0d len %0d", s_aw.id, s_aw.len));
      if (s_wvalid && o_s_axi_wready) note($sformatf("sub W last %0d", s_w.last));
      if (s_arvalid && o_s_axi_arready) note($sformatf("sub AR id %0d len %0d", s_ar.id, s_ar.len));
      if (o_s_axi_bvalid && s_bready)
        note($sformatf("sub B id %0d resp %0d", o_s_axi_bid, o_s_axi_bresp));
      if (o_s_axi_rvalid && s_rready)
        note($sformatf("sub R id %0d resp %0d last %0d", o_s_axi_rid, o_s_axi_rresp, o_s_axi_rlast
             ));
      if (o_m_axi_awvalid && m_awready)
        note($sformatf("mgr AW id %0d len %0d", m_aw_out.id, m_aw_out.len));
      if (o_m_axi_wvalid && m_wready)
        note($sformatf(
             "mgr W last %0d strb %0s", o_m_axi_wlast, o_m_axi_wstrb == '0 ? "zero" : "set"));
      if (o_m_axi_arvalid && m_arready)
        note($sformatf("mgr AR id %0d len %0d", m_ar_out.id, m_ar_out.len));
      if (m_bvalid && o_m_axi_bready) note($sformatf("mgr B id %0d", m_b.id));
      if (m_rvalid && o_m_axi_rready) note($sformatf("mgr R id %0d last %0d", m_r.id, m_r.last));
      if (s_awvalid && o_s_axi_awready) sub_aw_accept(s_aw);
      if (s_wvalid && o_s_axi_wready) sub_w_accept(s_w);
      if (s_arvalid && o_s_axi_arready) sub_ar_accept(s_ar);
      if (o_s_axi_bvalid && s_bready) sub_b_seen('{id: o_s_axi_bid, resp: o_s_axi_bresp});
      if (o_s_axi_rvalid && s_rready)
        sub_r_seen('{last: o_s_axi_rlast, resp: o_s_axi_rresp, id: o_s_axi_rid,
                   data: o_s_axi_rdata});
      if (o_m_axi_awvalid && m_awready) mgr_aw_seen(m_aw_out);
      if (o_m_axi_wvalid && m_wready)
        mgr_w_seen('{last: o_m_axi_wlast, strb: o_m_axi_wstrb, data: o_m_axi_wdata});
      if (o_m_axi_arvalid && m_arready) mgr_ar_seen(m_ar_out);
      if (m_bvalid && o_m_axi_bready) mgr_b_taken(m_b);
      if (m_rvalid && o_m_axi_rready) mgr_r_taken(m_r);
      if (s_loss_due && !dut.fab_up) stream_in_loss();
      if (s_wait_up && dut.fab_up && si_valid && !o_s_axis_tready && !s_in_open && !s_in_dropping)
        s_heads_held++;
      if (si_valid && o_s_axis_tready) stream_in_taken(si);
      if (o_m_axis_tvalid && so_ready)
        stream_out_seen('{stream: '0, last: o_m_axis_tlast, user: o_m_axis_tuser,
                          dest: o_m_axis_tdest, data: o_m_axis_tdata});
    end
  end

  // reset outputs and valid stability
  logic fab_rst_q = 1'b0;
  logic fab_rst_qq = 1'b0;
  logic [3:0] fab_stall_q = '0;
  logic [ID_W+1:0] s_b_q;
  logic [DATA_W+ID_W+2:0] s_r_q;
  ax_req_t m_aw_q, m_ar_q;
  logic [DATA_W+STRB_W:0] m_w_q;
  logic [DATA_W+TDEST_W+TUSER_W:0] m_s_q;

  wire [11:0] fab_vr = {
    o_s_axi_awready,
    o_s_axi_wready,
    o_s_axi_bvalid,
    o_s_axi_arready,
    o_s_axi_rvalid,
    o_m_axi_awvalid,
    o_m_axi_wvalid,
    o_m_axi_bready,
    o_m_axi_arvalid,
    o_m_axi_rready,
    o_s_axis_tready,
    o_m_axis_tvalid
  };

  always @(posedge fab_clk) begin
    if (fab_cycles > 2 && (!fab_rst_q || !fab_rst_qq)) begin
      checks++;
      if (fab_vr != '0)
        `FAIL($sformatf(
              "fabric ready/valid outputs %b high in reset or in the first cycle after it", fab_vr))
    end
    if (fab_rst_n && fab_rst_q) begin
      if (fab_stall_q[0])
        `CHECK(o_s_axi_bvalid && {o_s_axi_bid, o_s_axi_bresp} == s_b_q,
               "B dropped or changed while stalled")
      if (fab_stall_q[1])
        `CHECK(
            o_s_axi_rvalid && {o_s_axi_rid, o_s_axi_rresp, o_s_axi_rlast, o_s_axi_rdata} == s_r_q,
            "R dropped or changed while stalled")
      if (fab_stall_q[2])
        `CHECK(o_m_axi_awvalid && m_aw_out == m_aw_q, "manager AW dropped or changed while stalled")
      if (fab_stall_q[3])
        `CHECK(o_m_axi_arvalid && m_ar_out == m_ar_q, "manager AR dropped or changed while stalled")
    end
    fab_stall_q <= {o_m_axi_arvalid && !m_arready, o_m_axi_awvalid && !m_awready, o_s_axi_rvalid && !s_rready,
                    o_s_axi_bvalid && !s_bready} & {4{fab_rst_n}};
    s_b_q <= {o_s_axi_bid, o_s_axi_bresp};
    s_r_q <= {o_s_axi_rid, o_s_axi_rresp, o_s_axi_rlast, o_s_axi_rdata};
    m_aw_q <= m_aw_out;
    m_ar_q <= m_ar_out;
    fab_rst_q <= fab_rst_n;
    fab_rst_qq <= fab_rst_q;
  end

  logic m_w_stall_q = 1'b0;
  logic m_s_stall_q = 1'b0;

  always @(posedge fab_clk) begin
    if (fab_rst_n && fab_rst_q) begin
      if (m_w_stall_q)
        `CHECK(o_m_axi_wvalid && {o_m_axi_wlast, o_m_axi_wstrb, o_m_axi_wdata} == m_w_q,
               "manager W dropped or changed while stalled")
      if (m_s_stall_q)
        `CHECK(
            o_m_axis_tvalid && {o_m_axis_tlast, o_m_axis_tdest, o_m_axis_tuser, o_m_axis_tdata} == m_s_q,
            "stream output dropped or changed while stalled")
    end
    m_w_stall_q <= o_m_axi_wvalid && !m_wready && fab_rst_n;
    m_s_stall_q <= o_m_axis_tvalid && !so_ready && fab_rst_n;
    m_w_q <= {o_m_axi_wlast, o_m_axi_wstrb, o_m_axi_wdata};
    m_s_q <= {o_m_axis_tlast, o_m_axis_tdest, o_m_axis_tuser, o_m_axis_tdata};
  end

  // watchdog
  always @(posedge fab_clk) begin
    fab_cycles++;
    if (fab_cycles > WATCHDOG_CYCLES)
      $fatal(1, "%s: watchdog, %0d fabric cycles", test_name, fab_cycles);
  end

  // send queue pops
  wire link_up = ll_ctrl.active && !ll_ctrl.link_reset && !ll_ctrl.failed && link_rst_n;

  for (genvar s = 0; s < STACKS; s++) begin : g_pops
    assign txq_aw_pop[s] = {1'b0, pop_en[s][CH_AW] & txq_aw_valid[s][0]};
    assign txq_w_pop[s]  = {1'b0, pop_en[s][CH_W] & txq_w_valid[s][0]};
    assign txq_b_pop[s]  = {1'b0, pop_en[s][CH_B] & txq_b_valid[s][0]};
    assign txq_ar_pop[s] = {1'b0, pop_en[s][CH_AR] & txq_ar_valid[s][0]};
    assign txq_r_pop[s]  = {1'b0, pop_en[s][CH_R] & txq_r_valid[s][0]};
    assign txq_s_pop[s]  = {1'b0, pop_en[s][CH_S] & txq_s_valid[s][0]};
  end

  function automatic void link_popped_aw(ax_req_t req);
    checks++;
    if (exp_txq_aw.size() == 0) begin
      `FAIL($sformatf("unexpected AW id %0d in the send queue", req.id))
      return;
    end
    `CHECK(req == exp_txq_aw[0], $sformatf(
           "send queue AW id %0d, expected id %0d", req.id, exp_txq_aw[0].id))
    void'(exp_txq_aw.pop_front());
    link_aw_seen.push_back(req);
    link_answer_writes();
  endfunction

  function automatic void link_popped_w(w_beat_t beat);
    checks++;
    if (exp_txq_w.size() == 0) begin
      `FAIL($sformatf("unexpected W beat in the send queue (strobes %0s, last %0d)",
                      beat.strb == '0 ? "zero" : "set", beat.last))
      return;
    end
    `CHECK(beat == exp_txq_w[0], "send queue W beat differs")
    void'(exp_txq_w.pop_front());
    link_w_count++;
    link_answer_writes();
  endfunction

  // the channels are popped independently, so a write may see its W beats before its AW
  function automatic void link_answer_writes();
    while (link_aw_seen.size() > 0 && link_w_count >= int'(link_aw_seen[0].len) + 1) begin
      if (link_auto) link_send_b('{id: link_aw_seen[0].id, resp: RESP_OKAY});
      else link_b_owed.push_back(link_aw_seen[0]);
      link_w_count -= int'(link_aw_seen[0].len) + 1;
      void'(link_aw_seen.pop_front());
    end
  endfunction

  function automatic void link_popped_ar(ax_req_t req);
    checks++;
    if (exp_txq_ar.size() == 0) begin
      `FAIL($sformatf("unexpected AR id %0d in the send queue", req.id))
      return;
    end
    `CHECK(req == exp_txq_ar[0], $sformatf(
           "send queue AR id %0d, expected id %0d", req.id, exp_txq_ar[0].id))
    void'(exp_txq_ar.pop_front());
    if (link_auto)
      for (int beat = 0; beat <= int'(req.len); beat++)
      link_send_r(make_r(req.id, RESP_OKAY, beat == int'(req.len)));
    else link_r_owed.push_back(req);
  endfunction

  function automatic void link_popped_b(b_rsp_t rsp);
    checks++;
    if (exp_txq_b.size() == 0) begin
      `FAIL($sformatf("unexpected B id %0d resp %0d in the send queue", rsp.id, rsp.resp))
      return;
    end
    `CHECK(rsp == exp_txq_b[0], $sformatf(
           "send queue B id %0d, expected id %0d", rsp.id, exp_txq_b[0].id))
    void'(exp_txq_b.pop_front());
  endfunction

  function automatic void link_popped_r(r_beat_t beat);
    checks++;
    if (exp_txq_r.size() == 0) begin
      `FAIL($sformatf("unexpected R id %0d in the send queue", beat.id))
      return;
    end
    `CHECK(beat == exp_txq_r[0], $sformatf(
           "send queue R id %0d last %0d, expected id %0d last %0d",
           beat.id,
           beat.last,
           exp_txq_r[0].id,
           exp_txq_r[0].last
           ))
    void'(exp_txq_r.pop_front());
  endfunction

  function automatic void link_popped_s(s_beat_t beat);
    checks++;
    if (exp_txq_s.size() == 0) begin
      `FAIL($sformatf("unexpected stream beat dest %0d last %0d in the send queue", beat.dest,
                      beat.last))
      return;
    end
    `CHECK(beat == exp_txq_s[0], "send queue stream beat differs")
    void'(exp_txq_s.pop_front());
  endfunction

  // The partner merges the stacks in turn, as the delivering port does, and restarts
  // its turns at a link reset together with the entries it holds.
  entry_t popped[STACKS][NUM_CH][$];
  int merge_turn[NUM_CH];
  bit merge_second[NUM_CH];
  int merged_from[NUM_CH][$];

  function automatic void link_popped(int ch, entry_t value);
    case (ch)
      CH_AW: link_popped_aw(value[AX_REQ_W-1:0]);
      CH_W: link_popped_w(value[$bits(w_beat_t)-1:0]);
      CH_B: link_popped_b(value[$bits(b_rsp_t)-1:0]);
      CH_AR: link_popped_ar(value[AX_REQ_W-1:0]);
      CH_R: link_popped_r(value[$bits(r_beat_t)-1:0]);
      default: link_popped_s(value[$bits(s_beat_t)-1:0]);
    endcase
  endfunction

  always @(posedge link_clk) begin
    entry_t value;
    for (int s = 0; s < STACKS; s++) begin
      if (txq_aw_pop[s][0]) popped[s][CH_AW].push_back(entry_t'(txq_aw[s][0]));
      if (txq_w_pop[s][0]) popped[s][CH_W].push_back(entry_t'(txq_w[s][0]));
      if (txq_b_pop[s][0]) popped[s][CH_B].push_back(entry_t'(txq_b[s][0]));
      if (txq_ar_pop[s][0]) popped[s][CH_AR].push_back(entry_t'(txq_ar[s][0]));
      if (txq_r_pop[s][0]) popped[s][CH_R].push_back(entry_t'(txq_r[s][0]));
      if (txq_s_pop[s][0]) popped[s][CH_S].push_back(entry_t'(txq_s[s][0]));
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      while (popped[merge_turn[ch]][ch].size() > 0) begin
        value = popped[merge_turn[ch]][ch].pop_front();
        merged_from[ch].push_back(merge_turn[ch]);
        link_popped(ch, value);
        step_turn(ch, value, merge_turn, merge_second);
      end
    end
    if (ll_ctrl.link_reset || !link_rst_n) begin
      for (int s = 0; s < STACKS; s++) for (int ch = 0; ch < NUM_CH; ch++) popped[s][ch].delete();
      merge_turn   = '{default: 0};
      merge_second = '{default: 1'b0};
    end
    for (int s = 0; s < STACKS; s++)
    for (int ch = 0; ch < NUM_CH; ch++)
    pop_en[s][ch] <= link_up && !pop_stop && $urandom_range(3) != 0;
  end

  // receive buffer writes, committed two link clocks later
  function automatic bit rxb_room(int s, int ch, int depth);
    return ((rx_wpos[s][ch] - int'(rxb_rdptr[s][ch])) & ((1 << RXB_PTR_W) - 1)) < depth;
  endfunction

  int rx_depth[NUM_CH] = '{
      RXB_DEPTH_AW,
      RXB_DEPTH_W,
      RXB_DEPTH_B,
      RXB_DEPTH_AR,
      RXB_DEPTH_R,
      RXB_DEPTH_S
  };

  task automatic rx_write(int s, int ch, entry_t value);
    int port = ch == CH_B ? 0 : rx_wpos[s][ch] % 2;
    logic [RXB_PTR_W-2:0] addr = (RXB_PTR_W - 1)'(rx_wpos[s][ch] % rx_depth[ch]);
    case (ch)
      CH_AW: begin
        rxb_aw_we[s][port]   <= 1'b1;
        rxb_aw_addr[s][port] <= addr;
        rxb_aw_data[s][port] <= value[AX_REQ_W-1:0];
      end
      CH_W: begin
        rxb_w_we[s][port]   <= 1'b1;
        rxb_w_addr[s][port] <= addr;
        rxb_w_data[s][port] <= value[$bits(w_beat_t)-1:0];
      end
      CH_B: begin
        rxb_b_we[s][port]   <= 1'b1;
        rxb_b_addr[s][port] <= addr;
        rxb_b_data[s][port] <= value[$bits(b_rsp_t)-1:0];
      end
      CH_AR: begin
        rxb_ar_we[s][port]   <= 1'b1;
        rxb_ar_addr[s][port] <= addr;
        rxb_ar_data[s][port] <= value[AX_REQ_W-1:0];
      end
      CH_R: begin
        rxb_r_we[s][port]   <= 1'b1;
        rxb_r_addr[s][port] <= addr;
        rxb_r_data[s][port] <= value[$bits(r_beat_t)-1:0];
      end
      default: begin
        rxb_s_we[s][port]   <= 1'b1;
        rxb_s_addr[s][port] <= addr;
        rxb_s_data[s][port] <= value[$bits(s_beat_t)-1:0];
      end
    endcase
    rx_wpos[s][ch] = (rx_wpos[s][ch] + 1) % (1 << RXB_PTR_W);
  endtask

  always @(posedge link_clk) begin
    rxb_aw_we <= '0;
    rxb_w_we  <= '0;
    rxb_b_we  <= '0;
    rxb_ar_we <= '0;
    rxb_r_we  <= '0;
    rxb_s_we  <= '0;
    if (ll_ctrl.link_reset || !link_rst_n) begin
      for (int s = 0; s < STACKS; s++) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          rx_wpos[s][ch] = 0;
          rxq[s][ch].delete();
        end
      end
      rx_turn   = '{default: 0};
      rx_second = '{default: 1'b0};
      rxb_commit_next <= '0;
      rxb_commit <= '0;
    end else begin
      if (link_up && !rx_stop) begin
        for (int s = 0; s < STACKS; s++) begin
          for (int ch = 0; ch < NUM_CH; ch++) begin
            if (rxq[s][ch].size() > 0 && rxb_room(s, ch, rx_depth[ch]) && $urandom_range(3) != 0)
              rx_write(s, ch, rxq[s][ch].pop_front());
          end
        end
      end
      for (int s = 0; s < STACKS; s++)
      for (int ch = 0; ch < NUM_CH; ch++) rxb_commit_next[s][ch] <= RXB_PTR_W'(rx_wpos[s][ch]);
      rxb_commit <= rxb_commit_next;
    end
  end

  // link-domain outputs low during the link-domain reset
  logic link_rst_q = 1'b0;
  int   link_cycles = 0;
  always @(posedge link_clk) begin
    link_cycles++;
    link_rst_q <= link_rst_n;
    if (link_cycles > 2 && !link_rst_q) begin
      checks++;
      if ({txq_aw_valid, txq_w_valid, txq_b_valid, txq_ar_valid, txq_r_valid, txq_s_valid} != '0)
        `FAIL("send queue valid high during the link-domain reset")
    end
  end

  // link sequencer actions
  task automatic link_reset_pulse(int train_cycles = 40);
    int waited = 0;
    rx_stop  = 1'b1;
    pop_stop = 1'b1;
    repeat (3) @(posedge link_clk);
    ll_ctrl.active <= 1'b0;
    ll_ctrl.link_reset <= 1'b1;
    note("link reset");
    model_link_loss();
    repeat (8) @(posedge link_clk);
    ll_ctrl.link_reset <= 1'b0;
    @(posedge link_clk);
    while (rxb_rdptr != '0) begin
      @(posedge link_clk);
      waited++;
      if (waited == 100)
        `FAIL("receive-buffer read positions not back at zero after the link reset")
      if (waited >= 100) break;
    end
    rx_stop = 1'b0;
    repeat (train_cycles) @(posedge link_clk);
    link_up_again();
  endtask

  task automatic link_up_again();
    note("link up");
    ll_ctrl.active <= 1'b1;
    pop_stop = 1'b0;
    @(posedge link_clk);
    sub_wait_up = 1'b0;
    s_wait_up   = 1'b0;
  endtask

  task automatic bring_up();
    fab_rst_n <= 1'b0;
    link_rst_n <= 1'b0;
    ll_ctrl <= '0;
    repeat (RESET_CYCLES) @(posedge fab_clk);
    @(posedge link_clk);
    link_rst_n <= 1'b1;
    @(posedge fab_clk);
    fab_rst_n <= 1'b1;
    repeat (4) @(posedge link_clk);
    link_reset_pulse(20);
    repeat (20) @(posedge fab_clk);
  endtask

  task automatic drain(int limit, string what);
    `WAIT_FAB(
        sub_rd.size() == 0 && sub_wr.size() == 0 && exp_r.size() == 0 && exp_b.size() == 0 && exp_txq_aw.size() == 0 && exp_txq_ar.size() == 0 && exp_txq_w.size() == 0 && exp_txq_s.size() == 0 && exp_txq_b.size() == 0 && exp_txq_r.size() == 0 && mgr_wr.size() == 0 && mgr_rd.size() == 0 && exp_m_aw.size() == 0 && exp_m_ar.size() == 0 && exp_m_w.size() == 0 && exp_m_s.size() == 0 && drv_aw.size() == 0 && drv_w.size() == 0 && drv_ar.size() == 0 && drv_s.size() == 0,
        limit, what)
    repeat (40) @(posedge fab_clk);
  endtask

  task automatic check_drop_count();
    repeat (20) @(posedge link_clk);
    `CHECK(cnt_stream_drop == 32'(drop_expected), $sformatf("stream drop count %0d, expected %0d",
                                                            cnt_stream_drop, drop_expected))
  endtask

  // a round trip of fresh traffic through every channel
  task automatic fresh_traffic(logic [ID_W-1:0] id);
    ax_req_t req;
    link_auto = 1'b1;
    auto_b = 1'b1;
    auto_r = 1'b1;
    req = make_req(id, 8'd2);
    drv_aw.push_back(req);
    for (int beat = 0; beat < 3; beat++) drv_w.push_back(make_w(beat == 2, beat == 1));
    drv_ar.push_back(make_req(id, 8'd3));
    link_send_aw(make_req(id + 1, 8'd1));
    link_send_w(make_w(1'b0, 1'b1));
    link_send_w(make_w(1'b1, 1'b0));
    link_send_ar(make_req(id + 1, 8'd2));
    drv_s.push_back(make_s(8'd3, 32'h1234, 1'b0));
    drv_s.push_back(make_s(8'd3, 32'h1234, 1'b1));
    link_send_s(make_s(8'd6, 32'hBEEF, 1'b1));
    drain(4000, "fresh traffic to complete");
  endtask

  // copy engine whose W data comes only from its own read
  task automatic copy_round(bit popped);
    ax_req_t dst;
    ax_req_t src;
    int owed;
    link_auto = 1'b0;
    pop_stop = !popped;
    dst = make_req(8'h21, 8'd3);
    src = make_req(8'h22, 8'd3);
    drv_aw.push_back(dst);
    drv_ar.push_back(src);
    `WAIT_FAB(sub_wr.size() == 1 && sub_rd.size() == 1, 500, "the copy's AW and AR to be accepted")
    if (popped)
      `WAIT_FAB(exp_txq_aw.size() == 0 && exp_txq_ar.size() == 0, 500, "the link to take AW and AR")
    repeat (50) @(posedge fab_clk);
    link_reset_pulse(200);
    `CHECK(sub_rd.size() == 0, "read completion still open when the link came back up")
    `WAIT_FAB(sub_rd.size() == 0, 1000, "the read's SLVERR completion while W data is still owed")
    owed = int'(dst.len) + 1 - sub_wr[0].done;
    for (int beat = 0; beat < owed; beat++) begin
      w_beat_t data_beat = '{last: beat == owed - 1, strb: '1, data: '0};
      drv_w.push_back(data_beat);
    end
    `WAIT_FAB(sub_wr.size() == 0, 1000, "the write's SLVERR after its W beats")
    drain(2000, "the copy round to settle");
  endtask

  task automatic test_copy_deadlock();
    bring_up();
    copy_round(1'b1);
    copy_round(1'b0);
    fresh_traffic(8'h21);
    check_drop_count();
  endtask

  task automatic test_partial_read();
    ax_req_t req;
    bring_up();
    link_auto = 1'b0;
    req = make_req(8'h05, 8'd15);
    drv_ar.push_back(req);
    `WAIT_FAB(exp_txq_ar.size() == 0 && sub_rd.size() == 1, 1000,
              "the 16-beat AR to reach the link")
    for (int beat = 0; beat < 5; beat++) link_send_r(make_r(8'h05, RESP_OKAY, 1'b0));
    `WAIT_FAB(exp_r.size() == 0, 1000, "five R beats to be delivered")
    `CHECK(sub_rd[0].done == 5, "five beats delivered before the reset")
    rready_hold = 1'b1;
    fork
      begin
        repeat (20) @(posedge fab_clk);
        drv_ar.push_back(make_req(8'h05, 8'd3));
        repeat (20) @(posedge fab_clk);
        rready_hold = 1'b0;
      end
      link_reset_pulse(150);
    join
    link_auto = 1'b1;
    `WAIT_FAB(exp_r.size() == 0 && sub_rd.size() == 0 && drv_ar.size() == 0, 3000,
              "the 11 SLVERR beats and the new read")
    drain(2000, "partial read to settle");
    fresh_traffic(8'h05);
    check_drop_count();
  endtask

  task automatic test_open_write_burst();
    ax_req_t old_req;
    bring_up();
    auto_b  = 1'b0;
    old_req = make_req(8'h07, 8'd15);
    link_send_aw(old_req);
    for (int beat = 0; beat < 6; beat++) link_send_w(make_w(1'b0, 1'b1));
    `WAIT_FAB(mgr_wr.size() == 1 && exp_m_w.size() == 0 && mgr_wr[0].done == 6, 1000,
              "the open burst's six W beats at the manager port")
    link_reset_pulse(40);
    link_send_aw(make_req(8'h08, 8'd3));
    for (int beat = 0; beat < 4; beat++) link_send_w(make_w(beat == 3, beat != 2));
    link_send_ar(make_req(8'h09, 8'd1));
    `WAIT_FAB(mgr_wr.size() > 0 && mgr_wr[0].done == 16, 1000,
              "ten zero-strobe beats closing the old burst")
    repeat (60) @(posedge fab_clk);
    `CHECK(exp_m_aw.size() == 1 && exp_m_ar.size() == 1,
           "new AW and AR held while the old B is due")
    m_b_todo.push_back('{id: 8'h07, resp: RESP_OKAY});
    auto_b = 1'b1;
    `WAIT_FAB(mgr_wr.size() == 0 || mgr_wr[0].id != 8'h07, 1000, "the late B to be taken")
    drain(4000, "the new write and read");
    fresh_traffic(8'h30);
    check_drop_count();
  endtask

  task automatic test_failed_mode();
    logic [ID_W-1:0] write_ids[8] = '{0, 1, 2, 0, 1, 2, 0, 3};
    logic [ID_W-1:0] read_ids[8] = '{0, 1, 0, 2, 1, 0, 3, 3};
    ax_req_t writes[8];
    int held_beats[8];
    w_beat_t held[$];
    bring_up();
    link_auto = 1'b0;
    for (int i = 0; i < 8; i++) begin
      writes[i] = make_req(write_ids[i], i == 6 ? 8'd3 : i == 7 ? 8'd1 : 8'($urandom_range(3)));
      drv_aw.push_back(writes[i]);
      held_beats[i] = i == 6 ? 3 : i == 7 ? 2 : 0;
      for (int beat = 0; beat <= int'(writes[i].len); beat++) begin
        w_beat_t w = make_w(beat == int'(writes[i].len), beat % 2 == 1);
        if (beat > int'(writes[i].len) - held_beats[i]) held.push_back(w);
        else drv_w.push_back(w);
      end
      drv_ar.push_back(make_req(read_ids[i], i == 1 ? 8'd5 : 8'($urandom_range(7))));
    end
    drv_s.push_back(make_s(8'd2, 32'h0000_00A0, 1'b0));
    drv_s.push_back(make_s(8'd2, 32'h0000_00A0, 1'b0));
    link_send_s(make_s(8'd5, 32'h0000_0C0D, 1'b0));
    link_send_s(make_s(8'd5, 32'h0000_0C0D, 1'b0));
    `WAIT_FAB(
        drv_aw.size() == 0 && drv_ar.size() == 0 && drv_w.size() == 0 && drv_s.size() == 0 && exp_txq_aw.size() == 0 && exp_txq_ar.size() == 0 && exp_txq_w.size() == 0 && exp_txq_s.size() == 0 && exp_m_s.size() == 0 && !s_awvalid && !s_arvalid && !s_wvalid,
        3000, "16 requests to be taken by the link")
    link_send_r(make_r(read_ids[1], RESP_OKAY, 1'b0));
    link_send_r(make_r(read_ids[1], RESP_OKAY, 1'b0));
    `WAIT_FAB(exp_r.size() == 0, 2000, "two beats of the second read")
    `CHECK(sub_wr.size() == 8 && sub_rd.size() == 8 && sub_rd[1].done == 2,
           "eight writes and eight reads open before FAILED")
    rx_stop  = 1'b1;
    pop_stop = 1'b1;
    repeat (3) @(posedge link_clk);
    ll_ctrl.active <= 1'b0;
    ll_ctrl.failed <= 1'b1;
    note("failed");
    failed_mode = 1'b1;
    model_link_loss();
    repeat (100) @(posedge fab_clk);
    while (held.size() > 0) drv_w.push_back(held.pop_front());
    drv_ar.push_back(make_req(8'd0, 8'd2));
    drv_ar.push_back(make_req(8'd3, 8'd0));
    drv_aw.push_back(make_req(8'd1, 8'd1));
    drv_w.push_back(make_w(1'b0, 1'b0));
    drv_w.push_back(make_w(1'b1, 1'b1));
    drv_aw.push_back(make_req(8'd3, 8'd0));
    drv_w.push_back(make_w(1'b1, 1'b0));
    drv_s.push_back(make_s(8'd2, 32'h0000_00A0, 1'b0));
    drv_s.push_back(make_s(8'd2, 32'h0000_00A0, 1'b1));
    drv_s.push_back(make_s(8'd4, 32'h0000_00B0, 1'b1));
    drv_s.push_back(make_s(8'd4, 32'h0000_00B1, 1'b0));
    drv_s.push_back(make_s(8'd4, 32'h0000_00B1, 1'b1));
    drv_s.push_back(make_s(8'd7, 32'h0000_00C0, 1'b1));
    drain(4000, "every completion in FAILED");
    check_drop_count();
    rx_stop = 1'b0;
    ll_ctrl.failed <= 1'b0;
    @(posedge link_clk);
    failed_mode = 1'b0;
    link_reset_pulse(40);
    fresh_traffic(8'h40);
    check_drop_count();
  endtask

  task automatic test_fabric_reset();
    ax_req_t probe_aw;
    ax_req_t probe_ar;
    int held_cycles;
    bring_up();
    link_auto = 1'b0;
    auto_b = 1'b0;
    auto_r = 1'b0;
    drv_aw.push_back(make_req(8'h03, 8'd3));
    drv_w.push_back(make_w(1'b0, 1'b0));
    drv_w.push_back(make_w(1'b0, 1'b1));
    drv_ar.push_back(make_req(8'h04, 8'd7));
    drv_s.push_back(make_s(8'd1, 32'h11, 1'b0));
    drv_s.push_back(make_s(8'd1, 32'h11, 1'b0));
    link_send_aw(make_req(8'h09, 8'd7));
    for (int beat = 0; beat < 3; beat++) link_send_w(make_w(1'b0, 1'b1));
    link_send_ar(make_req(8'h0A, 8'd1));
    link_send_s(make_s(8'd2, 32'h22, 1'b0));
    `WAIT_FAB(
        exp_txq_ar.size() == 0 && exp_txq_aw.size() == 0 && exp_txq_w.size() == 0 && exp_txq_s.size() == 0 && drv_aw.size() == 0 && drv_w.size() == 0 && drv_ar.size() == 0 && drv_s.size() == 0 && !s_awvalid && !s_wvalid && !s_arvalid && !si_valid,
        2000, "open traffic to reach the link")
    for (int beat = 0; beat < 3; beat++) link_send_r(make_r(8'h04, RESP_OKAY, 1'b0));
    `WAIT_FAB(
        exp_r.size() == 0 && exp_m_aw.size() == 0 && exp_m_ar.size() == 0 && exp_m_w.size() == 0 && exp_m_s.size() == 0,
        2000, "open traffic at the local ports")

    // fabric reset with every port busy
    @(posedge fab_clk);
    fab_rst_n <= 1'b0;
    note("fabric reset");
    s_awvalid <= 1'b0;
    s_wvalid  <= 1'b0;
    s_arvalid <= 1'b0;
    si_valid  <= 1'b0;
    m_bvalid  <= 1'b0;
    m_rvalid  <= 1'b0;
    model_fab_reset();
    probe_aw = make_req(8'h0B, 8'd0);
    probe_ar = make_req(8'h0C, 8'd0);
    drv_aw.push_back(probe_aw);
    drv_w.push_back(make_w(1'b1, 1'b0));
    drv_ar.push_back(probe_ar);
    drv_s.push_back(make_s(8'd9, 32'h99, 1'b1));
    fork
      begin
        repeat (40) @(posedge link_clk);
        pop_stop = 1'b1;
        ll_ctrl.active <= 1'b0;
        `CHECK(fab_down, "fabric-down indication not raised 40 link clocks into the fabric reset")
      end
      repeat (RESET_CYCLES) @(posedge fab_clk);
    join
    fab_rst_n <= 1'b1;
    note("fabric reset released");

    // the indication must hold until the link resets
    held_cycles = 0;
    while (held_cycles < 150) begin
      @(posedge link_clk);
      held_cycles++;
      checks++;
      if (!fab_down) begin
        `FAIL("fabric-down indication cleared before a link reset")
        break;
      end
    end
    link_auto = 1'b1;
    auto_b = 1'b1;
    auto_r = 1'b1;
    link_reset_pulse(40);
    repeat (30) @(posedge link_clk);
    `CHECK(!fab_down, "fabric-down indication still high after the link reset")
    drain(4000, "the accesses made in the first cycle after the fabric reset");
    fresh_traffic(8'h50);
    check_drop_count();
  endtask

  // every turn of the unit, deal turns first, all at stack 0 with one stack
  wire [2*NUM_CH-1:0] turn_state;

  if (STACKS > 1) begin : g_turn_state
    assign turn_state = {
      dut.u_bond.u_deal_aw.g_turn.turn,
      dut.u_bond.u_deal_w.g_turn.turn,
      dut.u_bond.u_deal_b.g_turn.turn,
      dut.u_bond.u_deal_ar.g_turn.turn,
      dut.u_bond.u_deal_r.g_turn.turn,
      dut.u_bond.u_deal_s.g_turn.turn,
      dut.u_bond.u_merge_aw.g_turn.turn,
      dut.u_bond.u_merge_w.g_turn.turn,
      dut.u_bond.u_merge_b.g_turn.turn,
      dut.u_bond.u_merge_ar.g_turn.turn,
      dut.u_bond.u_merge_r.g_turn.turn,
      dut.u_bond.u_merge_s.g_turn.turn
    };
  end else begin : g_single_turn
    assign turn_state = '0;
  end

  // stack of every entry that the unit's merge gives to the fabric
  int dut_merged_from[NUM_CH][$];

  function automatic int stack_of(logic [STACKS-1:0] pops);
    for (int s = 0; s < STACKS; s++) if (pops[s]) return s;
    return -1;
  endfunction

  always @(posedge fab_clk) begin
    if (fab_rst_n) begin
      if (dut.u_bond.u_merge_aw.o_stack_pop != '0)
        dut_merged_from[CH_AW].push_back(stack_of(dut.u_bond.u_merge_aw.o_stack_pop));
      if (dut.u_bond.u_merge_w.o_stack_pop != '0)
        dut_merged_from[CH_W].push_back(stack_of(dut.u_bond.u_merge_w.o_stack_pop));
      if (dut.u_bond.u_merge_s.o_stack_pop != '0)
        dut_merged_from[CH_S].push_back(stack_of(dut.u_bond.u_merge_s.o_stack_pop));
    end
  end

  function automatic string stacks_text(int stacks[$]);
    string text = "";
    foreach (stacks[i]) text = {text, $sformatf("%0d", stacks[i])};
    return text;
  endfunction

  // Every turn is left at stack 1 before a link reset. Stream packets X and Y and writes
  // X and Y of one ID are offered while the link is down and wait until the link is
  // active. Both must be dealt from stack 0, and the partner's writes and packets sent
  // after the reset must be merged from stack 0, or Y passes X.
  task automatic test_dealt_after_reset();
    ax_req_t write_x;
    ax_req_t write_y;
    bring_up();
    drv_aw.push_back(make_req(8'h11, 8'd0));
    drv_w.push_back(make_w(1'b1, 1'b0));
    drv_ar.push_back(make_req(8'h12, 8'd0));
    drv_s.push_back(make_s(8'd1, 32'h10, 1'b1));
    link_send_aw(make_req(8'h13, 8'd0));
    link_send_w(make_w(1'b1, 1'b1));
    link_send_ar(make_req(8'h14, 8'd0));
    link_send_s(make_s(8'd2, 32'h20, 1'b1));
    drain(4000, "one entry of every channel each way");
    if (STACKS > 1)
      `CHECK(turn_state == '1, $sformatf(
             "turns %b before the link reset, expected every turn at stack 1", turn_state))

    // X and Y are offered as soon as the fabric view of the link is back
    write_x = make_req(8'h15, 8'd2);
    write_y = make_req(8'h15, 8'd1);
    fork
      link_reset_pulse(300);
      begin
        `WAIT_FAB(!dut.fab_up, 200, "the fabric view of the link to go down")
        `WAIT_FAB(dut.fab_up, 400, "the fabric view of the link to come back")
        if (STACKS > 1)
          `CHECK(turn_state == '0, $sformatf("turns %b after the link-reset handshake", turn_state))
        for (int ch = 0; ch < NUM_CH; ch++) begin
          merged_from[ch].delete();
          dut_merged_from[ch].delete();
        end
        drv_s.push_back(make_s(8'd3, 32'h30, 1'b0));
        drv_s.push_back(make_s(8'd3, 32'h31, 1'b1));
        drv_s.push_back(make_s(8'd4, 32'h40, 1'b1));
        drv_aw.push_back(write_x);
        for (int beat = 0; beat < 3; beat++) drv_w.push_back(make_w(beat == 2, beat == 1));
        drv_aw.push_back(write_y);
        for (int beat = 0; beat < 2; beat++) drv_w.push_back(make_w(beat == 1, 1'b0));
        `WAIT_FAB(ll_ctrl.active, 1000, "the link to be active again")
        `CHECK(exp_txq_s.size() == 0, "stream packet X or Y was taken while the link was down")
        `CHECK(sub_wr.size() == 0, "a write was taken while the link was down")
      end
    join

    // the partner's writes and packets X and Y, sent after the reset
    link_send_aw(make_req(8'h16, 8'd2));
    for (int beat = 0; beat < 3; beat++) link_send_w(make_w(beat == 2, 1'b1));
    link_send_aw(make_req(8'h16, 8'd1));
    for (int beat = 0; beat < 2; beat++) link_send_w(make_w(beat == 1, 1'b0));
    link_send_s(make_s(8'd5, 32'h50, 1'b0));
    link_send_s(make_s(8'd5, 32'h51, 1'b1));
    link_send_s(make_s(8'd6, 32'h60, 1'b1));
    drain(6000, "writes and packets X and Y both ways");
    if (STACKS > 1) begin
      `CHECK(stacks_text(merged_from[CH_S]) == "001",
                 $sformatf("stream X and Y dealt to stacks %s, expected 001", stacks_text(
                           merged_from[CH_S])))
      `CHECK(stacks_text(merged_from[CH_AW]) == "01",
                 $sformatf("AW X and Y dealt to stacks %s, expected 01", stacks_text(
                           merged_from[CH_AW])))
      `CHECK(stacks_text(merged_from[CH_W]) == "00100",
                 $sformatf("W of X and Y dealt to stacks %s, expected 00100", stacks_text(
                           merged_from[CH_W])))
      `CHECK(stacks_text(dut_merged_from[CH_S]) == "001",
                 $sformatf("stream X and Y merged from stacks %s, expected 001", stacks_text(
                           dut_merged_from[CH_S])))
      `CHECK(stacks_text(dut_merged_from[CH_AW]) == "01",
                 $sformatf("AW X and Y merged from stacks %s, expected 01", stacks_text(
                           dut_merged_from[CH_AW])))
      `CHECK(stacks_text(dut_merged_from[CH_W]) == "00100",
                 $sformatf("W of X and Y merged from stacks %s, expected 00100", stacks_text(
                           dut_merged_from[CH_W])))
    end
    fresh_traffic(8'h60);
    check_drop_count();
  endtask

  // Two-beat packets are offered at the stream input in every cycle across link losses
  // whose training resets the link layer once more before the link is active. No packet
  // is taken from the loss until the link is active, a packet cut at a loss is dropped
  // and counted, and every packet taken later crosses.
  bit s_feed = 1'b0;
  int s_fed = 0;

  always @(posedge fab_clk) begin
    if (s_feed && drv_s.size() < 4) begin
      drv_s.push_back(make_s(TDEST_W'(s_fed), TUSER_W'(s_fed), 1'b0));
      drv_s.push_back(make_s(TDEST_W'(s_fed), TUSER_W'(s_fed), 1'b1));
      s_fed++;
    end
  end

  task automatic link_loss_retrained(int first_cycles, int second_cycles);
    rx_stop  = 1'b1;
    pop_stop = 1'b1;
    repeat (3) @(posedge link_clk);
    ll_ctrl.active <= 1'b0;
    for (int pass = 0; pass < 2; pass++) begin
      ll_ctrl.link_reset <= 1'b1;
      note("link reset");
      model_link_loss();
      repeat (8) @(posedge link_clk);
      ll_ctrl.link_reset <= 1'b0;
      repeat (pass == 0 ? first_cycles : second_cycles) @(posedge link_clk);
    end
    rx_stop = 1'b0;
    link_up_again();
  endtask

  task automatic test_stream_after_reset();
    int held_before;
    int taken_before;
    bring_up();
    s_steady = 1'b1;
    for (int round = 0; round < 8; round++) begin
      s_feed = 1'b1;
      repeat ($urandom_range(60, 90)) @(posedge fab_clk);
      held_before = s_heads_held;
      link_loss_retrained($urandom_range(100, 160), $urandom_range(40, 80));
      `CHECK(s_heads_held > held_before, $sformatf(
             "round %0d: no packet was offered while the link trained", round))
      taken_before = s_fed;
      repeat (200) @(posedge fab_clk);
      s_feed = 1'b0;
      `CHECK(s_fed > taken_before + 20, $sformatf(
             "round %0d: %0d packets taken in 200 cycles after the link came back", round,
             s_fed - taken_before))
      drain(4000, "the packets taken after the link came back");
    end
    $display("tb_proto_cases %s: %0d packets, %0d cycles with a packet held, %0d cut at a loss",
             test_name, s_fed, s_heads_held, s_cut_losses);
    `CHECK(s_cut_losses > 0, "no link loss met an open packet")
    s_steady = 1'b0;
    fresh_traffic(8'h70);
    check_drop_count();
  endtask

  // The port must take a request whenever fewer than MAX_OUTSTANDING of its class are
  // outstanding, counted from the AW or AR handshake to the B or last R handshake,
  // and the send queue and the link are ready for it.
  function automatic void limit_miss(string what);
    limit_misses++;
    if (limit_misses <= 10) `FAIL(what)
    else errors++;
  endfunction

  function automatic void check_outstanding_limit();
    bit link_ready = ll_ctrl.active && dut.fab_up;
    checks++;
    if (s_awvalid && link_ready && dut.s_aw_ready) begin
      if (sub_wr.size() < MAX_OUTSTANDING) begin
        limit_below[0]++;
        if (!o_s_axi_awready)
          limit_miss($sformatf("AW ready low with %0d writes outstanding", sub_wr.size()));
      end else begin
        limit_at[0]++;
      end
    end
    if (s_arvalid && link_ready && dut.s_ar_ready) begin
      if (sub_rd.size() < MAX_OUTSTANDING) begin
        limit_below[1]++;
        if (!o_s_axi_arready)
          limit_miss($sformatf("AR ready low with %0d reads outstanding", sub_rd.size()));
      end else begin
        limit_at[1]++;
      end
    end
    if (sub_wr.size() > MAX_OUTSTANDING || sub_rd.size() > MAX_OUTSTANDING)
      limit_miss($sformatf("%0d writes and %0d reads outstanding", sub_wr.size(), sub_rd.size()));
  endfunction

  // The partner's fabric answers what the link has taken: each ID in its issue order,
  // different IDs in any order, and the R beats of up to three reads of different IDs
  // interleaved. The requests of held_id are never answered here.
  bit answer_on = 1'b0;
  logic [ID_W-1:0] held_id = 8'h2A;
  ax_req_t r_open[$];
  int r_open_beat[$];

  function automatic bit oldest_of_id(ax_req_t list[$], int index);
    for (int i = 0; i < index; i++) if (list[i].id == list[index].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void answer_step();
    int picks[$];
    int pick;
    foreach (link_b_owed[i])
    if (link_b_owed[i].id != held_id && oldest_of_id(link_b_owed, i)) picks.push_back(i);
    if (picks.size() > 0) begin
      pick = picks[$urandom_range(picks.size() - 1)];
      link_send_b('{id: link_b_owed[pick].id, resp: RESP_OKAY});
      link_b_owed.delete(pick);
    end
    picks.delete();
    if (r_open.size() < 3) begin
      foreach (link_r_owed[i]) begin
        bit busy = 1'b0;
        foreach (r_open[j]) if (r_open[j].id == link_r_owed[i].id) busy = 1'b1;
        if (!busy && link_r_owed[i].id != held_id && oldest_of_id(link_r_owed, i))
          picks.push_back(i);
      end
      if (picks.size() > 0) begin
        pick = picks[$urandom_range(picks.size() - 1)];
        r_open.push_back(link_r_owed[pick]);
        r_open_beat.push_back(0);
        link_r_owed.delete(pick);
      end
    end
    if (r_open.size() > 0) begin
      pick = $urandom_range(r_open.size() - 1);
      link_send_r(make_r(r_open[pick].id, RESP_OKAY, r_open_beat[pick] == int'(r_open[pick].len)));
      r_open_beat[pick]++;
      if (r_open_beat[pick] > int'(r_open[pick].len)) begin
        r_open.delete(pick);
        r_open_beat.delete(pick);
      end
    end
  endfunction

  always @(posedge fab_clk) if (answer_on) answer_step();

  function automatic int owed_of(ax_req_t list[$], logic [ID_W-1:0] id);
    int n = 0;
    foreach (list[i]) if (list[i].id == id) n++;
    return n;
  endfunction

  task automatic issue_write(logic [ID_W-1:0] id, logic [LEN_W-1:0] len, int beats_held = 0,
                             ref w_beat_t held[$]);
    drv_aw.push_back(make_req(id, len));
    for (int beat = 0; beat <= int'(len); beat++) begin
      w_beat_t w = make_w(beat == int'(len), beat % 2 == 1);
      if (beat > int'(len) - beats_held) held.push_back(w);
      else drv_w.push_back(w);
    end
  endtask

  task automatic others(int count, ref w_beat_t held[$]);
    for (int i = 0; i < count; i++) begin
      issue_write(8'h10 + 8'(i % 8), 8'($urandom_range(3)), 0, held);
      drv_ar.push_back(make_req(8'h18 + 8'(i % 8), 8'($urandom_range(3))));
    end
  endtask

  // One write and one read of held_id are held by the partner while many of other IDs
  // are answered out of order. The port must still take a request whenever fewer than
  // the limit of its class are outstanding. A link loss then meets held_id and other
  // IDs outstanding, with reads delivered in part and a write owing W beats.
  task automatic test_held_id();
    w_beat_t held[$];
    bring_up();
    link_auto = 1'b0;
    limit_check = 1'b1;

    // the held pair
    issue_write(held_id, 8'd1, 0, held);
    drv_ar.push_back(make_req(held_id, 8'd3));
    `WAIT_FAB(owed_of(link_b_owed, held_id) == 1 && owed_of(link_r_owed, held_id) == 1, 2000,
              "the held write and read to reach the link")

    // the port fills to its limit while nothing is answered
    others(70, held);
    `WAIT_FAB(sub_wr.size() == MAX_OUTSTANDING && sub_rd.size() == MAX_OUTSTANDING &&
              exp_txq_aw.size() == 0 && exp_txq_ar.size() == 0, 5000,
              "both classes to reach the limit")
    repeat (100) @(posedge fab_clk);
    `CHECK(drv_aw.size() > 0 && drv_ar.size() > 0 && limit_at[0] > 50 && limit_at[1] > 50,
           $sformatf("requests not held at the limit (%0d and %0d cycles)", limit_at[0],
                     limit_at[1]))

    // every other request answered at once, and many more after them
    answer_on = 1'b1;
    others(60, held);
    `WAIT_FAB(drv_aw.size() == 0 && drv_ar.size() == 0 && drv_w.size() == 0 &&
              sub_wr.size() == 1 && sub_rd.size() == 1 && exp_b.size() == 0 &&
              exp_r.size() == 0, 20000, "every request but the held pair to complete")
    answer_on = 1'b0;
    $display("tb_proto_cases %s: requests offered below the limit in %0d and %0d cycles, at it in %0d and %0d",
             test_name, limit_below[0], limit_below[1], limit_at[0], limit_at[1]);
    `CHECK(limit_below[0] > 100 && limit_below[1] > 100, "too few requests offered below the limit")

    // the held pair answered last
    link_send_b('{id: held_id, resp: RESP_OKAY});
    link_b_owed.delete();
    for (int beat = 0; beat < 4; beat++) link_send_r(make_r(held_id, RESP_OKAY, beat == 3));
    link_r_owed.delete();
    drain(2000, "the held pair");

    // a link loss with held_id held, other IDs answered in part, and reads delivered in part
    issue_write(held_id, 8'd1, 0, held);
    drv_ar.push_back(make_req(held_id, 8'd2));
    issue_write(8'h31, 8'd2, 0, held);
    issue_write(8'h32, 8'd0, 0, held);
    issue_write(8'h31, 8'd1, 0, held);
    drv_ar.push_back(make_req(8'h41, 8'd3));
    drv_ar.push_back(make_req(8'h42, 8'd5));
    drv_ar.push_back(make_req(8'h41, 8'd1));
    drv_ar.push_back(make_req(8'h43, 8'd0));
    issue_write(8'h33, 8'd3, 2, held);
    `WAIT_FAB(link_b_owed.size() == 4 && link_r_owed.size() == 5 && exp_txq_w.size() == 0 &&
              drv_w.size() == 0 && !s_wvalid, 3000, "the requests to reach the link")
    link_send_b('{id: 8'h32, resp: RESP_OKAY});
    link_send_b('{id: 8'h31, resp: RESP_OKAY});
    link_send_r(make_r(8'h42, RESP_OKAY, 1'b0));
    link_send_r(make_r(8'h41, RESP_OKAY, 1'b0));
    link_send_r(make_r(8'h43, RESP_OKAY, 1'b1));
    link_send_r(make_r(8'h42, RESP_OKAY, 1'b0));
    link_send_r(make_r(8'h41, RESP_OKAY, 1'b0));
    link_send_r(make_r(8'h42, RESP_OKAY, 1'b0));
    `WAIT_FAB(exp_b.size() == 0 && exp_r.size() == 0, 2000, "the answers to be delivered")
    `CHECK(sub_wr.size() == 3 && sub_rd.size() == 4,
           $sformatf("%0d writes and %0d reads open before the loss, expected 3 and 4",
                     sub_wr.size(), sub_rd.size()))
    limit_check = 1'b0;
    fork
      link_reset_pulse(100);
      begin
        repeat (60) @(posedge fab_clk);
        while (held.size() > 0) drv_w.push_back(held.pop_front());
      end
    join
    link_auto = 1'b1;
    drain(4000, "the completions of the link loss");
    fresh_traffic(8'h2A);
    check_drop_count();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "copy_deadlock";
    verbose = $test$plusargs("verbose");
    case (test_name)
      "copy_deadlock": test_copy_deadlock();
      "partial_read": test_partial_read();
      "open_write_burst": test_open_write_burst();
      "failed_mode": test_failed_mode();
      "fabric_reset": test_fabric_reset();
      "dealt_after_reset": test_dealt_after_reset();
      "stream_after_reset": test_stream_after_reset();
      "held_id": test_held_id();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (errors == 0) $display("tb_proto_cases %s: PASS, %0d checks", test_name, checks);
    else $display("tb_proto_cases %s: FAIL, %0d errors in %0d checks", test_name, errors, checks);
    $finish;
  end

endmodule
