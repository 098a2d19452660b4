// Page-key cache references for the page-key cache testbench

#include <stdint.h>
#include <string.h>

#include "cie_crypto.h"
#include "cie_ctr.h"
#include "svdpi.h"

// Verilator compiles this file as C++.
#ifdef __cplusplus
extern "C" {
#endif

#define POWER_BLOCKS 5

// Keys and blocks put byte 0 in the top byte of the vector, lines and tags in
// the bottom byte, as memory does.
static void top_to_bytes(const svBitVecVal *vector, int count, uint8_t *bytes) {
  for (int i = 0; i < count; i++) {
    int bit = 8 * (count - 1 - i);
    bytes[i] = (uint8_t)(vector[bit / 32] >> (bit % 32));
  }
}

static void bytes_to_top(const uint8_t *bytes, int count, svBitVecVal *vector) {
  memset(vector, 0, (size_t)(count + 3) / 4 * sizeof(svBitVecVal));
  for (int i = 0; i < count; i++) {
    int bit = 8 * (count - 1 - i);
    vector[bit / 32] |= (svBitVecVal)bytes[i] << (bit % 32);
  }
}

static void bottom_to_bytes(const svBitVecVal *vector, int count, uint8_t *bytes) {
  for (int i = 0; i < count; i++) {
    bytes[i] = (uint8_t)(vector[i / 4] >> (8 * (i % 4)));
  }
}

// NIST SP 800-38D Algorithm 1, bit by bit
static void multiply(const uint8_t *x, const uint8_t *y, uint8_t *z) {
  uint8_t v[CIE_BLOCK_BYTES];
  uint8_t product[CIE_BLOCK_BYTES];

  memset(product, 0, sizeof(product));
  memcpy(v, y, sizeof(v));
  for (int i = 0; i < 128; i++) {
    int carry;

    if ((x[i / 8] >> (7 - i % 8)) & 1) {
      for (int b = 0; b < CIE_BLOCK_BYTES; b++) {
        product[b] ^= v[b];
      }
    }
    carry = v[CIE_BLOCK_BYTES - 1] & 1;
    for (int b = CIE_BLOCK_BYTES - 1; b > 0; b--) {
      v[b] = (uint8_t)((v[b] >> 1) | (v[b - 1] << 7));
    }
    v[0] >>= 1;
    if (carry) {
      v[0] ^= 0xE1;
    }
  }
  memcpy(z, product, sizeof(product));
}

// one AES-256 block, as the masked unit computes each derivation block
int cie_pkc_ref_encrypt(const svBitVecVal *key, const svBitVecVal *in, svBitVecVal *out) {
  uint8_t key_bytes[CIE_KEY_BYTES];
  uint8_t in_bytes[CIE_BLOCK_BYTES];
  uint8_t out_bytes[CIE_BLOCK_BYTES];
  int status;

  top_to_bytes(key, CIE_KEY_BYTES, key_bytes);
  top_to_bytes(in, CIE_BLOCK_BYTES, in_bytes);
  status = cie_aes256_encrypt_block(key_bytes, in_bytes, out_bytes);
  bytes_to_top(out_bytes, CIE_BLOCK_BYTES, out);
  return status;
}

// KDF of the specification, up to four blocks
int cie_pkc_ref_kdf(const svBitVecVal *working_key, int domain, uint64_t object, uint64_t epoch,
                    int blocks, svBitVecVal *out) {
  uint8_t key_bytes[CIE_KEY_BYTES];
  uint8_t out_bytes[4 * CIE_BLOCK_BYTES];
  int status;

  memset(out_bytes, 0, sizeof(out_bytes));
  top_to_bytes(working_key, CIE_KEY_BYTES, key_bytes);
  status = cie_kdf(key_bytes, (unsigned)domain, object, epoch, (unsigned)blocks, out_bytes);
  bytes_to_top(out_bytes, sizeof(out_bytes), out);
  return status;
}

// H^2, H^3, H^4, H^5 and L*H of a session key, in counter-mode data-bank order
int cie_pkc_ref_powers(const svBitVecVal *key, svBitVecVal *out) {
  uint8_t key_bytes[CIE_KEY_BYTES];
  uint8_t zero[CIE_BLOCK_BYTES];
  uint8_t h[CIE_BLOCK_BYTES];
  uint8_t length[CIE_BLOCK_BYTES];
  uint8_t words[POWER_BLOCKS * CIE_BLOCK_BYTES];
  uint8_t power[CIE_BLOCK_BYTES];
  int status;

  memset(zero, 0, sizeof(zero));
  memset(length, 0, sizeof(length));
  length[6] = (CIE_LINE_BYTES * 8) >> 8;
  length[7] = (uint8_t)(CIE_LINE_BYTES * 8);
  top_to_bytes(key, CIE_KEY_BYTES, key_bytes);
  status = cie_aes256_encrypt_block(key_bytes, zero, h);

  memcpy(power, h, sizeof(power));
  for (int exponent = 2; exponent <= 5; exponent++) {
    multiply(power, h, power);
    memcpy(&words[CIE_BLOCK_BYTES * (exponent - 2)], power, CIE_BLOCK_BYTES);
  }
  multiply(length, h, &words[CIE_BLOCK_BYTES * 4]);
  bytes_to_top(words, sizeof(words), out);
  return status;
}

static uint64_t tag_word(const uint8_t tag[CIE_META_TAG_BYTES]) {
  uint64_t word = 0;

  for (int b = 0; b < CIE_META_TAG_BYTES; b++) {
    word |= (uint64_t)tag[b] << (8 * b);
  }
  return word;
}

// counter block tag under W_C of the tree key, tag byte 0 in bits 7:0
int cie_pkc_ref_block_tag(const svBitVecVal *tree_key, uint64_t page, const svBitVecVal *line,
                          uint64_t *tag) {
  uint8_t key_bytes[CIE_KEY_BYTES];
  uint8_t line_bytes[CIE_LINE_BYTES];
  uint8_t tag_bytes[CIE_META_TAG_BYTES];
  int status;

  top_to_bytes(tree_key, CIE_KEY_BYTES, key_bytes);
  bottom_to_bytes(line, CIE_LINE_BYTES, line_bytes);
  status = cie_ctr_block_tag(key_bytes, page, line_bytes, tag_bytes);
  *tag = tag_word(tag_bytes);
  return status;
}

// tree node tag under W_C of the tree key
int cie_pkc_ref_node_tag(const svBitVecVal *tree_key, int level, uint64_t index,
                         const svBitVecVal *line, uint64_t *tag) {
  uint8_t key_bytes[CIE_KEY_BYTES];
  uint8_t line_bytes[CIE_LINE_BYTES];
  uint8_t tag_bytes[CIE_META_TAG_BYTES];
  int status;

  top_to_bytes(tree_key, CIE_KEY_BYTES, key_bytes);
  bottom_to_bytes(line, CIE_LINE_BYTES, line_bytes);
  status = cie_ctr_node_tag(key_bytes, (unsigned)level, index, line_bytes, tag_bytes);
  *tag = tag_word(tag_bytes);
  return status;
}

#ifdef __cplusplus
}
#endif
