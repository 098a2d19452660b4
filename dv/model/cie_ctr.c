/* Caen-IME counter-mode metadata */

#include "cie_ctr.h"

#include <string.h>

#define LINE_SHIFT 6
#define PAGE_SHIFT 12
#define MINOR_BITS 7

/* Geometry */

uint64_t cie_ctr_level_nodes(const cie_ctr_layout_t *layout, unsigned level)
{
  return 1ull << (layout->pages_log2 - 3 * level);
}

uint64_t cie_ctr_block_addr(const cie_ctr_layout_t *layout, uint64_t page)
{
  return layout->ctr_base + ((uint64_t)CIE_LINE_BYTES * page);
}

uint64_t cie_ctr_tag_addr(const cie_ctr_layout_t *layout, uint64_t page, unsigned line)
{
  return layout->tag_base + (uint64_t)CIE_TAG_BYTES * (CIE_LINES_PER_PAGE * page + line);
}

uint64_t cie_ctr_node_addr(const cie_ctr_layout_t *layout, unsigned level, uint64_t index)
{
  uint64_t offset = index;
  unsigned below;

  for (below = 1; below < level; below++) {
    offset += cie_ctr_level_nodes(layout, below);
  }
  return layout->tree_base + (uint64_t)CIE_LINE_BYTES * offset;
}

int cie_ctr_in_window(const cie_ctr_layout_t *layout, uint64_t addr)
{
  return (addr >> (layout->pages_log2 + PAGE_SHIFT)) ==
         (layout->prot_base >> (layout->pages_log2 + PAGE_SHIFT));
}

uint64_t cie_ctr_page_index(const cie_ctr_layout_t *layout, uint64_t addr)
{
  return ((addr - layout->prot_base) >> PAGE_SHIFT) & ((1ull << layout->pages_log2) - 1);
}

static int area_offset(uint64_t base, unsigned size_log2, uint64_t addr, uint64_t *lines)
{
  if ((addr >> size_log2) != (base >> size_log2)) {
    return 0;
  }
  *lines = (addr - base) >> LINE_SHIFT;
  return 1;
}

/* Name the metadata line at an address: a counter block of page index, a node of level and
 * index, or a tag line whose index is the first line it covers divided by eight. */
int cie_ctr_locate(const cie_ctr_layout_t *layout, uint64_t addr, unsigned *level,
                   uint64_t *index)
{
  uint64_t offset;
  unsigned node_level;

  *level = 0;
  if (area_offset(layout->ctr_base, layout->pages_log2 + 6, addr, &offset)) {
    *index = offset;
    return CIE_META_BLOCK;
  }
  if (area_offset(layout->tag_base, layout->pages_log2 + 9, addr, &offset)) {
    *index = offset;
    return CIE_META_TAG;
  }
  if (area_offset(layout->tree_base, layout->pages_log2 + 4, addr, &offset)) {
    for (node_level = 1; node_level <= layout->levels; node_level++) {
      uint64_t nodes = cie_ctr_level_nodes(layout, node_level);

      if (offset < nodes) {
        *level = node_level;
        *index = offset;
        return CIE_META_NODE;
      }
      offset -= nodes;
    }
  }
  return CIE_META_NONE;
}

/* Formats */

static void put_le64(uint8_t *bytes, uint64_t value)
{
  unsigned i;

  for (i = 0; i < 8; i++) {
    bytes[i] = (uint8_t)(value >> (8 * i));
  }
}

static uint64_t get_le64(const uint8_t *bytes)
{
  uint64_t value = 0;
  unsigned i;

  for (i = 0; i < 8; i++) {
    value |= (uint64_t)bytes[i] << (8 * i);
  }
  return value;
}

