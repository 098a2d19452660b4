/* Caen-IME counter-mode model checks */

#include <stdio.h>
#include <string.h>

#include "cie_ctr.h"
#include "cie_model.h"

#define OKAY 0
#define SLVERR 2
#define INCR 1
#define IMAGE_LINES 2048
#define FULL (~0ull)

#define CLASS_TAG 0x40u
#define CLASS_META 0x80u
#define CLASS_REENC 0xc0u

#define REG_STATUS 0x014u
#define REG_TREE_CMD 0x044u
#define REG_KEY_CMD 0x050u
#define REG_LOCKDOWN_EN_LO 0x058u
#define REG_FAULT_COUNT 0x0e0u
#define REG_FAULT_DATA0 0x0e4u
#define REG_FAULT_DATA1 0x0e8u
#define REG_FAULT_POP 0x0ecu
#define FAULT_KEY_WAIT 8u
#define STATUS_READY 0x09u
#define STATUS_FAILED 0x0bu
#define DATA_KEY_ID 3u

static unsigned bus_bytes;
static unsigned beats;
static unsigned bus_size;
static unsigned tree_slot;
static uint64_t now;
static int passed;
static int failed;
static cie_ctr_layout_t layout;

/* The nonce set is shared by the whole run, so each build draws its own epochs. */
static unsigned epoch_salt;

/* the engine as this test plays it: keys, DRAM and counters */
static uint8_t data_master[CIE_KEY_BYTES];
static uint8_t tree_master[CIE_KEY_BYTES];
static uint8_t epoch[CIE_EPOCH_BYTES];
static uint8_t data_key[CIE_KEY_BYTES];
static uint8_t tree_key[CIE_KEY_BYTES];
static uint64_t dram_addr[IMAGE_LINES];
static uint8_t dram_line[IMAGE_LINES][64];
static unsigned dram_count;

static void expect(const char *name, unsigned errors, unsigned wanted)
{
  if (errors == wanted) {
    passed++;
    printf("PASS %s\n", name);
  } else {
    failed++;
    printf("FAIL %s: %u errors, wanted %u\n", name, errors, wanted);
  }
  fflush(stdout);
}

/* a fault the model must flag, whatever the number of beats it spans */
static void expect_caught(const char *name, unsigned errors)
{
  if (errors > 0) {
    passed++;
    printf("PASS %s (%u errors)\n", name, errors);
  } else {
    failed++;
    printf("FAIL %s: not flagged\n", name);
  }
  fflush(stdout);
}

static uint64_t tick(void)
{
  return now += 10;
}

/* DRAM image */

static int dram_find(uint64_t addr)
{
  unsigned i;

  for (i = 0; i < dram_count; i++) {
    if (dram_addr[i] == addr) {
      return (int)i;
    }
  }
  return -1;
}

static int dram_read(void *context, uint64_t addr, uint8_t line[64])
{
  int slot = dram_find(addr);
  unsigned word;

  (void)context;
  if (slot >= 0) {
    memcpy(line, dram_line[slot], 64);
    return 0;
  }
  for (word = 0; word < 8; word++) {
    uint64_t value = cie_model_splitmix64(addr + 8 * word);

    for (unsigned byte = 0; byte < 8; byte++) {
      line[8 * word + byte] = (uint8_t)(value >> (8 * byte));
    }
  }
  return 0;
}

static void dram_store(uint64_t addr, const uint8_t line[64], uint64_t strobes)
{
  uint8_t merged[64];
  int slot;

  dram_read(NULL, addr, merged);
  for (unsigned byte = 0; byte < 64; byte++) {
    if ((strobes >> byte) & 1) {
      merged[byte] = line[byte];
    }
  }
  slot = dram_find(addr);
  if (slot < 0) {
    slot = (int)dram_count++;
    dram_addr[slot] = addr;
  }
  memcpy(dram_line[slot], merged, 64);
}

/* Memory port */

static unsigned mem_read(unsigned id, uint64_t addr, unsigned resp)
{
  uint8_t line[64];
  unsigned errors;

  dram_read(NULL, addr, line);
  errors = cie_model_mem_ar(tick(), id, addr, beats - 1, bus_size, INCR, 0, 3, 0);
  for (unsigned beat = 0; beat < beats; beat++) {
    errors += cie_model_mem_r(tick(), id, line + beat * bus_bytes, resp, beat == beats - 1);
  }
  return errors;
}

