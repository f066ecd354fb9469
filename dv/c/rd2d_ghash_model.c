#include <stdint.h>
#include <string.h>

/* the simulator passes a packed bit vector as 32-bit words, lowest first */
typedef uint32_t svBitVecVal;

#define GHASH_BLOCK_BYTES 16
#define GHASH_MAX_BLOCKS 544

static void block_from_vector(const svBitVecVal *vector, int index, unsigned char *block)
{
  int i;

  for (i = 0; i < GHASH_BLOCK_BYTES; i++) {
    int byte = GHASH_BLOCK_BYTES * index + i;
    block[i] = (unsigned char)(vector[byte / 4] >> (8 * (byte % 4)));
  }
}

static void block_to_vector(const unsigned char *block, svBitVecVal *vector)
{
  int i;

  for (i = 0; i < GHASH_BLOCK_BYTES / 4; i++)
    vector[i] = 0;
  for (i = 0; i < GHASH_BLOCK_BYTES; i++)
    vector[i / 4] |= (svBitVecVal)block[i] << (8 * (i % 4));
}

/* product in GF(2^128) with the bit order of GCM, bit by bit */
static void gcm_multiply(const unsigned char *x, const unsigned char *y, unsigned char *out)
{
  unsigned char z[GHASH_BLOCK_BYTES];
  unsigned char v[GHASH_BLOCK_BYTES];
  int bit;
  int i;

  memset(z, 0, sizeof(z));
  memcpy(v, y, sizeof(v));
  for (bit = 0; bit < 128; bit++) {
    int carry;

    if (x[bit / 8] & (0x80 >> (bit % 8))) {
      for (i = 0; i < GHASH_BLOCK_BYTES; i++)
        z[i] ^= v[i];
    }
    carry = v[GHASH_BLOCK_BYTES - 1] & 1;
    for (i = GHASH_BLOCK_BYTES - 1; i > 0; i--)
      v[i] = (unsigned char)((v[i] >> 1) | (v[i - 1] << 7));
    v[0] >>= 1;
    if (carry)
      v[0] ^= 0xe1;
  }
  memcpy(out, z, sizeof(z));
}

int rd2d_gcm_multiply(const svBitVecVal *x, const svBitVecVal *y, svBitVecVal *out)
{
  unsigned char x_block[GHASH_BLOCK_BYTES];
  unsigned char y_block[GHASH_BLOCK_BYTES];
  unsigned char product[GHASH_BLOCK_BYTES];

  block_from_vector(x, 0, x_block);
  block_from_vector(y, 0, y_block);
  gcm_multiply(x_block, y_block, product);
  block_to_vector(product, out);
  return 0;
}

/* GHASH under the hash key of count blocks, block k in bits 128k+127:128k */
int rd2d_ghash(const svBitVecVal *hash_key, const svBitVecVal *blocks, int count, svBitVecVal *out)
{
  unsigned char key[GHASH_BLOCK_BYTES];
  unsigned char block[GHASH_BLOCK_BYTES];
  unsigned char value[GHASH_BLOCK_BYTES];
  int n;
  int i;

  if (count < 0 || count > GHASH_MAX_BLOCKS)
    return -1;
  block_from_vector(hash_key, 0, key);
  memset(value, 0, sizeof(value));
  for (n = 0; n < count; n++) {
    block_from_vector(blocks, n, block);
    for (i = 0; i < GHASH_BLOCK_BYTES; i++)
      value[i] ^= block[i];
    gcm_multiply(value, key, value);
  }
  block_to_vector(value, out);
  return 0;
}
