module rd2d_crypt_gfmul
  import rd2d_crypt_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_valid,
    input  block_t i_a,
    input  block_t i_b,
    output logic   o_valid,
    output block_t o_product
);

  localparam int unsigned PRODUCT_W = 2 * BLOCK_W - 1;
  localparam int unsigned HIGH_W = PRODUCT_W - BLOCK_W;

  typedef logic [BLOCK_W-1:0] poly_t;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef poly_t [HIGH_W-1:0] fold_table_t;

  // Within each byte the block's first bit, the most significant, is the
  // lowest power, so the map to polynomial order turns every byte around.
  function automatic poly_t to_poly(input block_t block);
    poly_t poly;
    for (int i = 0; i < BLOCK_W; i++) begin
      poly[i] = block[BYTE_W*(i/BYTE_W)+BYTE_W-1-i%BYTE_W];
    end
    return poly;
  endfunction

  function automatic block_t to_block(input poly_t poly);
    block_t block;
    for (int i = 0; i < BLOCK_W; i++) begin
      block[BYTE_W*(i/BYTE_W)+BYTE_W-1-i%BYTE_W] = poly[i];
    end
    return block;
  endfunction

  // x^(128+k) modulo x^128 + x^7 + x^2 + x + 1
  function automatic fold_table_t fold_columns();
    fold_table_t columns;
    poly_t column;
    column = poly_t'(8'h87);
    for (int k = 0; k < HIGH_W; k++) begin
      columns[k] = column;
      column = {column[BLOCK_W-2:0], 1'b0} ^ (column[BLOCK_W-1] ? poly_t'(8'h87) : '0);
    end
    return columns;
  endfunction

  localparam fold_table_t FOLD = fold_columns();

  poly_t    a_poly;
  poly_t    b_poly;
  product_t product_nxt;
  product_t product_r;
  poly_t    reduced;
  logic     valid_r;
  block_t   product_out_r;
  logic     product_valid_r;

  assign a_poly = to_poly(i_a);
  assign b_poly = to_poly(i_b);

  // carry-less product
  always_comb begin
    poly_t partial;
    product_nxt = '0;
    for (int j = 0; j < BLOCK_W; j++) begin
      partial = a_poly & {BLOCK_W{b_poly[j]}};
      product_nxt = product_nxt ^ (product_t'(partial) << j);
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= product_nxt;
  end

  // reduction
  always_comb begin
    reduced = product_r[BLOCK_W-1:0];
    for (int k = 0; k < HIGH_W; k++) begin
      reduced = reduced ^ (FOLD[k] & {BLOCK_W{product_r[BLOCK_W+k]}});
    end
  end

  always_ff @(posedge i_clk) begin
    product_out_r <= to_block(reduced);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r         <= 1'b0;
      product_valid_r <= 1'b0;
    end else begin
      valid_r         <= i_valid;
      product_valid_r <= valid_r;
    end
  end

  assign o_valid   = product_valid_r;
  assign o_product = product_out_r;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_valid_known :
  assert property (!$isunknown(o_valid));

  a_valid_latency :
  assert property (i_valid |-> ##GF_MUL_LATENCY o_valid);

  a_valid_source :
  assert property (o_valid |-> $past(i_valid, GF_MUL_LATENCY));

  a_product_known :
  assert property (o_valid |-> !$isunknown(o_product));
`endif

endmodule
