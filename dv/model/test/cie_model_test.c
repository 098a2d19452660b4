/* Caen-IME model checks */

#include <stdio.h>
#include <string.h>

#include "cie_crypto.h"
#include "cie_model.h"

#define OKAY 0
#define SLVERR 2
#define INCR 1
#define WRAP 2
#define FIXED 0

static unsigned bus_bytes;
static unsigned beats;
static unsigned bus_size;
static uint64_t now;
static int passed;
static int failed;

static void configure(unsigned data_w)
{
  cie_model_config_t config;

  config.data_w = data_w;
  config.axi_id_w = 8;
  config.trackers = data_w == 512 ? 64 : 24;
  config.key_ids = data_w == 512 ? 64 : 16;
  config.regions = data_w == 512 ? 64 : 16;
  config.pages_log2 = data_w == 512 ? 24 : 18;
  config.tree_levels = data_w == 512 ? 7 : 5;
  config.mask_order = data_w == 512 ? 2 : 1;
  config.aes_lanes = data_w == 512 ? 4 : 1;
  config.walk_slots = data_w == 512 ? 8 : 4;
  cie_model_init(&config);
  bus_bytes = data_w / 8;
  beats = 64 / bus_bytes;
  bus_size = data_w == 512 ? 6 : 4;
  now = 0;
}

static void expect(const char *name, unsigned errors, unsigned wanted)
{
  if (errors == wanted) {
    passed++;
    printf("PASS %s\n", name);
  } else {
    failed++;
    printf("FAIL %s: %u errors, wanted %u\n", name, errors, wanted);
  }
}

static uint64_t tick(void)
{
  return now += 10;
}

/* expected line content from the model image */
static void line_of(uint64_t addr, uint8_t line[64])
{
  uint64_t known;

  cie_model_plain_line(addr >> 6, line, &known);
}

/* memory answers a line read with its current content */
static unsigned memory_read(unsigned mem_id, uint64_t addr, unsigned resp)
{
  uint8_t line[64];
  unsigned errors;
  unsigned beat;

  line_of(addr, line);
  errors = cie_model_mem_ar(tick(), mem_id, addr & ~63ull, beats - 1, bus_size, INCR, 0, 3, 0);
  for (beat = 0; beat < beats; beat++) {
    errors += cie_model_mem_r(tick(), mem_id, line + beat * bus_bytes, resp, beat == beats - 1);
  }
  return errors;
}

/* engine writes a line to memory with the given bytes and strobes */
static unsigned memory_write(unsigned mem_id, uint64_t addr, const uint8_t line[64],
                             uint64_t strobes, unsigned resp)
{
  unsigned errors;
  unsigned beat;

  errors = cie_model_mem_aw(tick(), mem_id, addr & ~63ull, beats - 1, bus_size, INCR, 0, 3, 0);
  for (beat = 0; beat < beats; beat++) {
    uint64_t beat_strobes = bus_bytes == 64 ? strobes : (strobes >> (beat * bus_bytes)) & 0xffff;

    errors += cie_model_mem_w(tick(), line + beat * bus_bytes, beat_strobes, beat == beats - 1);
  }
  return errors + cie_model_mem_b(tick(), mem_id, resp);
}

/* engine returns one full-line beat chunk for a beat address */
static unsigned read_beat(unsigned id, uint64_t addr, const uint8_t line[64], unsigned resp,
                          int last)
{
  uint8_t zero[64];
  unsigned offset = (unsigned)(addr & 63) & ~(bus_bytes - 1);

  memset(zero, 0, sizeof zero);
  return cie_model_r(tick(), id, resp == OKAY ? line + offset : zero, resp, last);
}

/* example words from the testbench conventions of the specification */
static void test_initial_contents(void)
{
  unsigned wrong = (cie_model_splitmix64(0x0) != 0xE220A8397B1DCDAFull) +
                   (cie_model_splitmix64(0x8) != 0x9E5651B0EF953636ull) +
                   (cie_model_splitmix64(0x40) != 0xD6967248FBE68CC3ull);

  expect("splitmix64 initial DRAM words", wrong, 0);
}

