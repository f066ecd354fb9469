module rd2d_flit_tx_credit
  import rd2d_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_clear,
    input  credit_vec_t                                      i_credit_init,
    input  logic                                             i_credit_load,
    input  logic                                             i_credit_ret_valid,
    input  chan_e                                            i_credit_ret_ch,
    input  logic        [CNT_CREDIT_W-1:0]                   i_credit_ret_count,
    input  logic        [      NUM_CH-1:0][     B_CNT_W-1:0] i_consume,
    input  logic        [     B_CNT_W-1:0]                   i_b_count,
    output logic        [    CREDIT_W-1:0]                   o_b_credit,
    output logic        [      NUM_CH-1:0][MSG_PER_FLIT-1:0] o_enough
);

  credit_vec_t                                      init_r;
  credit_vec_t                                      avail_r;
  logic        [      NUM_CH-1:0][CNT_CREDIT_W-1:0] seen_r;
  logic        [      NUM_CH-1:0][    CREDIT_W-1:0] return_r;
  logic        [CNT_CREDIT_W-1:0]                   increase;

  // returned credit is the growth of the partner's cumulative freed count
  always_comb begin
    increase = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (i_credit_ret_ch == chan_e'(ch)) begin
        increase = i_credit_ret_count - seen_r[ch];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seen_r   <= '0;
      return_r <= '0;
    end else begin
      return_r <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (i_credit_ret_valid && i_credit_ret_ch == chan_e'(ch)) begin
          seen_r[ch]   <= i_credit_ret_count;
          return_r[ch] <= CREDIT_W'(increase);
        end
      end
    end
  end

  // available credit, with flags for one and two messages kept in registers for the packer
  credit_vec_t                                base;
  credit_vec_t                                avail_nxt;
  logic        [NUM_CH-1:0][MSG_PER_FLIT-1:0] enough_nxt;
  logic        [NUM_CH-1:0][MSG_PER_FLIT-1:0] enough_r;

  // The packer settles its counts last, so every count it can consume gets its own
  // difference and compare here, and the count only selects among them. A B slot
  // takes the whole held count or nothing, so B selects by the held count, which is
  // early, and its late consume only picks between that and no use.
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int unsigned most;
      logic use_count;
      logic [B_CNT_W-1:0] count;
      logic taken;
      most = chan_e'(ch) == CH_B ? B_PER_SLOT : MSG_PER_FLIT;
      count = chan_e'(ch) == CH_B ? i_b_count : i_consume[ch];
      taken = chan_e'(ch) != CH_B || i_consume[ch] != '0;
      base[ch] = avail_r[ch] + return_r[ch];
      avail_nxt[ch] = '0;
      enough_nxt[ch] = '0;
      for (int c = 0; c <= B_PER_SLOT; c++) begin
        use_count = c <= most && count == B_CNT_W'(c);
        avail_nxt[ch] = avail_nxt[ch] | (CREDIT_W'(base[ch] - CREDIT_W'(c)) & {CREDIT_W{use_count}});
        for (int k = 0; k < MSG_PER_FLIT; k++) begin
          enough_nxt[ch][k] = enough_nxt[ch][k] | (use_count && base[ch] > CREDIT_W'(c + k));
        end
      end
      if (!taken) begin
        avail_nxt[ch] = base[ch];
        for (int k = 0; k < MSG_PER_FLIT; k++) begin
          enough_nxt[ch][k] = base[ch] > CREDIT_W'(k);
        end
      end
      if (i_credit_load) begin
        avail_nxt[ch] = i_credit_init[ch];
        for (int k = 0; k < MSG_PER_FLIT; k++) begin
          enough_nxt[ch][k] = i_credit_init[ch] > CREDIT_W'(k);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      init_r   <= '0;
      avail_r  <= '0;
      enough_r <= '0;
    end else begin
      if (i_credit_load) begin
        init_r <= i_credit_init;
      end
      avail_r  <= avail_nxt;
      enough_r <= enough_nxt;
    end
  end

  assign o_enough   = enough_r;
  assign o_b_credit = avail_r[CH_B];

`ifndef SYNTHESIS
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_no_overdraw :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_credit_load)
      CREDIT_W'(i_consume[ch]) <= avail_r[ch]);
    a_within_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) avail_r[ch] <= init_r[ch]);
    a_consume_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_consume[ch] <= B_CNT_W'(chan_e'(ch) == CH_B ? B_PER_SLOT : MSG_PER_FLIT));
    a_b_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_consume[CH_B] == '0 || i_consume[CH_B] == i_b_count);
    a_return_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_credit_ret_valid && i_credit_ret_ch == chan_e'(ch) |-> increase <= CNT_CREDIT_W'(init_r[ch]));
  end
`endif

endmodule
