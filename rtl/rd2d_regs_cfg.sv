module rd2d_regs_cfg
  import rd2d_pkg::*;
(
    input  logic      i_sb_clk,
    input  logic      i_sb_rst_n,
    input  link_cfg_t i_cfg,
    input  logic      i_retrain_req,
    input  logic      i_clear_req,
    input  logic      i_link_clk,
    input  logic      i_link_rst_n,
    output logic      o_valid,
    output link_cfg_t o_cfg,
    output logic      o_first,
    output logic      o_retrain_toggle,
    output logic      o_clear_toggle
);

  typedef struct packed {
    logic first;
    logic clear_toggle;
    logic retrain_toggle;
    link_cfg_t cfg;
  } cfg_xfer_t;

  localparam int unsigned CFG_XFER_W = $bits(cfg_xfer_t);

  logic retrain_pending_r;
  logic retrain_toggle_r;
  logic clear_pending_r;
  logic clear_toggle_r;
  logic cfg_first_r;
  cfg_xfer_t cfg_src;
  logic cfg_src_ready;
  cfg_xfer_t cfg_dst;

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

  // The settings word is offered only out of reset. A reset cuts the request short while the far
  // side may still see it high, and the word must hold still until that side has taken it.
  rd2d_cdc_bundle #(
      .WIDTH(CFG_XFER_W)
  ) u_cfg_cdc (
      .i_src_clk  (i_sb_clk),
      .i_src_rst_n(i_sb_rst_n),
      .i_src_valid(i_sb_rst_n),
      .o_src_ready(cfg_src_ready),
      .i_src_data (cfg_src),
      .i_dst_clk  (i_link_clk),
      .i_dst_rst_n(i_link_rst_n),
      .o_dst_valid(o_valid),
      .o_dst_data (cfg_dst)
  );

  assign o_cfg = cfg_dst.cfg;
  assign o_first = cfg_dst.first;
  assign o_retrain_toggle = cfg_dst.retrain_toggle;
  assign o_clear_toggle = cfg_dst.clear_toggle;

endmodule
