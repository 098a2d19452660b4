/* Caen-IME transaction-level model */

#ifndef CIE_MODEL_H
#define CIE_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  unsigned data_w;
  unsigned axi_id_w;
  unsigned trackers;
  unsigned key_ids;
  unsigned regions;
  unsigned pages_log2;
  unsigned tree_levels;
  unsigned mask_order;
  unsigned aes_lanes;
  unsigned walk_slots;
} cie_model_config_t;

/* Every call that observes a port event returns the number of errors it found
 * and prints one line per error. Byte k of a data argument is AXI lane k. */
void cie_model_init(const cie_model_config_t *config);
void cie_model_reset(uint64_t time);

unsigned cie_model_apb(uint64_t time, int write, unsigned addr, uint32_t wdata, unsigned strb,
                       uint32_t prdata, int pslverr);
void cie_model_apb_setup(void);
void cie_model_counter_tick(void);

unsigned cie_model_ar(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                      unsigned burst, int lock);
unsigned cie_model_aw(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                      unsigned burst, int lock);
unsigned cie_model_w(uint64_t time, const uint8_t *data, uint64_t strb, int last);
unsigned cie_model_r(uint64_t time, unsigned id, const uint8_t *data, unsigned resp, int last);
unsigned cie_model_b(uint64_t time, unsigned id, unsigned resp);

unsigned cie_model_mem_ar(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                          unsigned burst, unsigned lock, unsigned cache, unsigned prot);
unsigned cie_model_mem_r(uint64_t time, unsigned id, const uint8_t *data, unsigned resp, int last);
unsigned cie_model_mem_aw(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                          unsigned burst, unsigned lock, unsigned cache, unsigned prot);
unsigned cie_model_mem_w(uint64_t time, const uint8_t *data, uint64_t strb, int last);
unsigned cie_model_mem_b(uint64_t time, unsigned id, unsigned resp);

unsigned cie_model_final(uint64_t time);
uint64_t cie_model_response_count(void);
unsigned cie_model_outstanding(void);

void cie_model_entropy(int raw_bit);

void cie_model_tree_epoch(const uint8_t epoch[12]);
int cie_model_tree_epoch_known(uint8_t epoch[12]);
uint64_t cie_model_nonce_count(void);
int cie_model_ctr_counter(uint64_t line_addr, uint64_t *major, unsigned *minor);
uint64_t cie_model_ctr_unchecked(void);
uint64_t cie_model_ctr_jobs(void);
int cie_model_ctr_job_running(void);
int cie_model_ctr_overflow_possible(void);
unsigned cie_model_ctr_image_check(uint64_t time);
unsigned cie_model_key_waiters(void);

uint64_t cie_model_splitmix64(uint64_t addr);
void cie_model_plain_line(uint64_t line_addr, uint8_t line[64], uint64_t *known);

#ifdef __cplusplus
}
#endif

#endif
