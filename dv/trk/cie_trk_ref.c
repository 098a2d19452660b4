// Counter-mode line references for the tracker testbench

#include <openssl/evp.h>
#include <stdint.h>
#include <string.h>

#include "svdpi.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

#define BLOCK_BYTES 16
#define KEY_BYTES 32
#define LINE_BYTES 64
#define IV_BYTES 12
#define TAG_BYTES 8
#define TOP_POWER 5

// Byte 0 of a block, key, line or tag is the top byte of the SystemVerilog vector.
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

// Multiply two blocks, NIST SP 800-38D Algorithm 1.
static void multiply(const uint8_t *x, const uint8_t *y, uint8_t *z) {
  uint8_t v[BLOCK_BYTES];
  memcpy(v, y, BLOCK_BYTES);
  memset(z, 0, BLOCK_BYTES);
  for (int i = 0; i < 128; i++) {
    if (x[i / 8] & (0x80 >> (i % 8))) {
      for (int j = 0; j < BLOCK_BYTES; j++) {
        z[j] ^= v[j];
      }
    }
    int low = v[BLOCK_BYTES - 1] & 1;
    for (int j = BLOCK_BYTES - 1; j > 0; j--) {
      v[j] = (uint8_t)((v[j] >> 1) | (v[j - 1] << 7));
    }
    v[0] >>= 1;
    if (low) {
      v[0] ^= 0xe1;
    }
  }
}

static int encrypt_block(const uint8_t *key, const uint8_t *plain, uint8_t *cipher) {
  int length = 0;
  int ok;
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  if (context == NULL) {
    return 0;
  }
  ok = EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), NULL, key, NULL) == 1;
  ok = ok && EVP_CIPHER_CTX_set_padding(context, 0) == 1;
  ok = ok && EVP_EncryptUpdate(context, cipher, &length, plain, BLOCK_BYTES) == 1;
  EVP_CIPHER_CTX_free(context);
  return ok && length == BLOCK_BYTES;
}

// Run AES-256-GCM over a plaintext and additional data, giving the
// ciphertext and the full tag.
static int gcm(const uint8_t *key, const uint8_t *iv, const uint8_t *aad, int aad_length,
               const uint8_t *plain, int plain_length, uint8_t *cipher, uint8_t *tag) {
  int length = 0;
  uint8_t unused[BLOCK_BYTES];
  int ok;
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  if (context == NULL) {
    return 0;
  }
  ok = EVP_EncryptInit_ex(context, EVP_aes_256_gcm(), NULL, NULL, NULL) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, IV_BYTES, NULL) == 1;
  ok = ok && EVP_EncryptInit_ex(context, NULL, NULL, key, iv) == 1;
  if (aad_length > 0) {
    ok = ok && EVP_EncryptUpdate(context, NULL, &length, aad, aad_length) == 1;
  }
  if (plain_length > 0) {
    ok = ok && EVP_EncryptUpdate(context, cipher, &length, plain, plain_length) == 1;
    ok = ok && length == plain_length;
  }
  ok = ok && EVP_EncryptFinal_ex(context, unused, &length) == 1 && length == 0;
  ok = ok && EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, BLOCK_BYTES, tag) == 1;
  EVP_CIPHER_CTX_free(context);
  return ok;
}

// Encrypt a line under its session key, line index and minor, and tag the
// ciphertext as additional data of an empty message.
int cie_trk_ref_line(const svBitVecVal *key, int line, int minor, const svBitVecVal *plain,
                     svBitVecVal *cipher, svBitVecVal *tag) {
  uint8_t key_bytes[KEY_BYTES];
  uint8_t iv[IV_BYTES];
  uint8_t plain_bytes[LINE_BYTES];
  uint8_t cipher_bytes[LINE_BYTES];
  uint8_t line_tag[BLOCK_BYTES];
  uint8_t unused[BLOCK_BYTES];

  vector_to_bytes(key, KEY_BYTES, key_bytes);
  vector_to_bytes(plain, LINE_BYTES, plain_bytes);
  memset(iv, 0, IV_BYTES);
  iv[0] = 0x01;
  iv[1] = (uint8_t)line;
  iv[2] = (uint8_t)minor;
  if (!gcm(key_bytes, iv, NULL, 0, plain_bytes, LINE_BYTES, cipher_bytes, unused)) {
    return 0;
  }
  if (!gcm(key_bytes, iv, cipher_bytes, LINE_BYTES, NULL, 0, NULL, line_tag)) {
    return 0;
  }
  bytes_to_vector(cipher_bytes, LINE_BYTES, cipher);
  bytes_to_vector(line_tag, TAG_BYTES, tag);
  return 1;
}

// Give H^5, H^4, H^3, H^2 and L*H for a 64-byte AAD, in that order from the top.
int cie_trk_ref_powers(const svBitVecVal *key, svBitVecVal *powers) {
  uint8_t key_bytes[KEY_BYTES];
  uint8_t zero[BLOCK_BYTES];
  uint8_t power[TOP_POWER + 1][BLOCK_BYTES];
  uint8_t length[BLOCK_BYTES];
  uint8_t out[5 * BLOCK_BYTES];

  vector_to_bytes(key, KEY_BYTES, key_bytes);
  memset(zero, 0, BLOCK_BYTES);
  if (!encrypt_block(key_bytes, zero, power[1])) {
    return 0;
  }
  for (int k = 2; k <= TOP_POWER; k++) {
    multiply(power[k - 1], power[1], power[k]);
  }
  memset(length, 0, BLOCK_BYTES);
  length[6] = 0x02;
  for (int j = 0; j < 4; j++) {
    memcpy(&out[j * BLOCK_BYTES], power[TOP_POWER - j], BLOCK_BYTES);
  }
  multiply(length, power[1], &out[4 * BLOCK_BYTES]);
  bytes_to_vector(out, 5 * BLOCK_BYTES, powers);
  return 1;
}

#ifdef __cplusplus
}
#endif