void cie_ctr_block_pack(const cie_ctr_block_t *block, uint8_t line[CIE_LINE_BYTES])
{
  unsigned n;
  unsigned bit;

  memset(line, 0, CIE_LINE_BYTES);
  put_le64(line, block->major);
  for (n = 0; n < CIE_LINES_PER_PAGE; n++) {
    for (bit = 0; bit < MINOR_BITS; bit++) {
      unsigned position = 64 + MINOR_BITS * n + bit;

      if ((block->minor[n] >> bit) & 1) {
        line[position / 8] |= (uint8_t)(1u << (position % 8));
      }
    }
  }
}

void cie_ctr_block_unpack(const uint8_t line[CIE_LINE_BYTES], cie_ctr_block_t *block)
{
  unsigned n;
  unsigned bit;

  block->major = get_le64(line);
  for (n = 0; n < CIE_LINES_PER_PAGE; n++) {
    block->minor[n] = 0;
    for (bit = 0; bit < MINOR_BITS; bit++) {
      unsigned position = 64 + MINOR_BITS * n + bit;

      block->minor[n] |= (uint8_t)(((line[position / 8] >> (position % 8)) & 1) << bit);
    }
  }
}

void cie_ctr_node_pack(const cie_ctr_node_t *node, uint8_t line[CIE_LINE_BYTES])
{
  unsigned slot;

  put_le64(line, node->version);
  for (slot = 0; slot < CIE_TREE_ARITY; slot++) {
    memcpy(line + 8 + CIE_META_TAG_BYTES * slot, node->child[slot], CIE_META_TAG_BYTES);
  }
}

void cie_ctr_node_unpack(const uint8_t line[CIE_LINE_BYTES], cie_ctr_node_t *node)
{
  unsigned slot;

  node->version = get_le64(line);
  for (slot = 0; slot < CIE_TREE_ARITY; slot++) {
    memcpy(node->child[slot], line + 8 + CIE_META_TAG_BYTES * slot, CIE_META_TAG_BYTES);
  }
}

unsigned cie_ctr_minor_sum(const cie_ctr_block_t *block)
{
  unsigned sum = 0;
  unsigned n;

  for (n = 0; n < CIE_LINES_PER_PAGE; n++) {
    sum += block->minor[n];
  }
  return sum;
}

int cie_ctr_tag_pristine(const uint8_t tag[CIE_META_TAG_BYTES])
{
  static const uint8_t zero[CIE_META_TAG_BYTES] = {0};

  return memcmp(tag, zero, CIE_META_TAG_BYTES) == 0;
}

/* Keys, nonces and tags */

int cie_ctr_line_key(const uint8_t data_key[CIE_KEY_BYTES], uint64_t phys_page, uint64_t major,
                     uint8_t key[CIE_KEY_BYTES])
{
  return cie_kdf(data_key, CIE_DOMAIN_LINE, phys_page, major, 2, key);
}

int cie_ctr_line_seal(const uint8_t key[CIE_KEY_BYTES], unsigned line, unsigned minor,
                      const uint8_t plain[CIE_LINE_BYTES], uint8_t cipher[CIE_LINE_BYTES],
                      uint8_t tag[CIE_TAG_BYTES])
{
  uint8_t iv[CIE_IV_BYTES];
  uint8_t keystream[CIE_LINE_BYTES];
  unsigned byte;

  cie_iv_data_line(line, minor, iv);
  if (cie_ctr_keystream(key, iv, keystream) != 0) {
    return -1;
  }
  for (byte = 0; byte < CIE_LINE_BYTES; byte++) {
    cipher[byte] = plain[byte] ^ keystream[byte];
  }
  return cie_data_tag(key, iv, cipher, tag);
}

