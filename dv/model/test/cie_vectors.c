/* Caen-IME model sample vectors */

#include <stdio.h>
#include <string.h>

#include "cie_crypto.h"
#include "cie_ctr.h"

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

static void be_bytes(uint64_t value, uint8_t *bytes, unsigned count)
{
  unsigned i;

  for (i = 0; i < count; i++) {
    bytes[i] = (uint8_t)(value >> (8 * (count - 1 - i)));
  }
}

/* a data line sealed from its working key, page, major, line index and minor */
static void line_vector(const char *name, const uint8_t working[32], uint64_t page, uint64_t major,
                        unsigned line, unsigned minor, const uint8_t plain[64])
{
  uint8_t session[32];
  uint8_t cipher[64];
  uint8_t tag[CIE_TAG_BYTES];
  uint8_t counter[16];

  cie_ctr_line_key(working, page, major, session);
  cie_ctr_line_seal(session, line, minor, plain, cipher, tag);
  be_bytes(page, counter, 6);
  be_bytes(major, counter + 6, 8);
  counter[14] = (uint8_t)line;
  counter[15] = (uint8_t)minor;
  printf("line %s", name);
  field("working", working, 32);
  field("page_major_line_minor", counter, 16);
  field("plain", plain, 64);
  field("cipher", cipher, 64);
  field("tag", tag, CIE_TAG_BYTES);
  printf("\n");
}

static void block_vector(const char *name, const uint8_t tree_key[32], uint64_t page,
                         const cie_ctr_block_t *block)
{
  uint8_t line[64];
  uint8_t tag[CIE_META_TAG_BYTES];
  uint8_t page_bytes[6];
  uint8_t major[8];

  cie_ctr_block_pack(block, line);
  cie_ctr_block_tag(tree_key, page, line, tag);
  be_bytes(page, page_bytes, 6);
  be_bytes(block->major, major, 8);
  printf("block %s", name);
  field("tree_key", tree_key, 32);
  field("page", page_bytes, 6);
  field("major", major, 8);
  field("minors", block->minor, 64);
  field("block", line, 64);
  field("tag", tag, CIE_META_TAG_BYTES);
  printf("\n");
}

static void node_vector(const char *name, const uint8_t tree_key[32], unsigned level,
                        uint64_t index, const cie_ctr_node_t *node)
{
  uint8_t line[64];
  uint8_t tag[CIE_META_TAG_BYTES];
  uint8_t position[6];
  uint8_t version[8];

  cie_ctr_node_pack(node, line);
  cie_ctr_node_tag(tree_key, level, index, line, tag);
  be_bytes(((uint64_t)level << 40) | index, position, 6);
  be_bytes(node->version, version, 8);
  printf("node %s", name);
  field("tree_key", tree_key, 32);
  field("level_index", position, 6);
  field("version", version, 8);
  field("children", node->child[0], 56);
  field("node", line, 64);
  field("tag", tag, CIE_META_TAG_BYTES);
  printf("\n");
}

/* node addresses of every level of one build */
static void geometry_vector(const char *name, unsigned pages_log2, unsigned levels)
{
  cie_ctr_layout_t layout;
  uint8_t sizes[2];
  uint8_t addresses[8 * 16];
  unsigned level;

  layout.pages_log2 = pages_log2;
  layout.levels = levels;
  layout.tree_base = 0;
  sizes[0] = (uint8_t)pages_log2;
  sizes[1] = (uint8_t)levels;
  for (level = 1; level <= levels; level++) {
    uint64_t last = cie_ctr_level_nodes(&layout, level) - 1;

    be_bytes(cie_ctr_node_addr(&layout, level, 0), addresses + 16 * (level - 1), 8);
    be_bytes(cie_ctr_node_addr(&layout, level, last), addresses + 16 * (level - 1) + 8, 8);
  }
  printf("geometry %s", name);
  field("pages_levels", sizes, 2);
  field("first_last", addresses, 16 * levels);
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

  /* counter-mode items end to end from their working keys */
  {
    cie_ctr_block_t block;
    cie_ctr_node_t node;
    unsigned n;

    line_vector("line_first_write", working_ctr, 0x1000040, 0, 1, 1, zero_line);
    line_vector("line_after_overflow", working_ctr, 0xfffffff, 3, 63, 0, counting_line);
    memset(&block, 0, sizeof block);
    block_vector("block_pristine", second_key, 0, &block);
    block.major = 0x0102030405060708ull;
    for (n = 0; n < 64; n++) {
      block.minor[n] = (uint8_t)((n * 5 + 3) & 0x7f);
    }
    block.minor[63] = 127;
    block_vector("block_full", second_key, 0xabcdef, &block);
    memset(&node, 0, sizeof node);
    node.version = 1;
    fill_counting(node.child[3], 7, 0x70);
    node_vector("node_l1_first", second_key, 1, 0x1ffff, &node);
    node.version = 0x1ff;
    for (n = 0; n < 8; n++) {
      fill_counting(node.child[n], 7, 0x10 * n + 1);
    }
    node_vector("node_top_version_511", second_key, 7, 7, &node);
    geometry_vector("large_build", 24, 7);
    geometry_vector("small_build", 18, 5);
  }
  return 0;
}
