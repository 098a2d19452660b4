/* Caen-IME model DPI-C bindings */

#include "cie_crypto.h"
#include "cie_ctr.h"
#include "cie_model.h"

#include <svdpi.h>
#include <string.h>

#define MAX_BUS_BYTES 64

#ifdef __cplusplus
extern "C" {
#endif

static unsigned bus_bytes;

static void unpack(const svBitVecVal *words, uint8_t *bytes)
{
  unsigned lane;

  for (lane = 0; lane < bus_bytes; lane++) {
    bytes[lane] = (uint8_t)(words[lane / 4] >> (8 * (lane % 4)));
  }
}

void cie_dpi_init(unsigned data_w, unsigned axi_id_w, unsigned trackers, unsigned key_ids,
                  unsigned regions, unsigned pages_log2, unsigned tree_levels,
                  unsigned mask_order, unsigned aes_lanes, unsigned walk_slots)
{
  cie_model_config_t config;

  config.data_w = data_w;
  config.axi_id_w = axi_id_w;
  config.trackers = trackers;
  config.key_ids = key_ids;
  config.regions = regions;
  config.pages_log2 = pages_log2;
  config.tree_levels = tree_levels;
  config.mask_order = mask_order;
  config.aes_lanes = aes_lanes;
  config.walk_slots = walk_slots;
  bus_bytes = data_w / 8 > MAX_BUS_BYTES ? MAX_BUS_BYTES : data_w / 8;
  cie_model_init(&config);
}

void cie_dpi_reset(uint64_t time)
{
  cie_model_reset(time);
}

unsigned cie_dpi_apb(uint64_t time, int write, unsigned addr, unsigned wdata, unsigned strb,
                     unsigned prdata, int pslverr)
{
  return cie_model_apb(time, write, addr, wdata, strb, prdata, pslverr);
}

void cie_dpi_apb_setup(void)
{
  cie_model_apb_setup();
}

void cie_dpi_counter_tick(void)
{
  cie_model_counter_tick();
}

unsigned cie_dpi_ar(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                    unsigned burst, int lock)
{
  return cie_model_ar(time, id, addr, len, size, burst, lock);
}

unsigned cie_dpi_aw(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                    unsigned burst, int lock)
{
  return cie_model_aw(time, id, addr, len, size, burst, lock);
}

unsigned cie_dpi_w(uint64_t time, const svBitVecVal *data, uint64_t strb, int last)
{
  uint8_t bytes[MAX_BUS_BYTES];

  unpack(data, bytes);
  return cie_model_w(time, bytes, strb, last);
}

unsigned cie_dpi_r(uint64_t time, unsigned id, const svBitVecVal *data, unsigned resp, int last)
{
  uint8_t bytes[MAX_BUS_BYTES];

  unpack(data, bytes);
  return cie_model_r(time, id, bytes, resp, last);
}

unsigned cie_dpi_b(uint64_t time, unsigned id, unsigned resp)
{
  return cie_model_b(time, id, resp);
}

unsigned cie_dpi_mem_ar(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                        unsigned burst, unsigned lock, unsigned cache, unsigned prot)
{
  return cie_model_mem_ar(time, id, addr, len, size, burst, lock, cache, prot);
}

unsigned cie_dpi_mem_r(uint64_t time, unsigned id, const svBitVecVal *data, unsigned resp,
                       int last)
{
  uint8_t bytes[MAX_BUS_BYTES];

  unpack(data, bytes);
  return cie_model_mem_r(time, id, bytes, resp, last);
}

unsigned cie_dpi_mem_aw(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                        unsigned burst, unsigned lock, unsigned cache, unsigned prot)
{
  return cie_model_mem_aw(time, id, addr, len, size, burst, lock, cache, prot);
}

unsigned cie_dpi_mem_w(uint64_t time, const svBitVecVal *data, uint64_t strb, int last)
{
  uint8_t bytes[MAX_BUS_BYTES];

  unpack(data, bytes);
  return cie_model_mem_w(time, bytes, strb, last);
}

unsigned cie_dpi_mem_b(uint64_t time, unsigned id, unsigned resp)
{
  return cie_model_mem_b(time, id, resp);
}

unsigned cie_dpi_final(uint64_t time)
{
  return cie_model_final(time);
}

uint64_t cie_dpi_response_count(void)
{
  return cie_model_response_count();
}

unsigned cie_dpi_outstanding(void)
{
  return cie_model_outstanding();
}

void cie_dpi_entropy(int raw_bit)
{
  cie_model_entropy(raw_bit);
}

/* XTS helpers for the testbench's own shadow, independent of the model's state */
static void unpack_bytes(const svBitVecVal *words, uint8_t *bytes, unsigned count)
{
  unsigned i;

  for (i = 0; i < count; i++) {
    bytes[i] = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
  }
}

static void pack_bytes(const uint8_t *bytes, svBitVecVal *words, unsigned count)
{
  unsigned i;

  for (i = 0; i < count / 4; i++) {
    words[i] = (svBitVecVal)bytes[4 * i] | ((svBitVecVal)bytes[4 * i + 1] << 8) |
               ((svBitVecVal)bytes[4 * i + 2] << 16) | ((svBitVecVal)bytes[4 * i + 3] << 24);
  }
}

int cie_dpi_xts_key_pair(const svBitVecVal *master, svBitVecVal *key1, svBitVecVal *key2)
{
  uint8_t master_bytes[CIE_KEY_BYTES];
  uint8_t working[CIE_KEY_BYTES];
  uint8_t key1_bytes[CIE_KEY_BYTES];
  uint8_t key2_bytes[CIE_KEY_BYTES];
  int status;

  unpack_bytes(master, master_bytes, CIE_KEY_BYTES);
  status = cie_activate_xts(master_bytes, working);
  status |= cie_xts_key_pair(working, key1_bytes, key2_bytes);
  pack_bytes(key1_bytes, key1, CIE_KEY_BYTES);
  pack_bytes(key2_bytes, key2, CIE_KEY_BYTES);
  return status;
}

int cie_dpi_xts_line(int encrypt, const svBitVecVal *key1, const svBitVecVal *key2,
                     uint64_t line_addr, const svBitVecVal *in, svBitVecVal *out)
{
  uint8_t key1_bytes[CIE_KEY_BYTES];
  uint8_t key2_bytes[CIE_KEY_BYTES];
  uint8_t in_bytes[CIE_LINE_BYTES];
  uint8_t out_bytes[CIE_LINE_BYTES];
  int status;

  unpack_bytes(key1, key1_bytes, CIE_KEY_BYTES);
  unpack_bytes(key2, key2_bytes, CIE_KEY_BYTES);
  unpack_bytes(in, in_bytes, CIE_LINE_BYTES);
  status = cie_xts_line(encrypt, key1_bytes, key2_bytes, line_addr, in_bytes, out_bytes);
  pack_bytes(out_bytes, out, CIE_LINE_BYTES);
  return status;
}

uint64_t cie_dpi_dram_word(uint64_t addr)
{
  return cie_model_splitmix64(addr);
}

int cie_dpi_nonce_add(const svBitVecVal *key, const svBitVecVal *nonce)
{
  uint8_t key_bytes[CIE_KEY_BYTES];
  uint8_t nonce_bytes[CIE_BLOCK_BYTES];
  unsigned i;

  for (i = 0; i < CIE_KEY_BYTES; i++) {
    key_bytes[i] = (uint8_t)(key[i / 4] >> (8 * (i % 4)));
  }
  for (i = 0; i < CIE_BLOCK_BYTES; i++) {
    nonce_bytes[i] = (uint8_t)(nonce[i / 4] >> (8 * (i % 4)));
  }
  return cie_nonce_set_add(key_bytes, nonce_bytes);
}

/* Counter mode. The tree epoch is drawn inside the engine, so the testbench must hand it over
 * after every tree initialization before counter-mode writes can be checked. */
void cie_dpi_tree_epoch(const svBitVecVal *epoch)
{
  uint8_t bytes[CIE_EPOCH_BYTES];

  unpack_bytes(epoch, bytes, CIE_EPOCH_BYTES);
  cie_model_tree_epoch(bytes);
}

int cie_dpi_tree_epoch_known(svBitVecVal *epoch)
{
  uint8_t bytes[CIE_EPOCH_BYTES];
  int known = cie_model_tree_epoch_known(bytes);

  pack_bytes(bytes, epoch, CIE_EPOCH_BYTES);
  return known;
}

uint64_t cie_dpi_nonce_count(void)
{
  return cie_model_nonce_count();
}

int cie_dpi_ctr_counter(uint64_t line_addr, uint64_t *major, int *minor)
{
  unsigned value;
  int written = cie_model_ctr_counter(line_addr, major, &value);

  *minor = (int)value;
  return written;
}

uint64_t cie_dpi_ctr_unchecked(void)
{
  return cie_model_ctr_unchecked();
}

uint64_t cie_dpi_ctr_jobs(void)
{
  return cie_model_ctr_jobs();
}

unsigned cie_dpi_ctr_image_check(uint64_t time)
{
  return cie_model_ctr_image_check(time);
}

/* helpers for DRAM attacks that must stay self-consistent */
int cie_dpi_ctr_working_key(const svBitVecVal *master, const svBitVecVal *epoch,
                            svBitVecVal *working)
{
  uint8_t master_bytes[CIE_KEY_BYTES];
  uint8_t epoch_bytes[CIE_EPOCH_BYTES];
  uint8_t working_bytes[CIE_KEY_BYTES];
  int status;

  unpack_bytes(master, master_bytes, CIE_KEY_BYTES);
  unpack_bytes(epoch, epoch_bytes, CIE_EPOCH_BYTES);
  status = cie_activate_ctr(master_bytes, epoch_bytes, working_bytes);
  pack_bytes(working_bytes, working, CIE_KEY_BYTES);
  return status;
}

int cie_dpi_ctr_line_seal(const svBitVecVal *data_key, uint64_t line_addr, uint64_t major,
                          int minor, const svBitVecVal *plain, svBitVecVal *cipher,
                          svBitVecVal *tag)
{
  uint8_t key_bytes[CIE_KEY_BYTES];
  uint8_t session[CIE_KEY_BYTES];
  uint8_t plain_bytes[CIE_LINE_BYTES];
  uint8_t cipher_bytes[CIE_LINE_BYTES];
  uint8_t tag_bytes[CIE_TAG_BYTES];
  int status;

  unpack_bytes(data_key, key_bytes, CIE_KEY_BYTES);
  unpack_bytes(plain, plain_bytes, CIE_LINE_BYTES);
  status = cie_ctr_line_key(key_bytes, line_addr >> 6, major, session);
  status |= cie_ctr_line_seal(session, (unsigned)(line_addr & 63), (unsigned)minor, plain_bytes,
                              cipher_bytes, tag_bytes);
  pack_bytes(cipher_bytes, cipher, CIE_LINE_BYTES);
  pack_bytes(tag_bytes, tag, CIE_TAG_BYTES);
  return status;
}

static void pack_tag(const uint8_t tag[CIE_META_TAG_BYTES], svBitVecVal *words)
{
  uint8_t bytes[CIE_TAG_BYTES];

  memcpy(bytes, tag, CIE_META_TAG_BYTES);
  bytes[CIE_META_TAG_BYTES] = 0;
  pack_bytes(bytes, words, CIE_TAG_BYTES);
}

int cie_dpi_ctr_block_tag(const svBitVecVal *tree_key, uint64_t page, const svBitVecVal *block,
                          svBitVecVal *tag)
{
  uint8_t key_bytes[CIE_KEY_BYTES];
  uint8_t block_bytes[CIE_LINE_BYTES];
  uint8_t tag_bytes[CIE_META_TAG_BYTES];
  int status;

  unpack_bytes(tree_key, key_bytes, CIE_KEY_BYTES);
  unpack_bytes(block, block_bytes, CIE_LINE_BYTES);
  status = cie_ctr_block_tag(key_bytes, page, block_bytes, tag_bytes);
  pack_tag(tag_bytes, tag);
  return status;
}

int cie_dpi_ctr_node_tag(const svBitVecVal *tree_key, int level, uint64_t index,
                         const svBitVecVal *node, svBitVecVal *tag)
{
  uint8_t key_bytes[CIE_KEY_BYTES];
  uint8_t node_bytes[CIE_LINE_BYTES];
  uint8_t tag_bytes[CIE_META_TAG_BYTES];
  int status;

  unpack_bytes(tree_key, key_bytes, CIE_KEY_BYTES);
  unpack_bytes(node, node_bytes, CIE_LINE_BYTES);
  status = cie_ctr_node_tag(key_bytes, (unsigned)level, index, node_bytes, tag_bytes);
  pack_tag(tag_bytes, tag);
  return status;
}

uint64_t cie_dpi_ctr_node_addr(uint64_t tree_base, int pages_log2, int levels, int level,
                               uint64_t index)
{
  cie_ctr_layout_t layout;

  memset(&layout, 0, sizeof layout);
  layout.pages_log2 = (unsigned)pages_log2;
  layout.levels = (unsigned)levels;
  layout.tree_base = tree_base;
  return cie_ctr_node_addr(&layout, (unsigned)level, index);
}

#ifdef __cplusplus
}
#endif
