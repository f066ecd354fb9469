module rd2d_bond_xbar
  import rd2d_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  place_e       i_tx_place,
    input  place_e       i_rx_place,
    input  logic   [1:0] i_mod_tx_flit_en,
    input  logic   [1:0] i_mod_tx_slot,
    output flit_t  [1:0] o_mod_tx_flit,
    input  logic   [1:0] i_mod_rx_flit_valid,
    input  logic   [1:0] i_mod_rx_slot,
    input  flit_t  [1:0] i_mod_rx_flit,
    output logic   [1:0] o_stk_flit_en,
    input  flit_t  [1:0] i_stk_tx_flit,
    output logic   [1:0] o_stk_rx_flit_valid,
    output flit_t  [1:0] o_stk_rx_flit
);

  localparam int unsigned STACKS = 2;

  // placement decode
  logic tx_shared_r;
  logic tx_carrier_r;
  logic rx_shared_r;
  logic rx_carrier_r;
  logic [STACKS-1:0] rx_module_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_shared_r  <= 1'b0;
      tx_carrier_r <= 1'b0;
      rx_shared_r  <= 1'b0;
      rx_carrier_r <= 1'b0;
      for (int s = 0; s < STACKS; s++) begin
        rx_module_r[s] <= 1'(s);
      end
    end else begin
      tx_shared_r  <= i_tx_place != PLACE_SPLIT;
      tx_carrier_r <= i_tx_place == PLACE_M1;
      rx_shared_r  <= i_rx_place != PLACE_SPLIT;
      rx_carrier_r <= i_rx_place == PLACE_M1;
      for (int s = 0; s < STACKS; s++) begin
        rx_module_r[s] <= i_rx_place != PLACE_SPLIT ? i_rx_place == PLACE_M1 : 1'(s);
      end
    end
  end

  // the module that carries each stack
  logic [STACKS-1:0] tx_module;
  logic [STACKS-1:0] rx_module;

  // Each stack's receive module has a register of its own, so the select of the wide
  // receive mux comes straight from a flop and not through the placement decode.
  for (genvar s = 0; s < STACKS; s++) begin : g_carrier
    assign tx_module[s] = tx_shared_r ? tx_carrier_r : 1'(s);
    assign rx_module[s] = rx_module_r[s];
  end

  // transmit
  logic [STACKS-1:0] tx_stack;

  for (genvar m = 0; m < STACKS; m++) begin : g_tx_module
    assign tx_stack[m] = tx_shared_r ? i_mod_tx_slot[m] : 1'(m);
    assign o_mod_tx_flit[m] = i_stk_tx_flit[tx_stack[m]];
  end

  for (genvar s = 0; s < STACKS; s++) begin : g_tx_stack
    assign o_stk_flit_en[s] = i_mod_tx_flit_en[tx_module[s]] && tx_stack[tx_module[s]] == 1'(s);
  end

  // receive, on the lane map's registers without a further stage
  for (genvar s = 0; s < STACKS; s++) begin : g_rx_stack
    logic rx_stack;

    assign rx_stack = rx_shared_r ? i_mod_rx_slot[rx_module[s]] : 1'(s);
    assign o_stk_rx_flit_valid[s] = i_mod_rx_flit_valid[rx_module[s]] && rx_stack == 1'(s);
    assign o_stk_rx_flit[s] = i_mod_rx_flit[rx_module[s]];
  end

`ifndef SYNTHESIS
  a_tx_place_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_place inside {PLACE_SPLIT, PLACE_M0, PLACE_M1});
  a_rx_place_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_place inside {PLACE_SPLIT, PLACE_M0, PLACE_M1});

  a_tx_one_stack_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tx_shared_r |-> !(o_stk_flit_en[0] && o_stk_flit_en[1]));
  a_rx_one_stack_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rx_shared_r |-> !(o_stk_rx_flit_valid[0] && o_stk_rx_flit_valid[1]));

  for (genvar s = 0; s < STACKS; s++) begin : g_check
    a_tx_own_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stk_flit_en[s] && tx_shared_r |-> i_mod_tx_slot[tx_carrier_r] == 1'(s));
    a_tx_flit_on_carrier :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stk_flit_en[s] |-> o_mod_tx_flit[tx_module[s]] == i_stk_tx_flit[s]);
    a_rx_own_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stk_rx_flit_valid[s] && rx_shared_r |-> i_mod_rx_slot[rx_carrier_r] == 1'(s));
    a_rx_flit_from_carrier :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stk_rx_flit_valid[s] |-> o_stk_rx_flit[s] == i_mod_rx_flit[rx_module[s]]);
    a_rx_module :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_module_r[s] == (rx_shared_r ? rx_carrier_r : 1'(s)));
    a_split_own_module :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !tx_shared_r |-> o_stk_flit_en[s] == i_mod_tx_flit_en[s]);
  end
`endif

endmodule
