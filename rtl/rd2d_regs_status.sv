module rd2d_regs_status
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned CRYPTO  = 0
) (
    input  logic                                        i_link_clk,
    input  logic                                        i_link_rst_n,
    input  logic                                        i_valid,
    output logic                                        o_ready,
    input  link_status_t                                i_status,
    // the x64 build leaves the bonded copies unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  bond_status_t                                i_bond,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [                  IRQ_W-1:0] i_events,
    // the other builds leave the crypto status unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  crypt_status_t                               i_crypt,
    input  logic          [                       31:0] i_cnt_integrity,
    input  logic          [IRQ_CRYPT_W-1:IRQ_INTEGRITY] i_crypt_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        i_sb_clk,
    input  logic                                        i_sb_rst_n,
    output logic                                        o_valid,
    output logic          [                  IRQ_W-1:0] o_events,
    output logic                                        o_active,
    output link_status_t                                o_snapshot,
    output bond_status_t                                o_bond_snapshot,
    output logic          [IRQ_CRYPT_W-1:IRQ_INTEGRITY] o_crypt_events,
    output crypt_status_t                               o_crypt_snapshot,
    output logic          [                       31:0] o_cnt_integrity_snapshot
);

  // the module 1 and stack 1 copies exist in the bonded build only
  localparam bit BONDED = MODULES > 1;

  typedef struct packed {
    logic [IRQ_W-1:0] events;
    link_status_t status;
  } status_xfer_t;

  typedef struct packed {
    logic [IRQ_CRYPT_W-1:IRQ_INTEGRITY] events;
    logic [31:0] cnt_integrity;
    crypt_status_t status;
  } crypt_xfer_t;

  localparam int unsigned STATUS_XFER_W = $bits(status_xfer_t);
  localparam int unsigned BOND_W = BONDED ? $bits(bond_status_t) : 0;
  localparam int unsigned CRYPT_W = CRYPTO != 0 ? $bits(crypt_xfer_t) : 0;
  localparam int unsigned MIRROR_W = STATUS_XFER_W + BOND_W + CRYPT_W;

  status_xfer_t status_src;
  logic [MIRROR_W-1:0] mirror_src;
  logic [MIRROR_W-1:0] mirror_dst;
  status_xfer_t status_dst;
  bond_status_t bond_dst;
  crypt_xfer_t crypt_dst;
  logic [STATUS_XFER_W+BOND_W-1:0] link_src;
  logic link_run_sync;
  logic snapshot_valid_r;

  assign status_src = '{events: i_events, status: i_status};

  // The bonded copies ride in the same mirror word, so every register of one read comes from
  // one link-domain sample.
  if (BONDED) begin : g_bond_mirror
    assign link_src = {i_bond, status_src};
    assign bond_dst = mirror_dst[STATUS_XFER_W+BOND_W-1:STATUS_XFER_W];
  end else begin : g_single_mirror
    assign link_src = status_src;
    assign bond_dst = '0;
  end

  // and so does the crypto status
  if (CRYPTO != 0) begin : g_crypt_mirror
    crypt_xfer_t crypt_src;

    assign crypt_src  = '{events: i_crypt_events, cnt_integrity: i_cnt_integrity, status: i_crypt};
    assign mirror_src = {crypt_src, link_src};
    assign crypt_dst  = mirror_dst[MIRROR_W-1:STATUS_XFER_W+BOND_W];
  end else begin : g_plain_mirror
    assign mirror_src = link_src;
    assign crypt_dst  = '0;
  end

  assign status_dst = mirror_dst[STATUS_XFER_W-1:0];

  // status mirror to the sideband domain
  rd2d_cdc_bundle #(
      .WIDTH(MIRROR_W)
  ) u_status_cdc (
      .i_src_clk  (i_link_clk),
      .i_src_rst_n(i_link_rst_n),
      .i_src_valid(i_valid),
      .o_src_ready(o_ready),
      .i_src_data (mirror_src),
      .i_dst_clk  (i_sb_clk),
      .i_dst_rst_n(i_sb_rst_n),
      .o_dst_valid(o_valid),
      .o_dst_data (mirror_dst)
  );

  assign o_events = status_dst.events;
  assign o_crypt_events = crypt_dst.events;
  assign o_active = status_dst.status.active;

  // Reads show zero while the link domain is in reset and until a mirror launched after it lands.
  // A mirror caught in the crossing by the reset is dropped, because its counters are stale.
  rd2d_sync #(
      .WIDTH(1)
  ) u_link_run_sync (
      .i_clk   (i_sb_clk),
      .i_rst_n (i_sb_rst_n),
      .i_d     (i_link_rst_n),
      .o_q     (link_run_sync),
      .o_q_next()
  );

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n || !link_run_sync) begin
      snapshot_valid_r <= 1'b0;
    end else if (o_valid) begin
      snapshot_valid_r <= 1'b1;
    end
  end

  assign o_snapshot = snapshot_valid_r ? status_dst.status : '0;
  assign o_bond_snapshot = snapshot_valid_r ? bond_dst : '0;
  assign o_crypt_snapshot = snapshot_valid_r ? crypt_dst.status : '0;
  assign o_cnt_integrity_snapshot = snapshot_valid_r ? crypt_dst.cnt_integrity : '0;

  // assertions
`ifndef SYNTHESIS
  property p_snapshot_cleared_in_link_reset;
    @(posedge i_sb_clk) disable iff (!i_sb_rst_n) !link_run_sync |=> !snapshot_valid_r;
  endproperty
  a_snapshot_cleared_in_link_reset :
  assert property (p_snapshot_cleared_in_link_reset);
`endif

endmodule