static unsigned mem_write(unsigned id, uint64_t addr, const uint8_t line[64], uint64_t strobes)
{
  unsigned errors;

  errors = cie_model_mem_aw(tick(), id, addr, beats - 1, bus_size, INCR, 0, 3, 0);
  for (unsigned beat = 0; beat < beats; beat++) {
    uint64_t beat_strobes = bus_bytes == 64 ? strobes : (strobes >> (beat * bus_bytes)) & 0xffff;

    errors += cie_model_mem_w(tick(), line + beat * bus_bytes, beat_strobes, beat == beats - 1);
  }
  dram_store(addr, line, strobes);
  return errors + cie_model_mem_b(tick(), id, OKAY);
}

static int meta_write(void *context, uint64_t addr, const uint8_t line[64])
{
  unsigned *errors = (unsigned *)context;

  *errors += mem_write(CLASS_META | 1, addr, line, FULL);
  return 0;
}

/* seal a line as the engine must, then write its data and its tag */
static unsigned engine_line_write(unsigned id, uint64_t addr, uint64_t major, unsigned minor,
                                  const uint8_t plain[64], unsigned flip)
{
  uint8_t session[CIE_KEY_BYTES];
  uint8_t cipher[64];
  uint8_t tag[8];
  uint8_t tag_line[64];
  uint64_t page = cie_ctr_page_index(&layout, addr);
  unsigned line = (unsigned)(addr >> 6) & 63;
  uint64_t tag_addr = cie_ctr_tag_addr(&layout, page, line);
  unsigned errors;

  cie_ctr_line_key(data_key, addr >> 12, major, session);
  cie_ctr_line_seal(session, line, minor, plain, cipher, tag);
  cipher[9] ^= (uint8_t)flip;
  errors = mem_write(id, addr, cipher, FULL);
  memset(tag_line, 0, sizeof tag_line);
  memcpy(tag_line + (tag_addr & 63), tag, 8);
  errors += mem_write(CLASS_TAG | 2, tag_addr & ~63ull, tag_line, 0xffull << (tag_addr & 63));
  return errors;
}

/* LLC port */

static unsigned llc_write(unsigned id, uint64_t addr, const uint8_t plain[64])
{
  unsigned errors = cie_model_aw(tick(), id, addr, beats - 1, bus_size, INCR, 0);

  for (unsigned beat = 0; beat < beats; beat++) {
    errors += cie_model_w(tick(), plain + beat * bus_bytes, ~0ull >> (64 - bus_bytes),
                          beat == beats - 1);
  }
  return errors;
}

static unsigned llc_read_answer(unsigned id, const uint8_t plain[64], unsigned resp)
{
  uint8_t zero[64];
  unsigned errors = 0;

  memset(zero, 0, sizeof zero);
  for (unsigned beat = 0; beat < beats; beat++) {
    errors += cie_model_r(tick(), id, (resp == OKAY ? plain : zero) + beat * bus_bytes, resp,
                          beat == beats - 1);
  }
  return errors;
}

/* a whole-line write as the engine handles it */
static unsigned full_write(unsigned id, uint64_t addr, const uint8_t plain[64], uint64_t major,
                           unsigned minor)
{
  unsigned errors = llc_write(id, addr, plain);

  errors += engine_line_write(id, addr, major, minor, plain, 0);
  return errors + cie_model_b(tick(), id, OKAY);
}

/* a read that fetches its data line and tag line */
static unsigned verified_read(unsigned id, uint64_t addr, const uint8_t plain[64], unsigned resp)
{
  uint64_t tag_addr = cie_ctr_tag_addr(&layout, cie_ctr_page_index(&layout, addr),
                                       (unsigned)(addr >> 6) & 63);
  unsigned errors = cie_model_ar(tick(), id, addr, beats - 1, bus_size, INCR, 0);

  errors += mem_read(id, addr, OKAY);
  errors += mem_read(CLASS_TAG | 3, tag_addr & ~63ull, OKAY);
  return errors + llc_read_answer(id, plain, resp);
}

/* Bring-up */

static unsigned apb_write(unsigned addr, uint32_t data, int pslverr)
{
  return cie_model_apb(tick(), 1, addr, data, 0xf, 0, pslverr);
}

static unsigned apb_read(unsigned addr, uint32_t data)
{
  return cie_model_apb(tick(), 0, addr, 0, 0, data, 0);
}

