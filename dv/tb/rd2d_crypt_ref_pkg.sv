package rd2d_crypt_ref_pkg;
  import rd2d_crypt_pkg::*;

  localparam int unsigned AAD_MAX_BYTES = 256;
  localparam int unsigned IV_W = 96;
  localparam int unsigned GCM_MAX_BLOCKS = 15;
  localparam int unsigned GHASH_MAX_BLOCKS = 544;

  // OpenSSL's libcrypto, through dv/c/rd2d_crypt_dpi.c
  import "DPI-C" function int rd2d_aes256_encrypt(
    input  bit [  KEY_W-1:0] key,
    input  bit [BLOCK_W-1:0] block,
    output bit [BLOCK_W-1:0] out
  );
  import "DPI-C" function int rd2d_aes256_blocks(
    input  bit [  KEY_W-1:0] key,
    input  bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] blocks,
    input  int count,
    output bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] out
  );
  import "DPI-C" function int rd2d_aes256_schedule(
    input bit [KEY_W-1:0] key,
    output bit [ROUND_KEYS*BLOCK_W-1:0] schedule
  );
  import "DPI-C" function int rd2d_aes256_gcm_tag(
    input bit [KEY_W-1:0] key,
    input bit [IV_W-1:0] iv,
    input bit [8*AAD_MAX_BYTES-1:0] aad,
    input int aad_bytes,
    output bit [BLOCK_W-1:0] tag
  );
  import "DPI-C" function int rd2d_aes256_gcm_encrypt(
    input bit [KEY_W-1:0] key,
    input bit [IV_W-1:0] iv,
    input bit [BLOCK_W-1:0] aad,
    input bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] plain,
    input int blocks,
    output bit [GCM_MAX_BLOCKS*BLOCK_W-1:0] cipher,
    output bit [BLOCK_W-1:0] tag
  );

  // GHASH written from the specification, through dv/c/rd2d_ghash_model.c
  import "DPI-C" function int rd2d_gcm_multiply(
    input  bit [BLOCK_W-1:0] x,
    input  bit [BLOCK_W-1:0] y,
    output bit [BLOCK_W-1:0] product
  );
  import "DPI-C" function int rd2d_ghash(
    input bit [BLOCK_W-1:0] hash_key,
    input bit [GHASH_MAX_BLOCKS*BLOCK_W-1:0] blocks,
    input int count,
    output bit [BLOCK_W-1:0] ghash
  );

  function automatic block_t random_block();
    block_t block;
    for (int w = 0; w < BLOCK_W / 32; w++) block[32*w+:32] = $urandom();
    return block;
  endfunction

  function automatic key_t random_key();
    return {random_block(), random_block()};
  endfunction

  function automatic block_t encrypt(input key_t key, input block_t block);
    bit [BLOCK_W-1:0] out;
    if (rd2d_aes256_encrypt(key, block, out) != 0) $fatal(1, "libcrypto aes-256 failed");
    return out;
  endfunction

  function automatic schedule_t key_schedule(input key_t key);
    bit [ROUND_KEYS*BLOCK_W-1:0] schedule;
    if (rd2d_aes256_schedule(key, schedule) != 0) $fatal(1, "libcrypto key schedule failed");
    return schedule;
  endfunction

endpackage