/* Gives 1 when the stored tag does not match, and decrypts in either case. */
int cie_ctr_line_open(const uint8_t key[CIE_KEY_BYTES], unsigned line, unsigned minor,
                      const uint8_t cipher[CIE_LINE_BYTES], const uint8_t tag[CIE_TAG_BYTES],
                      uint8_t plain[CIE_LINE_BYTES])
{
  uint8_t iv[CIE_IV_BYTES];
  uint8_t keystream[CIE_LINE_BYTES];
  uint8_t computed[CIE_TAG_BYTES];
  unsigned byte;

  cie_iv_data_line(line, minor, iv);
  if (cie_ctr_keystream(key, iv, keystream) != 0 ||
      cie_data_tag(key, iv, cipher, computed) != 0) {
    return -1;
  }
  for (byte = 0; byte < CIE_LINE_BYTES; byte++) {
    plain[byte] = cipher[byte] ^ keystream[byte];
  }
  return memcmp(computed, tag, CIE_TAG_BYTES) != 0;
}

int cie_ctr_block_tag(const uint8_t tree_key[CIE_KEY_BYTES], uint64_t page,
                      const uint8_t line[CIE_LINE_BYTES], uint8_t tag[CIE_META_TAG_BYTES])
{
  cie_ctr_block_t block;
  uint8_t key[CIE_KEY_BYTES];
  uint8_t iv[CIE_IV_BYTES];

  cie_ctr_block_unpack(line, &block);
  if (cie_kdf(tree_key, CIE_DOMAIN_BLOCK, page, block.major, 2, key) != 0) {
    return -1;
  }
  cie_iv_counter_block(cie_ctr_minor_sum(&block), iv);
  return cie_meta_tag(key, iv, line, tag);
}

int cie_ctr_node_tag(const uint8_t tree_key[CIE_KEY_BYTES], unsigned level, uint64_t index,
                     const uint8_t line[CIE_LINE_BYTES], uint8_t tag[CIE_META_TAG_BYTES])
{
  uint64_t version = get_le64(line);
  uint8_t key[CIE_KEY_BYTES];
  uint8_t iv[CIE_IV_BYTES];

  if (cie_kdf(tree_key, CIE_DOMAIN_NODE, ((uint64_t)level << 40) | index, version >> 7, 2, key) !=
      0) {
    return -1;
  }
  cie_iv_tree_node(version, iv);
  return cie_meta_tag(key, iv, line, tag);
}

/* The nonce set keys on 16 bytes, so the 12-byte IV is padded with zeros. */
void cie_ctr_nonce(const uint8_t iv[CIE_IV_BYTES], uint8_t nonce[CIE_BLOCK_BYTES])
{
  memset(nonce, 0, CIE_BLOCK_BYTES);
  memcpy(nonce, iv, CIE_IV_BYTES);
}

/* DRAM images */

typedef struct {
  const cie_ctr_layout_t *layout;
  const uint8_t *tree_key;
  cie_ctr_read_t read;
  void *context;
  cie_ctr_verify_t *result;
} walk_t;

static int walk_fail(walk_t *walk, unsigned level, uint64_t index, uint64_t addr, int status)
{
  walk->result->level = level;
  walk->result->index = index;
  walk->result->addr = addr;
  return status;
}

/* Check one item against the tag its parent holds, then every child that is not pristine. A
 * pristine child is never read, because DRAM holds no defined content for it. */
static int walk_item(walk_t *walk, unsigned level, uint64_t index,
                     const uint8_t expected[CIE_META_TAG_BYTES])
{
  uint8_t line[CIE_LINE_BYTES];
  uint8_t tag[CIE_META_TAG_BYTES];
  cie_ctr_node_t node;
  uint64_t addr;
  unsigned slot;
  int status;

  addr = level == 0 ? cie_ctr_block_addr(walk->layout, index)
                    : cie_ctr_node_addr(walk->layout, level, index);
  if (walk->read(walk->context, addr, line) != 0) {
    return walk_fail(walk, level, index, addr, -1);
  }
  status = level == 0 ? cie_ctr_block_tag(walk->tree_key, index, line, tag)
                      : cie_ctr_node_tag(walk->tree_key, level, index, line, tag);
  if (status != 0) {
    return walk_fail(walk, level, index, addr, -1);
  }
  if (memcmp(tag, expected, CIE_META_TAG_BYTES) != 0) {
    return walk_fail(walk, level, index, addr, 1);
  }
  if (level == 0) {
    walk->result->blocks++;
    return 0;
  }
  walk->result->nodes++;

  cie_ctr_node_unpack(line, &node);
  for (slot = 0; slot < CIE_TREE_ARITY; slot++) {
    if (cie_ctr_tag_pristine(node.child[slot])) {
      continue;
    }
    status = walk_item(walk, level - 1, CIE_TREE_ARITY * index + slot, node.child[slot]);
    if (status != 0) {
      return status;
    }
  }
  return 0;
}