static void test_bypass_read(void)
{
  uint8_t line[64];
  unsigned errors;

  errors = cie_model_ar(tick(), 1, 0x1000, beats - 1, bus_size, INCR, 0);
  errors += memory_read(0x05, 0x1000, OKAY);
  line_of(0x1000, line);
  for (unsigned beat = 0; beat < beats; beat++) {
    errors += read_beat(1, 0x1000 + beat * bus_bytes, line, OKAY, beat == beats - 1);
  }
  expect("bypass read of an unwritten line", errors + cie_model_final(tick()), 0);

  errors = cie_model_ar(tick(), 1, 0x2000, 0, bus_size, INCR, 0);
  errors += memory_read(0x05, 0x2000, OKAY);
  line_of(0x2000, line);
  line[3] ^= 1;
  errors += read_beat(1, 0x2000, line, OKAY, 1);
  expect("corrupted read data is caught", errors, 1);
}

static void test_write_then_read(void)
{
  uint8_t data[64];
  uint8_t line[64];
  uint64_t strobes = bus_bytes == 64 ? 0x00000000ffff0000ull : 0xffffull;
  uint64_t line_strobes = bus_bytes == 64 ? strobes : strobes << 16;
  unsigned errors;

  /* write the second bus chunk, read accepted before the write data arrives */
  memset(data, 0xa5, sizeof data);
  errors = cie_model_aw(tick(), 2, 0x3000 + (bus_bytes == 64 ? 0 : 16), 0, bus_size, INCR, 0);
  errors += cie_model_ar(tick(), 3, 0x3000, beats - 1, bus_size, INCR, 0);
  errors += cie_model_w(tick(), data, strobes, 1);
  line_of(0x3000, line);
  memset(line + 16, 0xa5, 16);
  errors += memory_write(0x02, 0x3000, line, line_strobes, OKAY);
  errors += cie_model_b(tick(), 2, OKAY);
  errors += memory_read(0x03, 0x3000, OKAY);
  for (unsigned beat = 0; beat < beats; beat++) {
    errors += read_beat(3, 0x3000 + beat * bus_bytes, line, OKAY, beat == beats - 1);
  }
  expect("read after a write's AW sees its data", errors + cie_model_final(tick()), 0);

  /* a write accepted after a read does not change the read's data */
  line_of(0x3000, line);
  errors = cie_model_ar(tick(), 3, 0x3000, 0, bus_size, INCR, 0);
  errors += cie_model_aw(tick(), 2, 0x3000, 0, bus_size, INCR, 0);
  errors += cie_model_w(tick(), data, ~0ull >> (64 - bus_bytes), 1);
  errors += memory_read(0x03, 0x3000, OKAY);
  errors += read_beat(3, 0x3000, line, OKAY, 1);
  memset(line, 0xa5, bus_bytes);
  errors += memory_write(0x02, 0x3000, line, ~0ull >> (64 - bus_bytes), OKAY);
  errors += cie_model_b(tick(), 2, OKAY);
  expect("read before a write keeps the old data", errors + cie_model_final(tick()), 0);
}

static void test_wrong_strobes(void)
{
  uint8_t data[64];
  uint8_t line[64];
  unsigned errors;

  memset(data, 0x3c, sizeof data);
  line_of(0x4000, line);
  memset(line, 0x3c, 4);
  errors = cie_model_aw(tick(), 4, 0x4000, 0, 2, INCR, 0);
  /* WSTRB lanes outside the 4-byte container must not be written */
  errors += cie_model_w(tick(), data, 0xff, 1);
  errors += memory_write(0x04, 0x4000, line, 0xff, OKAY);
  errors += cie_model_b(tick(), 4, OKAY);
  expect("strobes outside a narrow container are caught", errors, 1);
}

