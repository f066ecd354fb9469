module rd2d_crypt_sbox
  import rd2d_crypt_field_pkg::*;
(
    input  logic [7:0] i_data,
    output logic [7:0] o_data
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned NIBBLE_W = 4;

  typedef logic [NIBBLE_W-1:0] nibble_t;

  // product modulo x^4 + x + 1
  function automatic nibble_t gf4_mul(input nibble_t a, input nibble_t b);
    logic [2*NIBBLE_W-2:0] product;
    product = '0;
    for (int k = 0; k < NIBBLE_W; k++) begin
      product = product ^ ((2 * NIBBLE_W - 1)'(a & {NIBBLE_W{b[k]}}) << k);
    end
    return product[3:0] ^ {product[6:4], 1'b0} ^ {1'b0, product[6:4]};
  endfunction

  function automatic logic [BYTE_W-1:0] parity_rows(input logic [BYTE_W-1:0][BYTE_W-1:0] rows,
                                                    input logic [BYTE_W-1:0] value);
    logic [BYTE_W-1:0] result;
    for (int i = 0; i < BYTE_W; i++) begin
      result[i] = ^(rows[i] & value);
    end
    return result;
  endfunction

  logic [BYTE_W-1:0] mapped;
  nibble_t high;
  nibble_t low;
  nibble_t delta;
  nibble_t delta_inv;
  logic [BYTE_W-1:0] inverse;

  // into GF((2^4)^2)
  assign mapped = parity_rows(MAP, i_data);
  assign high = mapped[7:4];
  assign low = mapped[3:0];

  // (h y + l)^-1 = (h y + h + l) / (LAMBDA h^2 + h l + l^2)
  assign delta = gf4_mul(gf4_mul(high, high), LAMBDA) ^ gf4_mul(high, low) ^ gf4_mul(low, low);
  assign delta_inv = INV4[delta];
  assign inverse = {gf4_mul(high, delta_inv), gf4_mul(high ^ low, delta_inv)};

  // back to the byte, with the affine step
  assign o_data = parity_rows(OUT, inverse) ^ AFFINE_CONSTANT;

endmodule
