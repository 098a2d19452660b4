// GHASH references for the GHASH unit testbench

#include <openssl/evp.h>
#include <stdint.h>
#include <string.h>

#include "svdpi.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

#define BLOCK_BYTES 16
#define LINE_BYTES 64
#define IV_BYTES 12

// Byte 0 of a block, key or line is the top byte of the SystemVerilog vector.
static void vector_to_bytes(const svBitVecVal *vector, int count, uint8_t *bytes) {
  for (int i = 0; i < count; i++) {
    int bit = 8 * (count - 1 - i);
    bytes[i] = (uint8_t)(vector[bit / 32] >> (bit % 32));
  }
}

static void bytes_to_vector(const uint8_t *bytes, int count, svBitVecVal *vector) {
  memset(vector, 0, (size_t)(count + 3) / 4 * sizeof(svBitVecVal));
  for (int i = 0; i < count; i++) {
    int bit = 8 * (count - 1 - i);
    vector[bit / 32] |= (svBitVecVal)bytes[i] << (bit % 32);
  }
}

// Multiply two blocks bit by bit, NIST SP 800-38D Algorithm 1. Bit i of a
// block is bit 7 - i % 8 of byte i / 8, and R is 11100001 || 0^120.
static void multiply(const uint8_t *x, const uint8_t *y, uint8_t *z) {
  uint8_t v[BLOCK_BYTES];
  uint8_t product[BLOCK_BYTES];

  memset(product, 0, sizeof(product));
  memcpy(v, y, sizeof(v));
  for (int i = 0; i < 128; i++) {
    int carry;

    if ((x[i / 8] >> (7 - i % 8)) & 1) {
      for (int b = 0; b < BLOCK_BYTES; b++) {
        product[b] ^= v[b];
      }
    }

    // shift V right by one bit, folding in R when bit 127 drops out
    carry = v[BLOCK_BYTES - 1] & 1;
    for (int b = BLOCK_BYTES - 1; b > 0; b--) {
      v[b] = (uint8_t)((v[b] >> 1) | (v[b - 1] << 7));
    }
    v[0] >>= 1;
    if (carry) {
      v[0] ^= 0xE1;
    }
  }
  memcpy(z, product, sizeof(product));
}

// GHASH of A = the line and C = empty, block by block (NIST SP 800-38D Algorithm 2)
static void line_ghash(const uint8_t *h, const uint8_t *line, uint8_t *hash) {
  uint8_t y[BLOCK_BYTES];
  uint8_t length[BLOCK_BYTES];

  memset(y, 0, sizeof(y));
  memset(length, 0, sizeof(length));
  length[6] = (LINE_BYTES * 8) >> 8;
  length[7] = (uint8_t)(LINE_BYTES * 8);

  for (int block = 0; block <= LINE_BYTES / BLOCK_BYTES; block++) {
    const uint8_t *input =
        block < LINE_BYTES / BLOCK_BYTES ? &line[BLOCK_BYTES * block] : length;
    for (int b = 0; b < BLOCK_BYTES; b++) {
      y[b] ^= input[b];
    }
    multiply(y, h, y);
  }
  memcpy(hash, y, sizeof(y));
}

static int encrypt_block(const uint8_t *key, const uint8_t *plain, uint8_t *cipher) {
  int length = 0;
  int ok;
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();

  if (context == NULL) {
    return -1;
  }
  ok = EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), NULL, key, NULL) == 1;
  ok = ok && EVP_CIPHER_CTX_set_padding(context, 0) == 1;
  ok = ok && EVP_EncryptUpdate(context, cipher, &length, plain, BLOCK_BYTES) == 1;
  ok = ok && length == BLOCK_BYTES;
  EVP_CIPHER_CTX_free(context);
  return ok ? 0 : -1;
}