static void test_error_bursts(void)
{
  uint8_t zero[64];
  unsigned errors;

  memset(zero, 0, sizeof zero);
  errors = cie_model_ar(tick(), 7, 0x5000, 1, bus_size, FIXED, 0);
  errors += cie_model_r(tick(), 7, zero, SLVERR, 0);
  errors += cie_model_r(tick(), 7, zero, SLVERR, 1);
  expect("FIXED read answered with SLVERR", errors + cie_model_final(tick()), 0);

  errors = cie_model_ar(tick(), 7, 0x5000, 2, bus_size, WRAP, 0);
  errors += memory_read(0x07, 0x5000, OKAY);
  expect("memory read for a bad WRAP is caught", errors, 1);
  cie_model_reset(tick());

  errors = cie_model_aw(tick(), 8, 0x5000, 0, 7, INCR, 0);
  errors += cie_model_w(tick(), zero, 0, 1);
  errors += cie_model_b(tick(), 8, OKAY);
  expect("OKAY for a too-wide write is caught", errors, 1);
}

static void test_metadata_area(void)
{
  uint8_t zero[64];
  unsigned errors;

  memset(zero, 0, sizeof zero);
  errors = cie_model_apb(tick(), 1, 0x020, 0x40000001u, 0xf, 0, 0);
  errors += cie_model_apb(tick(), 1, 0x024, 0x1u, 0xf, 0, 0);
  errors += cie_model_apb(tick(), 0, 0x020, 0, 0, bus_bytes == 64 ? 0x40000001u : 0x40000001u, 0);
  errors += cie_model_ar(tick(), 9, 0x0140000040ull, 0, bus_size, INCR, 0);
  errors += cie_model_r(tick(), 9, zero, SLVERR, 1);
  expect("counter area read gets SLVERR without memory", errors + cie_model_final(tick()), 0);

  errors = cie_model_aw(tick(), 9, 0x0140000080ull, 0, bus_size, INCR, 0);
  errors += cie_model_w(tick(), zero, 1, 1);
  errors += memory_write(0x09, 0x0140000080ull, zero, 1, OKAY);
  errors += cie_model_b(tick(), 9, SLVERR);
  expect("memory write into the counter area is caught", errors, 1);
  cie_model_reset(tick());
}

static void test_memory_error(void)
{
  uint8_t line[64];
  unsigned errors;

  errors = cie_model_ar(tick(), 10, 0x6000, 0, bus_size, INCR, 0);
  errors += memory_read(0x0a, 0x6000, SLVERR);
  line_of(0x6000, line);
  errors += read_beat(10, 0x6000, line, SLVERR, 1);
  expect("memory SLVERR gives SLVERR with zero data", errors + cie_model_final(tick()), 0);

  errors = cie_model_ar(tick(), 10, 0x6000, 0, bus_size, INCR, 0);
  errors += memory_read(0x0a, 0x6000, 3);
  errors += read_beat(10, 0x6000, line, OKAY, 1);
  expect("OKAY after a memory DECERR is caught", errors, 2);
}

static void test_order_and_count(void)
{
  uint8_t line_a[64];
  uint8_t line_b[64];
  unsigned errors;

  errors = cie_model_r(tick(), 11, line_a, OKAY, 1);
  expect("R without a request is caught", errors, 1);

  line_of(0x7000, line_a);
  line_of(0x7040, line_b);
  errors = cie_model_ar(tick(), 12, 0x7000, 0, bus_size, INCR, 0);
  errors += cie_model_ar(tick(), 12, 0x7040, 0, bus_size, INCR, 0);
  errors += memory_read(0x0c, 0x7040, OKAY);
  errors += memory_read(0x0d, 0x7000, OKAY);
  errors += read_beat(12, 0x7040, line_b, OKAY, 1);
  errors += read_beat(12, 0x7000, line_a, OKAY, 1);
  expect("responses out of ID order are caught", errors, 2);

  errors = cie_model_ar(tick(), 13, 0x7080, 0, bus_size, INCR, 0);
  expect("request left at end of test is caught", errors + cie_model_final(tick()), 1);
  cie_model_reset(tick());
  expect("reset drops requests in flight", cie_model_final(tick()), 0);
}

