/* Caen-IME model sample vectors */

#include <stdio.h>
#include <string.h>

#include "cie_crypto.h"

static void field(const char *name, const uint8_t *bytes, size_t count)
{
  size_t i;

  printf(" %s=", name);
  for (i = 0; i < count; i++) {
    printf("%02x", bytes[i]);
  }
}

static void fill_counting(uint8_t *bytes, size_t count, unsigned start)
{
  size_t i;

  for (i = 0; i < count; i++) {
    bytes[i] = (uint8_t)(start + i);
  }
}

static void xts_vector(const char *name, const uint8_t key1[32], const uint8_t key2[32],
                       uint64_t line, const uint8_t plain[64])
{
  uint8_t cipher[64];
  uint8_t line_bytes[8];
  int i;

  cie_xts_line(1, key1, key2, line, plain, cipher);
  for (i = 0; i < 8; i++) {
    line_bytes[i] = (uint8_t)(line >> (56 - 8 * i));
  }
  printf("xts %s", name);
  field("key1", key1, 32);
  field("key2", key2, 32);
  field("line", line_bytes, 8);
  field("plain", plain, 64);
  field("cipher", cipher, 64);
  printf("\n");
}

static void ctr_vector(const char *name, const uint8_t key[32], unsigned line_index, unsigned minor,
                       const uint8_t plain[64])
{
  uint8_t iv[CIE_IV_BYTES];
  uint8_t keystream[64];
  uint8_t cipher[64];
  uint8_t tag[CIE_TAG_BYTES];
  int i;

  cie_iv_data_line(line_index, minor, iv);
  cie_ctr_keystream(key, iv, keystream);
  for (i = 0; i < 64; i++) {
    cipher[i] = plain[i] ^ keystream[i];
  }
  cie_data_tag(key, iv, cipher, tag);
  printf("ctr %s", name);
  field("key", key, 32);
  field("iv", iv, CIE_IV_BYTES);
  field("plain", plain, 64);
  field("cipher", cipher, 64);
  field("tag", tag, CIE_TAG_BYTES);
  printf("\n");
}

static void meta_vector(const char *name, const uint8_t key[32], const uint8_t iv[CIE_IV_BYTES],
                        const uint8_t block[64])
{
  uint8_t tag[CIE_META_TAG_BYTES];

  cie_meta_tag(key, iv, block, tag);
  printf("meta %s", name);
  field("key", key, 32);
  field("iv", iv, CIE_IV_BYTES);
  field("block", block, 64);
  field("tag", tag, CIE_META_TAG_BYTES);
  printf("\n");
}

static void kdf_vector(const char *name, const uint8_t working[32], unsigned domain,
                       uint64_t object, uint64_t epoch, unsigned blocks, uint8_t *out)
{
  uint8_t header[15];
  int i;

  cie_kdf(working, domain, object, epoch, blocks, out);
  header[0] = (uint8_t)domain;
  for (i = 0; i < 6; i++) {
    header[1 + i] = (uint8_t)(object >> (40 - 8 * i));
  }
  for (i = 0; i < 8; i++) {
    header[7 + i] = (uint8_t)(epoch >> (56 - 8 * i));
  }
  printf("kdf %s", name);
  field("working", working, 32);
  field("domain_object_epoch", header, sizeof header);
  field("out", out, CIE_BLOCK_BYTES * blocks);
  printf("\n");
}

int main(void)
{
  uint8_t counting_key[32];
  uint8_t second_key[32];
  uint8_t master[32];
  uint8_t epoch[CIE_EPOCH_BYTES];
  uint8_t working_xts[32];
  uint8_t working_ctr[32];
  uint8_t pair[64];
  uint8_t session[32];
  uint8_t counting_line[64];
  uint8_t pattern_line[64];
  uint8_t zero_line[64];
  uint8_t iv[CIE_IV_BYTES];

  fill_counting(counting_key, 32, 0x00);
  fill_counting(second_key, 32, 0x20);
  fill_counting(master, 32, 0x80);
  fill_counting(epoch, CIE_EPOCH_BYTES, 0x01);
  fill_counting(counting_line, 64, 0x00);
  memset(pattern_line, 0xa5, sizeof pattern_line);
  memset(zero_line, 0, sizeof zero_line);

  /* XTS lines */
  xts_vector("xts_line_zero", counting_key, second_key, 0, counting_line);
  xts_vector("xts_top_line", counting_key, second_key, 0x3ffffffffull, pattern_line);

  /* key activation and the XTS pair of one key ID */
  cie_activate_xts(master, working_xts);
  printf("activate xts_working_key");
  field("master", master, 32);
  field("working", working_xts, 32);
  printf("\n");
  cie_activate_ctr(master, epoch, working_ctr);
  printf("activate ctr_working_key");
  field("master", master, 32);
  field("epoch", epoch, CIE_EPOCH_BYTES);
  field("working", working_ctr, 32);
  printf("\n");
  kdf_vector("xts_key_pair", working_xts, 0x11, 0, 0, 4, pair);
  xts_vector("xts_derived_keys", pair, pair + 32, 0x1234, counting_line);

  /* counter-mode lines */
  ctr_vector("ctr_first_write", counting_key, 0, 1, zero_line);
  ctr_vector("ctr_minor_127", counting_key, 63, 127, counting_line);
  kdf_vector("ctr_session_key", working_ctr, 0x10, 0x12345, 3, 2, session);
  ctr_vector("ctr_derived_key", session, 5, 9, pattern_line);

  /* counter block and tree node tags */
  kdf_vector("counter_block_key", working_ctr, 0x20, 7, 0, 2, session);
  cie_iv_counter_block(300, iv);
  meta_vector("counter_block_tag", session, iv, counting_line);
  kdf_vector("tree_node_key", working_ctr, 0x21, (2ull << 40) | 5, 0x1ff >> 7, 2, session);
  cie_iv_tree_node(0x1ff, iv);
  meta_vector("tree_node_tag", session, iv, pattern_line);
  return 0;
}