// GCM tag of an empty plaintext with the line as additional data
static int gcm_tag(const uint8_t *key, const uint8_t *iv, const uint8_t *line, uint8_t *tag) {
  int length = 0;
  int ok;
  uint8_t unused[BLOCK_BYTES];
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();

  if (context == NULL) {
    return -1;
  }
  ok = EVP_EncryptInit_ex(context, EVP_aes_256_gcm(), NULL, NULL, NULL) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, IV_BYTES, NULL) == 1;
  ok = ok && EVP_EncryptInit_ex(context, NULL, NULL, key, iv) == 1;
  ok = ok && EVP_EncryptUpdate(context, NULL, &length, line, LINE_BYTES) == 1;
  ok = ok && EVP_EncryptFinal_ex(context, unused, &length) == 1 && length == 0;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, BLOCK_BYTES, tag) == 1;
  EVP_CIPHER_CTX_free(context);
  return ok ? 0 : -1;
}

int cie_ghash_ref_multiply(const svBitVecVal *x, const svBitVecVal *y, svBitVecVal *z) {
  uint8_t x_bytes[BLOCK_BYTES];
  uint8_t y_bytes[BLOCK_BYTES];
  uint8_t z_bytes[BLOCK_BYTES];

  vector_to_bytes(x, BLOCK_BYTES, x_bytes);
  vector_to_bytes(y, BLOCK_BYTES, y_bytes);
  multiply(x_bytes, y_bytes, z_bytes);
  bytes_to_vector(z_bytes, BLOCK_BYTES, z);
  return 0;
}

int cie_ghash_ref_line(const svBitVecVal *h, const svBitVecVal *line, svBitVecVal *hash) {
  uint8_t h_bytes[BLOCK_BYTES];
  uint8_t line_bytes[LINE_BYTES];
  uint8_t hash_bytes[BLOCK_BYTES];

  vector_to_bytes(h, BLOCK_BYTES, h_bytes);
  vector_to_bytes(line, LINE_BYTES, line_bytes);
  line_ghash(h_bytes, line_bytes, hash_bytes);
  bytes_to_vector(hash_bytes, BLOCK_BYTES, hash);
  return 0;
}

// H = E_K(0^128) from AES-256-ECB
int cie_ghash_ref_hash_key(const svBitVecVal *key, svBitVecVal *h) {
  uint8_t key_bytes[32];
  uint8_t zero[BLOCK_BYTES];
  uint8_t h_bytes[BLOCK_BYTES];

  vector_to_bytes(key, 32, key_bytes);
  memset(zero, 0, sizeof(zero));
  if (encrypt_block(key_bytes, zero, h_bytes) != 0) {
    return -1;
  }
  bytes_to_vector(h_bytes, BLOCK_BYTES, h);
  return 0;
}

// GHASH of a line from OpenSSL AES-256-GCM, as the tag XOR E_K(J0) with
// J0 = IV || 0^31 || 1
int cie_ghash_ref_gcm(const svBitVecVal *key, const svBitVecVal *iv, const svBitVecVal *line,
                      svBitVecVal *hash) {
  uint8_t key_bytes[32];
  uint8_t iv_bytes[IV_BYTES];
  uint8_t line_bytes[LINE_BYTES];
  uint8_t j0[BLOCK_BYTES];
  uint8_t mask[BLOCK_BYTES];
  uint8_t tag[BLOCK_BYTES];

  vector_to_bytes(key, 32, key_bytes);
  vector_to_bytes(iv, IV_BYTES, iv_bytes);
  vector_to_bytes(line, LINE_BYTES, line_bytes);

  memset(j0, 0, sizeof(j0));
  memcpy(j0, iv_bytes, IV_BYTES);
  j0[BLOCK_BYTES - 1] = 1;
  if (encrypt_block(key_bytes, j0, mask) != 0 || gcm_tag(key_bytes, iv_bytes, line_bytes, tag) != 0) {
    return -1;
  }
  for (int b = 0; b < BLOCK_BYTES; b++) {
    tag[b] ^= mask[b];
  }
  bytes_to_vector(tag, BLOCK_BYTES, hash);
  return 0;
}

#ifdef __cplusplus
}
#endif
