module rd2d_crypt_round
  import rd2d_crypt_pkg::*;
(
    input  block_t i_state,
    input  block_t i_round_key,
    input  logic   i_last,
    output block_t o_state
);

  localparam int unsigned ROWS = 4;
  localparam int unsigned COLUMNS = 4;

  block_t sub;
  block_t shifted;
  block_t mixed;

  // sub bytes
  for (genvar b = 0; b < BLOCK_BYTES; b++) begin : g_sbox
    rd2d_crypt_sbox u_sbox (
        .i_data(i_state[BYTE_W*b+:BYTE_W]),
        .o_data(sub[BYTE_W*b+:BYTE_W])
    );
  end

  // shift rows
  always_comb begin
    for (int c = 0; c < COLUMNS; c++) begin
      for (int r = 0; r < ROWS; r++) begin
        shifted[BYTE_W*(r+ROWS*c)+:BYTE_W] = sub[BYTE_W*(r+ROWS*((c+r)%COLUMNS))+:BYTE_W];
      end
    end
  end

  // mix columns, 2 a(r) + 3 a(r+1) + a(r+2) + a(r+3)
  always_comb begin
    for (int c = 0; c < COLUMNS; c++) begin
      for (int r = 0; r < ROWS; r++) begin
        byte_t a0;
        byte_t a1;
        byte_t a2;
        byte_t a3;
        a0 = shifted[BYTE_W*(ROWS*c+r)+:BYTE_W];
        a1 = shifted[BYTE_W*(ROWS*c+(r+1)%ROWS)+:BYTE_W];
        a2 = shifted[BYTE_W*(ROWS*c+(r+2)%ROWS)+:BYTE_W];
        a3 = shifted[BYTE_W*(ROWS*c+(r+3)%ROWS)+:BYTE_W];
        mixed[BYTE_W*(ROWS*c+r)+:BYTE_W] = xtime(a0 ^ a1) ^ a1 ^ a2 ^ a3;
      end
    end
  end

  // add round key
  assign o_state = (i_last ? shifted : mixed) ^ i_round_key;

endmodule