/* Gives 0 when every non-pristine counter block and node under the root verifies, 1 at the
 * first that does not (named in result), and -1 when a read or a derivation fails. */
int cie_ctr_image_verify(const cie_ctr_layout_t *layout, const uint8_t tree_key[CIE_KEY_BYTES],
                         const cie_ctr_root_t *root, cie_ctr_read_t read, void *context,
                         cie_ctr_verify_t *result)
{
  walk_t walk;
  unsigned slot;
  int status;

  memset(result, 0, sizeof *result);
  walk.layout = layout;
  walk.tree_key = tree_key;
  walk.read = read;
  walk.context = context;
  walk.result = result;
  for (slot = 0; slot < CIE_TREE_ARITY; slot++) {
    if (cie_ctr_tag_pristine(root->slot[slot])) {
      continue;
    }
    status = walk_item(&walk, layout->levels, slot, root->slot[slot]);
    if (status != 0) {
      return status;
    }
  }
  return 0;
}

/* Write a counter block and carry its tag up to the root, as a write-back chain does: every
 * node on the path takes version + 1 and the new tag of its child. A node whose own tag is
 * pristine starts from zero. */
int cie_ctr_image_store(const cie_ctr_layout_t *layout, const uint8_t tree_key[CIE_KEY_BYTES],
                        uint64_t page, const cie_ctr_block_t *block, cie_ctr_read_t read,
                        cie_ctr_write_t write, void *context, cie_ctr_root_t *root)
{
  cie_ctr_node_t path[16];
  uint8_t line[CIE_LINE_BYTES];
  uint8_t tag[CIE_META_TAG_BYTES];
  const uint8_t *parent_tag;
  unsigned level;

  /* read the path top-down to learn which nodes are pristine */
  if (layout->levels >= 16) {
    return -1;
  }
  parent_tag = root->slot[page >> (3 * layout->levels)];
  for (level = layout->levels; level >= 1; level--) {
    uint64_t index = page >> (3 * level);

    if (cie_ctr_tag_pristine(parent_tag)) {
      memset(&path[level], 0, sizeof path[level]);
    } else {
      if (read(context, cie_ctr_node_addr(layout, level, index), line) != 0) {
        return -1;
      }
      cie_ctr_node_unpack(line, &path[level]);
    }
    parent_tag = path[level].child[(page >> (3 * (level - 1))) & 7];
  }

  /* write the block, then each node with the tag of the item below */
  cie_ctr_block_pack(block, line);
  if (write(context, cie_ctr_block_addr(layout, page), line) != 0 ||
      cie_ctr_block_tag(tree_key, page, line, tag) != 0) {
    return -1;
  }
  for (level = 1; level <= layout->levels; level++) {
    uint64_t index = page >> (3 * level);

    memcpy(path[level].child[(page >> (3 * (level - 1))) & 7], tag, CIE_META_TAG_BYTES);
    path[level].version++;
    cie_ctr_node_pack(&path[level], line);
    if (write(context, cie_ctr_node_addr(layout, level, index), line) != 0 ||
        cie_ctr_node_tag(tree_key, level, index, line, tag) != 0) {
      return -1;
    }
  }
  memcpy(root->slot[page >> (3 * layout->levels)], tag, CIE_META_TAG_BYTES);
  return 0;
}