static unsigned load_key(unsigned slot, const uint8_t master[CIE_KEY_BYTES], int pslverr)
{
  unsigned errors = 0;

  for (unsigned word = 0; word < 8; word++) {
    uint32_t value = (uint32_t)master[4 * word] | ((uint32_t)master[4 * word + 1] << 8) |
                     ((uint32_t)master[4 * word + 2] << 16) | ((uint32_t)master[4 * word + 3] << 24);

    errors += apb_write(0x060 + 4 * word, 0x3c3c3c3cu, 0);
    errors += apb_write(0x080 + 4 * word, value ^ 0x3c3c3c3cu, 0);
  }
  errors += apb_write(REG_KEY_CMD, 0x100 | slot, pslverr);
  if (!pslverr) {
    errors += apb_read(REG_STATUS, STATUS_READY);
  }
  return errors;
}

static unsigned set_base(unsigned offset, uint64_t base)
{
  unsigned errors = apb_write(offset, (uint32_t)base | 1u, 0);

  return errors + apb_write(offset + 4, (uint32_t)(base >> 32), 0);
}

static void configure(int large)
{
  cie_model_config_t config;

  config.data_w = large ? 512 : 128;
  config.axi_id_w = 8;
  config.trackers = large ? 64 : 24;
  config.key_ids = large ? 64 : 16;
  config.regions = large ? 64 : 16;
  config.pages_log2 = large ? 24 : 18;
  config.tree_levels = large ? 7 : 5;
  config.mask_order = large ? 2 : 1;
  config.aes_lanes = large ? 4 : 1;
  config.walk_slots = large ? 8 : 4;
  cie_model_init(&config);
  bus_bytes = config.data_w / 8;
  beats = 64 / bus_bytes;
  bus_size = large ? 6 : 4;
  tree_slot = config.key_ids;
  layout.pages_log2 = config.pages_log2;
  layout.levels = config.tree_levels;
  layout.ctr_base = large ? 0x4000000000ull : 0x0180000000ull;
  layout.tag_base = large ? 0x6000000000ull : 0x0190000000ull;
  layout.tree_base = large ? 0x7000000000ull : 0x01a0000000ull;
  layout.prot_base = large ? 0x1000000000ull : 0x0040000000ull;
  dram_count = 0;
  epoch_salt = large ? 0x80 : 0;
  for (unsigned byte = 0; byte < CIE_KEY_BYTES; byte++) {
    data_master[byte] = (uint8_t)(0x11 + 5 * byte);
    tree_master[byte] = (uint8_t)(0x90 + 3 * byte);
  }
}

/* areas, tree, epoch, keys and one counter-mode region of 16 pages at the window base */
static unsigned bring_up(unsigned epoch_seed, int give_epoch)
{
  uint32_t first_page = (uint32_t)(layout.prot_base >> 12);
  unsigned errors;

  errors = set_base(0x020, layout.ctr_base) + set_base(0x028, layout.tag_base) +
           set_base(0x030, layout.tree_base) + set_base(0x038, layout.prot_base);
  errors += apb_write(REG_TREE_CMD, 1, 0);
  errors += apb_read(REG_STATUS, STATUS_READY);
  for (unsigned byte = 0; byte < CIE_EPOCH_BYTES; byte++) {
    epoch[byte] = (uint8_t)(epoch_seed + epoch_salt + 13 * byte);
  }
  if (give_epoch) {
    cie_model_tree_epoch(epoch);
  }
  cie_activate_ctr(data_master, epoch, data_key);
  cie_activate_ctr(tree_master, epoch, tree_key);
  errors += load_key(tree_slot, tree_master, 0);
  errors += load_key(DATA_KEY_ID, data_master, 0);
  errors += apb_write(0x400, first_page, 0) + apb_write(0x404, first_page + 15, 0);
  errors += apb_write(0x408, 0x21u | (DATA_KEY_ID << 8), 0);
  return errors;
}

static void fill(uint8_t line[64], unsigned seed)
{
  for (unsigned byte = 0; byte < 64; byte++) {
    line[byte] = (uint8_t)(seed * 29 + byte * 7);
  }
}

/* Tests */

