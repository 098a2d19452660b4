/* Caen-IME counter-mode metadata checks */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cie_ctr.h"
#include "cie_model.h"

#define IMAGE_LINES 4096

static int passed;
static int failed;

static void expect(const char *name, int condition)
{
  if (condition) {
    passed++;
    printf("PASS %s\n", name);
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

/* Sparse DRAM image */

typedef struct {
  uint64_t addr[IMAGE_LINES];
  uint8_t line[IMAGE_LINES][CIE_LINE_BYTES];
  unsigned count;
} image_t;

static int image_find(const image_t *image, uint64_t addr)
{
  unsigned i;

  for (i = 0; i < image->count; i++) {
    if (image->addr[i] == addr) {
      return (int)i;
    }
  }
  return -1;
}

static int image_read(void *context, uint64_t addr, uint8_t line[CIE_LINE_BYTES])
{
  const image_t *image = (const image_t *)context;
  int slot = image_find(image, addr);
  unsigned word;

  if (slot >= 0) {
    memcpy(line, image->line[slot], CIE_LINE_BYTES);
    return 0;
  }
  for (word = 0; word < 8; word++) {
    uint64_t value = cie_model_splitmix64(addr + 8 * word);
    unsigned byte;

    for (byte = 0; byte < 8; byte++) {
      line[8 * word + byte] = (uint8_t)(value >> (8 * byte));
    }
  }
  return 0;
}

static int image_write(void *context, uint64_t addr, const uint8_t line[CIE_LINE_BYTES])
{
  image_t *image = (image_t *)context;
  int slot = image_find(image, addr);

  if (slot < 0) {
    if (image->count == IMAGE_LINES) {
      return -1;
    }
    slot = (int)image->count++;
    image->addr[slot] = addr;
  }
  memcpy(image->line[slot], line, CIE_LINE_BYTES);
  return 0;
}

static void flip_bit(image_t *image, uint64_t addr, unsigned bit)
{
  uint8_t line[CIE_LINE_BYTES];

  image_read(image, addr, line);
  line[bit / 8] ^= (uint8_t)(1u << (bit % 8));
  image_write(image, addr, line);
}

/* Builds */

static cie_ctr_layout_t layout_of(int large)
{
  cie_ctr_layout_t layout;

  layout.pages_log2 = large ? 24 : 18;
  layout.levels = large ? 7 : 5;
  layout.ctr_base = large ? 0x4000000000ull : 0x0080000000ull;
  layout.tag_base = large ? 0x6000000000ull : 0x0090000000ull;
  layout.tree_base = large ? 0x7000000000ull : 0x00a0000000ull;
  layout.prot_base = large ? 0x1000000000ull : 0x0040000000ull;
  return layout;
}

static void fill_key(uint8_t key[CIE_KEY_BYTES], unsigned start)
{
  unsigned i;

  for (i = 0; i < CIE_KEY_BYTES; i++) {
    key[i] = (uint8_t)(start + 7 * i);
  }
}

/* node offsets from TREE_BASE as the specification tables them */
static void test_geometry(int large)
{
  static const uint64_t large_offsets[7] = {0x0000000, 0x8000000, 0x9000000, 0x9200000,
                                            0x9240000, 0x9248000, 0x9249000};
  static const uint64_t small_offsets[5] = {0x000000, 0x200000, 0x240000, 0x248000, 0x249000};
  static const uint64_t large_nodes[7] = {2097152, 262144, 32768, 4096, 512, 64, 8};
  static const uint64_t small_nodes[5] = {32768, 4096, 512, 64, 8};
  cie_ctr_layout_t layout = layout_of(large);
  const uint64_t *offsets = large ? large_offsets : small_offsets;
  const uint64_t *nodes = large ? large_nodes : small_nodes;
  unsigned wrong = 0;
  unsigned level;
  uint64_t index;
  char name[80];

  for (level = 1; level <= layout.levels; level++) {
    wrong += cie_ctr_node_addr(&layout, level, 0) != layout.tree_base + offsets[level - 1];
    wrong += cie_ctr_level_nodes(&layout, level) != nodes[level - 1];
  }
  snprintf(name, sizeof name, "%s build: level sizes and offsets", large ? "large" : "small");
  expect(name, wrong == 0);

  wrong = 0;
  wrong += cie_ctr_block_addr(&layout, 5) != layout.ctr_base + 320;
  wrong += cie_ctr_tag_addr(&layout, 2, 9) != layout.tag_base + 8 * (128 + 9);
  wrong += cie_ctr_page_index(&layout, layout.prot_base + 0x3040) != 3;
  wrong += !cie_ctr_in_window(&layout, layout.prot_base + (1ull << (layout.pages_log2 + 12)) - 64);
  wrong += cie_ctr_in_window(&layout, layout.prot_base + (1ull << (layout.pages_log2 + 12)));
  snprintf(name, sizeof name, "%s build: block, tag and window addresses",
           large ? "large" : "small");
  expect(name, wrong == 0);

  /* every node address maps back to its level and index */
  wrong = 0;
  for (level = 1; level <= layout.levels; level++) {
    uint64_t count = cie_ctr_level_nodes(&layout, level);
    uint64_t samples[3] = {0, count / 2, count - 1};
    unsigned sample;

    for (sample = 0; sample < 3; sample++) {
      unsigned found_level;
      int kind = cie_ctr_locate(&layout, cie_ctr_node_addr(&layout, level, samples[sample]),
                                &found_level, &index);

      wrong += kind != CIE_META_NODE || found_level != level || index != samples[sample];
    }
  }
  wrong += cie_ctr_locate(&layout, cie_ctr_block_addr(&layout, 77), &level, &index) !=
               CIE_META_BLOCK ||
           index != 77;
  wrong += cie_ctr_locate(&layout, cie_ctr_tag_addr(&layout, 3, 17), &level, &index) !=
               CIE_META_TAG ||
           index != (64 * 3 + 17) / 8;
  wrong += cie_ctr_locate(&layout, layout.prot_base, &level, &index) != CIE_META_NONE;
  snprintf(name, sizeof name, "%s build: metadata addresses located", large ? "large" : "small");
  expect(name, wrong == 0);
}

static void test_formats(void)
{
  cie_ctr_block_t block;
  cie_ctr_block_t back;
  cie_ctr_node_t node;
  cie_ctr_node_t node_back;
  uint8_t line[CIE_LINE_BYTES];
  unsigned n;

  /* major little-endian in bytes 0 to 7, minor n in bits 64 + 7n to 70 + 7n */
  memset(&block, 0, sizeof block);
  block.major = 0x0102030405060708ull;
  block.minor[0] = 0x7f;
  block.minor[1] = 0x01;
  block.minor[63] = 0x40;
  cie_ctr_block_pack(&block, line);
  expect("counter block: major bytes", line[0] == 0x08 && line[7] == 0x01);
  expect("counter block: minor 0 in byte 8 bits 6:0, minor 1 at bit 71",
         line[8] == 0xff && line[9] == 0x00);
  expect("counter block: minor 63 in the top bit", line[63] == 0x80);

  for (n = 0; n < CIE_LINES_PER_PAGE; n++) {
    block.minor[n] = (uint8_t)((37 * n + 5) & 0x7f);
  }
  cie_ctr_block_pack(&block, line);
  cie_ctr_block_unpack(line, &back);
  expect("counter block: pack and unpack", memcmp(&block, &back, sizeof block) == 0);
  expect("counter block: sum of minors", cie_ctr_minor_sum(&block) == 4000);

  memset(&node, 0, sizeof node);
  node.version = 0x80;
  for (n = 0; n < CIE_TREE_ARITY; n++) {
    memset(node.child[n], (int)(0x11 * (n + 1)), CIE_META_TAG_BYTES);
  }
  node.child[2][0] = 0xab;
  cie_ctr_node_pack(&node, line);
  cie_ctr_node_unpack(line, &node_back);
  expect("tree node: version and child tag bytes",
         line[0] == 0x80 && line[8] == 0x11 && line[14] == 0x11 && line[22] == 0xab &&
             line[63] == 0x88);
  expect("tree node: pack and unpack", memcmp(&node, &node_back, sizeof node) == 0);
}

/* A sealed line opens under its own counter and fails under any other. */
static void test_line_seal(void)
{
  uint8_t data_key[CIE_KEY_BYTES];
  uint8_t session[CIE_KEY_BYTES];
  uint8_t other[CIE_KEY_BYTES];
  uint8_t plain[CIE_LINE_BYTES];
  uint8_t cipher[CIE_LINE_BYTES];
  uint8_t opened[CIE_LINE_BYTES];
  uint8_t tag[CIE_TAG_BYTES];
  unsigned i;

  fill_key(data_key, 3);
  for (i = 0; i < CIE_LINE_BYTES; i++) {
    plain[i] = (uint8_t)(i * 3);
  }
  cie_ctr_line_key(data_key, 0x123456, 2, session);
  cie_ctr_line_key(data_key, 0x123456, 3, other);
  cie_ctr_line_seal(session, 9, 4, plain, cipher, tag);
  expect("line: opens under its counter",
         cie_ctr_line_open(session, 9, 4, cipher, tag, opened) == 0 &&
             memcmp(opened, plain, CIE_LINE_BYTES) == 0);
  expect("line: fails under another minor",
         cie_ctr_line_open(session, 9, 5, cipher, tag, opened) == 1);
  expect("line: fails under another line index",
         cie_ctr_line_open(session, 8, 4, cipher, tag, opened) == 1);
  expect("line: fails under another major",
         cie_ctr_line_open(other, 9, 4, cipher, tag, opened) == 1);
  cipher[17] ^= 0x20;
  expect("line: fails with a flipped ciphertext bit",
         cie_ctr_line_open(session, 9, 4, cipher, tag, opened) == 1);
}

/* store a few pages and return the root */
static void build_image(const cie_ctr_layout_t *layout, const uint8_t tree_key[CIE_KEY_BYTES],
                        image_t *image, cie_ctr_root_t *root)
{
  static const uint64_t pages[] = {0, 1, 9, 64, 4095, 0x1234};
  cie_ctr_block_t block;
  unsigned i;
  unsigned n;

  memset(root, 0, sizeof *root);
  image->count = 0;
  for (i = 0; i < sizeof pages / sizeof pages[0]; i++) {
    memset(&block, 0, sizeof block);
    block.major = i;
    for (n = 0; n < CIE_LINES_PER_PAGE; n += 7) {
      block.minor[n] = (uint8_t)(n + i);
    }
    cie_ctr_image_store(layout, tree_key, pages[i], &block, image_read, image_write, image, root);
  }
}

static void test_image(int large)
{
  static image_t image;
  static image_t saved;
  cie_ctr_layout_t layout = layout_of(large);
  uint8_t tree_key[CIE_KEY_BYTES];
  uint8_t line[CIE_LINE_BYTES];
  cie_ctr_root_t root;
  cie_ctr_root_t saved_root;
  cie_ctr_verify_t result;
  cie_ctr_block_t block;
  const char *build = large ? "large" : "small";
  char name[96];
  unsigned level;
  int status;

  fill_key(tree_key, 0x40);
  build_image(&layout, tree_key, &image, &root);
  status = cie_ctr_image_verify(&layout, tree_key, &root, image_read, &image, &result);
  snprintf(name, sizeof name, "%s build: stored image verifies (%llu blocks, %llu nodes)", build,
           (unsigned long long)result.blocks, (unsigned long long)result.nodes);
  expect(name, status == 0 && result.blocks == 6);

  /* a pristine tree needs no DRAM content at all */
  memset(&saved_root, 0, sizeof saved_root);
  saved.count = 0;
  status = cie_ctr_image_verify(&layout, tree_key, &saved_root, image_read, &saved, &result);
  snprintf(name, sizeof name, "%s build: pristine root verifies with nothing read", build);
  expect(name, status == 0 && result.blocks == 0 && result.nodes == 0);

  /* a flipped bit at every level is found at that level */
  for (level = 0; level <= layout.levels; level++) {
    uint64_t index = 0x1234 >> (3 * level);
    uint64_t addr = level == 0 ? cie_ctr_block_addr(&layout, 0x1234)
                               : cie_ctr_node_addr(&layout, level, index);

    memcpy(&saved, &image, sizeof image);
    flip_bit(&saved, addr, 8 * level + 3);
    status = cie_ctr_image_verify(&layout, tree_key, &root, image_read, &saved, &result);
    snprintf(name, sizeof name, "%s build: flipped bit found at level %u", build, level);
    expect(name, status == 1 && result.level == level && result.index == index &&
                     result.addr == addr);
  }

  /* splice: page 9's block copied over page 1's */
  memcpy(&saved, &image, sizeof image);
  image_read(&saved, cie_ctr_block_addr(&layout, 9), line);
  image_write(&saved, cie_ctr_block_addr(&layout, 1), line);
  status = cie_ctr_image_verify(&layout, tree_key, &root, image_read, &saved, &result);
  snprintf(name, sizeof name, "%s build: spliced counter block found", build);
  expect(name, status == 1 && result.level == 0 && result.index == 1);

  /* replay: an older but self-consistent image fails only against the newer root */
  memcpy(&saved, &image, sizeof image);
  saved_root = root;
  memset(&block, 0, sizeof block);
  block.major = 7;
  block.minor[3] = 1;
  cie_ctr_image_store(&layout, tree_key, 9, &block, image_read, image_write, &image, &root);
  status = cie_ctr_image_verify(&layout, tree_key, &saved_root, image_read, &saved, &result);
  snprintf(name, sizeof name, "%s build: replayed image is self-consistent under its own root",
           build);
  expect(name, status == 0);
  status = cie_ctr_image_verify(&layout, tree_key, &root, image_read, &saved, &result);
  snprintf(name, sizeof name, "%s build: replayed image fails at the top level", build);
  expect(name, status == 1 && result.level == layout.levels);

  /* replay of one block with its path below the top, caught at the first node kept new */
  memcpy(&saved, &image, sizeof image);
  block.minor[3] = 2;
  cie_ctr_image_store(&layout, tree_key, 9, &block, image_read, image_write, &image, &root);
  image_read(&saved, cie_ctr_block_addr(&layout, 9), line);
  image_write(&image, cie_ctr_block_addr(&layout, 9), line);
  status = cie_ctr_image_verify(&layout, tree_key, &root, image_read, &image, &result);
  snprintf(name, sizeof name, "%s build: replayed counter block found", build);
  expect(name, status == 1 && result.level == 0 && result.index == 9);

  /* node versions rise by one at every store */
  cie_ctr_image_store(&layout, tree_key, 9, &block, image_read, image_write, &image, &root);
  image_read(&image, cie_ctr_node_addr(&layout, 1, 1), line);
  snprintf(name, sizeof name, "%s build: L1 node version after four stores", build);
  expect(name, line[0] == 4);
}

int main(void)
{
  printf("counter-mode metadata checks\n");
  test_geometry(1);
  test_geometry(0);
  test_formats();
  test_line_seal();
  test_image(1);
  test_image(0);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
