/* Caen-IME model register file */

#ifndef CIE_REGS_H
#define CIE_REGS_H

#include <stdint.h>

#include "cie_ctr.h"
#include "cie_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CIE_POLICY_BYPASS 0
#define CIE_POLICY_XTS 1
#define CIE_POLICY_CTR 2

/* traffic counters at 0x100 */
enum {
  CIE_CNT_READ,
  CIE_CNT_WRITE,
  CIE_CNT_ERROR,
  CIE_CNT_BYPASS,
  CIE_CNT_XTS,
  CIE_CNT_CTR,
  CIE_CNT_TRAFFIC
};

/* fault log types the model predicts */
#define CIE_FAULT_DATA_MEMORY 6
#define CIE_FAULT_KEY_WAIT 8

/* key-wait outcome of a lookup: none, only through a health alarm, or mixed with other causes */
enum { CIE_WAIT_NONE, CIE_WAIT_ALARM, CIE_WAIT_MIXED };

typedef struct {
  uint64_t line_addr;
  unsigned id;
  unsigned key_slot;
  int slot_known;
  int write;
  unsigned type;
} cie_fault_t;

typedef struct {
  int policy;
  unsigned key_id;
  int access_fault;
  int key_fault;
  int key_either;
  int key_wait;
  int key_new;
  unsigned key_generation;
  uint8_t key1[32];
  uint8_t key2[32];
} cie_line_attr_t;

void cie_regs_init(const cie_model_config_t *config);
void cie_regs_reset(void);
cie_line_attr_t cie_regs_lookup(uint64_t line_addr);
unsigned cie_regs_apb(uint64_t time, int write, unsigned addr, uint32_t wdata, unsigned strb,
                      uint32_t prdata, int pslverr);
void cie_regs_apb_setup(void);
void cie_regs_note_memory_error(void);
void cie_regs_key_used(unsigned key_id, unsigned generation);
void cie_regs_entropy(int raw_bit);

void cie_regs_tree_epoch(const uint8_t epoch[CIE_EPOCH_BYTES]);
unsigned cie_regs_tree_serial(void);
int cie_regs_tree_known(void);
int cie_regs_ctr_keys(unsigned key_id, unsigned generation, uint8_t data_key[CIE_KEY_BYTES],
                      uint8_t tree_key[CIE_KEY_BYTES]);
int cie_regs_tree_key(uint8_t tree_key[CIE_KEY_BYTES]);
void cie_regs_ctr_used(unsigned key_id, unsigned generation);
void cie_regs_layout(cie_ctr_layout_t *layout);
void cie_regs_ctr_doubt(void);
int cie_regs_ctr_in_doubt(void);
void cie_regs_tag_mismatch(uint64_t time, unsigned key_id);

unsigned cie_regs_fault_detect(uint64_t time, const cie_fault_t *fault);
void cie_regs_fault_settle(uint64_t time, unsigned serial);
void cie_regs_fault_doubt(void);
void cie_regs_ctr_looked_up(void);

/* provided by the transaction model */
void cie_model_counter_bounds(int counter, uint32_t *lower, uint32_t *upper);
void cie_model_counter_snapshot(uint32_t lower[CIE_CNT_TRAFFIC]);
unsigned cie_model_settings_changed(uint64_t time);
void cie_model_key_dropped(uint64_t time, unsigned key_id);
void cie_model_tree_dropped(uint64_t time);

#ifdef __cplusplus
}
#endif

#endif