static void test_not_ready(const char *build)
{
  uint8_t zero[64];
  uint64_t addr = layout.prot_base + 0x40;
  unsigned errors;
  char name[96];

  memset(zero, 0, sizeof zero);
  errors = set_base(0x038, layout.prot_base);
  errors += apb_write(0x400, (uint32_t)(layout.prot_base >> 12), 0);
  errors += apb_write(0x404, (uint32_t)(layout.prot_base >> 12), 0);
  errors += apb_write(0x408, 0x21u | (DATA_KEY_ID << 8), 0);
  errors += cie_model_ar(tick(), 1, addr, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, SLVERR);
  snprintf(name, sizeof name, "%s: counter-mode line before tree initialization gets SLVERR",
           build);
  expect(name, errors + cie_model_final(tick()), 0);

  errors = cie_model_ar(tick(), 1, addr, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, OKAY);
  snprintf(name, sizeof name, "%s: OKAY before tree initialization is caught", build);
  expect_caught(name, errors);
  cie_model_reset(tick());
}

static void test_lines(const char *build)
{
  uint64_t base = layout.prot_base;
  uint8_t zero[64];
  uint8_t plain[64];
  uint8_t other[64];
  uint8_t merged[64];
  uint64_t major;
  unsigned minor;
  unsigned errors;
  char name[112];

  memset(zero, 0, sizeof zero);
  errors = bring_up(0x21, 1);
  snprintf(name, sizeof name, "%s: bring-up with tree key and data key", build);
  expect(name, errors, 0);

  /* never-written line reads as zeros without a memory access */
  errors = cie_model_ar(tick(), 1, base + 0x80, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, OKAY);
  snprintf(name, sizeof name, "%s: pristine line reads as zeros", build);
  expect(name, errors + cie_model_final(tick()), 0);

  /* first write takes minor 1, the read returns it */
  fill(plain, 1);
  errors = full_write(2, base + 0x80, plain, 0, 1);
  errors += verified_read(1, base + 0x80, plain, OKAY);
  cie_model_ctr_counter((base + 0x80) >> 6, &major, &minor);
  snprintf(name, sizeof name, "%s: first write at minor 1 reads back", build);
  expect(name, errors + cie_model_final(tick()) + (major != 0) + (minor != 1), 0);

  memcpy(other, plain, 64);
  other[5] ^= 1;
  errors = verified_read(1, base + 0x80, other, OKAY);
  snprintf(name, sizeof name, "%s: wrong plaintext is caught", build);
  expect(name, errors, 1);

  /* a ciphertext under the wrong minor is caught, and so is its tag */
  fill(other, 2);
  errors = llc_write(2, base + 0x80, other);
  errors += engine_line_write(2, base + 0x80, 0, 3, other, 0);
  errors += cie_model_b(tick(), 2, OKAY);
  snprintf(name, sizeof name, "%s: write under a skipped minor is caught", build);
  expect(name, errors + cie_model_final(tick()), 2);
  cie_model_reset(tick());
  dram_count = 0;

  /* partial write reads, verifies, merges and writes at the next minor */
  errors = bring_up(0x22, 1);
  errors += full_write(2, base + 0x1000, plain, 0, 1);
  memcpy(merged, plain, 64);
  memset(merged + 16, 0xee, 4);
  errors += cie_model_aw(tick(), 2, base + 0x1010, 0, 2, INCR, 0);
  memset(other, 0xee, sizeof other);
  errors += cie_model_w(tick(), other, bus_bytes == 64 ? 0xfull << 16 : 0xf, 1);
  errors += mem_read(2, base + 0x1000, OKAY);
  errors += engine_line_write(2, base + 0x1000, 0, 2, merged, 0);
  errors += cie_model_b(tick(), 2, OKAY);
  errors += verified_read(1, base + 0x1000, merged, OKAY);
  snprintf(name, sizeof name, "%s: partial write merges at the next minor", build);
  expect(name, errors + cie_model_final(tick()), 0);

  /* partial write to a pristine line merges into zeros */
  memset(merged, 0, sizeof merged);
  memset(merged + 16, 0xee, 4);
  errors = cie_model_aw(tick(), 2, base + 0x1050, 0, 2, INCR, 0);
  errors += cie_model_w(tick(), other, bus_bytes == 64 ? 0xfull << 16 : 0xf, 1);
  errors += engine_line_write(2, base + 0x1040, 0, 1, merged, 0);
  errors += cie_model_b(tick(), 2, OKAY);
  errors += verified_read(1, base + 0x1040, merged, OKAY);
  snprintf(name, sizeof name, "%s: partial write of a pristine line merges into zeros", build);
  expect(name, errors + cie_model_final(tick()), 0);

  /* a flipped data bit fails the read, and a memory error does too */
  dram_read(NULL, base + 0x1000, other);
  other[3] ^= 0x10;
  dram_store(base + 0x1000, other, FULL);
  errors = verified_read(1, base + 0x1000, merged, SLVERR);
  errors += cie_model_ar(tick(), 1, base + 0x1040, beats - 1, bus_size, INCR, 0);
  errors += mem_read(1, base + 0x1040, SLVERR);
  errors += llc_read_answer(1, zero, SLVERR);
  snprintf(name, sizeof name, "%s: tampered line and memory error give SLVERR", build);
  expect(name, errors + cie_model_final(tick()), 0);

  errors = verified_read(1, base + 0x1000, merged, OKAY);
  snprintf(name, sizeof name, "%s: tampered line answered OKAY is caught", build);
  expect_caught(name, errors);

  /* a partial write over a tampered line is dropped */
  errors = cie_model_aw(tick(), 2, base + 0x1010, 0, 2, INCR, 0);
  errors += cie_model_w(tick(), other, bus_bytes == 64 ? 0xfull << 16 : 0xf, 1);
  errors += mem_read(2, base + 0x1000, OKAY);
  errors += cie_model_b(tick(), 2, SLVERR);
  snprintf(name, sizeof name, "%s: partial write over a tampered line gets SLVERR", build);
  expect(name, errors + cie_model_final(tick()), 0);
  cie_model_reset(tick());
}