static void test_memory_hazard(void)
{
  uint8_t line[64];
  unsigned errors;

  line_of(0x8000, line);
  errors = cie_model_ar(tick(), 14, 0x8000, 0, bus_size, INCR, 0);
  errors += cie_model_aw(tick(), 15, 0x8000, 0, bus_size, INCR, 0);
  errors += cie_model_w(tick(), line, ~0ull >> (64 - bus_bytes), 1);
  errors += cie_model_mem_ar(tick(), 0x0e, 0x8000, beats - 1, bus_size, INCR, 0, 3, 0);
  errors += cie_model_mem_aw(tick(), 0x0f, 0x8000, beats - 1, bus_size, INCR, 0, 3, 0);
  expect("memory write while a read of the line is outstanding is caught", errors, 1);
  cie_model_reset(tick());
}

static void test_wrap_runs(void)
{
  uint8_t line[64];
  unsigned errors = 0;
  unsigned beat;

  if (bus_bytes != 16) {
    return;
  }

  /* 16 beats of 16 bytes from 0x9060 wrap inside 0x9000 to 0x90ff, line 0x9040 twice */
  errors += cie_model_ar(tick(), 16, 0x9060, 15, 4, WRAP, 0);
  errors += memory_read(0x10, 0x9040, OKAY);
  errors += memory_read(0x11, 0x9080, OKAY);
  errors += memory_read(0x12, 0x90c0, OKAY);
  errors += memory_read(0x13, 0x9000, OKAY);
  errors += memory_read(0x14, 0x9040, OKAY);
  for (beat = 0; beat < 16; beat++) {
    uint64_t addr = 0x9000 + ((0x60 + 16 * beat) & 0xff);

    line_of(addr, line);
    errors += read_beat(16, addr, line, OKAY, beat == 15);
  }
  expect("WRAP burst visiting its first line twice", errors + cie_model_final(tick()), 0);
}

static void test_registers(void)
{
  unsigned errors;
  uint32_t cap0 = bus_bytes == 64 ? 0x72404040u : 0x51101018u;
  uint32_t cap1 = bus_bytes == 64 ? 0x08846200u : 0x08414880u;

  errors = cie_model_apb(tick(), 0, 0x000, 0, 0, cap0, 0);
  errors += cie_model_apb(tick(), 0, 0x004, 0, 0, cap1, 0);
  errors += cie_model_apb(tick(), 0, 0x008, 0, 0, 0x00010000u, 0);
  errors += cie_model_apb(tick(), 1, 0x000, 1, 0xf, 0, 1);
  errors += cie_model_apb(tick(), 0, 0x40c, 0, 0, 0, 1);
  errors += cie_model_apb(tick(), 0, 0x0c4, 0, 0, 41, 0);
  errors += cie_model_apb(tick(), 1, 0x010, 0x0000ff00u, 0x2, 0, 1);
  errors += cie_model_apb(tick(), 1, 0x010, 0xffff0201u, 0x3, 0, 0);
  errors += cie_model_apb(tick(), 0, 0x010, 0, 0, 0x0201u, 0);
  errors += cie_model_apb(tick(), 1, 0x408, 0x00000011u, 0xf, 0, 0);
  errors += cie_model_apb(tick(), 1, 0x400, 0x5u, 0xf, 0, 1);
  errors += cie_model_apb(tick(), 1, 0x408, 0x00000010u, 0xf, 0, 0);
  errors += cie_model_apb(tick(), 0, 0x408, 0, 0, 0x10u, 0);
  expect("register map reads and refusals", errors, 0);

  errors = cie_model_apb(tick(), 0, 0x008, 0, 0, 0x00010001u, 0);
  errors += cie_model_apb(tick(), 1, 0x010, 0x0000ff00u, 0xf, 0, 0);
  expect("wrong VERSION and an accepted bad key ID are caught", errors, 2);
  cie_model_reset(tick());
}

