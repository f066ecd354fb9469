package rd2d_crypt_pkg;

  // Blocks and keys hold byte k in bits 8k+7:8k, as the flit slots do. Byte
  // k of a block is AES state byte (k mod 4, k / 4), and for GHASH the bit
  // 8k+7-j holds the coefficient of x^(8k+j).
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned BLOCK_W = BLOCK_BYTES * BYTE_W;
  localparam int unsigned KEY_W = 256;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BLOCK_WORDS = BLOCK_W / WORD_W;

  // aes-256
  localparam int unsigned ROUNDS = 14;
  localparam int unsigned ROUND_KEYS = ROUNDS + 1;
  localparam int unsigned SCHEDULES = 2;
  localparam int unsigned AES_LATENCY = ROUNDS + 1;

  // ghash multiplier
  localparam int unsigned GF_MUL_LATENCY = 2;

  // key sets: header block and 15 slots of a flit enter ghash in one clock
  localparam int unsigned STREAMS = 4;
  localparam int unsigned SETS = 2;
  localparam int unsigned SIDES = 2;
  localparam int unsigned SIDE_TX = 0;
  localparam int unsigned SIDE_RX = 1;
  localparam int unsigned FIXED_W = 31;
  localparam int unsigned HASH_POWERS = 16;

  typedef logic [BYTE_W-1:0] byte_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef block_t [ROUND_KEYS-1:0] schedule_t;
  typedef logic [FIXED_W-1:0] fixed_t;
  typedef logic [$clog2(STREAMS)-1:0] stream_t;

  // multiply by x modulo x^8 + x^4 + x^3 + x + 1
  function automatic byte_t xtime(input byte_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1B : 8'h00);
  endfunction

endpackage
