/* Caen-IME model DPI-C bindings */

#include "cie_crypto.h"
#include "cie_model.h"

#include <svdpi.h>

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

#ifdef __cplusplus
}
#endif
