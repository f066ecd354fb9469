module rd2d_crypt_ghash
  import rd2d_crypt_pkg::*;
#(
    parameter int unsigned SLOTS = 15,
    parameter int unsigned EPOCH_FLITS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // one flit per clock
    input logic               i_valid,
    input logic               i_start,
    input logic               i_end,
    input logic   [SLOTS-1:0] i_mask,
    input block_t             i_header,
    input block_t [SLOTS-1:0] i_slots,
    input block_t [  SLOTS:0] i_powers,

    // ghash of the epoch
    output logic   o_valid,
    output block_t o_ghash
);

  localparam int unsigned BLOCKS = SLOTS + 1;
  localparam int unsigned INDEX_W = $clog2(BLOCKS);
  localparam int unsigned TREE_WIDTH = 2 ** INDEX_W;
  localparam int unsigned FLITS_W = $clog2(EPOCH_FLITS + 1);
  localparam int unsigned SLOTS_W = $clog2(EPOCH_FLITS * SLOTS + 1);
  localparam int unsigned LENGTH_W = 64;
  localparam int unsigned BLOCK_SHIFT = $clog2(BLOCK_W);

  // the polynomial 1 is the block's first bit
  localparam block_t ONE = block_t'(8'h80);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [FLITS_W-1:0] flits_t;
  typedef logic [SLOTS_W-1:0] slots_t;
  typedef logic [LENGTH_W-1:0] length_t;
  typedef block_t [BLOCKS-1:0] blocks_t;
  typedef index_t [BLOCKS-1:0] indices_t;

  // slots b to SLOTS-1, summed in pairs
  function automatic index_t count_above(input logic [SLOTS-1:0] mask, input int unsigned b);
    index_t [TREE_WIDTH-1:0] level;
    for (int i = 0; i < TREE_WIDTH; i++) begin
      level[i] = (i < SLOTS && i >= b) ? index_t'(mask[i]) : '0;
    end
    for (int width = TREE_WIDTH / 2; width > 0; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // the length block holds two integers, most significant byte first
  function automatic block_t length_block(input flits_t flits, input slots_t slots);
    length_t header_bits;
    length_t cipher_bits;
    block_t  block;
    header_bits = length_t'(flits) << BLOCK_SHIFT;
    cipher_bits = length_t'(slots) << BLOCK_SHIFT;
    for (int i = 0; i < LENGTH_W / BYTE_W; i++) begin
      block[BYTE_W*i+:BYTE_W] = header_bits[LENGTH_W-BYTE_W*(i+1)+:BYTE_W];
      block[LENGTH_W+BYTE_W*i+:BYTE_W] = cipher_bits[LENGTH_W-BYTE_W*(i+1)+:BYTE_W];
    end
    return block;
  endfunction

  // epoch membership
  logic                  epoch_r;
  logic                  live;
  logic                  sel_live_r;
  logic                  op_live_r;
  logic                  mul_live_r;
  logic                  prod_live_r;
  logic                  sum_live_r;

  // stage 1: positions
  logic                  sel_valid_r;
  logic                  sel_start_r;
  logic                  sel_end_r;
  indices_t              sel_index_r;
  indices_t              sel_index_nxt;
  blocks_t               sel_block_r;
  blocks_t               sel_block_nxt;
  block_t   [BLOCKS-1:0] powers_r;
  logic                  powers_load;

  // stage 2: operands
  logic                  op_valid_r;
  logic                  op_start_r;
  logic                  op_end_r;
  blocks_t               op_block_r;
  blocks_t               op_power_r;
  block_t                op_hash_key_r;
  flits_t                flits_r;
  flits_t                flits_nxt;
  slots_t                slots_r;
  slots_t                slots_nxt;

  // stages 3 and 4: products
  logic                  mul_start_r;
  logic                  mul_end_r;
  block_t                mul_hash_key_r;
  flits_t                mul_flits_r;
  slots_t                mul_slots_r;
  logic                  prod_start_r;
  logic                  prod_end_r;
  flits_t                prod_flits_r;
  slots_t                prod_slots_r;
  logic     [BLOCKS-1:0] prod_valid;
  blocks_t               products;

  // stage 5: flit sum and the two chains
  logic                  sum_start_r;
  logic                  sum_end_r;
  logic                  sum_open_r;
  block_t                sum_r;
  block_t                sum_nxt;
  block_t                chain_in;
  block_t                chain_product;
  logic                  chain_valid;
  block_t                factor_a;
  block_t                factor_b;
  block_t                factor_b_next;
  block_t                factor;
  logic                  factor_valid;

  // output
  logic                  last_start_r;
  logic                  last_end_r;
  logic                  held_end_r;
  block_t                held_r;
  logic                  ghash_valid_r;
  block_t                ghash_r;

  // Block 0 is the header and block b is slot b-1. The power of a block is
  // one more than the count of the stream's slots above it. Each count is an
  // adder tree of its own, because a prefix chain over the mask from the ports
  // missed 533 MHz.
  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      sel_index_nxt[b] = count_above(i_mask, b);
    end
    sel_block_nxt[0] = i_header & {BLOCK_W{i_valid}};
    for (int b = 1; b < BLOCKS; b++) begin
      sel_block_nxt[b] = i_slots[b-1] & {BLOCK_W{i_valid && i_mask[b-1]}};
    end
  end

  assign powers_load = i_valid || i_start || i_end;
  assign live = i_start || epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r     <= 1'b0;
      sel_live_r  <= 1'b0;
      op_live_r   <= 1'b0;
      mul_live_r  <= 1'b0;
      prod_live_r <= 1'b0;
      sum_live_r  <= 1'b0;
    end else begin
      epoch_r     <= live && !i_end;
      sel_live_r  <= live;
      op_live_r   <= sel_live_r;
      mul_live_r  <= op_live_r;
      prod_live_r <= mul_live_r;
      sum_live_r  <= prod_live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
      sel_start_r <= 1'b0;
      sel_end_r   <= 1'b0;
    end else begin
      sel_valid_r <= i_valid;
      sel_start_r <= i_start;
      sel_end_r   <= i_end;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_index_r <= sel_index_nxt;
    sel_block_r <= sel_block_nxt;
  end

  // powers are taken with every flit that can open, fill or close an epoch
  always_ff @(posedge i_clk) begin
    if (powers_load) begin
      powers_r <= i_powers;
    end
  end

  // epoch lengths
  always_comb begin
    flits_nxt = sel_start_r ? '0 : flits_r;
    slots_nxt = sel_start_r ? '0 : slots_r;
    if (sel_valid_r) begin
      flits_nxt = flits_nxt + flits_t'(1);
      slots_nxt = slots_nxt + slots_t'(sel_index_r[0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_start_r <= 1'b0;
      op_end_r   <= 1'b0;
      flits_r    <= '0;
      slots_r    <= '0;
    end else begin
      op_valid_r <= sel_valid_r;
      op_start_r <= sel_start_r;
      op_end_r   <= sel_end_r;
      flits_r    <= flits_nxt;
      slots_r    <= slots_nxt;
    end
  end

  // A flit without blocks gets the power 1 in place of its header's, because
  // the chains take that power as the step of an empty flit.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BLOCKS; b++) begin
      op_block_r[b] <= sel_block_r[b];
      op_power_r[b] <= powers_r[sel_index_r[b]];
    end
    if (!sel_valid_r) begin
      op_power_r[0] <= ONE;
    end
    op_hash_key_r <= powers_r[0];
  end

  // block products
  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    rd2d_crypt_gfmul u_gfmul (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (op_valid_r),
        .i_a      (op_block_r[b]),
        .i_b      (op_power_r[b]),
        .o_valid  (prod_valid[b]),
        .o_product(products[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_start_r  <= 1'b0;
      mul_end_r    <= 1'b0;
      prod_start_r <= 1'b0;
      prod_end_r   <= 1'b0;
    end else begin
      mul_start_r  <= op_start_r;
      mul_end_r    <= op_end_r;
      prod_start_r <= mul_start_r;
      prod_end_r   <= mul_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_hash_key_r <= op_hash_key_r;
    mul_flits_r    <= flits_r;
    mul_slots_r    <= slots_r;
    prod_flits_r   <= mul_flits_r;
    prod_slots_r   <= mul_slots_r;
  end

  // flit sum, with the length block added at the epoch's last flit
  always_comb begin
    sum_nxt = prod_end_r ? length_block(prod_flits_r, prod_slots_r) : '0;
    for (int b = 0; b < BLOCKS; b++) begin
      sum_nxt = sum_nxt ^ products[b];
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_start_r <= 1'b0;
      sum_end_r   <= 1'b0;
      sum_open_r  <= 1'b0;
    end else begin
      sum_start_r <= prod_start_r;
      sum_end_r   <= prod_end_r;
      sum_open_r  <= !prod_start_r && !sum_start_r;
    end
  end

  // The multiplier's two stages hold the chains of even and odd flits. Each
  // chain value is multiplied by the power of the next two flits' blocks, and
  // the first two flits of an epoch start both chains from their own sums.
  assign chain_in = sum_r ^ (chain_product & {BLOCK_W{sum_open_r}});

  rd2d_crypt_gfmul u_chain (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (sum_live_r),
      .i_a      (chain_in),
      .i_b      (factor),
      .o_valid  (chain_valid),
      .o_product(chain_product)
  );

  // The step of flit j is formed while flit j is in the first product stage,
  // flit j+1 in the operands and flit j+2 in the positions. At the epoch's
  // last flit the length block stands for flit j+1 and nothing for flit j+2.
  assign factor_b_next = sel_valid_r ? powers_r[sel_index_r[0]] : ONE;
  assign factor_a = mul_end_r ? mul_hash_key_r : op_power_r[0];
  assign factor_b = mul_end_r ? ONE : op_end_r ? op_hash_key_r : factor_b_next;

  rd2d_crypt_gfmul u_factor (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_live_r),
      .i_a      (factor_a),
      .i_b      (factor_b),
      .o_valid  (factor_valid),
      .o_product(factor)
  );

  // The chain of the flit before the last leaves the multiplier one clock
  // after the last flit's sum, and the last flit's chain a clock later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_start_r  <= 1'b0;
      last_end_r    <= 1'b0;
      held_end_r    <= 1'b0;
      ghash_valid_r <= 1'b0;
    end else begin
      last_start_r  <= sum_start_r;
      last_end_r    <= sum_end_r;
      held_end_r    <= last_end_r;
      ghash_valid_r <= held_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    held_r  <= chain_product & {BLOCK_W{!last_start_r}};
    ghash_r <= held_r ^ chain_product;
  end

  assign o_valid = ghash_valid_r;
  assign o_ghash = ghash_r;

`ifndef SYNTHESIS
  localparam int unsigned LATENCY = 8;

  flits_t epoch_flits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_flits_r <= '0;
    end else if (live) begin
      epoch_flits_r <= (i_start ? '0 : epoch_flits_r) + flits_t'(i_valid);
    end
  end

  if (BLOCKS > HASH_POWERS) begin : g_slots_check
    $error("rd2d_crypt_ghash: SLOTS %0d needs more than %0d powers", SLOTS, HASH_POWERS);
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_controls_known :
  assert property (!$isunknown({i_valid, i_start, i_end, o_valid}));

  a_valid_in_epoch :
  assert property (i_valid |-> i_start || epoch_r);

  a_end_in_epoch :
  assert property (i_end |-> i_start || epoch_r);

  a_start_after_end :
  assert property (i_start |-> !epoch_r);

  a_epoch_length :
  assert property (i_valid && !i_start |-> epoch_flits_r < flits_t'(EPOCH_FLITS));

  a_mask_known :
  assert property (i_valid |-> !$isunknown(i_mask));

  a_latency :
  assert property (i_end |-> ##LATENCY o_valid);

  a_valid_source :
  assert property (o_valid |-> $past(i_end, LATENCY));

  a_step_ready :
  assert property (sum_live_r |-> factor_valid);

  a_last_chain_ready :
  assert property (held_end_r |-> chain_valid);

  a_products_in_step :
  assert property (prod_valid == {BLOCKS{prod_valid[0]}});

  a_ghash_known :
  assert property (o_valid |-> !$isunknown(o_ghash));
`endif

endmodule
