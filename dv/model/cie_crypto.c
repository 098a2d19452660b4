/* Caen-IME model cryptography */

#include "cie_crypto.h"

#include <openssl/evp.h>
#include <stdlib.h>
#include <string.h>

static int cipher_run(const EVP_CIPHER *cipher, int encrypt, const uint8_t *key, const uint8_t *iv,
                      const uint8_t *in, size_t length, uint8_t *out)
{
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
  int produced = 0;
  int final_bytes = 0;
  int ok = ctx != NULL;

  ok = ok && EVP_CipherInit_ex(ctx, cipher, NULL, key, iv, encrypt) == 1;
  ok = ok && EVP_CIPHER_CTX_set_padding(ctx, 0) == 1;
  ok = ok && EVP_CipherUpdate(ctx, out, &produced, in, (int)length) == 1;
  ok = ok && EVP_CipherFinal_ex(ctx, out + produced, &final_bytes) == 1;
  ok = ok && (size_t)(produced + final_bytes) == length;
  EVP_CIPHER_CTX_free(ctx);
  return ok ? 0 : -1;
}

int cie_aes256_encrypt_block(const uint8_t key[CIE_KEY_BYTES], const uint8_t in[CIE_BLOCK_BYTES],
                             uint8_t out[CIE_BLOCK_BYTES])
{
  return cipher_run(EVP_aes_256_ecb(), 1, key, NULL, in, CIE_BLOCK_BYTES, out);
}

int cie_aes256_decrypt_block(const uint8_t key[CIE_KEY_BYTES], const uint8_t in[CIE_BLOCK_BYTES],
                             uint8_t out[CIE_BLOCK_BYTES])
{
  return cipher_run(EVP_aes_256_ecb(), 0, key, NULL, in, CIE_BLOCK_BYTES, out);
}

/* XTS */

int cie_xts(int encrypt, const uint8_t key1[CIE_KEY_BYTES], const uint8_t key2[CIE_KEY_BYTES],
            const uint8_t tweak[CIE_BLOCK_BYTES], const uint8_t *in, size_t length, uint8_t *out)
{
  uint8_t key_pair[2 * CIE_KEY_BYTES];

  /* OpenSSL rejects K1 equal to K2, so callers must pass distinct halves. */
  memcpy(key_pair, key1, CIE_KEY_BYTES);
  memcpy(key_pair + CIE_KEY_BYTES, key2, CIE_KEY_BYTES);
  return cipher_run(EVP_aes_256_xts(), encrypt, key_pair, tweak, in, length, out);
}

void cie_xts_line_tweak(uint64_t line_addr, uint8_t tweak[CIE_BLOCK_BYTES])
{
  int i;

  /* IEEE 1619 encodes the data unit number little-endian */
  for (i = 0; i < CIE_BLOCK_BYTES; i++) {
    tweak[i] = i < 8 ? (uint8_t)(line_addr >> (8 * i)) : 0;
  }
}

int cie_xts_line(int encrypt, const uint8_t key1[CIE_KEY_BYTES], const uint8_t key2[CIE_KEY_BYTES],
                 uint64_t line_addr, const uint8_t in[CIE_LINE_BYTES], uint8_t out[CIE_LINE_BYTES])
{
  uint8_t tweak[CIE_BLOCK_BYTES];

  cie_xts_line_tweak(line_addr, tweak);
  return cie_xts(encrypt, key1, key2, tweak, in, CIE_LINE_BYTES, out);
}

/* Counter mode */

void cie_iv_data_line(unsigned line_index, unsigned minor, uint8_t iv[CIE_IV_BYTES])
{
  memset(iv, 0, CIE_IV_BYTES);
  iv[0] = 0x01;
  iv[1] = (uint8_t)line_index;
  iv[2] = (uint8_t)minor;
}

void cie_iv_counter_block(unsigned minor_sum, uint8_t iv[CIE_IV_BYTES])
{
  memset(iv, 0, CIE_IV_BYTES);
  iv[0] = 0x02;
  iv[1] = (uint8_t)(minor_sum >> 8);
  iv[2] = (uint8_t)minor_sum;
}

void cie_iv_tree_node(uint64_t version, uint8_t iv[CIE_IV_BYTES])
{
  memset(iv, 0, CIE_IV_BYTES);
  iv[0] = 0x03;
  iv[1] = (uint8_t)(version & 0x7f);
}

static void counter_block(const uint8_t iv[CIE_IV_BYTES], uint32_t counter,
                          uint8_t block[CIE_BLOCK_BYTES])
{
  memcpy(block, iv, CIE_IV_BYTES);
  block[12] = (uint8_t)(counter >> 24);
  block[13] = (uint8_t)(counter >> 16);
  block[14] = (uint8_t)(counter >> 8);
  block[15] = (uint8_t)counter;
}

int cie_ctr_keystream(const uint8_t key[CIE_KEY_BYTES], const uint8_t iv[CIE_IV_BYTES],
                      uint8_t keystream[CIE_LINE_BYTES])
{
  uint8_t blocks[CIE_LINE_BYTES];
  int j;

  /* keystream blocks are E(IV || 2) to E(IV || 5), J0 = IV || 1 is kept for the tag */
  for (j = 0; j < CIE_LINE_BYTES / CIE_BLOCK_BYTES; j++) {
    counter_block(iv, (uint32_t)(j + 2), blocks + CIE_BLOCK_BYTES * j);
  }
  return cipher_run(EVP_aes_256_ecb(), 1, key, NULL, blocks, CIE_LINE_BYTES, keystream);
}