/* the (session key, nonce) set must survive an engine reset */
static void test_nonce_set_reset(void)
{
  uint8_t key[32];
  uint8_t nonce[16];
  int repeats;

  memset(key, 0x5a, sizeof key);
  memset(nonce, 0x01, sizeof nonce);
  repeats = cie_nonce_set_add(key, nonce);
  cie_model_reset(tick());
  repeats += cie_nonce_set_add(key, nonce);
  expect("pair repeated across a reset is flagged", (unsigned)repeats, 1);
}

static unsigned apb_write(unsigned addr, uint32_t data, int pslverr)
{
  return cie_model_apb(tick(), 1, addr, data, 0xf, 0, pslverr);
}

static unsigned apb_read(unsigned addr, uint32_t data)
{
  return cie_model_apb(tick(), 0, addr, 0, 0, data, 0);
}

/* load a key as two shares and show its completion through STATUS */
static unsigned load_xts_key(unsigned slot, const uint8_t master[32], uint8_t key1[32],
                             uint8_t key2[32], int show_done)
{
  uint8_t working[32];
  unsigned errors = 0;
  unsigned word;

  for (word = 0; word < 8; word++) {
    uint32_t value = (uint32_t)master[4 * word] | ((uint32_t)master[4 * word + 1] << 8) |
                     ((uint32_t)master[4 * word + 2] << 16) | ((uint32_t)master[4 * word + 3] << 24);

    errors += apb_write(0x060 + 4 * word, 0x5a5a5a5au, 0);
    errors += apb_write(0x080 + 4 * word, value ^ 0x5a5a5a5au, 0);
  }
  errors += apb_write(0x050, 0x100 | slot, 0);
  if (show_done) {
    errors += apb_read(0x014, 0);
  }
  cie_activate_xts(master, working);
  cie_xts_key_pair(working, key1, key2);
  return errors;
}

static unsigned xts_read(unsigned id, uint64_t addr, const uint8_t key1[32], const uint8_t key2[32],
                         int flip)
{
  uint8_t cipher[64];
  uint8_t plain[64];
  unsigned errors;

  errors = cie_model_ar(tick(), id, addr, beats - 1, bus_size, INCR, 0);
  errors += memory_read(0x07, addr, OKAY);
  line_of(addr, cipher);
  cie_xts_line(0, key1, key2, addr >> 6, cipher, plain);
  plain[5] ^= (uint8_t)flip;
  for (unsigned beat = 0; beat < beats; beat++) {
    errors += read_beat(id, addr + beat * bus_bytes, plain, OKAY, beat == beats - 1);
  }
  return errors;
}

