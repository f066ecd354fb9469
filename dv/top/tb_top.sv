module tb_top;
  timeunit 1ps; timeprecision 1ps;

  import rd2d_pkg::*;
  import rd2d_tb_pkg::*;
`ifdef RD2D_CRYPTO
  import rd2d_crypt_tb_pkg::*;
`endif

  // bonded build, and a bonded die A beside an x64 die B
`ifdef RD2D_X128
  localparam int MODULES = 2;
`ifdef RD2D_X128_X64
  localparam int DIE_MODULES[DIES] = '{2, 1};
`else
  localparam int DIE_MODULES[DIES] = '{2, 2};
`endif
`else
  localparam int MODULES = 1;
  localparam int DIE_MODULES[DIES] = '{1, 1};
`endif

  // crypto build on both dies, or on die A beside a die without it
`ifdef RD2D_CRYPTO_MIXED
  localparam int DIE_CRYPTO[DIES] = '{1, 0};
`elsif RD2D_CRYPTO
  localparam int DIE_CRYPTO[DIES] = '{1, 1};
`else
  localparam int DIE_CRYPTO[DIES] = '{0, 0};
`endif

  localparam int FAB_PERIOD_PS[DIES] = '{1874, 1879};
  localparam int SB_PERIOD_PS[DIES] = '{7500, 7508};
  localparam int LINKUP_LIMIT = 90000;
  localparam int STEP_LIMIT = 50000;
  localparam string dies[DIES] = '{"A", "B"};
  localparam string route[DIES] = '{"A->B", "B->A"};
  // merge-hold counts of stack 0 and stack 1 in the bonded register map
  localparam logic [APB_ADDR_W-1:0] HELD_COUNT_ADDR[2] = '{12'h0D0, 12'h0D4};

  logic [DIES-1:0] link_clk = '0;
  logic [DIES-1:0] fab_clk = '0;
  logic [DIES-1:0] sb_clk = '0;
  logic [DIES-1:0] link_rst_n = '0;
  logic [DIES-1:0] fab_rst_n = '0;
  logic [DIES-1:0] sb_rst_n = '0;
  logic [DIES-1:0] ref_pulse = '0;
  logic [DIES-1:0] sb_wire_clk;
  logic [DIES-1:0] sb_wire_data;
  logic [DIES-1:0] sb_rx_clk;
  logic [DIES-1:0] sb_rx_data;

  localparam int FAB_HALVES = 8;
  int fab_half_ps[DIES][FAB_HALVES] = '{'{default: FAB_PERIOD_PS[0] / 2}, '{default: FAB_PERIOD_PS[1] / 2}};

  // die B's link clock lags die A's by this much at every rate
  longint link_phase_ps = 700;

  string test_name = "linkup";
  rd2d_env env;
`ifdef RD2D_CRYPTO
  rd2d_crypt_monitor crypt;
  // keys and settings are loaded before the first training
  bit crypt_setup = 1'b0;
`endif
  longint unsigned deadline = 200000;
  string expectation = "the test to start";
  int test_errors = 0;
  logic [31:0] crc_at_linkup[DIES];
  logic [31:0] crc1_at_linkup[DIES];
  bit expect_clean = 1'b1;

  function automatic void fail(string text);
    test_errors++;
    $error("%s", text);
  endfunction

  // phy_if[d] carries the direction into die d, phy1_if[d] its module 1 in the bonded build
  rd2d_phy_if phy_if[DIES] ();
  rd2d_phy_if phy1_if[DIES] ();

  for (genvar d = 0; d < DIES; d++) begin : g_die
    rd2d_axi_if s_axi (.clk(fab_clk[d]));
    rd2d_axi_if m_axi (.clk(fab_clk[d]));
    rd2d_axis_if s_axis (.clk(fab_clk[d]));
    rd2d_axis_if m_axis (.clk(fab_clk[d]));
    rd2d_apb_if apb (.clk(sb_clk[d]));

    assign s_axi.rst_n = fab_rst_n[d];
    assign m_axi.rst_n = fab_rst_n[d];
    assign s_axis.rst_n = fab_rst_n[d];
    assign m_axis.rst_n = fab_rst_n[d];
    assign m_axis.t.stream = '0;
    assign apb.rst_n = sb_rst_n[d];
    assign phy_if[d].rx_clk = link_clk[d];
    assign phy_if[1-d].tx_clk = link_clk[d];
    assign phy1_if[d].rx_clk = link_clk[d];
    assign phy1_if[1-d].tx_clk = link_clk[d];

    // phy ports of the modules
    localparam int M = DIE_MODULES[d];
    logic [M-1:0][LANES-1:0][WORD_W-1:0] tx_data;
    logic [M-1:0][WORD_W-1:0] tx_track;
    logic [M-1:0][LANES-1:0][WORD_W-1:0] rx_data;
    logic [M-1:0][WORD_W-1:0] rx_track;
    logic [M-1:0][WORD_W-1:0] rx_edge;
    logic [M-1:0][LANES-1:0][DCODE_W-1:0] dcode;
    logic [M-1:0][CCODE_W-1:0] ccode;
    logic [M-1:0] cal_req;
    logic [M-1:0] cal_done;
    logic [M-1:0] ready;

    assign phy_if[1-d].tx_data = tx_data[0];
    assign phy_if[1-d].tx_track = tx_track[0];
    assign rx_data[0] = phy_if[d].rx_data;
    assign rx_track[0] = phy_if[d].rx_track;
    assign rx_edge[0] = phy_if[d].rx_edge;
    assign phy_if[d].dcode = dcode[0];
    assign phy_if[d].ccode = ccode[0];
    assign phy_if[d].cal_req = cal_req[0];
    assign cal_done[0] = phy_if[d].cal_done;
    assign ready[0] = phy_if[d].ready;

    if (M > 1) begin : g_module1
      assign phy1_if[1-d].tx_data = tx_data[1];
      assign phy1_if[1-d].tx_track = tx_track[1];
      assign rx_data[1] = phy1_if[d].rx_data;
      assign rx_track[1] = phy1_if[d].rx_track;
      assign rx_edge[1] = phy1_if[d].rx_edge;
      assign phy1_if[d].dcode = dcode[1];
      assign phy1_if[d].ccode = ccode[1];
      assign phy1_if[d].cal_req = cal_req[1];
      assign phy1_if[d].rate = phy_if[d].rate;
      assign cal_done[1] = phy1_if[d].cal_done;
      assign ready[1] = phy1_if[d].ready;
    end

    // placement of the direction into the sender, from its SBM_MAP and SBM_MAP1
    if (MODULES > 1) begin : g_placement
      always @(u_sb.frames) note_map(1 - d, u_sb.shift);
    end

`ifdef RD2D_CRYPTO
    always @(u_sb.frames) if (crypt != null) crypt.note_frame(1 - d, u_sb.shift);
`endif

    // clocks, edges on a grid fixed in absolute time so the phase survives a rate change
    always begin : link_clock
      longint half;
      longint offset;
      longint now;
      longint step;
      half = LINK_PERIOD_PS[$isunknown(phy_if[d].rate)?3 : phy_if[d].rate] / 2;
      offset = d == 0 ? 0 : link_phase_ps;
      now = $time;
      step = now >= offset ? (now - offset) / half + 1 : -((offset - now) / half);
      if (offset + step * half <= now) step++;
      #(offset + step * half - now);
      link_clk[d] = (step % 2) == 0;
    end

    // the half periods are cycled so that a test can lock the fabric clock to a link rate
    always begin : fab_clock
      for (int i = 0; i < FAB_HALVES; i++) begin
        #(fab_half_ps[d][i]);
        fab_clk[d] = ~fab_clk[d];
      end
    end
    always #(SB_PERIOD_PS[d] / 2) sb_clk[d] = ~sb_clk[d];

    // common reference pulse every 1024 link cycles, counted in absolute time so both dies agree
    always @(posedge link_clk[d]) begin
      longint period;
      period = LINK_PERIOD_PS[$isunknown(phy_if[d].rate)?3 : phy_if[d].rate];
      ref_pulse[d] <= (($time - (d == 0 ? 0 : link_phase_ps)) / period) % 1024 == 1023;
    end

    // sideband channel into die d
    rd2d_sb_channel #(
        .NAME({"sideband ", route[1-d]})
    ) u_sb (
        .sb_clk  (sb_clk[1-d]),
        .in_clk  (sb_wire_clk[1-d]),
        .in_data (sb_wire_data[1-d]),
        .out_clk (sb_rx_clk[d]),
        .out_data(sb_rx_data[d])
    );

