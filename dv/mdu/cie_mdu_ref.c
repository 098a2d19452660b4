// OpenSSL reference for the masked derivation unit testbench

#include <openssl/evp.h>
#include <stdint.h>
#include <string.h>

#include "svdpi.h"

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

int cie_mdu_ref_encrypt(const svBitVecVal *key, const svBitVecVal *plain, svBitVecVal *cipher) {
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
  vector_to_bytes(plain, 16, in_bytes);
  ok = EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), NULL, key_bytes, NULL) == 1;
  ok = ok && EVP_CIPHER_CTX_set_padding(context, 0) == 1;
  ok = ok && EVP_EncryptUpdate(context, out_bytes, &length, in_bytes, 16) == 1;
  ok = ok && length == 16;
  EVP_CIPHER_CTX_free(context);
  if (!ok) {
    return -1;
  }
  bytes_to_vector(out_bytes, 16, cipher);
  return 0;
}

#ifdef __cplusplus
}
#endif
