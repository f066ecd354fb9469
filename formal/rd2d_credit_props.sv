module rd2d_credit_props
  import rd2d_pkg::*;
#(
    parameter int unsigned MAX_CREDIT = 64
) (
    input logic                                         i_clk,
    input logic                                         i_clear,
    input credit_vec_t                                  i_credit_init,
    input logic                                         i_credit_load,
    input logic        [      NUM_CH-1:0][ B_CNT_W-1:0] i_consume,
    input logic        [      NUM_CH-1:0][CREDIT_W-1:0] i_free,
    input logic                                         i_report_valid,
    input chan_e                                        i_report_ch,
    input logic        [CNT_CREDIT_W-1:0]               i_report_step
);

  localparam int unsigned SUM_W = CNT_CREDIT_W + 2;

  typedef logic [CNT_CREDIT_W-1:0] count_t;
  typedef logic [SUM_W-1:0] sum_t;

  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  // partner receive buffers
  logic loaded_r;
  credit_vec_t init_r;
  logic [NUM_CH-1:0][CREDIT_W-1:0] held_r;
  logic [NUM_CH-1:0][CREDIT_W-1:0] unreported_r;
  logic [NUM_CH-1:0][CNT_CREDIT_W-1:0] reported_r;
  count_t report_count;
  logic [CREDIT_W-1:0] b_credit;
  logic [NUM_CH-1:0][MSG_PER_FLIT-1:0] enough;

  assign report_count = reported_r[i_report_ch] + i_report_step;

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_clear) begin
      loaded_r <= 1'b0;
      init_r <= '0;
      held_r <= '0;
      unreported_r <= '0;
      reported_r <= '0;
    end else begin
      if (i_credit_load) begin
        loaded_r <= 1'b1;
        init_r   <= i_credit_init;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        held_r[ch] <= held_r[ch] + CREDIT_W'(i_consume[ch]) - i_free[ch];
        if (i_report_valid && i_report_ch == chan_e'(ch)) begin
          unreported_r[ch] <= unreported_r[ch] + i_free[ch] - CREDIT_W'(i_report_step);
          reported_r[ch]   <= report_count;
        end else begin
          unreported_r[ch] <= unreported_r[ch] + i_free[ch];
        end
      end
    end
  end

  rd2d_flit_tx_credit u_credit (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_clear           (i_clear),
      .i_credit_init     (i_credit_init),
      .i_credit_load     (i_credit_load),
      .i_credit_ret_valid(i_report_valid),
      .i_credit_ret_ch   (i_report_ch),
      .i_credit_ret_count(report_count),
      .i_consume         (i_consume),
      .i_b_count         (i_consume[CH_B]),
      .o_b_credit        (b_credit),
      .o_enough          (enough)
  );

  // packer and partner behaviour
  always @(posedge i_clk) begin
    assume (i_report_ch inside {CH_AW, CH_W, CH_B, CH_AR, CH_R, CH_S});
    if (!rst_n || i_clear) begin
      assume (!i_credit_load);
    end
    if (i_credit_load) begin
      assume (!loaded_r);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        assume (32'(i_credit_init[ch]) <= MAX_CREDIT);
      end
    end
    if (!loaded_r || i_credit_load || i_clear) begin
      assume (i_consume == '0);
      assume (i_free == '0);
      assume (!i_report_valid);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch == int'(CH_B)) begin
        assume (32'(i_consume[ch]) <= B_PER_SLOT);
        assume (CREDIT_W'(i_consume[ch]) <= b_credit);
      end else begin
        assume (32'(i_consume[ch]) <= MSG_PER_FLIT);
        assume (i_consume[ch] == '0 || enough[ch][0]);
        assume (32'(i_consume[ch]) < 2 || enough[ch][1]);
      end
      assume (i_free[ch] <= held_r[ch]);
    end
    if (i_report_valid) begin
      assume (i_report_step <= CNT_CREDIT_W'(unreported_r[i_report_ch]));
    end
  end

  // credit bounds and conservation
  sum_t [NUM_CH-1:0] total;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      total[ch] = SUM_W'(u_credit.avail_r[ch]) + SUM_W'(u_credit.return_r[ch]) +
          SUM_W'(held_r[ch]) + SUM_W'(unreported_r[ch]);
    end
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        assert (u_credit.avail_r[ch] <= init_r[ch]);
        assert (total[ch] == SUM_W'(init_r[ch]));
        assert (u_credit.seen_r[ch] == reported_r[ch]);
        if (!loaded_r) begin
          assert (u_credit.avail_r[ch] == '0);
          assert (u_credit.return_r[ch] == '0);
          assert (held_r[ch] == '0 && unreported_r[ch] == '0 && init_r[ch] == '0);
        end
        if (ch == int'(CH_B)) begin
          assert (b_credit == u_credit.avail_r[ch]);
        end else begin
          assert (!enough[ch][0] || u_credit.avail_r[ch] >= CREDIT_W'(1));
          assert (!enough[ch][1] || u_credit.avail_r[ch] >= CREDIT_W'(2));
        end
      end
    end
  end

endmodule