static void test_errors(const char *build)
{
  uint64_t base = layout.prot_base;
  uint64_t outside = layout.prot_base + (1ull << (layout.pages_log2 + 12));
  uint8_t zero[64];
  uint8_t plain[64];
  unsigned errors;
  char name[112];

  memset(zero, 0, sizeof zero);
  fill(plain, 5);
  dram_count = 0;
  errors = bring_up(0x31, 1);

  /* outside the window */
  errors += apb_write(0x410, (uint32_t)(outside >> 12), 0);
  errors += apb_write(0x414, (uint32_t)(outside >> 12), 0);
  errors += apb_write(0x418, 0x21u | (DATA_KEY_ID << 8), 0);
  errors += cie_model_ar(tick(), 1, outside, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, SLVERR);

  /* key ID zeroized */
  errors += apb_write(REG_KEY_CMD, 0x200 | DATA_KEY_ID, 0);
  errors += cie_model_ar(tick(), 1, base, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, SLVERR);
  errors += llc_write(2, base, plain);
  errors += cie_model_b(tick(), 2, SLVERR);
  snprintf(name, sizeof name, "%s: outside the window and zeroized key give SLVERR", build);
  expect(name, errors + cie_model_final(tick()), 0);

  /* a tree initialization takes every counter-mode key, and the tree key slot must hold one */
  errors = load_key(DATA_KEY_ID, data_master, 0);
  errors += apb_write(REG_TREE_CMD, 1, 0);
  errors += cie_model_ar(tick(), 1, base, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, SLVERR);
  snprintf(name, sizeof name, "%s: tree initialization invalidates the working keys", build);
  expect(name, errors + cie_model_final(tick()), 0);

  errors = apb_read(REG_STATUS, STATUS_READY);
  errors += load_key(DATA_KEY_ID, data_master, 0);
  errors += cie_model_ar(tick(), 1, base, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, SLVERR);
  snprintf(name, sizeof name, "%s: no tree key gives SLVERR", build);
  expect(name, errors + cie_model_final(tick()), 0);

  /* a failed tree answers every counter-mode line with SLVERR */
  errors = load_key(tree_slot, tree_master, 0);
  cie_model_tree_epoch(epoch);
  errors += cie_model_ar(tick(), 1, base, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, OKAY);
  errors += apb_read(REG_STATUS, STATUS_FAILED);
  snprintf(name, sizeof name, "%s: tree_failed before any fault is caught", build);
  expect(name, errors, 1);
  errors = cie_model_ar(tick(), 1, base, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, SLVERR);
  snprintf(name, sizeof name, "%s: failed tree gives SLVERR", build);
  expect(name, errors + cie_model_final(tick()), 0);
  cie_model_reset(tick());

  /* a tree slot zeroize starts an initialization */
  dram_count = 0;
  errors = bring_up(0x32, 1);
  errors += full_write(2, base, plain, 0, 1);
  errors += apb_write(REG_KEY_CMD, 0x200 | tree_slot, 0);
  errors += apb_read(REG_STATUS, STATUS_READY);
  errors += load_key(tree_slot, tree_master, 0);
  errors += load_key(DATA_KEY_ID, data_master, 0);
  for (unsigned byte = 0; byte < CIE_EPOCH_BYTES; byte++) {
    epoch[byte] ^= 0xff;
  }
  cie_model_tree_epoch(epoch);
  errors += cie_model_ar(tick(), 1, base, beats - 1, bus_size, INCR, 0);
  errors += llc_read_answer(1, zero, OKAY);
  snprintf(name, sizeof name, "%s: tree slot zeroize clears every line to zeros", build);
  expect(name, errors + cie_model_final(tick()), 0);

  /* lockdown: a tag mismatch locks the key ID, which cannot be loaded until zeroized */
  cie_activate_ctr(data_master, epoch, data_key);
  cie_activate_ctr(tree_master, epoch, tree_key);
  errors = apb_write(REG_LOCKDOWN_EN_LO, 1u << DATA_KEY_ID, 0);
  errors += full_write(2, base, plain, 0, 1);
  dram_read(NULL, base, zero);
  zero[0] ^= 1;
  dram_store(base, zero, FULL);
  memset(zero, 0, sizeof zero);
  errors += verified_read(1, base, zero, SLVERR);
  errors += load_key(DATA_KEY_ID, data_master, 1);
  errors += apb_write(REG_KEY_CMD, 0x200 | DATA_KEY_ID, 0);
  errors += load_key(DATA_KEY_ID, data_master, 0);
  snprintf(name, sizeof name, "%s: lockdown refuses a LOAD until the key ID is zeroized", build);
  expect(name, errors + cie_model_final(tick()), 0);
  cie_model_reset(tick());
}