int cie_gcm_tag(const uint8_t key[CIE_KEY_BYTES], const uint8_t iv[CIE_IV_BYTES],
                const uint8_t aad[CIE_LINE_BYTES], uint8_t *tag, unsigned tag_bytes)
{
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
  uint8_t full_tag[CIE_BLOCK_BYTES];
  uint8_t unused[CIE_BLOCK_BYTES];
  int produced = 0;
  int ok = ctx != NULL && tag_bytes <= CIE_BLOCK_BYTES;

  /* GCM over an empty plaintext with the line as additional data */
  ok = ok && EVP_EncryptInit_ex(ctx, EVP_aes_256_gcm(), NULL, NULL, NULL) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, CIE_IV_BYTES, NULL) == 1;
  ok = ok && EVP_EncryptInit_ex(ctx, NULL, NULL, key, iv) == 1;
  ok = ok && EVP_EncryptUpdate(ctx, NULL, &produced, aad, CIE_LINE_BYTES) == 1;
  ok = ok && EVP_EncryptFinal_ex(ctx, unused, &produced) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, CIE_BLOCK_BYTES, full_tag) == 1;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok) {
    return -1;
  }
  memcpy(tag, full_tag, tag_bytes);
  return 0;
}

int cie_data_tag(const uint8_t key[CIE_KEY_BYTES], const uint8_t iv[CIE_IV_BYTES],
                 const uint8_t ciphertext[CIE_LINE_BYTES], uint8_t tag[CIE_TAG_BYTES])
{
  return cie_gcm_tag(key, iv, ciphertext, tag, CIE_TAG_BYTES);
}

int cie_meta_tag(const uint8_t key[CIE_KEY_BYTES], const uint8_t iv[CIE_IV_BYTES],
                 const uint8_t block[CIE_LINE_BYTES], uint8_t tag[CIE_META_TAG_BYTES])
{
  static const uint8_t zero[CIE_META_TAG_BYTES] = {0};

  if (cie_gcm_tag(key, iv, block, tag, CIE_META_TAG_BYTES) != 0) {
    return -1;
  }

  /* an all-zero child tag means pristine, so a computed zero is stored as one */
  if (memcmp(tag, zero, CIE_META_TAG_BYTES) == 0) {
    tag[0] = 0x01;
  }
  return 0;
}

/* Keys */

int cie_kdf(const uint8_t working_key[CIE_KEY_BYTES], unsigned domain, uint64_t object,
            uint64_t epoch, unsigned blocks, uint8_t *out)
{
  uint8_t input[4 * CIE_BLOCK_BYTES];
  unsigned j;
  unsigned i;

  if (blocks > 4) {
    return -1;
  }
  for (j = 0; j < blocks; j++) {
    uint8_t *block = input + CIE_BLOCK_BYTES * j;

    block[0] = (uint8_t)domain;
    block[1] = (uint8_t)j;
    for (i = 0; i < 6; i++) {
      block[2 + i] = (uint8_t)(object >> (8 * (5 - i)));
    }
    for (i = 0; i < 8; i++) {
      block[8 + i] = (uint8_t)(epoch >> (8 * (7 - i)));
    }
  }
  return cipher_run(EVP_aes_256_ecb(), 1, working_key, NULL, input, CIE_BLOCK_BYTES * blocks,
                    out);
}

int cie_activate_xts(const uint8_t master_key[CIE_KEY_BYTES], uint8_t working_key[CIE_KEY_BYTES])
{
  uint8_t input[2 * CIE_BLOCK_BYTES];

  memset(input, 0, sizeof input);
  input[0] = 0x02;
  input[CIE_BLOCK_BYTES] = 0x02;
  input[CIE_BLOCK_BYTES + 1] = 0x01;
  return cipher_run(EVP_aes_256_ecb(), 1, master_key, NULL, input, sizeof input, working_key);
}

int cie_activate_ctr(const uint8_t master_key[CIE_KEY_BYTES], const uint8_t epoch[CIE_EPOCH_BYTES],
                     uint8_t working_key[CIE_KEY_BYTES])
{
  uint8_t input[2 * CIE_BLOCK_BYTES];
  unsigned j;

  memset(input, 0, sizeof input);
  for (j = 0; j < 2; j++) {
    input[CIE_BLOCK_BYTES * j] = 0x01;
    input[CIE_BLOCK_BYTES * j + 1] = (uint8_t)j;
    memcpy(input + CIE_BLOCK_BYTES * j + 4, epoch, CIE_EPOCH_BYTES);
  }
  return cipher_run(EVP_aes_256_ecb(), 1, master_key, NULL, input, sizeof input, working_key);
}

int cie_xts_key_pair(const uint8_t working_key[CIE_KEY_BYTES], uint8_t key1[CIE_KEY_BYTES],
                     uint8_t key2[CIE_KEY_BYTES])
{
  uint8_t pair[2 * CIE_KEY_BYTES];

  if (cie_kdf(working_key, 0x11, 0, 0, 4, pair) != 0) {
    return -1;
  }
  memcpy(key1, pair, CIE_KEY_BYTES);
  memcpy(key2, pair + CIE_KEY_BYTES, CIE_KEY_BYTES);
  return 0;
}
