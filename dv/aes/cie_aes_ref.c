// OpenSSL reference for the AES pipeline testbench

#define OPENSSL_SUPPRESS_DEPRECATED

#include <openssl/aes.h>
#include <openssl/evp.h>
#include <stdint.h>
#include <string.h>

#include "svdpi.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

// Byte 0 of a block or key is the top byte of the SystemVerilog vector.
static void vector_to_bytes(const svBitVecVal *vector, int count, uint8_t *bytes) {
  for (int i = 0; i < count; i++) {
    int bit = 8 * (count - 1 - i);
    bytes[i] = (uint8_t)(vector[bit / 32] >> (bit % 32));
  }
}

static void bytes_to_vector(const uint8_t *bytes, int count, svBitVecVal *vector) {
  memset(vector, 0, (size_t)count / 4 * sizeof(svBitVecVal));
  for (int i = 0; i < count; i++) {
    int bit = 8 * (count - 1 - i);
    vector[bit / 32] |= (svBitVecVal)bytes[i] << (bit % 32);
  }
}

static int run_ecb(int encrypt, const svBitVecVal *key, const svBitVecVal *input,
                   svBitVecVal *output) {
  uint8_t key_bytes[32];
  uint8_t in_bytes[16];
  uint8_t out_bytes[32];
  int length = 0;
  int ok;
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();

  if (context == NULL) {
    return -1;
  }
  vector_to_bytes(key, 32, key_bytes);
  vector_to_bytes(input, 16, in_bytes);
  ok = EVP_CipherInit_ex(context, EVP_aes_256_ecb(), NULL, key_bytes, NULL, encrypt) == 1;
  ok = ok && EVP_CIPHER_CTX_set_padding(context, 0) == 1;
  ok = ok && EVP_CipherUpdate(context, out_bytes, &length, in_bytes, 16) == 1;
  ok = ok && length == 16;
  EVP_CIPHER_CTX_free(context);
  if (!ok) {
    return -1;
  }
  bytes_to_vector(out_bytes, 16, output);
  return 0;
}

int cie_aes_ref_encrypt(const svBitVecVal *key, const svBitVecVal *plain, svBitVecVal *cipher) {
  return run_ecb(1, key, plain, cipher);
}

int cie_aes_ref_decrypt(const svBitVecVal *key, const svBitVecVal *cipher, svBitVecVal *plain) {
  return run_ecb(0, key, cipher, plain);
}

// Round keys 13 and 14 from the OpenSSL key schedule. Its word layout depends
// on the build, so it is read off the first eight words, which hold the key.
int cie_aes_ref_final_pair(const svBitVecVal *key, svBitVecVal *pair) {
  uint8_t key_bytes[32];
  uint8_t pair_bytes[32];
  AES_KEY schedule;
  int big_endian = 1;
  int little_endian = 1;

  vector_to_bytes(key, 32, key_bytes);
  if (AES_set_encrypt_key(key_bytes, 256, &schedule) != 0 || schedule.rounds != 14) {
    return -1;
  }
  for (int i = 0; i < 8; i++) {
    const uint8_t *word = &key_bytes[4 * i];
    uint32_t value = (uint32_t)schedule.rd_key[i];
    big_endian &= value == ((uint32_t)word[0] << 24 | (uint32_t)word[1] << 16 |
                            (uint32_t)word[2] << 8 | word[3]);
    little_endian &= value == ((uint32_t)word[3] << 24 | (uint32_t)word[2] << 16 |
                               (uint32_t)word[1] << 8 | word[0]);
  }
  if (!big_endian && !little_endian) {
    return -1;
  }
  for (int i = 0; i < 8; i++) {
    uint32_t value = (uint32_t)schedule.rd_key[52 + i];
    for (int j = 0; j < 4; j++) {
      int shift = big_endian ? 24 - 8 * j : 8 * j;
      pair_bytes[4 * i + j] = (uint8_t)(value >> shift);
    }
  }
  bytes_to_vector(pair_bytes, 32, pair);
  return 0;
}

#ifdef __cplusplus
}
#endif
