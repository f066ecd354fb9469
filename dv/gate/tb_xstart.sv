module tb_xstart;
  timeunit 1ps; timeprecision 1ps;

  import rd2d_pkg::*;

  localparam int LINK_PERIOD_PS = 1875;
  localparam int FAB_PERIOD_PS = 1879;
  localparam int SB_PERIOD_PS = 7500;
  localparam int RESET_SB_CYCLES = 32;
  localparam int CHECK_LINK_CYCLES = 512;

  logic link_clk = 1'b0;
  logic fab_clk = 1'b0;
  logic sb_clk = 1'b0;
  logic link_rst_n = 1'b0;
  logic fab_rst_n = 1'b0;
  logic sb_rst_n = 1'b0;
  logic checking = 1'b0;
  int   errors = 0;

  always #(LINK_PERIOD_PS / 2) link_clk = ~link_clk;
  always #(FAB_PERIOD_PS / 2) fab_clk = ~fab_clk;
  always #(SB_PERIOD_PS / 2) sb_clk = ~sb_clk;

  // outputs
  logic [  LANES-1:0][ WORD_W-1:0] phy_tx_data;
  logic [ WORD_W-1:0]              phy_tx_track;
  logic [  LANES-1:0][DCODE_W-1:0] phy_rx_dcode;
  logic [CCODE_W-1:0]              phy_rx_ccode;
  logic [        1:0]              phy_rate;
  logic                            phy_cal_req;
  logic                            sb_tx_clk;
  logic                            sb_tx_data;
  logic [       31:0]              apb_prdata;
  logic                            apb_pready;
  logic                            apb_pslverr;
  logic                            irq;
  logic                            s_axi_awready;
  logic                            s_axi_wready;
  logic                            s_axi_bvalid;
  logic [   ID_W-1:0]              s_axi_bid;
  logic [        1:0]              s_axi_bresp;
  logic                            s_axi_arready;
  logic                            s_axi_rvalid;
  logic [   ID_W-1:0]              s_axi_rid;
  logic [ DATA_W-1:0]              s_axi_rdata;
  logic [        1:0]              s_axi_rresp;
  logic                            s_axi_rlast;
  logic                            m_axi_awvalid;
  logic [   ID_W-1:0]              m_axi_awid;
  logic [ ADDR_W-1:0]              m_axi_awaddr;
  logic [  LEN_W-1:0]              m_axi_awlen;
  logic [        2:0]              m_axi_awsize;
  logic [        1:0]              m_axi_awburst;
  logic                            m_axi_awlock;
  logic [        3:0]              m_axi_awcache;
  logic [        2:0]              m_axi_awprot;
  logic [        3:0]              m_axi_awqos;
  logic [        3:0]              m_axi_awregion;
  logic                            m_axi_wvalid;
  logic [ DATA_W-1:0]              m_axi_wdata;
  logic [ STRB_W-1:0]              m_axi_wstrb;
  logic                            m_axi_wlast;
  logic                            m_axi_bready;
  logic                            m_axi_arvalid;
  logic [   ID_W-1:0]              m_axi_arid;
  logic [ ADDR_W-1:0]              m_axi_araddr;
  logic [  LEN_W-1:0]              m_axi_arlen;
  logic [        2:0]              m_axi_arsize;
  logic [        1:0]              m_axi_arburst;
  logic                            m_axi_arlock;
  logic [        3:0]              m_axi_arcache;
  logic [        2:0]              m_axi_arprot;
  logic [        3:0]              m_axi_arqos;
  logic [        3:0]              m_axi_arregion;
  logic                            m_axi_rready;
  logic                            s_axis_tready;
  logic                            m_axis_tvalid;
  logic [ DATA_W-1:0]              m_axis_tdata;
  logic                            m_axis_tlast;
  logic [TDEST_W-1:0]              m_axis_tdest;
  logic [TUSER_W-1:0]              m_axis_tuser;

  // every input idle and known, the PHY not ready
  rd2d_top u_dut (
      .i_link_clk         (link_clk),
      .i_link_rst_n       (link_rst_n),
      .i_fab_clk          (fab_clk),
      .i_fab_rst_n        (fab_rst_n),
      .i_sb_clk           (sb_clk),
      .i_sb_rst_n         (sb_rst_n),
      .i_ref_pulse        (1'b0),
      .o_phy_tx_data      (phy_tx_data),
      .o_phy_tx_track     (phy_tx_track),
      .i_phy_rx_data      ('0),
      .i_phy_rx_track     ('0),
      .i_phy_rx_track_edge('0),
      .o_phy_rx_dcode     (phy_rx_dcode),
      .o_phy_rx_ccode     (phy_rx_ccode),
      .o_phy_rate         (phy_rate),
      .o_phy_cal_req      (phy_cal_req),
      .i_phy_cal_done     (1'b0),
      .i_phy_ready        (1'b0),
      .o_sb_tx_clk        (sb_tx_clk),
      .o_sb_tx_data       (sb_tx_data),
      .i_sb_rx_clk        (1'b0),
      .i_sb_rx_data       (1'b0),
      .i_apb_psel         (1'b0),
      .i_apb_penable      (1'b0),
      .i_apb_pwrite       (1'b0),
      .i_apb_paddr        ('0),
      .i_apb_pwdata       ('0),
      .i_apb_pstrb        ('0),
      .i_apb_pprot        ('0),
      .o_apb_prdata       (apb_prdata),
      .o_apb_pready       (apb_pready),
      .o_apb_pslverr      (apb_pslverr),
      .o_irq              (irq),
      .i_s_axi_awvalid    (1'b0),
      .o_s_axi_awready    (s_axi_awready),
      .i_s_axi_awid       ('0),
      .i_s_axi_awaddr     ('0),
      .i_s_axi_awlen      ('0),
      .i_s_axi_awsize     ('0),
      .i_s_axi_awburst    ('0),
      .i_s_axi_awlock     (1'b0),
      .i_s_axi_awcache    ('0),
      .i_s_axi_awprot     ('0),
      .i_s_axi_awqos      ('0),
      .i_s_axi_awregion   ('0),
      .i_s_axi_wvalid     (1'b0),
      .o_s_axi_wready     (s_axi_wready),
      .i_s_axi_wdata      ('0),
      .i_s_axi_wstrb      ('0),
      .i_s_axi_wlast      (1'b0),
      .o_s_axi_bvalid     (s_axi_bvalid),
      .i_s_axi_bready     (1'b1),
      .o_s_axi_bid        (s_axi_bid),
      .o_s_axi_bresp      (s_axi_bresp),
      .i_s_axi_arvalid    (1'b0),
      .o_s_axi_arready    (s_axi_arready),
      .i_s_axi_arid       ('0),
      .i_s_axi_araddr     ('0),
      .i_s_axi_arlen      ('0),
      .i_s_axi_arsize     ('0),
      .i_s_axi_arburst    ('0),
      .i_s_axi_arlock     (1'b0),
      .i_s_axi_arcache    ('0),
      .i_s_axi_arprot     ('0),
      .i_s_axi_arqos      ('0),
      .i_s_axi_arregion   ('0),
      .o_s_axi_rvalid     (s_axi_rvalid),
      .i_s_axi_rready     (1'b1),
      .o_s_axi_rid        (s_axi_rid),
      .o_s_axi_rdata      (s_axi_rdata),
      .o_s_axi_rresp      (s_axi_rresp),
      .o_s_axi_rlast      (s_axi_rlast),
      .o_m_axi_awvalid    (m_axi_awvalid),
      .i_m_axi_awready    (1'b1),
      .o_m_axi_awid       (m_axi_awid),
      .o_m_axi_awaddr     (m_axi_awaddr),
      .o_m_axi_awlen      (m_axi_awlen),
      .o_m_axi_awsize     (m_axi_awsize),
      .o_m_axi_awburst    (m_axi_awburst),
      .o_m_axi_awlock     (m_axi_awlock),
      .o_m_axi_awcache    (m_axi_awcache),
      .o_m_axi_awprot     (m_axi_awprot),
      .o_m_axi_awqos      (m_axi_awqos),
      .o_m_axi_awregion   (m_axi_awregion),
      .o_m_axi_wvalid     (m_axi_wvalid),
      .i_m_axi_wready     (1'b1),
      .o_m_axi_wdata      (m_axi_wdata),
      .o_m_axi_wstrb      (m_axi_wstrb),
      .o_m_axi_wlast      (m_axi_wlast),
      .i_m_axi_bvalid     (1'b0),
      .o_m_axi_bready     (m_axi_bready),
      .i_m_axi_bid        ('0),
      .i_m_axi_bresp      ('0),
      .o_m_axi_arvalid    (m_axi_arvalid),
      .i_m_axi_arready    (1'b1),
      .o_m_axi_arid       (m_axi_arid),
      .o_m_axi_araddr     (m_axi_araddr),
      .o_m_axi_arlen      (m_axi_arlen),
      .o_m_axi_arsize     (m_axi_arsize),
      .o_m_axi_arburst    (m_axi_arburst),
      .o_m_axi_arlock     (m_axi_arlock),
      .o_m_axi_arcache    (m_axi_arcache),
      .o_m_axi_arprot     (m_axi_arprot),
      .o_m_axi_arqos      (m_axi_arqos),
      .o_m_axi_arregion   (m_axi_arregion),
      .i_m_axi_rvalid     (1'b0),
      .o_m_axi_rready     (m_axi_rready),
      .i_m_axi_rid        ('0),
      .i_m_axi_rdata      ('0),
      .i_m_axi_rresp      ('0),
      .i_m_axi_rlast      (1'b0),
      .i_s_axis_tvalid    (1'b0),
      .o_s_axis_tready    (s_axis_tready),
      .i_s_axis_tdata     ('0),
      .i_s_axis_tlast     (1'b0),
      .i_s_axis_tdest     ('0),
      .i_s_axis_tuser     ('0),
      .o_m_axis_tvalid    (m_axis_tvalid),
      .i_m_axis_tready    (1'b1),
      .o_m_axis_tdata     (m_axis_tdata),
      .o_m_axis_tlast     (m_axis_tlast),
      .o_m_axis_tdest     (m_axis_tdest),
      .o_m_axis_tuser     (m_axis_tuser)
  );

  // The PHY codes, rate and transmit words have no defined value until
  // training drives them, so they are left out of the check.
  function automatic void check_known(string domain);
    string unknown[$];
    if ($isunknown(phy_cal_req)) unknown.push_back("o_phy_cal_req");
    if ($isunknown(phy_tx_track)) unknown.push_back("o_phy_tx_track");
    if ($isunknown(sb_tx_clk)) unknown.push_back("o_sb_tx_clk");
    if ($isunknown(sb_tx_data)) unknown.push_back("o_sb_tx_data");
    if ($isunknown(apb_pready)) unknown.push_back("o_apb_pready");
    if ($isunknown(apb_pslverr)) unknown.push_back("o_apb_pslverr");
    if ($isunknown(irq)) unknown.push_back("o_irq");
    if ($isunknown(s_axi_awready)) unknown.push_back("o_s_axi_awready");
    if ($isunknown(s_axi_wready)) unknown.push_back("o_s_axi_wready");
    if ($isunknown(s_axi_bvalid)) unknown.push_back("o_s_axi_bvalid");
    if ($isunknown(s_axi_arready)) unknown.push_back("o_s_axi_arready");
    if ($isunknown(s_axi_rvalid)) unknown.push_back("o_s_axi_rvalid");
    if ($isunknown(m_axi_awvalid)) unknown.push_back("o_m_axi_awvalid");
    if ($isunknown(m_axi_wvalid)) unknown.push_back("o_m_axi_wvalid");
    if ($isunknown(m_axi_bready)) unknown.push_back("o_m_axi_bready");
    if ($isunknown(m_axi_arvalid)) unknown.push_back("o_m_axi_arvalid");
    if ($isunknown(m_axi_rready)) unknown.push_back("o_m_axi_rready");
    if ($isunknown(s_axis_tready)) unknown.push_back("o_s_axis_tready");
    if ($isunknown(m_axis_tvalid)) unknown.push_back("o_m_axis_tvalid");
    foreach (unknown[i]) begin
      errors++;
      if (errors <= 20) $error("%t %s edge: %s is unknown", $time, domain, unknown[i]);
    end
  endfunction

  always @(posedge link_clk) if (checking) check_known("link");
  always @(posedge fab_clk) if (checking) check_known("fabric");
  always @(posedge sb_clk) if (checking) check_known("sideband");

  // resets held from time 0, released together, then checked in every domain
  initial begin
    repeat (RESET_SB_CYCLES) @(posedge sb_clk);
    link_rst_n <= 1'b1;
    fab_rst_n  <= 1'b1;
    sb_rst_n   <= 1'b1;
    @(posedge sb_clk);
    checking = 1'b1;
    repeat (CHECK_LINK_CYCLES) @(posedge link_clk);
    if (errors == 0) $display("PASS every control output known after reset");
    else $error("FAIL %0d unknown control outputs seen", errors);
    $finish;
  end

endmodule