/* 127 writes take minors 1 to 127, the 128th starts the page's re-encryption */
static void test_overflow(const char *build)
{
  uint64_t base = layout.prot_base + 0x2000;
  uint64_t hot = base + 0x40 * 5;
  uint64_t second = base + 0x40 * 6;
  uint64_t cold = base + 0x40 * 9;
  uint8_t plain[64];
  uint8_t second_plain[64];
  uint8_t cold_plain[64];
  uint8_t late[64];
  uint8_t zero[64];
  uint64_t major;
  unsigned minor;
  unsigned errors;
  unsigned write;
  unsigned line;
  char name[112];

  memset(zero, 0, sizeof zero);
  dram_count = 0;
  errors = bring_up(0x41, 1);
  fill(cold_plain, 77);
  errors += full_write(3, cold, cold_plain, 0, 1);
  for (write = 1; write <= 127; write++) {
    fill(plain, write);
    errors += full_write(2, hot, plain, 0, write);
    fill(second_plain, write + 200);
    errors += full_write(4, second, second_plain, 0, write);
  }
  cie_model_ctr_counter(hot >> 6, &major, &minor);
  snprintf(name, sizeof name, "%s: 127 writes of one line reach minor 127", build);
  expect(name, errors + (major != 0) + (minor != 127), 0);

  /* The overflow write goes out at (1, 0). A write that took its counter before the job lands
   * under the old major, and the job then rewrites every other line at (1, 0). */
  fill(plain, 128);
  fill(late, 99);
  errors = llc_write(3, cold, late);
  errors += llc_write(2, hot, plain);
  errors += engine_line_write(2, hot, 1, 0, plain, 0);
  errors += cie_model_b(tick(), 2, OKAY);
  errors += engine_line_write(3, cold, 0, 2, late, 0);
  errors += cie_model_b(tick(), 3, OKAY);
  for (line = 0; line < 64; line++) {
    uint64_t addr = base + 0x40 * line;
    const uint8_t *content = addr == cold ? late : addr == second ? second_plain : zero;

    if (addr == hot) {
      continue;
    }
    if (addr == cold || addr == second) {
      errors += mem_read(CLASS_REENC | 1, addr, OKAY);
    }
    errors += engine_line_write(CLASS_REENC | 1, addr, 1, 0, content, 0);
  }
  cie_model_ctr_counter(hot >> 6, &major, &minor);
  snprintf(name, sizeof name, "%s: overflow re-encrypts the page under major 1", build);
  expect(name, errors + cie_model_final(tick()) + (major != 1) + (minor != 0), 0);

  /* lines read back, and the next writes take minor 1, also on the second line at 127 */
  errors = verified_read(1, hot, plain, OKAY);
  errors += verified_read(1, cold, late, OKAY);
  errors += verified_read(1, base, zero, OKAY);
  errors += full_write(3, cold, plain, 1, 1);
  errors += full_write(2, hot, cold_plain, 1, 1);
  errors += full_write(4, second, plain, 1, 1);
  snprintf(name, sizeof name, "%s: lines after the overflow read back and write at minor 1",
           build);
  expect(name, errors + cie_model_final(tick()), 0);

  /* a re-encryption outside a job, repeating the nonce of the line */
  errors = engine_line_write(CLASS_REENC | 1, base + 0x40 * 20, 1, 0, zero, 0);
  snprintf(name, sizeof name, "%s: re-encryption outside a job, repeating its nonce, is caught",
           build);
  expect(name, errors, 2);

  /* the old major must not be used once the page has moved on */
  errors = llc_write(2, base + 0x40 * 30, plain);
  errors += engine_line_write(2, base + 0x40 * 30, 0, 1, plain, 0);
  errors += cie_model_b(tick(), 2, OKAY);
  snprintf(name, sizeof name, "%s: write under the old major is caught", build);
  expect(name, errors + cie_model_final(tick()), 2);
  cie_model_reset(tick());

  /* the same epoch after a reset repeats the first nonce of the line */
  dram_count = 0;
  errors = bring_up(0x41, 1);
  fill(cold_plain, 77);
  errors += full_write(3, cold, cold_plain, 0, 1);
  snprintf(name, sizeof name, "%s: nonce repeated across a reset is caught", build);
  expect(name, errors, 1);
  cie_model_reset(tick());
}

