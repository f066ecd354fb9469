module rd2d_regs_cfg
  import rd2d_pkg::*;
#(
    parameter int unsigned CRYPTO = 0
) (
    input  logic         i_sb_clk,
    input  logic         i_sb_rst_n,
    input  link_cfg_t    i_cfg,
    input  logic         i_retrain_req,
    input  logic         i_clear_req,
    // read in the crypto build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  crypt_cfg_t   i_crypt_cfg,
    input  crypt_match_t i_crypt_match,
    input  stream_mask_t i_switch_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_link_clk,
    input  logic         i_link_rst_n,
    output logic         o_valid,
    output link_cfg_t    o_cfg,
    output logic         o_first,
    output logic         o_retrain_toggle,
    output logic         o_clear_toggle,
    output crypt_cfg_t   o_crypt_cfg,
    output crypt_match_t o_crypt_match,
    output stream_mask_t o_switch_toggle
);

  typedef struct packed {
    logic first;
    logic clear_toggle;
    logic retrain_toggle;
    link_cfg_t cfg;
  } cfg_xfer_t;

  typedef struct packed {
    stream_mask_t switch_toggle;
    crypt_match_t match;
    crypt_cfg_t   cfg;
  } crypt_xfer_t;

  localparam int unsigned CFG_XFER_W = $bits(cfg_xfer_t);
  localparam int unsigned MIRROR_W = CFG_XFER_W + (CRYPTO != 0 ? $bits(crypt_xfer_t) : 0);

  logic retrain_pending_r;
  logic retrain_toggle_r;
  logic clear_pending_r;
  logic clear_toggle_r;
  logic cfg_first_r;
  cfg_xfer_t cfg_src;
  logic cfg_src_ready;
  cfg_xfer_t cfg_dst;
  logic [MIRROR_W-1:0] mirror_src;
  logic [MIRROR_W-1:0] mirror_dst;

  assign cfg_src = '{
          first: cfg_first_r,
          clear_toggle: clear_toggle_r ^ clear_pending_r,
          retrain_toggle: retrain_toggle_r ^ retrain_pending_r,
          cfg: i_cfg
      };

  // a request toggles the mirror once when launched, so requests between launches merge
  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      cfg_first_r       <= 1'b1;
      retrain_pending_r <= 1'b0;
      retrain_toggle_r  <= 1'b0;
      clear_pending_r   <= 1'b0;
      clear_toggle_r    <= 1'b0;
    end else if (cfg_src_ready) begin
      cfg_first_r       <= 1'b0;
      retrain_pending_r <= i_retrain_req;
      retrain_toggle_r  <= retrain_toggle_r ^ retrain_pending_r;
      clear_pending_r   <= i_clear_req;
      clear_toggle_r    <= clear_toggle_r ^ clear_pending_r;
    end else begin
      retrain_pending_r <= retrain_pending_r || i_retrain_req;
      clear_pending_r   <= clear_pending_r || i_clear_req;
    end
  end

  // crypto settings and key switch requests ride in the same word
  if (CRYPTO != 0) begin : g_crypt_mirror
    stream_mask_t switch_pending_r;
    stream_mask_t switch_toggle_r;
    crypt_xfer_t  crypt_src;
    crypt_xfer_t  crypt_dst;

    always_ff @(posedge i_sb_clk) begin
      if (!i_sb_rst_n) begin
        switch_pending_r <= '0;
        switch_toggle_r  <= '0;
      end else if (cfg_src_ready) begin
        switch_pending_r <= i_switch_req;
        switch_toggle_r  <= switch_toggle_r ^ switch_pending_r;
      end else begin
        switch_pending_r <= switch_pending_r | i_switch_req;
      end
    end

    assign crypt_src = '{
            switch_toggle: switch_toggle_r ^ switch_pending_r,
            match: i_crypt_match,
            cfg: i_crypt_cfg
        };
    assign mirror_src = {crypt_src, cfg_src};
    assign crypt_dst = mirror_dst[MIRROR_W-1:CFG_XFER_W];
    assign o_crypt_cfg = crypt_dst.cfg;
    assign o_crypt_match = crypt_dst.match;
    assign o_switch_toggle = crypt_dst.switch_toggle;
  end else begin : g_plain_mirror
    assign mirror_src = cfg_src;
    assign o_crypt_cfg = CRYPT_CFG_DEFAULT;
    assign o_crypt_match = CRYPT_MATCH_DEFAULT;
    assign o_switch_toggle = '0;
  end

  assign cfg_dst = mirror_dst[CFG_XFER_W-1:0];

  // The settings word is offered only out of reset. A reset cuts the request short while the far
  // side may still see it high, and the word must hold still until that side has taken it.
  rd2d_cdc_bundle #(
      .WIDTH(MIRROR_W)
  ) u_cfg_cdc (
      .i_src_clk  (i_sb_clk),
      .i_src_rst_n(i_sb_rst_n),
      .i_src_valid(i_sb_rst_n),
      .o_src_ready(cfg_src_ready),
      .i_src_data (mirror_src),
      .i_dst_clk  (i_link_clk),
      .i_dst_rst_n(i_link_rst_n),
      .o_dst_valid(o_valid),
      .o_dst_data (mirror_dst)
  );

  assign o_cfg = cfg_dst.cfg;
  assign o_first = cfg_dst.first;
  assign o_retrain_toggle = cfg_dst.retrain_toggle;
  assign o_clear_toggle = cfg_dst.clear_toggle;

endmodule