static void test_xts(void)
{
  uint8_t master[32];
  uint8_t key1[32];
  uint8_t key2[32];
  uint8_t plain[64];
  uint8_t cipher[64];
  uint8_t zero[64];
  uint64_t addr = 0x10040;
  unsigned errors;
  unsigned beat;

  for (unsigned byte = 0; byte < 32; byte++) {
    master[byte] = (uint8_t)(0x30 + 7 * byte);
  }
  memset(zero, 0, sizeof zero);
  errors = apb_write(0x400, 0x10, 0) + apb_write(0x404, 0x10, 0) + apb_write(0x408, 0x211, 0);
  errors += load_xts_key(2, master, key1, key2, 0);

  /* a line looked up while its key loads may fail */
  errors += cie_model_ar(tick(), 4, addr, beats - 1, bus_size, INCR, 0);
  for (beat = 0; beat < beats; beat++) {
    errors += cie_model_r(tick(), 4, zero, SLVERR, beat == beats - 1);
  }
  errors += apb_read(0x014, 0);
  expect("XTS line during a LOAD may fail", errors + cie_model_final(tick()), 0);

  errors = xts_read(4, addr, key1, key2, 0);
  expect("XTS read decrypts the DRAM image", errors + cie_model_final(tick()), 0);
  expect("wrong XTS plaintext is caught", xts_read(4, addr, key1, key2, 1), 1);

  /* whole-line write goes to memory as ciphertext */
  for (unsigned byte = 0; byte < 64; byte++) {
    plain[byte] = (uint8_t)(byte * 3 + 1);
  }
  cie_xts_line(1, key1, key2, addr >> 6, plain, cipher);
  errors = cie_model_aw(tick(), 5, addr, beats - 1, bus_size, INCR, 0);
  for (beat = 0; beat < beats; beat++) {
    errors += cie_model_w(tick(), plain + beat * bus_bytes, ~0ull >> (64 - bus_bytes),
                          beat == beats - 1);
  }
  cipher[9] ^= 0x40;
  errors += memory_write(0x08, addr, cipher, ~0ull, OKAY);
  errors += cie_model_b(tick(), 5, OKAY);
  expect("wrong XTS ciphertext is caught", errors, 1);
  cipher[9] ^= 0x40;

  /* partial write reads, merges and writes the whole line */
  errors = cie_model_aw(tick(), 5, addr + 16, 0, 2, INCR, 0);
  memset(zero, 0xee, sizeof zero);
  errors += cie_model_w(tick(), zero, bus_bytes == 64 ? 0xfull << 16 : 0xf, 1);
  errors += memory_read(0x09, addr, OKAY);
  line_of(addr, cipher);
  cie_xts_line(0, key1, key2, addr >> 6, cipher, plain);
  memset(plain + 16, 0xee, 4);
  cie_xts_line(1, key1, key2, addr >> 6, plain, cipher);
  errors += memory_write(0x09, addr, cipher, ~0ull, OKAY);
  errors += cie_model_b(tick(), 5, OKAY);
  errors += xts_read(6, addr, key1, key2, 0);
  expect("partial XTS write reads, merges and reads back", errors + cie_model_final(tick()), 0);

  /* a write dropped by a zeroize leaves memory unchanged */
  memset(zero, 0, sizeof zero);
  errors = cie_model_aw(tick(), 5, addr, beats - 1, bus_size, INCR, 0);
  errors += apb_write(0x050, 0x200 | 2, 0);
  for (beat = 0; beat < beats; beat++) {
    errors += cie_model_w(tick(), plain + beat * bus_bytes, ~0ull >> (64 - bus_bytes),
                          beat == beats - 1);
  }
  errors += cie_model_b(tick(), 5, SLVERR);
  errors += cie_model_ar(tick(), 6, addr, 0, bus_size, INCR, 0);
  errors += cie_model_r(tick(), 6, zero, SLVERR, 1);
  errors += apb_read(0x0a0, 0);
  errors += load_xts_key(2, master, key1, key2, 1);
  errors += xts_read(6, addr, key1, key2, 0);
  expect("zeroize drops a write, later lines fail, reload reads back",
         errors + cie_model_final(tick()), 0);

  errors = apb_write(0x410, 0x11, 0) + apb_write(0x414, 0x11, 0) + apb_write(0x418, 0x311, 0);
  errors += cie_model_ar(tick(), 6, addr + 0x1000, 0, bus_size, INCR, 0);
  errors += cie_model_r(tick(), 6, zero, OKAY, 1);
  expect("XTS line of an unloaded key must fail", errors, 1);
  cie_model_reset(tick());
}

/* a fault the model must flag, however many errors it raises */
static void expect_caught(const char *name, unsigned errors)
{
  if (errors > 0) {
    passed++;
    printf("PASS %s (%u errors)\n", name, errors);
  } else {
    failed++;
    printf("FAIL %s: not flagged\n", name);
  }
}

static unsigned llc_line_write(unsigned id, uint64_t addr, const uint8_t plain[64])
{
  unsigned errors = cie_model_aw(tick(), id, addr, beats - 1, bus_size, INCR, 0);
  unsigned beat;

  for (beat = 0; beat < beats; beat++) {
    errors += cie_model_w(tick(), plain + beat * bus_bytes, ~0ull >> (64 - bus_bytes),
                          beat == beats - 1);
  }
  return errors;
}

/* Two whole-line XTS writes to one line meet a zeroize of their key, and the engine writes one
 * of them. The dropped one answers either before the memory write data or after it. */