`ifdef RD2D_X128
    rd2d_top #(
        .MODULES(M),
        .CRYPTO (DIE_CRYPTO[d])
    ) u_dut (
`elsif RD2D_CRYPTO
    rd2d_top #(
        .MODULES(M),
        .CRYPTO (DIE_CRYPTO[d])
    ) u_dut (
`else
    rd2d_top u_dut (
`endif
        .i_link_clk         (link_clk[d]),
        .i_link_rst_n       (link_rst_n[d]),
        .i_fab_clk          (fab_clk[d]),
        .i_fab_rst_n        (fab_rst_n[d]),
        .i_sb_clk           (sb_clk[d]),
        .i_sb_rst_n         (sb_rst_n[d]),
        .i_ref_pulse        (ref_pulse[d]),
        .o_phy_tx_data      (tx_data),
        .o_phy_tx_track     (tx_track),
        .i_phy_rx_data      (rx_data),
        .i_phy_rx_track     (rx_track),
        .i_phy_rx_track_edge(rx_edge),
        .o_phy_rx_dcode     (dcode),
        .o_phy_rx_ccode     (ccode),
        .o_phy_rate         (phy_if[d].rate),
        .o_phy_cal_req      (cal_req),
        .i_phy_cal_done     (cal_done),
        .i_phy_ready        (ready),
        .o_sb_tx_clk        (sb_wire_clk[d]),
        .o_sb_tx_data       (sb_wire_data[d]),
        .i_sb_rx_clk        (sb_rx_clk[d]),
        .i_sb_rx_data       (sb_rx_data[d]),
        .i_apb_psel         (apb.psel),
        .i_apb_penable      (apb.penable),
        .i_apb_pwrite       (apb.pwrite),
        .i_apb_paddr        (apb.paddr),
        .i_apb_pwdata       (apb.pwdata),
        .i_apb_pstrb        (apb.pstrb),
        .i_apb_pprot        (apb.pprot),
        .o_apb_prdata       (apb.prdata),
        .o_apb_pready       (apb.pready),
        .o_apb_pslverr      (apb.pslverr),
        .o_irq              (apb.irq),
        .i_s_axi_awvalid    (s_axi.awvalid),
        .o_s_axi_awready    (s_axi.awready),
        .i_s_axi_awid       (s_axi.aw.id),
        .i_s_axi_awaddr     (s_axi.aw.addr),
        .i_s_axi_awlen      (s_axi.aw.len),
        .i_s_axi_awsize     (s_axi.aw.size),
        .i_s_axi_awburst    (s_axi.aw.burst),
        .i_s_axi_awlock     (s_axi.aw.lock),
        .i_s_axi_awcache    (s_axi.aw.cache),
        .i_s_axi_awprot     (s_axi.aw.prot),
        .i_s_axi_awqos      (s_axi.aw.qos),
        .i_s_axi_awregion   (s_axi.aw.region),
        .i_s_axi_wvalid     (s_axi.wvalid),
        .o_s_axi_wready     (s_axi.wready),
        .i_s_axi_wdata      (s_axi.w.data),
        .i_s_axi_wstrb      (s_axi.w.strb),
        .i_s_axi_wlast      (s_axi.w.last),
        .o_s_axi_bvalid     (s_axi.bvalid),
        .i_s_axi_bready     (s_axi.bready),
        .o_s_axi_bid        (s_axi.b.id),
        .o_s_axi_bresp      (s_axi.b.resp),
        .i_s_axi_arvalid    (s_axi.arvalid),
        .o_s_axi_arready    (s_axi.arready),
        .i_s_axi_arid       (s_axi.ar.id),
        .i_s_axi_araddr     (s_axi.ar.addr),
        .i_s_axi_arlen      (s_axi.ar.len),
        .i_s_axi_arsize     (s_axi.ar.size),
        .i_s_axi_arburst    (s_axi.ar.burst),
        .i_s_axi_arlock     (s_axi.ar.lock),
        .i_s_axi_arcache    (s_axi.ar.cache),
        .i_s_axi_arprot     (s_axi.ar.prot),
        .i_s_axi_arqos      (s_axi.ar.qos),
        .i_s_axi_arregion   (s_axi.ar.region),
        .o_s_axi_rvalid     (s_axi.rvalid),
        .i_s_axi_rready     (s_axi.rready),
        .o_s_axi_rid        (s_axi.r.id),
        .o_s_axi_rdata      (s_axi.r.data),
        .o_s_axi_rresp      (s_axi.r.resp),
        .o_s_axi_rlast      (s_axi.r.last),
        .o_m_axi_awvalid    (m_axi.awvalid),
        .i_m_axi_awready    (m_axi.awready),
        .o_m_axi_awid       (m_axi.aw.id),
        .o_m_axi_awaddr     (m_axi.aw.addr),
        .o_m_axi_awlen      (m_axi.aw.len),
        .o_m_axi_awsize     (m_axi.aw.size),
        .o_m_axi_awburst    (m_axi.aw.burst),
        .o_m_axi_awlock     (m_axi.aw.lock),
        .o_m_axi_awcache    (m_axi.aw.cache),
        .o_m_axi_awprot     (m_axi.aw.prot),
        .o_m_axi_awqos      (m_axi.aw.qos),
        .o_m_axi_awregion   (m_axi.aw.region),
        .o_m_axi_wvalid     (m_axi.wvalid),
        .i_m_axi_wready     (m_axi.wready),
        .o_m_axi_wdata      (m_axi.w.data),
        .o_m_axi_wstrb      (m_axi.w.strb),
        .o_m_axi_wlast      (m_axi.w.last),
        .i_m_axi_bvalid     (m_axi.bvalid),
        .o_m_axi_bready     (m_axi.bready),
        .i_m_axi_bid        (m_axi.b.id),
        .i_m_axi_bresp      (m_axi.b.resp),
        .o_m_axi_arvalid    (m_axi.arvalid),
        .i_m_axi_arready    (m_axi.arready),
        .o_m_axi_arid       (m_axi.ar.id),
        .o_m_axi_araddr     (m_axi.ar.addr),
        .o_m_axi_arlen      (m_axi.ar.len),
        .o_m_axi_arsize     (m_axi.ar.size),
        .o_m_axi_arburst    (m_axi.ar.burst),
        .o_m_axi_arlock     (m_axi.ar.lock),
        .o_m_axi_arcache    (m_axi.ar.cache),
        .o_m_axi_arprot     (m_axi.ar.prot),
        .o_m_axi_arqos      (m_axi.ar.qos),
        .o_m_axi_arregion   (m_axi.ar.region),
        .i_m_axi_rvalid     (m_axi.rvalid),
        .o_m_axi_rready     (m_axi.rready),
        .i_m_axi_rid        (m_axi.r.id),
        .i_m_axi_rdata      (m_axi.r.data),
        .i_m_axi_rresp      (m_axi.r.resp),
        .i_m_axi_rlast      (m_axi.r.last),
        .i_s_axis_tvalid    (s_axis.tvalid),
        .o_s_axis_tready    (s_axis.tready),
        .i_s_axis_tdata     (s_axis.t.data),
        .i_s_axis_tlast     (s_axis.t.last),
        .i_s_axis_tdest     (s_axis.t.dest),
        .i_s_axis_tuser     (s_axis.t.user),
        .o_m_axis_tvalid    (m_axis.tvalid),
        .i_m_axis_tready    (m_axis.tready),
        .o_m_axis_tdata     (m_axis.t.data),
        .o_m_axis_tlast     (m_axis.t.last),
        .o_m_axis_tdest     (m_axis.t.dest),
        .o_m_axis_tuser     (m_axis.t.user)
    );

    // protocol checks on every channel
    rd2d_hs_check #(
        .W($bits(ax_req_t)),
        .NAME($sformatf("die %s s_axi aw", dies[d]))
    ) u_chk_s_aw (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(s_axi.awvalid),
        .ready(s_axi.awready),
        .payload(s_axi.aw)
    );
    rd2d_hs_check #(
        .W($bits(w_beat_t)),
        .NAME($sformatf("die %s s_axi w", dies[d]))
    ) u_chk_s_w (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(s_axi.wvalid),
        .ready(s_axi.wready),
        .payload(s_axi.w)
    );
    rd2d_hs_check #(
        .W($bits(b_rsp_t)),
        .NAME($sformatf("die %s s_axi b", dies[d]))
    ) u_chk_s_b (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(s_axi.bvalid),
        .ready(s_axi.bready),
        .payload(s_axi.b)
    );
    rd2d_hs_check #(
        .W($bits(ax_req_t)),
        .NAME($sformatf("die %s s_axi ar", dies[d]))
    ) u_chk_s_ar (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(s_axi.arvalid),
        .ready(s_axi.arready),
        .payload(s_axi.ar)
    );
    rd2d_hs_check #(
        .W($bits(r_beat_t)),
        .NAME($sformatf("die %s s_axi r", dies[d]))
    ) u_chk_s_r (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(s_axi.rvalid),
        .ready(s_axi.rready),
        .payload(s_axi.r)
    );
    rd2d_hs_check #(
        .W($bits(ax_req_t)),
        .NAME($sformatf("die %s m_axi aw", dies[d]))
    ) u_chk_m_aw (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(m_axi.awvalid),
        .ready(m_axi.awready),
        .payload(m_axi.aw)
    );
    rd2d_hs_check #(
        .W($bits(w_beat_t)),
        .NAME($sformatf("die %s m_axi w", dies[d]))
    ) u_chk_m_w (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(m_axi.wvalid),
        .ready(m_axi.wready),
        .payload(m_axi.w)
    );
    rd2d_hs_check #(
        .W($bits(b_rsp_t)),
        .NAME($sformatf("die %s m_axi b", dies[d]))
    ) u_chk_m_b (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(m_axi.bvalid),
        .ready(m_axi.bready),
        .payload(m_axi.b)
    );
    rd2d_hs_check #(
        .W($bits(ax_req_t)),
        .NAME($sformatf("die %s m_axi ar", dies[d]))
    ) u_chk_m_ar (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(m_axi.arvalid),
        .ready(m_axi.arready),
        .payload(m_axi.ar)
    );
    rd2d_hs_check #(
        .W($bits(r_beat_t)),
        .NAME($sformatf("die %s m_axi r", dies[d]))
    ) u_chk_m_r (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(m_axi.rvalid),
        .ready(m_axi.rready),
        .payload(m_axi.r)
    );
    rd2d_hs_check #(
        .W($bits(s_beat_t)),
        .NAME($sformatf("die %s s_axis", dies[d]))
    ) u_chk_s_axis (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(s_axis.tvalid),
        .ready(s_axis.tready),
        .payload(s_axis.t)
    );
    rd2d_hs_check #(
        .W($bits(s_beat_t)),
        .NAME($sformatf("die %s m_axis", dies[d]))
    ) u_chk_m_axis (
        .clk(fab_clk[d]),
        .rst_n(fab_rst_n[d]),
        .valid(m_axis.tvalid),
        .ready(m_axis.tready),
        .payload(m_axis.t)
    );

    // every valid and ready output is low from the second cycle of a fabric reset
    int fab_reset_edges = 0;

    always @(posedge fab_clk[d]) fab_reset_edges <= fab_rst_n[d] ? 0 : fab_reset_edges + 1;

    a_fabric_reset_quiet :
    assert property (@(posedge fab_clk[d]) !fab_rst_n[d] && fab_reset_edges >= 2 |-> !(s_axi.awready || s_axi.wready || s_axi.arready || s_axi.bvalid || s_axi.rvalid ||
            m_axi.awvalid || m_axi.wvalid || m_axi.arvalid || m_axi.bready || m_axi.rready ||
            s_axis.tready || m_axis.tvalid))
    else fail($sformatf("die %s: valid and ready outputs expected low in fabric reset, seen one high", dies[d]));
  end

  // watchdog
  always @(posedge link_clk[0]) begin
    int stalled;
    string state;
    if (env != null) begin
      stalled = env.stalled_die(STEP_LIMIT);
      state   = stalled >= 0 ? env.state_text(stalled) : "";
      if (stalled >= 0)
        $fatal(
            1,
            "watchdog: test %s expected die %s to leave %s within %0d link cycles, seen it there since %0d, %s",
            test_name,
            dies[stalled],
            state,
            STEP_LIMIT,
            env.state_since[stalled],
            env.describe()
        );
      if (env.link_cycle() >= deadline)
        $fatal(
            1,
            "watchdog: test %s expected %s by link cycle %0d, seen %s",
            test_name,
            expectation,
            deadline,
            env.describe()
        );
    end
  end

  task automatic expect_within(string what, longint unsigned cycles);
    expectation = what;
    deadline = env.link_cycle() + cycles;
  endtask

  // resets, released in step with each clock
  task automatic release_resets();
    fork
      for (int d = 0; d < DIES; d++) begin
        automatic int i = d;
        fork
          begin
            repeat (20) @(posedge link_clk[i]);
            link_rst_n[i] <= 1'b1;
            if (i == 0) env.reset_cycle = env.link_cycle();
          end
          begin
            repeat (20) @(posedge fab_clk[i]);
            fab_rst_n[i] <= 1'b1;
          end
          begin
            repeat (20) @(posedge sb_clk[i]);
            sb_rst_n[i] <= 1'b1;
          end
        join
      end
    join
  endtask

  // each line: receiving die, lane, skew in bits, window centre, window width
  task automatic load_lanes(string path);
    int file = $fopen(path, "r");
    int die, lane, skew, centre, width;
    if (file == 0) $fatal(1, "%s: lane case %s expected, seen no such file", test_name, path);
    while ($fscanf(
        file, "%d %d %d %d %d", die, lane, skew, centre, width
    ) == 5) begin
      env.phy_cfg[die].skew[lane]   = skew;
      env.phy_cfg[die].centre[lane] = centre;
      env.phy_cfg[die].width[lane]  = width;
    end
    $fclose(file);
  endtask

  function automatic void zero_skew(rd2d_phy_cfg cfg);
    for (int l = 0; l < LANES; l++) cfg.skew[l] = 0;
  endfunction

  function automatic real link_period_ps();
    return real'(LINK_PERIOD_PS[3]);
  endfunction

  task automatic bring_up(bit full_rate = 1'b1);
    longint unsigned cycles[DIES];
    logic [31:0] reported[DIES];
    env.start();
`ifdef RD2D_CRYPTO
    if (crypt_setup) crypt_release_resets();
    else release_resets();
`else
    release_resets();
`endif
    expect_within("both dies in TS_ACTIVE after reset", 2 * LINKUP_LIMIT);
    env.progress_watch = 1'b1;
    env.wait_active();
    env.progress_watch = 1'b0;
    for (int d = 0; d < DIES; d++) begin
      cycles[d] = env.active_cycle[d] - env.reset_cycle;
      read_reg(d, RI_LINKUP_CYCLES, reported[d]);
      read_reg(d, RI_CNT_CRC, crc_at_linkup[d]);
      if (DIE_MODULES[d] > 1) read_addr(d, REG_S1_CNT_CRC, crc1_at_linkup[d]);
    end
    $display("%s: flits with a bad CRC counted during training, die A %0d and die B %0d", test_name, crc_at_linkup[0],
             crc_at_linkup[1]);
    if (MODULES > 1)
      $display("%s: stack 1 flits with a bad CRC counted during training, die A %0d and die B %0d", test_name,
               crc1_at_linkup[0], crc1_at_linkup[1]);
    $display(
        "%s: link-up from reset, die A %0d and die B %0d link cycles (REG_LINKUP_CYCLES %0d and %0d), requirement at most %0d (make test)",
        test_name, cycles[0], cycles[1], reported[0], reported[1], LINKUP_LIMIT);
    for (int d = 0; d < DIES; d++)
      if (reported[d] == 0 || longint'(reported[d]) > longint'(cycles[d]))
        fail($sformatf(
             "%s: die %s REG_LINKUP_CYCLES expected between 1 and the %0d cycles seen over APB, seen %0d",
             test_name,
             dies[d],
             cycles[d],
             reported[d]
             ));
    if (full_rate && (cycles[0] > LINKUP_LIMIT || cycles[1] > LINKUP_LIMIT))
      fail(
          $sformatf(
          "%s: link-up expected within %0d link cycles, seen %0d and %0d", test_name, LINKUP_LIMIT, cycles[0], cycles[1]
          ));
  endtask

  // CRC counts taken again after a retrain, in which the receiver may count bad flits while its partner trains
  task automatic take_crc_counts();
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, RI_CNT_CRC, crc_at_linkup[d]);
      if (DIE_MODULES[d] > 1) read_addr(d, REG_S1_CNT_CRC, crc1_at_linkup[d]);
    end
  endtask

  task automatic traffic(int unsigned writes, int unsigned reads, int unsigned packets);
    for (int d = 0; d < DIES; d++) begin
      env.mgr[d].writes_left += writes;
      env.mgr[d].reads_left += reads;
      env.src[d].packets_left += packets;
    end
  endtask

  task automatic drain(longint unsigned cycles);
    expect_within("every transfer delivered and answered", cycles);
    env.wait_idle();
  endtask

  task automatic use_random_streams();
    for (int d = 0; d < DIES; d++) begin
      rd2d_random_workload workload = new(d);
      env.src[d].workload = workload;
    end
  endtask

  task automatic read_reg(int die, reg_index_e index, output logic [31:0] value, input int offset = 0);
    env.apb[die].read(index, value, offset);
  endtask

  // chosen code of every lane against the model's centre
  task automatic check_lane_codes();
    int misses = 0;
    int lanes = 0;
    for (int d = 0; d < DIES; d++) begin
      for (int m = 0; m < MODULES; m++) begin
        for (int l = 0; l < LANES; l++) begin
          logic [31:0] value;
          int code;
          int centre = env.mod_phy[d][m].true_centre(l);
          if (m == 0) read_reg(d, RI_LANE_BASE, value, 4 * l);
          else read_addr(d, REG_M1_LANE_BASE + APB_ADDR_W'(4 * l), value);
          code = int'(value[rd2d_reg_map::field[RF_LANE_CODE]+:DCODE_W]);
          lanes++;
          if (circ_dist(code, centre, DCODES) > 1) misses++;
          $display("%s: die %s%s lane %2d code %2d centre %2d width %2d window %2d%s%s%s", test_name, dies[d],
                   MODULES > 1 ? $sformatf(" module %0d", m) : "", l, code, centre, env.mod_cfg[d][m].width[l],
                   value[rd2d_reg_map::field[RF_LANE_WINDOW]+:EYE_W],
                   value[rd2d_reg_map::field[RF_LANE_FAIL_SWEEP]] ? " fail_sweep" : "",
                   value[rd2d_reg_map::field[RF_LANE_FAIL_CORR]] ? " fail_corr" : "",
                   circ_dist(code, centre, DCODES) > 1 ? " MISS" : "");
        end
      end
    end
    $display(
        "%s: %0d of %0d lanes within one step of the true centre, %0d misses, requirement at least 99%% (make test)",
        test_name, lanes - misses, lanes, misses);
    if ((lanes - misses) * 100 < lanes * 99)
      fail(
          $sformatf(
          "%s: chosen codes expected within one step on 99%% of lanes, seen %0d misses of %0d", test_name, misses, lanes
          ));
  endtask

  task automatic summary();
    logic [31:0] crc[DIES];
    logic [31:0] replay[DIES];
    logic [31:0] retrain[DIES];
    int unsigned frames[DIES];
    int unsigned dropped[DIES];
    int unsigned flipped[DIES];
    env.poll_on = 1'b0;
    for (int d = 0; d < DIES; d++) begin
      frames[d]  = sideband_frames(d);
      dropped[d] = sideband_dropped(d);
      flipped[d] = sideband_flipped(d);
      read_reg(d, RI_CNT_CRC, crc[d]);
      read_reg(d, RI_CNT_REPLAY, replay[d]);
      read_reg(d, RI_CNT_RETRAIN, retrain[d]);
    end
    env.sb.final_check();
    for (int d = 0; d < DIES; d++)
      if (expect_clean && crc[d] != crc_at_linkup[d])
        fail($sformatf(
             "%s: die %s REG_CNT_CRC expected to stay at %0d with no fault injected, seen %0d",
             test_name,
             dies[d],
             crc_at_linkup[d],
             crc[d]
             ));
    for (int d = 0; d < DIES; d++)
      $display(
          "%s: %s aw %0d w %0d ar %0d b %0d r %0d s %0d, flits checked %0d, replay flits %0d, naks %0d, injected %0d",
          test_name,
          route[d],
          env.sb.count[MC_AW][d],
          env.sb.count[MC_W][d],
          env.sb.count[MC_AR][d],
          env.sb.count[MC_B][d],
          env.sb.count[MC_R][d],
          env.sb.count[MC_S][d],
          env.flits_checked(1 - d),
          env.kind_flits(1 - d, KIND_REPLAY),
          env.naks(1 - d),
          env.injected(1 - d)
      );
    if (MODULES > 1) summary_stacks();
    for (int d = 0; d < DIES; d++)
      $display(
          "%s: die %s counters crc %0d replay %0d retrain %0d, sideband frames in %0d dropped %0d flipped %0d",
          test_name,
          dies[d],
          crc[d],
          replay[d],
          retrain[d],
          frames[d],
          dropped[d],
          flipped[d]
      );
  endtask

  function automatic int unsigned sideband_frames(int die);
    return die == 0 ? g_die[0].u_sb.frames : g_die[1].u_sb.frames;
  endfunction

  function automatic int unsigned sideband_dropped(int die);
    return die == 0 ? g_die[0].u_sb.dropped : g_die[1].u_sb.dropped;
  endfunction

  function automatic int unsigned sideband_flipped(int die);
    return die == 0 ? g_die[0].u_sb.flipped : g_die[1].u_sb.flipped;
  endfunction

  task automatic report_throughput(string what, longint unsigned start_cycle, longint unsigned start_beats[DIES]);
    for (int d = 0; d < DIES; d++) begin
      longint unsigned beats = env.sb.payload_beats(d) - start_beats[d];
      longint unsigned cycles = env.link_cycle() - start_cycle;
      $display("%s: %s %s beats %0d in %0d link cycles, %.3f beats per link cycle (make test)", test_name, route[d],
               what, beats, cycles, real'(beats) / real'(cycles));
    end
  endtask

  // bonded build: modules, stacks and their registers

  place_e map_place[DIES] = '{PLACE_SPLIT, PLACE_SPLIT};
  width_e map_width[DIES][MAX_MODULES];
  int unsigned map_faults = 0;

  // A die names the placement of its receive direction in SBM_MAP and again in SBM_MAP1,
  // and the models of that direction take it before its first flit.
  function automatic void note_map(int sender, logic [SB_FRAME_W-1:0] bits);
    logic [SB_CODE_W-1:0] code = bits[2+:SB_CODE_W];
    map_payload_t payload = bits[2+SB_CODE_W+:SB_PAYLOAD_W];
    width_e width = payload.body.width;
    place_e place = payload.body.place;
    if (bits[0] || !(code inside {SBM_MAP, SBM_MAP1})) return;
    if (code == SBM_MAP) map_width[sender][0] = width;
    else begin
      place_e expected = map_width[sender][0] == WIDTH_NONE ? PLACE_M1 : width == WIDTH_NONE ? PLACE_M0 : PLACE_SPLIT;
      map_width[sender][1] = width;
      if (place != map_place[sender] || (place != expected && !(width == WIDTH_NONE &&
                                                                 map_width[sender][0] == WIDTH_NONE))) begin
        map_faults++;
        fail($sformatf("die %s: SBM_MAP1 placement %0d expected equal to SBM_MAP's %0d and to %0d from the widths %0d and %0d",
                       dies[sender], place, map_place[sender], expected, map_width[sender][0], width));
      end
    end
    map_place[sender] = place;
    if (env != null) for (int m = 0; m < MODULES; m++) env.mod_phy[sender][m].place = place;
  endfunction

  function automatic void randomize_modules(int unsigned max_skew = SKEW_MAX_BITS);
    for (int d = 0; d < DIES; d++) for (int m = 0; m < MODULES; m++) env.mod_cfg[d][m].randomize_lanes(max_skew);
  endfunction

  // every lane of one module into die dead, and with clock its track lane stuck as well
  function automatic void kill_module(int die, int module_index, bit clock = 1'b0);
    for (int l = 0; l < LANES; l++) env.mod_cfg[die][module_index].dead[l] = 1'b1;
    env.mod_cfg[die][module_index].track_stuck = clock;
  endfunction

  function automatic void revive_module(int die, int module_index);
    for (int l = 0; l < LANES; l++) env.mod_cfg[die][module_index].dead[l] = 1'b0;
    env.mod_cfg[die][module_index].track_stuck = 1'b0;
  endfunction

  function automatic void set_module_skew(int die, int module_index, int unsigned bits);
    for (int l = 0; l < LANES; l++) env.mod_cfg[die][module_index].skew[l] = bits;
  endfunction

  task automatic read_addr(int die, logic [APB_ADDR_W-1:0] addr, output logic [31:0] value);
    bit slverr;
    env.apb[die].access(1'b0, addr, '0, value, slverr);
    if (slverr) fail($sformatf("%s: die %s read of %03h expected OKAY, seen PSLVERR", test_name, dies[die], addr));
  endtask

  task automatic read_bond_status(int die, output place_e rx_place, output place_e tx_place, output width_e m1_rx,
                                  output width_e m1_tx);
    logic [31:0] value;
    read_addr(die, REG_BOND_STATUS, value);
    rx_place = place_e'(value[1:0]);
    tx_place = place_e'(value[3:2]);
    m1_rx = width_e'(value[5:4]);
    m1_tx = width_e'(value[7:6]);
  endtask

  // event counters of one stack: crc, replay, timer or late
  task automatic read_stack_counter(int die, int stack, string what, output logic [31:0] value);
    case (what)
      "crc": if (stack == 0) read_reg(die, RI_CNT_CRC, value); else read_addr(die, REG_S1_CNT_CRC, value);
      "replay": if (stack == 0) read_reg(die, RI_CNT_REPLAY, value); else read_addr(die, REG_S1_CNT_REPLAY, value);
      "timer": if (stack == 0) read_reg(die, RI_CNT_TIMER, value); else read_addr(die, REG_S1_CNT_TIMER, value);
      "late": if (stack == 0) read_reg(die, RI_CNT_LATE, value); else read_addr(die, REG_S1_CNT_LATE, value);
      "held": read_addr(die, HELD_COUNT_ADDR[stack], value);
      default: $fatal(1, "%s: unknown stack counter %s", test_name, what);
    endcase
  endtask

  task automatic forget_sequences();
    env.forget_sequences();
  endtask

  // receiving die counts the bad CRCs of a direction, the sending die its replays
  task automatic summary_stacks();
    for (int d = 0; d < DIES; d++)
      for (int s = 0; s < 2; s++) begin
        logic [31:0] crc = '0;
        logic [31:0] replay = '0;
        if (s < DIE_MODULES[1-d]) read_stack_counter(1 - d, s, "crc", crc);
        if (s < DIE_MODULES[d]) read_stack_counter(d, s, "replay", replay);
        if (s == 1 && expect_clean && crc != crc1_at_linkup[1-d])
          fail($sformatf("%s: die %s REG_S1_CNT_CRC expected to stay at %0d with no fault injected, seen %0d",
                         test_name, dies[1-d], crc1_at_linkup[1-d], crc));
        $display(
            "%s: %s stack %0d placement %0d, flits checked %0d, replay flits %0d, naks %0d, injected %0d, crc at die %s %0d, replays at die %s %0d",
            test_name, route[d], s, env.mod_phy[1-d][0].place, env.stack_flits(1 - d, s),
            env.stack_kind(1 - d, s, KIND_REPLAY), env.stack_naks(1 - d, s), env.stack_injected(1 - d, s),
            dies[1-d], crc, dies[d], replay);
      end
  endtask

  // tests

  task automatic test_linkup();
    load_lanes("dv/tests/cases/linkup_lanes.txt");
    bring_up();
    check_lane_codes();
    use_random_streams();
    traffic(8, 8, 8);
    drain(100000);
  endtask

  task automatic test_traffic();
    for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
    env.set_backpressure(80, 70);
    // offer more than the port may hold, so its limit is exercised
    for (int d = 0; d < DIES; d++) env.mgr[d].max_outstanding = 96;
    use_random_streams();
    bring_up();
    traffic(150, 150, 150);
    drain(400000);
  endtask

  task automatic test_flit_errors();
    expect_clean = 1'b0;
    for (int d = 0; d < DIES; d++) begin
      env.phy_cfg[d].randomize_lanes();
      env.phy_cfg[d].flit_error_rate = 5.0e-3;
    end
    env.set_backpressure(90, 80);
    use_random_streams();
    bring_up();
    traffic(120, 120, 120);
    drain(400000);
    for (int d = 0; d < DIES; d++)
      if (env.phy[d].kind_count[KIND_REPLAY] == 0)
        fail($sformatf(
             "%s: REPLAY flits expected from die %s after %0d injected errors, seen none",
             test_name,
             dies[1-d],
             env.phy[d].injected
             ));
  endtask

  task automatic test_rxb_full();
    expect_clean = 1'b0;
    for (int d = 0; d < DIES; d++) begin
      env.phy_cfg[d].randomize_lanes();
      env.phy_cfg[d].tag_error_rate = 0.02;
    end
    use_random_streams();
    bring_up();
    for (int d = 0; d < DIES; d++) begin
      env.sink[d].stall_pct = 1;
      env.sink[d].ready_pct = 30;
      env.mem[d].ready_pct  = 20;
      env.mgr[d].ready_pct  = 30;
    end
    traffic(100, 100, 150);
    expect_within("traffic under backpressure", 200000);
    repeat (60000) @(posedge link_clk[0]);
    for (int d = 0; d < DIES; d++) env.phy_cfg[d].tag_error_rate = 0.0;
    for (int d = 0; d < DIES; d++) env.phy[d].tag_threshold = 0;
    env.set_backpressure(100, 100);
    for (int d = 0; d < DIES; d++) env.sink[d].stall_pct = 0;
    drain(400000);
  endtask

  task automatic test_hdr_change(bit corrupt);
    expect_clean = !corrupt;
    for (int d = 0; d < DIES; d++) begin
      rd2d_random_workload workload = new(d);
      env.phy_cfg[d].randomize_lanes();
      if (corrupt) begin
        env.phy_cfg[d].tag_error_rate = 0.05;
        env.phy_cfg[d].tag_error_hdr_only = 1'b1;
      end
      workload.min_beats = 1;
      workload.max_beats = 3;
      workload.user_change_pct = 100;
      env.src[d].workload = workload;
      env.mgr[d].item.min_beats = 1;
      env.mgr[d].item.max_beats = 2;
      env.mgr[d].item.id_count = 4;
      env.mem[d].error_pct = 30;
    end
    bring_up();
    traffic(60, 300, 300);
    drain(400000);
  endtask

  task automatic test_saturate(string channel);
    for (int d = 0; d < DIES; d++) begin
      rd2d_random_workload workload = new(d);
      env.phy_cfg[d].randomize_lanes();
      workload.min_beats = 32;
      env.src[d].workload = workload;
      env.mgr[d].item.min_beats = 32;
      env.mgr[d].partial_strb_pct = 0;
    end
    bring_up();
    begin
      longint unsigned start_cycle = env.link_cycle();
      longint unsigned start_beats[DIES];
      for (int d = 0; d < DIES; d++) start_beats[d] = env.sb.payload_beats(d);
      if (channel == "w") traffic(60, 0, 0);
      else if (channel == "r") traffic(0, 60, 0);
      else traffic(0, 0, 60);
      drain(200000);
      report_throughput(channel, start_cycle, start_beats);
    end
  endtask

  task automatic test_sideband_loss();
    int unsigned dropped[DIES];
    for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
    g_die[0].u_sb.drop_at_frame = 3;
    fork
      begin
        while (env.link_cycle() < 20000) @(posedge link_clk[0]);
        if (!env.active[0]) g_die[1].u_sb.drop_next = 1'b1;
        $display("%s: dropping the next sideband frame A->B at link cycle %0d, die A in %s", test_name,
                 env.link_cycle(), env.state_text(0));
      end
    join_none
    bring_up();
    use_random_streams();
    traffic(8, 8, 8);
    drain(100000);
    for (int d = 0; d < DIES; d++) dropped[d] = sideband_dropped(d);
    if (dropped[0] == 0 || dropped[1] == 0)
      fail(
          $sformatf(
          "%s: a dropped sideband frame expected in each direction, seen %0d and %0d", test_name, dropped[0], dropped[1]
          ));
  endtask

  task automatic test_retrain();
    longint unsigned retrain_cycle;
    logic [31:0] value;
    // the receiver counts bad flits while its partner trains, so the counter may rise here
    expect_clean = 1'b0;
    for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
    env.set_backpressure(90, 80);
    use_random_streams();
    bring_up();
    traffic(400, 400, 400);
    repeat (3000) @(posedge link_clk[0]);
    retrain_cycle = env.link_cycle();
    env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
    expect_within("die A to leave TS_ACTIVE after REG_CTRL.RETRAIN", 20000);
    env.wait_not_active(0);
    expect_within("both dies back in TS_ACTIVE after the retrain", 2 * LINKUP_LIMIT);
    env.progress_watch = 1'b1;
    env.wait_active();
    env.progress_watch = 1'b0;
    $display("%s: retrain under traffic took %0d link cycles (make test)", test_name,
             (env.active_cycle[0] > env.active_cycle[1] ? env.active_cycle[0] : env.active_cycle[1]) - retrain_cycle);
    drain(600000);
    read_reg(0, RI_CNT_RETRAIN, value);
    if (value == 0) fail($sformatf("%s: REG_CNT_RETRAIN expected at least 1 on die A, seen 0", test_name));
  endtask

  // low-latency limits in link cycles: the requirement's at x64 with one stack per module,
  // and the specification's for a stack that sends in every second link clock
  localparam int LATENCY_LIMIT = 16;
  localparam int LATENCY_LIMIT_HALF_RATE = 21;

  // single transfers, one at a time, so each crosses an idle link
  task automatic measure_single_transfers();
    env.sb.latency_on = 1'b1;
    for (int i = 0; i < 20; i++) begin
      for (int d = 0; d < DIES; d++) begin
        env.src[d].packets_left = 1;
        drain(5000);
        repeat ($urandom_range(40, 20)) @(posedge link_clk[0]);
        env.mgr[d].writes_left = 1;
        drain(5000);
        repeat ($urandom_range(40, 20)) @(posedge link_clk[0]);
      end
    end
    env.sb.latency_on = 1'b0;
  endtask

  // The 16-cycle requirement is printed beside any other limit for comparison.
  function automatic void report_adapter_latency(string where, int limit);
    real period = link_period_ps();
    string bound = limit == LATENCY_LIMIT ? $sformatf("requirement at most %0d", LATENCY_LIMIT) :
        $sformatf("specification's bound at most %0d (requirement at most %0d at x64 with one stack per module)",
                  limit, LATENCY_LIMIT);
    for (int d = 0; d < DIES; d++) begin
      real phy_ps = PHY_LAT_WORDS * period + (d == 0 ? real'(link_phase_ps) : period - real'(link_phase_ps));
      real worst = (env.sb.latency_max[d] - phy_ps) / period;
      real best = (env.sb.latency_min[d] - phy_ps) / period;
      $display("%s: adapter latency %s %.1f to %.1f link cycles over %0d transfers%s, PHY model excluded, %s (make test)",
               test_name, route[d], best, worst, env.sb.latency_samples[d], where, bound);
      if (env.sb.latency_samples[d] == 0 || worst > real'(limit))
        fail($sformatf("%s: adapter latency %s%s expected at most %0d link cycles, seen %.1f over %0d transfers",
                       test_name, route[d], where, limit, worst, env.sb.latency_samples[d]));
    end
  endfunction

  task automatic test_latency(bit x32);
    for (int d = 0; d < DIES; d++) begin
      rd2d_random_workload workload = new(d);
      zero_skew(env.phy_cfg[d]);
      workload.min_beats = 1;
      workload.max_beats = 1;
      env.src[d].workload = workload;
      env.mgr[d].item.min_beats = 1;
      env.mgr[d].item.max_beats = 1;
    end
    bring_up();

    // forced x32 from a retrain, lanes 0 to 31 both ways
    if (x32) force_x32_retrain();

    repeat (2000) @(posedge link_clk[0]);
    measure_single_transfers();
    report_adapter_latency(x32 ? " at x32" : "", x32 ? LATENCY_LIMIT_HALF_RATE : LATENCY_LIMIT);
  endtask

  task automatic test_efficiency(real flit_error_rate, real requirement, bit det = 1'b0, bit reads = 1'b1);
    longint unsigned start_cycle;
    longint unsigned start_beats[DIES];
    longint unsigned window = 20000;
    logic [31:0] start_late[DIES];
    logic [31:0] late;
    expect_clean = flit_error_rate == 0.0;
    for (int d = 0; d < DIES; d++) begin
      env.phy_cfg[d].randomize_lanes();
      env.phy_cfg[d].flit_error_rate = flit_error_rate;
      env.mgr[d].partial_strb_pct = 0;
      env.mem[d].reorder = 0;
    end
    use_random_streams();
    bring_up();
    if (det) begin
      det_mode(RATE_17G07);
      if (flit_error_rate == 0.0) take_crc_counts();
    end
    traffic(100000, reads ? 100000 : 0, 100000);
    expect_within("saturated traffic to run", 2 * window);
    repeat (3000) @(posedge link_clk[0]);
    start_cycle = env.link_cycle();
    for (int d = 0; d < DIES; d++) begin
      start_beats[d] = env.sb.payload_beats(d);
      read_reg(d, RI_CNT_LATE, start_late[d]);
    end
    repeat (window) @(posedge link_clk[0]);
    for (int d = 0; d < DIES; d++) begin
      real raw = real'(env.link_cycle() - start_cycle) * FLIT_BYTES;
      real payload = real'(env.sb.payload_beats(d) - start_beats[d]) * BEAT_BYTES;
      $display("%s: raw-byte efficiency %s %.1f%% at flit error rate %g in %s mode%s, requirement at least %.0f%% (make test)",
               test_name, route[d], 100.0 * payload / raw, flit_error_rate, det ? "deterministic" : "low-latency",
               reads ? "" : " without reads", requirement);
      if (100.0 * payload / raw < requirement)
        fail($sformatf(
             "%s: efficiency %s expected at least %.0f%%, seen %.1f%%",
             test_name,
             route[d],
             requirement,
             100.0 * payload / raw
             ));
    end

    // replayed flits are late only in deterministic mode
    if (det && flit_error_rate > 0.0)
      for (int d = 0; d < DIES; d++) begin
        read_reg(d, RI_CNT_LATE, late);
        $display("%s: %s late flits %0d in the window (REG_CNT_LATE)", test_name, route[1-d], late - start_late[d]);
        if (late == start_late[d])
          fail($sformatf("%s: die %s REG_CNT_LATE expected to rise with replays in deterministic mode, seen %0d",
                         test_name, dies[d], late));
      end
    for (int d = 0; d < DIES; d++) begin
      env.mgr[d].writes_left  = 0;
      env.mgr[d].reads_left   = 0;
      env.src[d].packets_left = 0;
    end
    drain(200000);
  endtask

  task automatic test_saturate_rate(rate_e rate);
    logic [31:0] value;
    for (int d = 0; d < DIES; d++) begin
      rd2d_random_workload workload = new(d);
      env.phy_cfg[d].randomize_lanes();
      workload.min_beats  = 32;
      env.src[d].workload = workload;
    end
    expect_clean = 1'b0;
    bring_up(1'b0);
    // a new rate is taken at the next retrain
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, RI_CFG_LINK, value);
      value[rd2d_reg_map::field[RF_CFG_LINK_RATE]+:2] = rate;
      env.apb[d].write(RI_CFG_LINK, value);
    end
    env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
    expect_within("die A to leave TS_ACTIVE after REG_CTRL.RETRAIN", 20000);
    env.wait_not_active(0);
    expect_within("both dies back in TS_ACTIVE at the new rate", 2 * LINKUP_LIMIT);
    env.wait_active();
    read_reg(0, RI_STATUS, value);
    if (value[rd2d_reg_map::field[RF_STATUS_RATE]+:2] != rate)
      fail($sformatf(
           "%s: rate in use expected %0d, seen %0d", test_name, rate, value[rd2d_reg_map::field[RF_STATUS_RATE]+:2]));
    begin
      longint unsigned start_cycle = env.link_cycle();
      longint unsigned start_beats[DIES];
      for (int d = 0; d < DIES; d++) start_beats[d] = env.sb.payload_beats(d);
      traffic(0, 0, 60);
      drain(400000);
      report_throughput($sformatf("stream at rate %0d", rate), start_cycle, start_beats);
    end
  endtask

  // two dead lanes and a crossed pair go to the spares, the link stays x64
  task automatic test_repair();
    logic [31:0] failed[DIES];
    for (int d = 0; d < DIES; d++) begin
      env.phy_cfg[d].randomize_lanes();
      env.phy_cfg[d].dead[5+20*d] = 1'b1;
      env.phy_cfg[d].dead[40] = 1'b1;
    end
    env.phy_cfg[0].cross_a = 12;
    env.phy_cfg[0].cross_b = 13;
    bring_up();
    for (int d = 0; d < DIES; d++) begin
      logic [31:0] expected = (32'h1 << (5 + 20 * d)) | (d == 0 ? 32'h3000 : 32'h0);
      read_reg(d, RI_RX_FAIL0, failed[d]);
      $display("%s: die %s receive lanes failed 31..0 %08h, expected %08h", test_name, dies[d], failed[d], expected);
      if (failed[d] != expected)
        fail($sformatf("%s: die %s REG_RX_FAIL0 expected %08h, seen %08h", test_name, dies[d], expected, failed[d]));
    end
    use_random_streams();
    traffic(40, 40, 40);
    drain(300000);
  endtask

  // register file alone, before and during training
  task automatic test_regs();
    logic [31:0] value;
    bit slverr;
    // no link-up count of REG_CNT_CRC is taken, so the summary has nothing to compare it with
    expect_clean = 1'b0;
    env.start();
    release_resets();
    expect_within("register accesses to complete", 20000);
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, RI_ID, value);
      if (value != rd2d_id_value())
        fail($sformatf("%s: die %s REG_ID expected %08h, seen %08h", test_name, dies[d], rd2d_id_value(), value));
      env.apb[d].write(RI_CFG_OFFSET, 32'h0000_0055);
      read_reg(d, RI_CFG_OFFSET, value);
      if (value != 32'h55)
        fail($sformatf("%s: die %s REG_CFG_OFFSET expected 00000055 after a write, seen %08h", test_name, dies[d], value
             ));
      env.apb[d].access(1'b0, 12'hFFC, '0, value, slverr);
      if (!slverr || value != 0)
        fail($sformatf(
             "%s: die %s read of unmapped FFC expected PSLVERR and zero, seen %0b and %08h",
             test_name,
             dies[d],
             slverr,
             value
             ));
      env.apb[d].access(1'b1, rd2d_reg_map::addr[RI_STATUS], 32'hFFFF_FFFF, value, slverr);
      if (!slverr)
        fail($sformatf("%s: die %s write of read-only REG_STATUS expected PSLVERR, seen OKAY", test_name, dies[d]));
      env.apb[d].access(1'b0, rd2d_reg_map::addr[RI_CFG_OFFSET] + 12'h2, '0, value, slverr);
      if (!slverr) fail($sformatf("%s: die %s misaligned read expected PSLVERR, seen OKAY", test_name, dies[d]));
    end
  endtask

  // five dead lanes in the lower half of one direction, so it runs x32 on lanes 32 to 63
  task automatic test_degrade();
    logic [31:0] value;
    for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
    for (int l = 3; l < 20; l += 4) env.phy_cfg[1].dead[l] = 1'b1;
    use_random_streams();
    bring_up();
    read_reg(1, RI_STATUS, value);
    if (value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2] != WIDTH_X32_HI)
      fail($sformatf(
           "%s: die B receive width expected %0d (x32 on lanes 32 to 63), seen %0d",
           test_name,
           WIDTH_X32_HI,
           value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2]
           ));
    read_reg(0, RI_STATUS, value);
    if (value[rd2d_reg_map::field[RF_STATUS_TX_WIDTH]+:2] != WIDTH_X32_HI)
      fail($sformatf(
           "%s: die A transmit width expected %0d, seen %0d",
           test_name,
           WIDTH_X32_HI,
           value[rd2d_reg_map::field[RF_STATUS_TX_WIDTH]+:2]
           ));
    traffic(40, 40, 40);
    drain(400000);
  endtask

  // FORCE_X32 on one die, taken at the next retrain, runs both directions x32
  task automatic test_force_x32();
    logic [31:0] value;
    for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
    use_random_streams();
    bring_up();
    read_reg(0, RI_CFG_LINK, value);
    env.apb[0].write(RI_CFG_LINK, value | (32'h1 << rd2d_reg_map::field[RF_CFG_LINK_FORCE_X32]));
    env.apb[0].write(RI_CTRL, 32'h1 << rd2d_reg_map::field[RF_CTRL_RETRAIN]);
    expect_within("die A to leave TS_ACTIVE after REG_CTRL.RETRAIN", 20000);
    env.wait_not_active(0);
    expect_within("both dies back in TS_ACTIVE after the retrain", 2 * LINKUP_LIMIT);
    env.wait_active();
    for (int d = 0; d < DIES; d++) begin
      read_reg(d, RI_STATUS, value);
      if (value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2] != WIDTH_X32_LO || value[rd2d_reg_map::field[RF_STATUS_TX_WIDTH]+:2] != WIDTH_X32_LO)
        fail($sformatf(
             "%s: die %s widths expected x32 on lanes 0 to 31 both ways, seen receive %0d transmit %0d",
             test_name,
             dies[d],
             value[rd2d_reg_map::field[RF_STATUS_RX_WIDTH]+:2],
             value[rd2d_reg_map::field[RF_STATUS_TX_WIDTH]+:2]
             ));
    end
    traffic(40, 40, 40);
    drain(400000);
  endtask

  // sideband reset of die A alone under traffic: registers reset, the link and its traffic carry on
  task automatic test_sideband_reset();
    logic [31:0] value;
    for (int d = 0; d < DIES; d++) env.phy_cfg[d].randomize_lanes();
    env.set_backpressure(90, 80);
    use_random_streams();
    bring_up();
    env.apb[0].write(RI_CFG_OFFSET, 32'h0000_0055);
    traffic(150, 150, 150);
    repeat (2000) @(posedge link_clk[0]);
    env.poll_on = 1'b0;
    @(posedge sb_clk[0]);
    sb_rst_n[0] <= 1'b0;
    repeat (20) @(posedge sb_clk[0]);
    sb_rst_n[0] <= 1'b1;
    read_reg(0, RI_ID, value);
    if (value != rd2d_id_value())
      fail($sformatf(
           "%s: REG_ID in the first access after a sideband reset expected %08h, seen %08h",
           test_name,
           rd2d_id_value(),
           value
           ));
    read_reg(0, RI_CFG_OFFSET, value);
    if (value != 32'd64)
      fail($sformatf("%s: REG_CFG_OFFSET after a sideband reset expected its reset value 64, seen %0d", test_name, value
           ));
    env.poll_on = 1'b1;
    drain(400000);
    read_reg(1, RI_STATUS, value);
    if (value[rd2d_reg_map::field[RF_STATUS_ACTIVE]] !== 1'b1)
      fail($sformatf(
           "%s: die B expected to stay in TS_ACTIVE across die A's sideband reset, seen status %08h", test_name, value
           ));
  endtask

  // link-domain or fabric-domain reset of die B under traffic: both dies discard link-layer state, complete what
  // they hold and retrain
  task automatic test_partner_reset(bit fabric);
    logic [31:0] value;
    expect_clean = 1'b0;
    for (int d = 0; d < DIES; d++) begin
      env.phy_cfg[d].randomize_lanes();
      env.mem[d].error_pct = 0;
    end
    env.set_backpressure(90, 80);
    use_random_streams();
    bring_up();
    traffic(200, 200, 200);
    repeat (3000) @(posedge link_clk[0]);
    if (fabric) begin
      assert_fabric_reset(1);
      die_edges("sb", 1, 20);
      die_edges("fab", 1);
      fab_rst_n[1] <= 1'b1;
    end else begin
      @(posedge link_clk[1]);
      env.sb.link_reset();
      for (int d = 0; d < DIES; d++) env.phy[d].last_data_seq = -1;
      link_rst_n[1] <= 1'b0;
      die_edges("sb", 1, 20);
      die_edges("link", 1);
      link_rst_n[1] <= 1'b1;
    end
    expect_within("die A to leave TS_ACTIVE after die B's reset", 20000);
    env.wait_not_active(0);
    expect_within("both dies back in TS_ACTIVE after die B's reset", 2 * LINKUP_LIMIT);
    env.progress_watch = 1'b1;
    env.wait_active();
    env.progress_watch = 1'b0;
    env.sb.link_up();
    traffic(50, 50, 50);
    drain(600000);
    for (int d = 0; d < DIES; d++)
      $display(
          "%s: %s completions w %0d b %0d r %0d s %0d, lost at the reset aw %0d w %0d ar %0d b %0d r %0d s %0d",
          test_name,
          route[d],
          env.sb.completions[MC_W][d],
          env.sb.completions[MC_B][d],
          env.sb.completions[MC_R][d],
          env.sb.completions[MC_S][d],
          env.sb.lost[MC_AW][d],
          env.sb.lost[MC_W][d],
          env.sb.lost[MC_AR][d],
          env.sb.lost[MC_B][d],
          env.sb.lost[MC_R][d],
          env.sb.lost[MC_S][d]
      );
    read_reg(1, RI_CNT_DROP, value);
    $display("%s: die B REG_CNT_DROP %0d", test_name, value);
    check_drop_count(0);
  endtask

  // A drop reaches REG_CNT_DROP through the fabric-to-link crossing and the status mirror, so a
  // read right after the last stream beat can miss the packets dropped just before it.
  task automatic settle_drop_count();
    die_edges("sb", 0, 64);
  endtask

  // die kept its link domain through the reset, so its counter saw every drop
  task automatic check_drop_count(int die);
    logic [31:0] value;
    int low, high;
    env.sb.drop_bounds(die, low, high);
    read_reg(die, RI_CNT_DROP, value);
    $display("%s: die %s REG_CNT_DROP %0d, expected %0d to %0d", test_name, dies[die], value, low, high);
    if (int'(value) < low || int'(value) > high)
      fail($sformatf("%s: die %s REG_CNT_DROP expected %0d to %0d, seen %0d", test_name, dies[die], low, high, value));
  endtask

  task automatic remote_access(int die, bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                               output logic [31:0] status, output logic [31:0] rdata);
    env.apb[die].write(RI_RMT_ADDR, 32'(addr));
    env.apb[die].write(RI_RMT_WDATA, wdata);
    env.apb[die].write(
        RI_RMT_CTRL,
        (32'h1 << rd2d_reg_map::field[RF_RMT_CTRL_START]) | (32'(write) << rd2d_reg_map::field[RF_RMT_CTRL_WRITE]));
    do read_reg(die, RI_RMT_STATUS, status); while (status[rd2d_reg_map::field[RF_RMT_STATUS_BUSY]] === 1'b1);
    read_reg(die, RI_RMT_RDATA, rdata);
  endtask

  // register access to the partner over the sideband, which needs no trained link
  task automatic test_remote();
    logic [31:0] status;
    logic [31:0] rdata;
    logic [31:0] value;
    expect_clean = 1'b0;
    env.start();
    release_resets();
    expect_within("the sideband up on both dies", 60000);
    while (env.status[0][rd2d_reg_map::field[RF_STATUS_SB_UP]] !== 1'b1 ||
           env.status[1][rd2d_reg_map::field[RF_STATUS_SB_UP]] !== 1'b1)
      @(posedge sb_clk[0]);
    expect_within("every remote access answered", 200000);
    for (int d = 0; d < DIES; d++) begin
      remote_access(d, 1'b0, rd2d_reg_map::addr[RI_ID], '0, status, rdata);
      if (status[rd2d_reg_map::field[RF_RMT_STATUS_DONE]] !== 1'b1 || rdata != rd2d_id_value())
        fail($sformatf(
             "%s: die %s remote read of the partner's REG_ID expected DONE and %08h, seen status %0h data %08h",
             test_name,
             dies[d],
             rd2d_id_value(),
             status,
             rdata
             ));
      remote_access(d, 1'b1, rd2d_reg_map::addr[RI_CFG_OFFSET], 32'h20 + d, status, rdata);
      read_reg(1 - d, RI_CFG_OFFSET, value);
      if (status[rd2d_reg_map::field[RF_RMT_STATUS_DONE]] !== 1'b1 || value != 32'h20 + d)
        fail($sformatf(
             "%s: die %s remote write of REG_CFG_OFFSET expected DONE and %0h at the partner, seen status %0h and %0h",
             test_name,
             dies[d],
             32'h20 + d,
             status,
             value
             ));
      remote_access(d, 1'b0, 12'hFFC, '0, status, rdata);
      if (status[rd2d_reg_map::field[RF_RMT_STATUS_DONE]] !== 1'b1 || rdata != 0)
        fail($sformatf(
             "%s: die %s remote read of an unmapped address expected DONE and zero, seen status %0h data %08h",
             test_name,
             dies[d],
             status,
             rdata
             ));
    end
  endtask

  task automatic test_workload(string name);
    for (int d = 0; d < DIES; d++) begin
      env.phy_cfg[d].randomize_lanes();
      if (name == "classifier") begin
        rd2d_classifier_workload workload = new(d);
        env.src[d].workload = workload;
      end else begin
        rd2d_halo_workload workload = new(d);
        env.src[d].workload = workload;
      end
    end
    env.set_backpressure(95, 90);
    bring_up();
    traffic(20, 20, 60);
    drain(300000);
  endtask

  // clock edges of one die, named by a constant index because the coverage build
  // cannot wait on an edge picked by a task's own variable
  task automatic die_edges(string clock, int die, int count = 1);
    repeat (count) begin
      unique case ({clock, die == 0 ? "0" : "1"})
        "link0": @(posedge link_clk[0]);
        "link1": @(posedge link_clk[1]);
        "fab0": @(posedge fab_clk[0]);
        "fab1": @(posedge fab_clk[1]);
        "fab_fall0": @(negedge fab_clk[0]);
        "fab_fall1": @(negedge fab_clk[1]);
        "sb0": @(posedge sb_clk[0]);
        default: @(posedge sb_clk[1]);
      endcase
    end
  endtask

  // The reset is asserted just after one fabric edge and takes effect at the next, which samples it, so the
  // scoreboard drops the die's port state there, once the handshakes of the first edge have been counted.
  task automatic assert_fabric_reset(int die);
    die_edges("fab", die);
    fab_rst_n[die] <= 1'b0;
    die_edges("fab", die);
    env.sb.link_reset(die);
    for (int d = 0; d < DIES; d++) env.phy[d].last_data_seq = -1;
  endtask

  `include "top_tests_errors.svh"
  `include "top_tests_det.svh"
  `include "top_tests_drift.svh"
  `include "top_tests_gaps.svh"
  `include "top_tests_fail.svh"
  `include "top_tests_close.svh"
  `include "top_tests_bond.svh"
  `include "top_tests_bond_targets.svh"
  `include "top_tests_link_loss.svh"
  `include "top_tests_train_reset.svh"
  `include "top_tests_txq.svh"
  `include "top_tests_restart.svh"
  `include "top_tests_outstanding.svh"
`ifdef RD2D_CRYPTO
  `include "top_tests_crypt.svh"
`endif

  initial begin
    void'($value$plusargs("test=%s", test_name));
    env = new(
        '{phy_if[0], phy_if[1]},
        '{g_die[0].s_axi, g_die[1].s_axi},
        '{g_die[0].m_axi, g_die[1].m_axi},
        '{g_die[0].s_axis, g_die[1].s_axis},
        '{g_die[0].m_axis, g_die[1].m_axis},
        '{g_die[0].apb, g_die[1].apb},
        '{phy1_if[0], phy1_if[1]},
        MODULES
    );
    env.sb.bonded = MODULES > 1;
`ifdef RD2D_CRYPTO
    crypt_attach();
`endif

    case (test_name)
      "linkup": test_linkup();
      "traffic": test_traffic();
      "flit_errors": test_flit_errors();
      "rxb_full": test_rxb_full();
      "hdr_change": test_hdr_change(1'b0);
      "hdr_change_crc": test_hdr_change(1'b1);
      "sat_w": test_saturate("w");
      "sat_r": test_saturate("r");
      "sat_s": test_saturate("s");
      "sideband_loss": test_sideband_loss();
      "retrain": test_retrain();
      "latency": test_latency(1'b0);
      "latency_x32": test_latency(1'b1);
      "efficiency": test_efficiency(0.0, 85.0);
      "efficiency_err": test_efficiency(1.0e-3, 78.0);
      "efficiency_err_det": test_efficiency(1.0e-3, 78.0, 1'b1);
      "efficiency_wr_det": test_efficiency(0.0, 85.0, 1'b1, 1'b0);
      "efficiency_wr_err_det": test_efficiency(1.0e-3, 78.0, 1'b1, 1'b0);
      "sat_s_12g8": test_saturate_rate(RATE_12G8);
      "regs": test_regs();
      "remote": test_remote();
      "partner_reset": test_partner_reset(1'b0);
      "fabric_reset": test_partner_reset(1'b1);
      "sideband_reset": test_sideband_reset();
      "degrade": test_degrade();
      "force_x32": test_force_x32();
      "repair": test_repair();
      "classifier": test_workload("classifier");
      "halo": test_workload("halo");
      default: begin
        bit found;
        run_errors_test(test_name, found);
        if (!found) run_det_test(test_name, found);
        if (!found) run_drift_test(test_name, found);
        if (!found) run_gaps_test(test_name, found);
        if (!found) run_fail_test(test_name, found);
        if (!found) run_close_test(test_name, found);
        if (!found) run_bond_test(test_name, found);
        if (!found) run_bond_target_test(test_name, found);
        if (!found) run_link_loss_test(test_name, found);
        if (!found) run_train_reset_test(test_name, found);
        if (!found) run_txq_test(test_name, found);
        if (!found) run_restart_test(test_name, found);
        if (!found) run_outstanding_test(test_name, found);
`ifdef RD2D_CRYPTO
        if (!found) run_crypt_test(test_name, found);
`endif
        if (!found) $fatal(1, "unknown test %s", test_name);
      end
    endcase

    summary();
    test_errors += env.errors();
`ifdef RD2D_CRYPTO
    crypt.report(test_name);
    test_errors += crypt.errors;
`endif
    if (test_errors != 0) $error("%s: %0d errors", test_name, test_errors);
    $display("%s: %s, %0d transfers and %0d flits checked, link cycle %0d", test_name,
             test_errors == 0 ? "PASS" : "FAIL", env.transfers(), env.flits_checked(0) + env.flits_checked(1),
             env.link_cycle());
    $finish;
  end

endmodule
