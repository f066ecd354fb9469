#define OPENSSL_SUPPRESS_DEPRECATED
#include <openssl/aes.h>
#include <openssl/evp.h>
#include <stdint.h>
#include <string.h>

/* the simulator passes a packed bit vector as 32-bit words, lowest first */
typedef uint32_t svBitVecVal;

/* byte k of a vector in bits 8k+7:8k */
static void to_bytes(const svBitVecVal *vector, unsigned char *bytes, int count)
{
  int i;

  for (i = 0; i < count; i++)
    bytes[i] = (unsigned char)(vector[i / 4] >> (8 * (i % 4)));
}

static void from_bytes(const unsigned char *bytes, svBitVecVal *vector, int count)
{
  int i;

  for (i = 0; i < count / 4; i++)
    vector[i] = 0;
  for (i = 0; i < count; i++)
    vector[i / 4] |= (svBitVecVal)bytes[i] << (8 * (i % 4));
}

/* one block under aes-256, 0 on success */
int rd2d_aes256_encrypt(const svBitVecVal *key, const svBitVecVal *block, svBitVecVal *out)
{
  unsigned char key_bytes[32];
  unsigned char in_bytes[16];
  unsigned char out_bytes[32];
  int length = 0;
  int status = -1;
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();

  to_bytes(key, key_bytes, 32);
  to_bytes(block, in_bytes, 16);
  if (context && EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), NULL, key_bytes, NULL) == 1
      && EVP_CIPHER_CTX_set_padding(context, 0) == 1
      && EVP_EncryptUpdate(context, out_bytes, &length, in_bytes, 16) == 1 && length == 16) {
    from_bytes(out_bytes, out, 16);
    status = 0;
  }
  EVP_CIPHER_CTX_free(context);
  return status;
}

/* the 15 round keys, key r in bits 128r+127:128r */
int rd2d_aes256_schedule(const svBitVecVal *key, svBitVecVal *schedule)
{
  unsigned char key_bytes[32];
  unsigned char round_bytes[15 * 16];
  AES_KEY expanded;
  int order;
  int i;

  to_bytes(key, key_bytes, 32);
  if (AES_set_encrypt_key(key_bytes, 256, &expanded) != 0 || expanded.rounds != 14)
    return -1;
  /* The library keeps its words in memory order with the assembly ciphers and with the
     first byte in the top bits with the C cipher. The order that gives back the key in
     round keys 0 and 1 is taken. */
  for (order = 0; order < 2; order++) {
    for (i = 0; i < 15 * 16; i++)
      round_bytes[i] = order == 0 ? ((const unsigned char *)expanded.rd_key)[i]
                                  : (unsigned char)(expanded.rd_key[i / 4] >> (24 - 8 * (i % 4)));
    if (memcmp(round_bytes, key_bytes, 32) == 0) {
      from_bytes(round_bytes, schedule, 15 * 16);
      return 0;
    }
  }
  return -1;
}

/* aes-256-gcm tag of an empty message with aad_bytes bytes of aad and a 96-bit iv */
int rd2d_aes256_gcm_tag(const svBitVecVal *key, const svBitVecVal *iv, const svBitVecVal *aad,
                        int aad_bytes, svBitVecVal *tag)
{
  unsigned char key_bytes[32];
  unsigned char iv_bytes[12];
  unsigned char aad_buffer[256];
  unsigned char tag_bytes[16];
  unsigned char unused[16];
  int length = 0;
  int status = -1;
  EVP_CIPHER_CTX *context;

  if (aad_bytes < 0 || aad_bytes > (int)sizeof(aad_buffer))
    return -1;
  to_bytes(key, key_bytes, 32);
  to_bytes(iv, iv_bytes, 12);
  to_bytes(aad, aad_buffer, aad_bytes);
  context = EVP_CIPHER_CTX_new();
  if (context && EVP_EncryptInit_ex(context, EVP_aes_256_gcm(), NULL, NULL, NULL) == 1
      && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, 12, NULL) == 1
      && EVP_EncryptInit_ex(context, NULL, NULL, key_bytes, iv_bytes) == 1
      && (aad_bytes == 0 || EVP_EncryptUpdate(context, NULL, &length, aad_buffer, aad_bytes) == 1)
      && EVP_EncryptFinal_ex(context, unused, &length) == 1
      && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, 16, tag_bytes) == 1) {
    from_bytes(tag_bytes, tag, 16);
    status = 0;
  }
  EVP_CIPHER_CTX_free(context);
  return status;
}

/* aes-256-gcm of up to 15 blocks of plaintext with a 16-byte aad and a 96-bit iv */
int rd2d_aes256_gcm_encrypt(const svBitVecVal *key, const svBitVecVal *iv, const svBitVecVal *aad,
                            const svBitVecVal *plain, int blocks, svBitVecVal *cipher,
                            svBitVecVal *tag)
{
  unsigned char key_bytes[32];
  unsigned char iv_bytes[12];
  unsigned char aad_bytes[16];
  unsigned char plain_bytes[15 * 16];
  unsigned char cipher_bytes[15 * 16 + 16];
  unsigned char tag_bytes[16];
  unsigned char unused[16];
  int length = 0;
  int status = -1;
  EVP_CIPHER_CTX *context;

  if (blocks < 0 || blocks > 15)
    return -1;
  to_bytes(key, key_bytes, 32);
  to_bytes(iv, iv_bytes, 12);
  to_bytes(aad, aad_bytes, 16);
  to_bytes(plain, plain_bytes, 15 * 16);
  memset(cipher_bytes, 0, sizeof(cipher_bytes));
  context = EVP_CIPHER_CTX_new();
  if (context && EVP_EncryptInit_ex(context, EVP_aes_256_gcm(), NULL, NULL, NULL) == 1
      && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, 12, NULL) == 1
      && EVP_EncryptInit_ex(context, NULL, NULL, key_bytes, iv_bytes) == 1
      && EVP_EncryptUpdate(context, NULL, &length, aad_bytes, 16) == 1
      && (blocks == 0
          || (EVP_EncryptUpdate(context, cipher_bytes, &length, plain_bytes, 16 * blocks) == 1
              && length == 16 * blocks))
      && EVP_EncryptFinal_ex(context, unused, &length) == 1
      && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, 16, tag_bytes) == 1) {
    from_bytes(cipher_bytes, cipher, 15 * 16);
    from_bytes(tag_bytes, tag, 16);
    status = 0;
  }
  EVP_CIPHER_CTX_free(context);
  return status;
}

/* count blocks, each under aes-256 with one key, block k in bits 128k+127:128k, 0 on success */
int rd2d_aes256_blocks(const svBitVecVal *key, const svBitVecVal *blocks, int count, svBitVecVal *out)
{
  unsigned char key_bytes[32];
  unsigned char in_bytes[15 * 16];
  unsigned char out_bytes[15 * 16 + 16];
  int length = 0;
  int status = -1;
  EVP_CIPHER_CTX *context;

  if (count < 1 || count > 15)
    return -1;
  to_bytes(key, key_bytes, 32);
  to_bytes(blocks, in_bytes, 16 * count);
  context = EVP_CIPHER_CTX_new();
  if (context && EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), NULL, key_bytes, NULL) == 1
      && EVP_CIPHER_CTX_set_padding(context, 0) == 1
      && EVP_EncryptUpdate(context, out_bytes, &length, in_bytes, 16 * count) == 1
      && length == 16 * count) {
    from_bytes(out_bytes, out, 16 * count);
    status = 0;
  }
  EVP_CIPHER_CTX_free(context);
  return status;
}
