/* Caen-IME model cryptography */

#ifndef CIE_CRYPTO_H
#define CIE_CRYPTO_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CIE_KEY_BYTES 32
#define CIE_BLOCK_BYTES 16
#define CIE_LINE_BYTES 64
#define CIE_IV_BYTES 12
#define CIE_TAG_BYTES 8
#define CIE_META_TAG_BYTES 7
#define CIE_EPOCH_BYTES 12

int cie_aes256_encrypt_block(const uint8_t key[CIE_KEY_BYTES], const uint8_t in[CIE_BLOCK_BYTES],
                             uint8_t out[CIE_BLOCK_BYTES]);
int cie_aes256_decrypt_block(const uint8_t key[CIE_KEY_BYTES], const uint8_t in[CIE_BLOCK_BYTES],
                             uint8_t out[CIE_BLOCK_BYTES]);

int cie_xts(int encrypt, const uint8_t key1[CIE_KEY_BYTES], const uint8_t key2[CIE_KEY_BYTES],
            const uint8_t tweak[CIE_BLOCK_BYTES], const uint8_t *in, size_t length, uint8_t *out);
void cie_xts_line_tweak(uint64_t line_addr, uint8_t tweak[CIE_BLOCK_BYTES]);
int cie_xts_line(int encrypt, const uint8_t key1[CIE_KEY_BYTES], const uint8_t key2[CIE_KEY_BYTES],
                 uint64_t line_addr, const uint8_t in[CIE_LINE_BYTES], uint8_t out[CIE_LINE_BYTES]);

void cie_iv_data_line(unsigned line_index, unsigned minor, uint8_t iv[CIE_IV_BYTES]);
void cie_iv_counter_block(unsigned minor_sum, uint8_t iv[CIE_IV_BYTES]);
void cie_iv_tree_node(uint64_t version, uint8_t iv[CIE_IV_BYTES]);
int cie_ctr_keystream(const uint8_t key[CIE_KEY_BYTES], const uint8_t iv[CIE_IV_BYTES],
                      uint8_t keystream[CIE_LINE_BYTES]);
int cie_gcm_tag(const uint8_t key[CIE_KEY_BYTES], const uint8_t iv[CIE_IV_BYTES],
                const uint8_t aad[CIE_LINE_BYTES], uint8_t *tag, unsigned tag_bytes);
int cie_data_tag(const uint8_t key[CIE_KEY_BYTES], const uint8_t iv[CIE_IV_BYTES],
                 const uint8_t ciphertext[CIE_LINE_BYTES], uint8_t tag[CIE_TAG_BYTES]);
int cie_meta_tag(const uint8_t key[CIE_KEY_BYTES], const uint8_t iv[CIE_IV_BYTES],
                 const uint8_t block[CIE_LINE_BYTES], uint8_t tag[CIE_META_TAG_BYTES]);

int cie_kdf(const uint8_t working_key[CIE_KEY_BYTES], unsigned domain, uint64_t object,
            uint64_t epoch, unsigned blocks, uint8_t *out);
int cie_activate_xts(const uint8_t master_key[CIE_KEY_BYTES], uint8_t working_key[CIE_KEY_BYTES]);
int cie_activate_ctr(const uint8_t master_key[CIE_KEY_BYTES], const uint8_t epoch[CIE_EPOCH_BYTES],
                     uint8_t working_key[CIE_KEY_BYTES]);
int cie_xts_key_pair(const uint8_t working_key[CIE_KEY_BYTES], uint8_t key1[CIE_KEY_BYTES],
                     uint8_t key2[CIE_KEY_BYTES]);

int cie_nonce_set_add(const uint8_t key[CIE_KEY_BYTES], const uint8_t nonce[CIE_BLOCK_BYTES]);
size_t cie_nonce_set_size(void);

#ifdef __cplusplus
}
#endif

#endif