static unsigned xts_zeroize_pair(int second_written, int early_drop, int flip)
{
  uint8_t master[32];
  uint8_t key1[32];
  uint8_t key2[32];
  uint8_t plain[2][64];
  uint8_t cipher[2][64];
  uint8_t image[64];
  uint64_t addr = 0x10080;
  unsigned written = second_written ? 1 : 0;
  unsigned dropped = 1 - written;
  unsigned errors;
  unsigned beat;

  /* region 0 in XTS under key 2 */
  cie_model_reset(tick());
  for (unsigned byte = 0; byte < 32; byte++) {
    master[byte] = (uint8_t)(0x51 + 11 * byte);
  }
  errors = apb_write(0x400, 0x10, 0) + apb_write(0x404, 0x10, 0) + apb_write(0x408, 0x211, 0);
  errors += load_xts_key(2, master, key1, key2, 1);

  /* both writes take their data, then the key goes */
  for (unsigned byte = 0; byte < 64; byte++) {
    plain[0][byte] = (uint8_t)(byte * 5 + 2);
    plain[1][byte] = (uint8_t)(byte * 7 + 9);
  }
  cie_xts_line(1, key1, key2, addr >> 6, plain[0], cipher[0]);
  cie_xts_line(1, key1, key2, addr >> 6, plain[1], cipher[1]);
  errors += llc_line_write(5, addr, plain[0]);
  errors += llc_line_write(6, addr, plain[1]);
  errors += apb_write(0x050, 0x200 | 2, 0);

  /* the engine writes one line and answers the other with SLVERR */
  memcpy(image, cipher[written], sizeof image);
  image[17] ^= (uint8_t)flip;
  errors += cie_model_mem_aw(tick(), 0x0a, addr, beats - 1, bus_size, INCR, 0, 3, 0);
  if (early_drop) {
    errors += cie_model_b(tick(), 5 + dropped, SLVERR);
  }
  for (beat = 0; beat < beats; beat++) {
    uint64_t strobes = ~0ull >> (64 - bus_bytes);

    errors += cie_model_mem_w(tick(), image + beat * bus_bytes, strobes, beat == beats - 1);
  }
  errors += cie_model_mem_b(tick(), 0x0a, OKAY);
  if (!early_drop) {
    errors += cie_model_b(tick(), 5 + dropped, SLVERR);
  }
  errors += cie_model_b(tick(), 5 + written, OKAY);

  /* the model image must hold the written line, and a reload must read it back */
  line_of(addr, image);
  errors += memcmp(image, cipher[written], sizeof image) != 0;
  errors += load_xts_key(2, master, key1, key2, 1);
  errors += xts_read(7, addr, key1, key2, 0);
  return errors + cie_model_final(tick());
}

static void test_xts_zeroize_pair(void)
{
  expect("zeroize drops the first of two writes to a line, the second is written",
         xts_zeroize_pair(1, 0, 0), 0);
  expect("zeroize drops the first of two writes, its SLVERR comes before the memory data",
         xts_zeroize_pair(1, 1, 0), 0);
  expect("zeroize lets the first of two writes through and drops the second",
         xts_zeroize_pair(0, 0, 0), 0);
  expect_caught("wrong ciphertext for the second of two writes after a zeroize is caught",
                xts_zeroize_pair(1, 0, 0x20));
  expect_caught("wrong ciphertext for the first of two writes after a zeroize is caught",
                xts_zeroize_pair(0, 0, 0x20));
  cie_model_reset(tick());
}

int main(void)
{
  static const unsigned widths[2] = {512, 128};
  unsigned build;

  for (build = 0; build < 2; build++) {
    printf("model checks, %u-bit build\n", widths[build]);
    configure(widths[build]);
    test_bypass_read();
    cie_model_reset(tick());
    test_write_then_read();
    test_wrong_strobes();
    cie_model_reset(tick());
    test_error_bursts();
    cie_model_reset(tick());
    test_metadata_area();
    test_memory_error();
    cie_model_reset(tick());
    test_order_and_count();
    test_memory_hazard();
    test_wrap_runs();
    test_registers();
    cie_model_reset(tick());
    test_xts();
    test_xts_zeroize_pair();
  }
  test_initial_contents();
  test_nonce_set_reset();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