/* counter blocks and nodes written by the engine must chain up consistently */
static void test_metadata(const char *build)
{
  uint64_t base = layout.prot_base + 0x3000;
  uint64_t page = cie_ctr_page_index(&layout, base);
  cie_ctr_block_t block;
  cie_ctr_root_t root;
  uint8_t plain[64];
  uint8_t line[64];
  unsigned errors;
  unsigned store_errors = 0;
  char name[112];

  dram_count = 0;
  errors = bring_up(0x51, 1);
  fill(plain, 9);
  errors += full_write(2, base + 0x40, plain, 0, 1);
  errors += full_write(2, base + 0x40, plain, 0, 2);
  memset(&block, 0, sizeof block);
  memset(&root, 0, sizeof root);
  block.minor[1] = 2;
  cie_ctr_image_store(&layout, tree_key, page, &block, dram_read, meta_write, &store_errors, &root);
  errors += store_errors + cie_model_ctr_image_check(tick());
  snprintf(name, sizeof name, "%s: counter block and path written back consistently", build);
  expect(name, errors + cie_model_final(tick()), 0);

  /* a node written again without a higher version */
  dram_read(NULL, cie_ctr_node_addr(&layout, 2, page >> 6), line);
  errors = mem_write(CLASS_META | 1, cie_ctr_node_addr(&layout, 2, page >> 6), line, FULL);
  snprintf(name, sizeof name, "%s: node version that does not rise is caught", build);
  expect(name, errors, 2);

  /* a block ahead of every write, and a parent that names no block image */
  block.minor[1] = 3;
  block.major = 4;
  store_errors = 0;
  cie_ctr_image_store(&layout, tree_key, page, &block, dram_read, meta_write, &store_errors, &root);
  snprintf(name, sizeof name, "%s: counter block major ahead of the page is caught", build);
  expect(name, store_errors, 1);

  dram_read(NULL, cie_ctr_node_addr(&layout, 1, page >> 3), line);
  line[0]++;
  line[8 + 7 * (page & 7)] ^= 0x80;
  errors = mem_write(CLASS_META | 1, cie_ctr_node_addr(&layout, 1, page >> 3), line, FULL);
  snprintf(name, sizeof name, "%s: parent tag with no matching child image is caught", build);
  expect(name, errors + cie_model_final(tick()), 1);

  /* the image check finds the broken link */
  errors = cie_model_ctr_image_check(tick());
  snprintf(name, sizeof name, "%s: image check finds the broken parent", build);
  expect(name, errors, 1);
  cie_model_reset(tick());
}

static void test_unknown_epoch(const char *build)
{
  uint8_t plain[64];
  unsigned errors;
  char name[112];

  dram_count = 0;
  fill(plain, 3);
  errors = bring_up(0x61, 0);
  errors += full_write(2, layout.prot_base, plain, 0, 1);
  errors += verified_read(1, layout.prot_base, plain, OKAY);
  snprintf(name, sizeof name, "%s: writes without the tree epoch fail at the end", build);
  expect(name, errors + cie_model_final(tick()), 1);
  cie_model_reset(tick());
}

