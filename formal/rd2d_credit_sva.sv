module rd2d_credit_sva
  import rd2d_pkg::*;
(
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic                                             i_clear,
    input credit_vec_t                                      i_credit_init,
    input logic                                             i_credit_load,
    input logic                                             i_credit_ret_valid,
    input chan_e                                            i_credit_ret_ch,
    input logic        [CNT_CREDIT_W-1:0]                   i_credit_ret_count,
    input logic        [      NUM_CH-1:0][     B_CNT_W-1:0] i_consume,
    input logic        [    CREDIT_W-1:0]                   o_b_credit,
    input logic        [      NUM_CH-1:0][MSG_PER_FLIT-1:0] o_enough,
    input credit_vec_t                                      avail_r,
    input logic        [      NUM_CH-1:0][    CREDIT_W-1:0] return_r
);

  // consumed and returned credit since the last load, returns taken from the report stream
  logic loaded_r;
  credit_vec_t init_r;
  logic [NUM_CH-1:0][CNT_CREDIT_W-1:0] last_count_r;
  int consumed_r[NUM_CH];
  int returned_r[NUM_CH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      loaded_r <= 1'b0;
      last_count_r <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        consumed_r[ch] <= 0;
        returned_r[ch] <= 0;
      end
    end else begin
      if (i_credit_load) begin
        loaded_r <= 1'b1;
        init_r   <= i_credit_init;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (i_credit_load) begin
          consumed_r[ch] <= 0;
          returned_r[ch] <= 0;
        end else begin
          consumed_r[ch] <= consumed_r[ch] + int'(i_consume[ch]);
          if (i_credit_ret_valid && i_credit_ret_ch == chan_e'(ch)) begin
            returned_r[ch] <= returned_r[ch] +
                int'(CNT_CREDIT_W'(i_credit_ret_count - last_count_r[ch]));
          end
        end
        if (i_credit_ret_valid && i_credit_ret_ch == chan_e'(ch)) begin
          last_count_r[ch] <= i_credit_ret_count;
        end
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    a_within_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        loaded_r |-> avail_r[ch] <= init_r[ch]);
    a_zero_before_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        !loaded_r |-> avail_r[ch] == '0);
    a_no_overdraw :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || i_credit_load)
        CREDIT_W'(i_consume[ch]) <= avail_r[ch]);
    a_conserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        loaded_r |-> int'(avail_r[ch]) + int'(return_r[ch]) ==
        int'(init_r[ch]) - consumed_r[ch] + returned_r[ch]);
    if (ch == CH_B) begin : g_b
      a_b_credit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_b_credit == avail_r[ch]);
    end else begin : g_other
      a_enough_one :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_enough[ch][0] |-> avail_r[ch] >= CREDIT_W'(1));
      a_enough_two :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_enough[ch][1] |-> avail_r[ch] >= CREDIT_W'(2));
    end
  end

endmodule

bind rd2d_flit_tx_credit rd2d_credit_sva u_credit_sva (.*);