/* A health alarm leaves a write on a page without a session key free to fail at the key-wait
 * limit, while a page whose key has served a response must still complete until another key
 * may have replaced it in the page-key cache. */
static void hold_entropy(int stuck)
{
  for (unsigned cycle = 0; cycle < 64; cycle++) {
    cie_model_entropy(stuck ? 1 : (int)(cycle & 1));
  }
}

static unsigned refused_write(unsigned id, uint64_t addr, const uint8_t plain[64])
{
  return llc_write(id, addr, plain) + cie_model_b(tick(), id, SLVERR);
}

static void test_alarm_wait(const char *build)
{
  uint64_t base = layout.prot_base;
  uint8_t plain[64];
  unsigned errors;
  char name[112];

  fill(plain, 7);
  errors = bring_up(0x41, 1);
  errors += full_write(2, base + 0x40, plain, 0, 1);
  hold_entropy(1);
  errors += refused_write(2, base + 0x80, plain);
  snprintf(name, sizeof name, "%s: write on a page with its key refused during an alarm is caught",
           build);
  expect_caught(name, errors);
  cie_model_reset(tick());
  dram_count = 0;

  errors = bring_up(0x43, 1);
  errors += full_write(2, base + 0x40, plain, 0, 1);
  hold_entropy(1);
  errors += refused_write(2, base + 0x3040, plain);
  snprintf(name, sizeof name, "%s: write on a page without its key may fail during an alarm",
           build);
  expect(name, errors + cie_model_final(tick()), 0);

  errors = refused_write(2, base + 0x80, plain);
  snprintf(name, sizeof name,
           "%s: write on a page whose key another derivation may have replaced may fail", build);
  expect(name, errors + cie_model_final(tick()), 0);
  cie_model_reset(tick());
  dram_count = 0;

  /* the engine may log the entry ahead of the B, and the log may be popped before the B */
  errors = bring_up(0x44, 1);
  hold_entropy(1);
  errors += llc_write(2, base + 0x3040, plain);
  errors += apb_read(REG_FAULT_COUNT, 1);
  errors += apb_read(REG_FAULT_DATA0, (uint32_t)(base + 0x3040));
  errors += apb_read(REG_FAULT_DATA1, (1u << 31) | (FAULT_KEY_WAIT << 24) | (1u << 23) |
                                          (DATA_KEY_ID << 16) | (2u << 8) |
                                          (uint32_t)((base + 0x3040) >> 32));
  errors += apb_write(REG_FAULT_POP, 1, 0);
  errors += apb_read(REG_FAULT_COUNT, 0);
  errors += cie_model_b(tick(), 2, SLVERR);
  now += 100;
  errors += apb_read(REG_FAULT_COUNT, 0);
  snprintf(name, sizeof name, "%s: key-wait entry logged and popped before its B is accepted",
           build);
  expect(name, errors + cie_model_final(tick()), 0);
  cie_model_reset(tick());
  dram_count = 0;

  errors = bring_up(0x45, 1);
  hold_entropy(1);
  errors += apb_read(REG_FAULT_COUNT, 1);
  snprintf(name, sizeof name, "%s: entry with no request that could log it is caught", build);
  expect_caught(name, errors);
  cie_model_reset(tick());
  dram_count = 0;

  errors = bring_up(0x42, 1);
  hold_entropy(1);
  errors += apb_write(0x0d4, 1, 0);
  hold_entropy(0);
  errors += apb_read(REG_STATUS, STATUS_READY);
  errors += refused_write(2, base + 0x3080, plain);
  snprintf(name, sizeof name, "%s: write refused after the alarm is cleared is caught", build);
  expect_caught(name, errors);
  cie_model_reset(tick());
  dram_count = 0;
}

int main(void)
{
  static const char *const builds[2] = {"small build", "large build"};
  int large;

  for (large = 0; large < 2; large++) {
    printf("counter-mode model checks, %s\n", builds[large]);
    configure(large);
    test_not_ready(builds[large]);
    test_lines(builds[large]);
    test_errors(builds[large]);
    test_overflow(builds[large]);
    test_metadata(builds[large]);
    test_alarm_wait(builds[large]);
    test_unknown_epoch(builds[large]);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
