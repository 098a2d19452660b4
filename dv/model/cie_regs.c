/* Caen-IME model register file */

#include "cie_regs.h"

#include "cie_crypto.h"

#include <inttypes.h>
#include <stdio.h>
#include <string.h>

#define PAGE_SHIFT 12
#define MAX_REGIONS 64
#define MAX_KEY_IDS 64
#define MAX_SLOTS (MAX_KEY_IDS + 1)
#define SHARE_WORDS 8

#define REG_CAP0 0x000u
#define REG_CAP1 0x004u
#define REG_VERSION 0x008u
#define REG_DEFAULT_POLICY 0x010u
#define REG_STATUS 0x014u
#define REG_IRQ_STATUS 0x018u
#define REG_IRQ_ENABLE 0x01Cu
#define REG_CTR_BASE_LO 0x020u
#define REG_PROT_BASE_HI 0x03Cu
#define REG_KEY_WAIT_LIMIT 0x040u
#define REG_TREE_CMD 0x044u
#define REG_KEY_CMD 0x050u
#define REG_KEY_STATUS 0x054u
#define REG_LOCKDOWN_EN_LO 0x058u
#define REG_LOCKDOWN_EN_HI 0x05Cu
#define REG_KEY_SHARE0 0x060u
#define REG_KEY_SHARE1 0x080u
#define REG_KEY_SHARE1_LAST 0x09Cu
#define REG_KEY_VALID_LO 0x0A0u
#define REG_KEY_VALID_HI 0x0A4u
#define REG_KEY_LOCKED_LO 0x0A8u
#define REG_KEY_BUSY_LO 0x0B0u
#define REG_KEY_CTR_VALID_HI 0x0BCu
#define REG_ENTROPY_CFG 0x0C0u
#define REG_RCT_CUTOFF 0x0C4u
#define REG_APT_CUTOFF 0x0C8u
#define REG_RESEED_INTERVAL 0x0CCu
#define REG_HEALTH_STATUS 0x0D0u
#define REG_HEALTH_CTRL 0x0D4u
#define REG_FAULT_COUNT 0x0E0u
#define REG_FAULT_DATA0 0x0E4u
#define REG_FAULT_DATA1 0x0E8u
#define REG_FAULT_POP 0x0ECu
#define REG_COUNTER_BASE 0x100u
#define REG_COUNTER_LAST 0x130u
#define REG_REGION_BASE 0x400u
#define REG_REGION_STRIDE 16u
#define VERSION_VALUE 0x00010000u

#define KEY_OP_LOAD 1u
#define KEY_OP_ZEROIZE 2u

#define STATUS_TREE_READY 0x01u
#define STATUS_TREE_FAILED 0x02u
#define STATUS_HEALTH_ALARM 0x04u
#define STATUS_STARTUP_DONE 0x08u
#define STATUS_KEY_BUSY 0x10u
#define STATUS_TREE_INIT_BUSY 0x20u
#define KEY_STATUS_TREE_VALID 0x01u
#define IRQ_KEY_DONE 0x08u

#define IRQ_FAULT_LOGGED 0x02u
#define IRQ_FAULT_LOST 0x04u
#define IRQ_LOCKDOWN 0x10u
#define COUNTER_CTR_FIRST 6
#define COUNTER_KEY_MISSES 11
#define REG_CNT_OVERFLOWS 0x130u
#define IRQ_TREE_FAILED 0x20u
#define IRQ_REENC_DONE 0x40u

#define FAULT_ENTRIES 16u
#define FAULT_LOST_MAX 65535u
#define FAULT_RECORDS 64u

/* A request's fault entry must be in the log this long after its line's response (ns) */
#define FAULT_SETTLE_TIME 40u

/* A healthy raw bit never holds one value this long, a stuck one trips the repetition test. */
#define STUCK_ENTROPY_CYCLES 40

enum { AREA_CTR, AREA_TAG, AREA_TREE, AREA_PROT, AREAS };

/* An outcome the specification leaves to timing is taken from the engine. */
enum { EXPECT_OKAY, EXPECT_ERROR, EXPECT_EITHER };

typedef struct {
  uint32_t region_base[MAX_REGIONS];
  uint32_t region_limit[MAX_REGIONS];
  uint32_t region_cfg[MAX_REGIONS];
  uint32_t default_policy;
  uint32_t irq_enable;
  uint32_t area_lo[AREAS];
  uint32_t area_hi[AREAS];
  uint32_t key_wait_limit;
  uint32_t lockdown[2];
  uint32_t entropy_cfg;
  uint32_t rct_cutoff;
  uint32_t apt_cutoff;
  uint32_t reseed_interval;
} regs_t;

/* what has happened since reset that makes a dynamic register bit unpredictable */
typedef struct {
  int tree_started;
  int load_started;
  int zeroize_started;
  int memory_errors;
  int health_alarm;
  int locked;
  int ctr_lookups;
} history_t;

/* A key slot as far as the ports have shown it. A lookup during LOADING may find the key or not. */
enum { KEY_EMPTY, KEY_LOADING, KEY_READY };

typedef struct {
  int state;
  unsigned generation;
  int pair_used;
  uint8_t key1[CIE_KEY_BYTES];
  uint8_t key2[CIE_KEY_BYTES];

  /* counter-mode working key */
  int ctr_state;
  int ctr_doubt;
  int ctr_used;
  int locked;
  unsigned ctr_generation;
  uint8_t master[CIE_KEY_BYTES];

  /* the key before the last zeroize, for writes that had taken their counter and complete */
  int previous_valid;
  unsigned previous_generation;
  uint8_t previous_master[CIE_KEY_BYTES];
} key_slot_t;

/* The tree as far as the ports have shown it. INIT lasts until a STATUS read or an accepted
 * LOAD shows that the initialization has ended. */
enum { TREE_NONE, TREE_INIT, TREE_READY };

typedef struct {
  int state;
  int failed;
  int failed_before_init;
  int doubt;
  unsigned serial;
  int epoch_known;
  uint8_t epoch[CIE_EPOCH_BYTES];
} tree_t;

typedef struct {
  uint32_t shares[2][SHARE_WORDS];
  key_slot_t slots[MAX_SLOTS];
  int load_running;
  unsigned load_slot;
  int last_load_known;
  int irq_done_clear;
  int alarm_possible;
  int alarm_cleared;
  unsigned stuck_cycles;
  int last_raw_bit;
} keys_t;

/* A fault seen at the ports, logged by the engine at some time from earliest to latest. Records
 * are kept in the order the model saw them, and the engine's order may differ while their
 * windows overlap. */
typedef struct {
  cie_fault_t fault;
  unsigned serial;
  uint64_t earliest;
  uint64_t latest;
  int settled;
  int kept;
  int confirmed;
  int folded;
} fault_record_t;

/* Interrupt bit fed by fault events: set for sure after a logged event that started after the
 * last clear, clear for sure when every event ended before it. */
typedef struct {
  uint64_t clear_time;
  uint64_t done_earliest;
  uint64_t done_latest;
  int done_any;
  int loose;
} fault_irq_t;

typedef struct {
  fault_record_t records[FAULT_RECORDS];
  unsigned count;
  unsigned serial;
  uint32_t lost;
  int loose;
  uint32_t seen[2];
  unsigned seen_valid;
  fault_irq_t logged;
  fault_irq_t overflow;
} fault_log_t;

static cie_model_config_t config;
static regs_t regs;
static history_t history;
static keys_t keys;
static tree_t tree;
static fault_log_t faults;
static uint32_t counter_setup[CIE_CNT_TRAFFIC];
static uint64_t overflow_base;

static unsigned report_value(uint64_t time, const char *channel, unsigned addr, const char *what,
                             uint64_t expected, uint64_t actual)
{
  printf("cie_scoreboard: ERROR t=%" PRIu64 " %s id=0x00 addr=0x%010x %s expected=0x%" PRIx64
         " actual=0x%" PRIx64 "\n",
         time, channel, addr, what, expected, actual);
  fflush(stdout);
  return 1;
}

void cie_regs_init(const cie_model_config_t *new_config)
{
  config = *new_config;
  cie_regs_reset();
}

static void keys_reset(void)
{
  unsigned generations[MAX_SLOTS];
  unsigned ctr_generations[MAX_SLOTS];
  unsigned serial = tree.serial;
  unsigned slot;

  /* generations survive, so that a key seen before the reset never counts as cached after it */
  for (slot = 0; slot < MAX_SLOTS; slot++) {
    generations[slot] = keys.slots[slot].generation + 1;
    ctr_generations[slot] = keys.slots[slot].ctr_generation + 1;
  }
  memset(&keys, 0, sizeof keys);
  for (slot = 0; slot < MAX_SLOTS; slot++) {
    keys.slots[slot].generation = generations[slot];
    keys.slots[slot].ctr_generation = ctr_generations[slot];
  }

  /* the root is cleared, so the serial moves on as at a tree initialization */
  memset(&tree, 0, sizeof tree);
  tree.serial = serial + 1;
  keys.irq_done_clear = 1;
  keys.last_raw_bit = -1;
}

void cie_regs_reset(void)
{
  keys_reset();
  memset(&regs, 0, sizeof regs);
  memset(&history, 0, sizeof history);
  memset(&faults, 0, sizeof faults);
  memset(counter_setup, 0, sizeof counter_setup);
  overflow_base = cie_model_ctr_jobs();
  regs.key_wait_limit = 4096;
  regs.entropy_cfg = 0x00000808;
  regs.rct_cutoff = 41;
  regs.apt_cutoff = 793;
  regs.reseed_interval = 1048576;
}

void cie_regs_note_memory_error(void)
{
  history.memory_errors++;
}

void cie_regs_key_used(unsigned key_id, unsigned generation)
{
  if (key_id < MAX_KEY_IDS && keys.slots[key_id].generation == generation) {
    keys.slots[key_id].pair_used = 1;
  }
}

void cie_regs_entropy(int raw_bit)
{
  if (raw_bit == keys.last_raw_bit) {
    keys.stuck_cycles++;
  } else {
    keys.stuck_cycles = 1;
    keys.last_raw_bit = raw_bit;
  }
  if (keys.stuck_cycles >= STUCK_ENTROPY_CYCLES) {
    keys.alarm_possible = 1;
    keys.alarm_cleared = 0;
    history.health_alarm = 1;
  }
}

/* Key slots */

static void master_key(uint8_t key[CIE_KEY_BYTES])
{
  unsigned byte;

  for (byte = 0; byte < CIE_KEY_BYTES; byte++) {
    uint32_t word = keys.shares[0][byte / 4] ^ keys.shares[1][byte / 4];

    key[byte] = (uint8_t)(word >> (8 * (byte % 4)));
  }
}

/* Requests in flight on a key that goes away may complete or fail. */
static void slot_drop(uint64_t time, unsigned slot)
{
  key_slot_t *key = &keys.slots[slot];

  if (key->state != KEY_EMPTY) {
    cie_model_key_dropped(time, slot);
  }
  key->previous_valid = key->ctr_state != KEY_EMPTY;
  key->previous_generation = key->ctr_generation;
  memcpy(key->previous_master, key->master, CIE_KEY_BYTES);
  key->state = KEY_EMPTY;
  key->generation++;
  key->pair_used = 0;
  key->ctr_state = KEY_EMPTY;
  key->ctr_generation++;
  key->ctr_used = 0;
}

/* Every counter-mode working key goes, the root clears, and lines in flight may fail. */
static void tree_init_start(uint64_t time)
{
  unsigned slot;

  /* no session key survives the new epoch, so XTS pairs are derived again */
  for (slot = 0; slot < MAX_SLOTS; slot++) {
    keys.slots[slot].ctr_state = KEY_EMPTY;
    keys.slots[slot].ctr_generation++;
    keys.slots[slot].ctr_used = 0;
    keys.slots[slot].pair_used = 0;
    keys.slots[slot].previous_valid = 0;
  }
  keys.slots[config.key_ids].state = KEY_EMPTY;
  tree.state = TREE_INIT;
  tree.failed_before_init = tree.failed || tree.doubt;
  tree.failed = 0;
  tree.doubt = 0;
  tree.serial++;
  tree.epoch_known = 0;
  cie_model_tree_dropped(time);
}

static void load_start(uint64_t time, unsigned slot)
{
  uint8_t master[CIE_KEY_BYTES];
  uint8_t working[CIE_KEY_BYTES];

  keys.load_running = 1;
  keys.load_slot = slot;
  keys.last_load_known = 1;
  master_key(master);

  /* a LOAD is refused while a tree initialization runs, so its acceptance shows the end */
  if (tree.state == TREE_INIT) {
    tree.state = TREE_READY;
  }
  if (slot == config.key_ids) {
    key_slot_t *key = &keys.slots[slot];

    if (key->state != KEY_EMPTY) {
      tree.doubt = 1;
    }
    key->state = KEY_LOADING;
    key->ctr_state = KEY_LOADING;
    key->ctr_generation++;
    memcpy(key->master, master, CIE_KEY_BYTES);
  }
  if (slot < config.key_ids) {
    key_slot_t *key = &keys.slots[slot];

    slot_drop(time, slot);
    memcpy(key->master, master, CIE_KEY_BYTES);
    key->ctr_state = tree.state == TREE_READY ? KEY_LOADING : KEY_EMPTY;
    key->ctr_doubt = 0;
    if (cie_activate_xts(master, working) != 0 ||
        cie_xts_key_pair(working, key->key1, key->key2) != 0) {
      printf("cie_scoreboard: ERROR t=%" PRIu64 " key slot %u: XTS key pair not computed\n", time,
             slot);
    }
    key->state = KEY_LOADING;
  }
  memset(keys.shares, 0, sizeof keys.shares);
}

static void load_finished(void)
{
  keys.load_running = 0;
  keys.irq_done_clear = 0;
  if (keys.load_slot <= config.key_ids && keys.slots[keys.load_slot].state == KEY_LOADING) {
    keys.slots[keys.load_slot].state = KEY_READY;
  }
  if (keys.load_slot <= config.key_ids && keys.slots[keys.load_slot].ctr_state == KEY_LOADING) {
    keys.slots[keys.load_slot].ctr_state = KEY_READY;
  }
}

static void zeroize(uint64_t time, unsigned slot)
{
  if (keys.load_running && (keys.load_slot == slot || slot == config.key_ids)) {
    keys.last_load_known = 0;
  }
  if (slot < config.key_ids) {
    slot_drop(time, slot);
    keys.slots[slot].locked = 0;
  } else {
    tree_init_start(time);
  }
}

/* Learn what a register read shows about a LOAD in flight and the health alarm. */
static void observe_read(unsigned addr, uint32_t prdata)
{
  unsigned slot;

  if (addr == REG_STATUS) {
    if (keys.load_running && !(prdata & STATUS_KEY_BUSY)) {
      load_finished();
    }
    if (tree.state == TREE_INIT && (prdata & STATUS_TREE_READY) &&
        !(prdata & STATUS_TREE_INIT_BUSY)) {
      tree.state = TREE_READY;
    }
    /* the old tree's failed bit stays set until its initialization ends */
    if ((prdata & STATUS_TREE_FAILED) && tree.state != TREE_INIT) {
      tree.failed = 1;
    }
    if (keys.alarm_cleared && (prdata & STATUS_STARTUP_DONE) && !(prdata & STATUS_HEALTH_ALARM) &&
        keys.stuck_cycles < STUCK_ENTROPY_CYCLES) {
      keys.alarm_possible = 0;
      keys.alarm_cleared = 0;
    }
  }
  if (addr == REG_IRQ_STATUS && (prdata & IRQ_KEY_DONE)) {
    if (keys.load_running && keys.irq_done_clear) {
      load_finished();
    }
    keys.irq_done_clear = 0;
  }
  if (addr == REG_KEY_STATUS && (prdata & KEY_STATUS_TREE_VALID) &&
      keys.slots[config.key_ids].ctr_state == KEY_LOADING) {
    if (keys.load_running && keys.load_slot == config.key_ids) {
      load_finished();
    }
    keys.slots[config.key_ids].state = KEY_READY;
    keys.slots[config.key_ids].ctr_state = KEY_READY;
  }
  if (addr == REG_KEY_CTR_VALID_HI - 4 || addr == REG_KEY_CTR_VALID_HI) {
    for (slot = 0; slot < 32; slot++) {
      unsigned key_id = slot + (addr == REG_KEY_CTR_VALID_HI ? 32 : 0);
      key_slot_t *key = &keys.slots[key_id];

      if (key_id >= config.key_ids || key->ctr_state != KEY_LOADING) {
        continue;
      }
      if ((prdata >> slot) & 1) {
        key->ctr_state = KEY_READY;
        key->ctr_doubt = 0;
      } else if (!keys.load_running || keys.load_slot != key_id) {
        key->ctr_state = KEY_EMPTY;
      }
    }
  }
  if (addr == REG_KEY_VALID_LO || addr == REG_KEY_VALID_HI) {
    for (slot = 0; slot < 32; slot++) {
      unsigned key_id = slot + (addr == REG_KEY_VALID_HI ? 32 : 0);
      key_slot_t *key = &keys.slots[key_id];

      if (key_id >= config.key_ids || key->state != KEY_LOADING) {
        continue;
      }
      if ((prdata >> slot) & 1) {
        if (keys.load_running && keys.load_slot == key_id) {
          load_finished();
        }
        key->state = KEY_READY;
      } else if (!keys.load_running) {
        key->state = KEY_EMPTY;
      }
    }
  }
}

void cie_regs_apb_setup(void)
{
  cie_model_counter_snapshot(counter_setup);
}

/* Line lookup */

static unsigned area_log2(int area)
{
  static const unsigned extra[AREAS] = {6, 9, 4, PAGE_SHIFT};

  return config.pages_log2 + extra[area];
}

static uint32_t area_lo_mask(int area)
{
  unsigned shift = area_log2(area);

  return (shift >= 32 ? 0u : ~((1u << shift) - 1)) | 1u;
}

static uint32_t area_hi_mask(int area)
{
  unsigned shift = area_log2(area);

  return shift <= 32 ? 0xffu : 0xffu & ~((1u << (shift - 32)) - 1);
}

static int area_hit(int area, uint64_t addr)
{
  unsigned shift = area_log2(area);
  uint64_t base = ((uint64_t)(regs.area_hi[area] & 0xff) << 32) | (regs.area_lo[area] & ~1u);

  return (regs.area_lo[area] & 1) && (addr >> shift) == (base >> shift);
}

cie_line_attr_t cie_regs_lookup(uint64_t line_addr)
{
  uint64_t addr = line_addr << 6;
  uint32_t page = (uint32_t)(addr >> PAGE_SHIFT);
  cie_line_attr_t attr;
  unsigned region;

  attr.policy = (int)(regs.default_policy & 3);
  attr.key_id = (regs.default_policy >> 8) & 0xff;
  attr.access_fault = 0;
  attr.key_fault = 0;
  attr.key_either = 0;
  attr.key_wait = CIE_WAIT_NONE;
  attr.key_new = 0;
  attr.key_generation = 0;

  if (area_hit(AREA_CTR, addr) || area_hit(AREA_TAG, addr) || area_hit(AREA_TREE, addr)) {
    attr.access_fault = 1;
    return attr;
  }

  /* lowest enabled region wins */
  for (region = 0; region < config.regions; region++) {
    uint32_t cfg = regs.region_cfg[region];

    if ((cfg & 1) && page >= regs.region_base[region] && page <= regs.region_limit[region]) {
      attr.policy = (int)((cfg >> 4) & 3);
      attr.key_id = (cfg >> 8) & 0xff;
      break;
    }
  }

  if (attr.policy == 3 || (attr.policy == CIE_POLICY_CTR && !area_hit(AREA_PROT, addr))) {
    attr.access_fault = 1;
  } else if (attr.policy == CIE_POLICY_XTS) {
    key_slot_t *key = &keys.slots[attr.key_id % MAX_KEY_IDS];

    /* A key pair never used before may be waiting for a derivation stopped by an alarm. */
    attr.key_fault = key->state == KEY_EMPTY;
    attr.key_either = key->state == KEY_LOADING || (keys.alarm_possible && !key->pair_used);
    if (keys.alarm_possible && !key->pair_used && key->state != KEY_EMPTY) {
      attr.key_wait = key->state == KEY_READY ? CIE_WAIT_ALARM : CIE_WAIT_MIXED;
    }
    attr.key_new = !key->pair_used;
    attr.key_generation = key->generation;
    memcpy(attr.key1, key->key1, CIE_KEY_BYTES);
    memcpy(attr.key2, key->key2, CIE_KEY_BYTES);
  } else if (attr.policy == CIE_POLICY_CTR) {
    key_slot_t *key = &keys.slots[attr.key_id % MAX_KEY_IDS];
    key_slot_t *tree_key = &keys.slots[config.key_ids];

    attr.key_fault = tree.failed || tree.state == TREE_NONE || key->ctr_state == KEY_EMPTY ||
                     tree_key->ctr_state == KEY_EMPTY;
    attr.key_either = key->ctr_state == KEY_LOADING || key->ctr_doubt ||
                      tree_key->ctr_state == KEY_LOADING || tree.doubt ||
                      (keys.alarm_possible && !key->ctr_used);
    if (keys.alarm_possible && !key->ctr_used && !attr.key_fault) {
      attr.key_wait = CIE_WAIT_MIXED;
    }
    attr.key_generation = key->ctr_generation;
  }
  return attr;
}

/* Fault log */

static uint32_t fault_data0(const cie_fault_t *fault)
{
  return (uint32_t)(fault->line_addr << 6);
}

static uint32_t fault_data1(const cie_fault_t *fault)
{
  return (1u << 31) | ((fault->type & 15u) << 24) | ((fault->write ? 1u : 0u) << 23) |
         ((fault->key_slot & 0x7fu) << 16) | ((fault->id & 0xffu) << 8) |
         (uint32_t)((fault->line_addr >> 26) & 0xffu);
}

static uint32_t fault_data1_mask(const cie_fault_t *fault)
{
  return fault->slot_known ? ~0u : ~(0x7fu << 16);
}

static int fault_done(const fault_record_t *record, uint64_t time)
{
  return record->settled && time >= record->latest;
}

static void fault_irq_fold(fault_irq_t *irq, const fault_record_t *record)
{
  if (!irq->done_any || record->earliest > irq->done_earliest) {
    irq->done_earliest = record->earliest;
  }
  if (!irq->done_any || record->latest > irq->done_latest) {
    irq->done_latest = record->latest;
  }
  irq->done_any = 1;
}

/* A lost record could still have been kept in place of a kept one whose window it overlaps. */
static int fault_may_swap(const fault_record_t *lost)
{
  unsigned index;

  for (index = 0; index < faults.count; index++) {
    const fault_record_t *record = &faults.records[index];

    if (record->kept && !record->confirmed &&
        (!record->settled || lost->earliest <= record->latest)) {
      return 1;
    }
  }
  return 0;
}

/* Fold every record whose window has closed into its interrupt bit once, and drop the lost
 * records that can no longer trade places with a kept one. */
static void fault_retire(uint64_t time)
{
  unsigned kept = 0;
  unsigned index;

  for (index = 0; index < faults.count; index++) {
    fault_record_t *record = &faults.records[index];

    if (fault_done(record, time) && !record->folded) {
      fault_irq_fold(record->kept ? &faults.logged : &faults.overflow, record);
      record->folded = 1;
    }
  }
  for (index = 0; index < faults.count; index++) {
    fault_record_t *record = &faults.records[index];

    if (!record->kept && record->folded && !fault_may_swap(record)) {
      continue;
    }
    faults.records[kept++] = *record;
  }
  faults.count = kept;
}

static unsigned fault_kept(void)
{
  unsigned kept = 0;
  unsigned index;

  for (index = 0; index < faults.count; index++) {
    kept += faults.records[index].kept;
  }
  return kept;
}

static int fault_pending(int kept)
{
  unsigned index;

  for (index = 0; index < faults.count; index++) {
    if (faults.records[index].kept == kept && !faults.records[index].settled) {
      return 1;
    }
  }
  return 0;
}

static int fault_undone(int kept, uint64_t time)
{
  unsigned index;

  for (index = 0; index < faults.count; index++) {
    if (faults.records[index].kept == kept && !fault_done(&faults.records[index], time)) {
      return 1;
    }
  }
  return 0;
}

static int fault_head(void)
{
  unsigned index;

  for (index = 0; index < faults.count; index++) {
    if (faults.records[index].kept) {
      return (int)index;
    }
  }
  return -1;
}

/* Every fault log and interrupt prediction is given up until the log is seen empty again. */
void cie_regs_fault_doubt(void)
{
  faults.loose = 1;
  faults.logged.loose = 1;
  faults.overflow.loose = 1;
}

unsigned cie_regs_fault_detect(uint64_t time, const cie_fault_t *fault)
{
  fault_record_t *record;

  fault_retire(time);
  if (faults.count == FAULT_RECORDS) {
    cie_regs_fault_doubt();
    return 0;
  }
  record = &faults.records[faults.count++];
  memset(record, 0, sizeof *record);
  record->fault = *fault;
  record->serial = ++faults.serial;
  record->earliest = time;
  record->kept = fault_kept() < FAULT_ENTRIES;
  if (!record->kept && faults.lost < FAULT_LOST_MAX) {
    faults.lost++;
  }
  return record->serial;
}

void cie_regs_fault_settle(uint64_t time, unsigned serial)
{
  unsigned index;

  for (index = 0; index < faults.count; index++) {
    fault_record_t *record = &faults.records[index];

    if (record->serial == serial && !record->settled) {
      record->settled = 1;
      record->latest = time + FAULT_SETTLE_TIME;
    }
  }
}

/* Value of an interrupt bit fed by fault events: 0, 1, or -1 while it is open */
static int fault_irq_value(const fault_irq_t *irq, int kept, uint64_t time)
{
  if (irq->loose) {
    return -1;
  }
  if (irq->done_any && irq->done_earliest > irq->clear_time) {
    return 1;
  }
  if (fault_undone(kept, time)) {
    return -1;
  }
  return !irq->done_any || irq->done_latest < irq->clear_time ? 0 : -1;
}

static void fault_irq_clear(fault_irq_t *irq, int kept, uint64_t time)
{
  irq->clear_time = time;
  if (irq->loose && !fault_undone(kept, time)) {
    irq->loose = 0;
    irq->done_any = 0;
  }
}

/* Records that the engine may show as the oldest entry: the head, and any later record whose
 * window opened before the head's closed. */
static unsigned fault_candidates(uint64_t time, int candidates[FAULT_RECORDS])
{
  int head = fault_head();
  unsigned count = 0;
  unsigned index;

  if (head < 0 || !fault_done(&faults.records[head], time)) {
    return 0;
  }
  candidates[count++] = head;
  if (faults.records[head].confirmed) {
    return count;
  }
  for (index = (unsigned)head + 1; index < faults.count; index++) {
    fault_record_t *record = &faults.records[index];

    if (record->earliest <= faults.records[head].latest) {
      candidates[count++] = (int)index;
    }
  }
  return count;
}

/* Make a record the head, as the engine showed it first. A lost record that the engine kept
 * trades places with the newest kept one. */
static void fault_promote(int index, int confirmed)
{
  int head = fault_head();
  fault_record_t record = faults.records[index];

  if (!record.kept) {
    int last;

    for (last = (int)faults.count - 1; last >= 0; last--) {
      if (faults.records[last].kept) {
        faults.records[last].kept = 0;
        faults.records[last].folded = 0;
        break;
      }
    }
    record.kept = 1;
    record.folded = 0;
  }
  memmove(&faults.records[head + 1], &faults.records[head],
          (size_t)(index - head) * sizeof record);
  faults.records[head] = record;
  faults.records[head].confirmed = confirmed;
}

static int fault_fits(const cie_fault_t *fault)
{
  uint32_t mask = fault_data1_mask(fault);

  if ((faults.seen_valid & 1) && faults.seen[0] != fault_data0(fault)) {
    return 0;
  }
  return !(faults.seen_valid & 2) || (faults.seen[1] & mask) == (fault_data1(fault) & mask);
}

static unsigned fault_read(uint64_t time, unsigned addr, uint32_t prdata)
{
  int candidates[FAULT_RECORDS];
  int matches[FAULT_RECORDS];
  unsigned found = 0;
  unsigned count;
  unsigned index;
  int head;

  fault_retire(time);
  if (faults.loose) {
    /* an empty log with nothing in flight puts the model back in step, but not while a run
     * whose entry may already have been popped is still unanswered */
    if (addr == REG_FAULT_COUNT && (prdata & 0x1fu) == 0 && !fault_undone(1, time) &&
        !fault_undone(0, time) && cie_model_key_waiters() == 0) {
      faults.count = 0;
      faults.lost = prdata >> 16;
      faults.loose = 0;
    }
    return 0;
  }

  if (addr == REG_FAULT_COUNT) {
    unsigned fill_high = fault_kept();
    unsigned fill_low = 0;
    uint32_t lost_low = faults.lost;
    uint32_t fill = prdata & 0x1fu;
    uint32_t lost = prdata >> 16;

    for (index = 0; index < faults.count; index++) {
      const fault_record_t *record = &faults.records[index];

      if (record->kept && fault_done(record, time)) {
        fill_low++;
      }
      if (!record->kept && !fault_done(record, time) && lost_low > 0 &&
          lost_low < FAULT_LOST_MAX) {
        lost_low--;
      }
    }
    /* an entry beyond the prediction may belong to a run that has not been answered yet */
    if (fill >= fill_low && lost >= lost_low && (prdata & 0xffe0u) == 0 &&
        (fill > fill_high || lost > faults.lost) && cie_model_key_waiters() > 0) {
      cie_regs_fault_doubt();
      return 0;
    }
    if (fill < fill_low || fill > fill_high || lost < lost_low || lost > faults.lost ||
        (prdata & 0xffe0u) != 0) {
      return report_value(time, "APB read", addr, "FAULT_COUNT",
                          (uint64_t)((faults.lost << 16) | fill_high), prdata);
    }
    return 0;
  }

  head = fault_head();
  if (head < 0 && prdata != 0 && cie_model_key_waiters() > 0) {
    cie_regs_fault_doubt();
    return 0;
  }
  if (head < 0) {
    return prdata != 0 ? report_value(time, "APB read", addr, "empty fault log", 0, prdata) : 0;
  }
  count = fault_candidates(time, candidates);
  if (count == 0) {
    return 0;
  }

  /* every read since the last pop must fit one candidate, which then moves to the head */
  if (addr == REG_FAULT_DATA0) {
    faults.seen[0] = prdata;
    faults.seen_valid |= 1;
  } else {
    faults.seen[1] = prdata;
    faults.seen_valid |= 2;
  }
  for (index = 0; index < count; index++) {
    if (fault_fits(&faults.records[candidates[index]].fault)) {
      matches[found++] = candidates[index];
    }
  }
  if (found == 0 && cie_model_key_waiters() > 0) {
    faults.seen_valid = 0;
    cie_regs_fault_doubt();
    return 0;
  }
  if (found == 0) {
    const cie_fault_t *fault = &faults.records[head].fault;

    faults.seen_valid = 0;
    return report_value(time, "APB read", addr,
                        addr == REG_FAULT_DATA0 ? "FAULT_DATA0" : "FAULT_DATA1",
                        addr == REG_FAULT_DATA0 ? fault_data0(fault) : fault_data1(fault), prdata);
  }
  if (count > 1) {
    fault_promote(matches[0], found == 1);
  }
  return 0;
}

static void fault_pop(uint64_t time, uint32_t wdata)
{
  fault_retire(time);
  if (faults.loose) {
    return;
  }
  if (wdata & 1) {
    int candidates[FAULT_RECORDS];
    int head = fault_head();

    if (head >= 0) {
      /* a pop that races a fault still on its way, or that takes an entry whose place in the
       * order is open, leaves the log unknown */
      if (fault_candidates(time, candidates) != 1 ||
          (fault_kept() == FAULT_ENTRIES && fault_pending(0)) ||
          (fault_kept() == FAULT_ENTRIES && fault_undone(0, time))) {
        cie_regs_fault_doubt();
        return;
      }
      faults.count--;
      memmove(&faults.records[head], &faults.records[head + 1],
              (faults.count - (unsigned)head) * sizeof faults.records[0]);
      faults.seen_valid = 0;
    }
  }
  if (wdata & 2) {
    if (fault_undone(0, time)) {
      cie_regs_fault_doubt();
      return;
    }
    faults.lost = 0;
  }
}

static void fault_irq_write(uint64_t time, uint32_t wdata)
{
  fault_retire(time);
  if (wdata & IRQ_FAULT_LOGGED) {
    fault_irq_clear(&faults.logged, 1, time);
  }
  if (wdata & IRQ_FAULT_LOST) {
    fault_irq_clear(&faults.overflow, 0, time);
  }
}

/* Compare IRQ_STATUS bits 1 and 2 with the fault events */
static unsigned fault_irq_read(uint64_t time, uint32_t prdata)
{
  int logged;
  int lost;
  unsigned errors = 0;

  fault_retire(time);
  logged = fault_irq_value(&faults.logged, 1, time);
  lost = fault_irq_value(&faults.overflow, 0, time);
  if (logged >= 0 && ((prdata & IRQ_FAULT_LOGGED) != 0) != logged) {
    errors += report_value(time, "APB read", REG_IRQ_STATUS, "IRQ_STATUS fault logged bit",
                           (uint64_t)logged, (prdata >> 1) & 1);
  }
  if (lost >= 0 && ((prdata & IRQ_FAULT_LOST) != 0) != lost) {
    errors += report_value(time, "APB read", REG_IRQ_STATUS, "IRQ_STATUS fault overflow bit",
                           (uint64_t)lost, (prdata >> 2) & 1);
  }
  return errors;
}

void cie_regs_ctr_looked_up(void)
{
  history.ctr_lookups = 1;
}

/* CNT_OVERFLOWS against the jobs seen through their triggering writes. A job counts once it
 * commits, which is before its triggering write reaches memory, so one more job may show. If the
 * counter moves only at the end of a job, the running job may not show yet. */
static unsigned overflow_count_read(uint64_t time, uint32_t prdata)
{
  uint64_t seen = cie_model_ctr_jobs() - overflow_base;
  uint64_t lower = seen - (cie_model_ctr_job_running() && seen > 0 ? 1 : 0);
  uint64_t upper = seen + (cie_model_ctr_overflow_possible() ? 1 : 0);
  uint32_t offset = prdata - (uint32_t)lower;

  if (offset > (uint32_t)(upper - lower)) {
    char what[64];

    snprintf(what, sizeof what, "CNT_OVERFLOWS out of range, lower=0x%" PRIx64 " upper", lower);
    return report_value(time, "APB read", REG_CNT_OVERFLOWS, what, upper, prdata);
  }
  return 0;
}

/* APB access */

typedef struct {
  int mapped;
  int writable;
  uint32_t *storage;
  uint32_t write_mask;
  uint32_t value;
  uint32_t compare_mask;
  int lookup_setting;
} reg_info_t;

static uint32_t key_vector_mask(int high)
{
  unsigned ids = config.key_ids;

  if (high) {
    return ids <= 32 ? 0u : (ids >= 64 ? 0xffffffffu : (uint32_t)((1ull << (ids - 32)) - 1));
  }
  return ids >= 32 ? 0xffffffffu : (uint32_t)((1ull << ids) - 1);
}

static void status_register(reg_info_t *info, unsigned addr)
{
  info->value = 0;
  switch (addr) {
    case REG_STATUS:
      /* tree_failed needs counter-mode traffic, health and startup bits follow the entropy */
      info->compare_mask = ~0xcu;
      if (history.tree_started) {
        info->compare_mask &= ~0x21u;
      }
      if (keys.load_running) {
        info->compare_mask &= ~STATUS_KEY_BUSY;
      }
      if (tree.doubt || (tree.state == TREE_INIT && tree.failed_before_init)) {
        info->compare_mask &= ~STATUS_TREE_FAILED;
      }
      break;
    case REG_IRQ_STATUS:
      /* bits 1 and 2 follow the fault log model */
      info->compare_mask = ~(0x1u | IRQ_FAULT_LOGGED | IRQ_FAULT_LOST);
      if (history.locked) {
        info->compare_mask &= ~IRQ_LOCKDOWN;
      }
      if (tree.doubt) {
        info->compare_mask &= ~IRQ_TREE_FAILED;
      }
      if (cie_model_ctr_overflow_possible()) {
        info->compare_mask &= ~IRQ_REENC_DONE;
      }
      if (history.load_started) {
        info->compare_mask &= ~0x8u;
      }
      break;
    case REG_KEY_STATUS:
      info->compare_mask = history.load_started ? ~0xff07u : ~0u;
      if (history.load_started && !keys.load_running && keys.last_load_known) {
        info->value = keys.load_slot << 8;
        info->compare_mask |= 0xff04u;
      }
      if (history.zeroize_started) {
        info->compare_mask &= ~0x2u;
      }
      break;
    case REG_HEALTH_STATUS:
      info->compare_mask = ~0xfu;
      break;
    case REG_FAULT_COUNT:
    case REG_FAULT_DATA0:
    case REG_FAULT_DATA1:
      info->compare_mask = 0;
      break;
    default:
      break;
  }
}

static void key_vector_register(reg_info_t *info, unsigned addr)
{
  int high = (addr & 4) != 0;
  uint32_t valid_bits = key_vector_mask(high);
  unsigned base = addr & ~4u;

  info->value = 0;
  info->compare_mask = ~0u;
  if ((base == REG_KEY_CTR_VALID_HI - 4 || base == REG_KEY_LOCKED_LO) && history.load_started) {
    info->compare_mask = ~valid_bits;
  }

  /* KEY_VALID is known for every slot that is not loading */
  if (base == REG_KEY_VALID_LO) {
    unsigned slot;

    for (slot = 0; slot < 32; slot++) {
      unsigned key_id = slot + (high ? 32 : 0);

      if (key_id >= config.key_ids) {
        continue;
      }
      if (keys.slots[key_id].state == KEY_READY) {
        info->value |= 1u << slot;
      } else if (keys.slots[key_id].state == KEY_LOADING) {
        info->compare_mask &= ~(1u << slot);
      }
    }
  }
  if (base == REG_KEY_BUSY_LO && history.zeroize_started) {
    info->compare_mask = ~valid_bits;
  }
}

static reg_info_t reg_decode(unsigned addr)
{
  reg_info_t info;

  memset(&info, 0, sizeof info);
  info.mapped = 1;
  info.compare_mask = ~0u;

  if (addr >= REG_REGION_BASE && addr < REG_REGION_BASE + REG_REGION_STRIDE * config.regions) {
    unsigned region = (addr - REG_REGION_BASE) / REG_REGION_STRIDE;
    unsigned field = (addr - REG_REGION_BASE) % REG_REGION_STRIDE;
    uint32_t *storage[3] = {&regs.region_base[region], &regs.region_limit[region],
                            &regs.region_cfg[region]};

    if (field == 12) {
      info.mapped = 0;
      return info;
    }
    info.writable = 1;
    info.lookup_setting = 1;
    info.storage = storage[field / 4];
    info.write_mask = field == 8 ? 0x0000ff31u : 0x0fffffffu;
    return info;
  }

  if (addr >= REG_CTR_BASE_LO && addr <= REG_PROT_BASE_HI) {
    int area = (int)((addr - REG_CTR_BASE_LO) / 8);
    int high = (addr & 4) != 0;

    info.writable = 1;
    info.lookup_setting = 1;
    info.storage = high ? &regs.area_hi[area] : &regs.area_lo[area];
    info.write_mask = high ? area_hi_mask(area) : area_lo_mask(area);
    return info;
  }

  if (addr >= REG_KEY_SHARE0 && addr <= REG_KEY_SHARE1_LAST) {
    info.writable = 1;
    return info;
  }

  if (addr >= REG_KEY_VALID_LO && addr <= REG_KEY_CTR_VALID_HI) {
    key_vector_register(&info, addr);
    return info;
  }

  if (addr >= REG_COUNTER_BASE && addr <= REG_COUNTER_LAST) {
    unsigned counter = (addr - REG_COUNTER_BASE) / 4;

    /* without counter-mode lines the metadata counters stay zero, and without a LOAD so does
     * the key miss counter */
    if (counter < CIE_CNT_TRAFFIC) {
      info.compare_mask = 0;
    } else if (history.ctr_lookups) {
      info.compare_mask = 0;
    } else if (counter == COUNTER_KEY_MISSES && history.load_started) {
      info.compare_mask = 0;
    }
    return info;
  }

  switch (addr) {
    case REG_CAP0:
      info.value = (config.tree_levels << 28) | (config.mask_order << 24) |
                   ((config.regions & 0xff) << 16) | ((config.key_ids & 0xff) << 8) |
                   (config.trackers & 0xff);
      break;
    case REG_CAP1:
      info.value = (config.axi_id_w << 24) | ((config.walk_slots & 15) << 20) |
                   ((config.aes_lanes & 15) << 16) | ((config.pages_log2 & 63) << 10) |
                   (config.data_w & 0x3ff);
      break;
    case REG_VERSION:
      info.value = VERSION_VALUE;
      break;
    case REG_DEFAULT_POLICY:
      info.writable = 1;
      info.lookup_setting = 1;
      info.storage = &regs.default_policy;
      info.write_mask = 0x0000ff03u;
      break;
    case REG_IRQ_ENABLE:
      info.writable = 1;
      info.storage = &regs.irq_enable;
      info.write_mask = 0x7fu;
      break;
    case REG_KEY_WAIT_LIMIT:
      info.writable = 1;
      info.storage = &regs.key_wait_limit;
      info.write_mask = ~0u;
      break;
    case REG_LOCKDOWN_EN_LO:
    case REG_LOCKDOWN_EN_HI:
      info.writable = 1;
      info.storage = &regs.lockdown[addr == REG_LOCKDOWN_EN_HI];
      info.write_mask = key_vector_mask(addr == REG_LOCKDOWN_EN_HI);
      break;
    case REG_ENTROPY_CFG:
      info.writable = 1;
      info.storage = &regs.entropy_cfg;
      info.write_mask = 0xffffu;
      break;
    case REG_RCT_CUTOFF:
      info.writable = 1;
      info.storage = &regs.rct_cutoff;
      info.write_mask = 0xffffu;
      break;
    case REG_APT_CUTOFF:
      info.writable = 1;
      info.storage = &regs.apt_cutoff;
      info.write_mask = 0x7ffu;
      break;
    case REG_RESEED_INTERVAL:
      info.writable = 1;
      info.storage = &regs.reseed_interval;
      info.write_mask = ~0u;
      break;
    case REG_IRQ_STATUS:
    case REG_TREE_CMD:
    case REG_KEY_CMD:
    case REG_HEALTH_CTRL:
    case REG_FAULT_POP:
      info.writable = 1;
      status_register(&info, addr);
      break;
    case REG_STATUS:
    case REG_KEY_STATUS:
    case REG_HEALTH_STATUS:
    case REG_FAULT_COUNT:
    case REG_FAULT_DATA0:
    case REG_FAULT_DATA1:
      status_register(&info, addr);
      break;
    default:
      info.mapped = 0;
      break;
  }
  return info;
}

static int areas_all_enabled(void)
{
  int area;

  for (area = 0; area < AREAS; area++) {
    if (!(regs.area_lo[area] & 1)) {
      return 0;
    }
  }
  return 1;
}

/* refusal rules of writable registers */
static int write_expectation(unsigned addr, uint32_t wdata)
{
  if (addr >= REG_REGION_BASE) {
    unsigned region = (addr - REG_REGION_BASE) / REG_REGION_STRIDE;
    unsigned field = (addr - REG_REGION_BASE) % REG_REGION_STRIDE;
    int enabled = regs.region_cfg[region] & 1;

    if (field == 8) {
      if (((wdata >> 8) & 0xff) >= config.key_ids || (enabled && (wdata & 1))) {
        return EXPECT_ERROR;
      }
      return EXPECT_OKAY;
    }
    return enabled ? EXPECT_ERROR : EXPECT_OKAY;
  }
  if (addr >= REG_CTR_BASE_LO && addr <= REG_PROT_BASE_HI) {
    return history.tree_started ? EXPECT_EITHER : EXPECT_OKAY;
  }
  switch (addr) {
    case REG_DEFAULT_POLICY:
      return ((wdata >> 8) & 0xff) >= config.key_ids ? EXPECT_ERROR : EXPECT_OKAY;
    case REG_KEY_WAIT_LIMIT:
    case REG_RESEED_INTERVAL:
      return wdata == 0 ? EXPECT_ERROR : EXPECT_OKAY;
    case REG_ENTROPY_CFG:
      return (wdata & 0xff) == 0 || (wdata & 0xff00) == 0 ? EXPECT_ERROR : EXPECT_OKAY;
    case REG_TREE_CMD:
      if (!(wdata & 1)) {
        return EXPECT_OKAY;
      }
      return areas_all_enabled() ? EXPECT_EITHER : EXPECT_ERROR;
    case REG_KEY_CMD: {
      unsigned slot = wdata & 0xff;
      unsigned operation = (wdata >> 8) & 3;

      if (slot > config.key_ids || (operation != KEY_OP_LOAD && operation != KEY_OP_ZEROIZE)) {
        return EXPECT_ERROR;
      }
      if (operation == KEY_OP_ZEROIZE) {
        return EXPECT_OKAY;
      }
      if (slot == config.key_ids && !history.tree_started) {
        return EXPECT_ERROR;
      }
      if (slot < config.key_ids && keys.slots[slot].locked) {
        return EXPECT_ERROR;
      }
      return keys.load_running || history.tree_started ? EXPECT_EITHER : EXPECT_OKAY;
    }
    default:
      return EXPECT_OKAY;
  }
}

static void write_side_effects(uint64_t time, unsigned addr, uint32_t wdata)
{
  if (addr == REG_TREE_CMD && (wdata & 1)) {
    if (keys.load_running) {
      load_finished();
    }
    history.tree_started = 1;
    tree_init_start(time);
  }
  if (addr >= REG_KEY_SHARE0 && addr <= REG_KEY_SHARE1_LAST) {
    keys.shares[addr >= REG_KEY_SHARE1][(addr & 0x1f) / 4] = wdata;
  }
  if (addr == REG_IRQ_STATUS && (wdata & IRQ_KEY_DONE)) {
    keys.irq_done_clear = 1;
  }
  if (addr == REG_IRQ_STATUS) {
    fault_irq_write(time, wdata);
  }
  if (addr == REG_FAULT_POP) {
    fault_pop(time, wdata);
  }
  if (addr == REG_HEALTH_CTRL && (wdata & 1) && keys.alarm_possible) {
    keys.alarm_cleared = 1;
  }
  if (addr == REG_KEY_CMD) {
    unsigned operation = (wdata >> 8) & 3;
    unsigned slot = wdata & 0xff;

    if (operation == KEY_OP_LOAD) {
      /* an accepted LOAD shows that the one before it has ended */
      if (keys.load_running) {
        load_finished();
      }
      history.load_started = 1;
      load_start(time, slot);
    } else {
      history.zeroize_started = 1;
      zeroize(time, slot);
      if (slot == config.key_ids) {
        history.tree_started = 1;
      }
    }
  }
}

unsigned cie_regs_apb(uint64_t time, int write, unsigned addr, uint32_t wdata, unsigned strb,
                      uint32_t prdata, int pslverr)
{
  const char *channel = write ? "APB write" : "APB read";
  reg_info_t info = reg_decode(addr & 0xffcu);
  int expect = EXPECT_OKAY;
  unsigned errors = 0;

  uint32_t byte_mask = 0;

  /* merge the enabled bytes: storage keeps the others, a command register takes them as zero */
  for (int lane = 0; lane < 4; lane++) {
    if (strb & (1u << lane)) {
      byte_mask |= 0xffu << (8 * lane);
    }
  }
  if (write) {
    uint32_t kept = info.storage != NULL ? *info.storage : 0;

    wdata = (kept & ~byte_mask) | (wdata & byte_mask);
  }

  if (!info.mapped || (addr & 3) || (write && !info.writable)) {
    expect = EXPECT_ERROR;
  } else if (write) {
    expect = write_expectation(addr, wdata);
  }
  if (expect != EXPECT_EITHER && (pslverr != 0) != (expect == EXPECT_ERROR)) {
    errors += report_value(time, channel, addr, "PSLVERR", expect == EXPECT_ERROR, pslverr != 0);
  }
  if (expect == EXPECT_ERROR || (expect == EXPECT_EITHER && pslverr)) {
    return errors;
  }

  if (write) {
    if (info.storage != NULL) {
      uint32_t updated = (*info.storage & ~info.write_mask) | (wdata & info.write_mask);

      if (updated != *info.storage) {
        *info.storage = updated;
        if (info.lookup_setting) {
          errors += cie_model_settings_changed(time);
        }
      }
    }
    write_side_effects(time, addr, wdata);
    return errors;
  }

  if (info.storage != NULL) {
    info.value = *info.storage;
  }
  if (addr >= REG_COUNTER_BASE && addr < REG_COUNTER_BASE + 4 * CIE_CNT_TRAFFIC) {
    int counter = (int)((addr - REG_COUNTER_BASE) / 4);
    uint32_t lower = counter_setup[counter];
    uint32_t upper;
    uint32_t now_lower;

    cie_model_counter_bounds(counter, &now_lower, &upper);
    if ((uint32_t)(prdata - lower) > (uint32_t)(upper - lower)) {
      char what[64];

      snprintf(what, sizeof what, "counter out of range, lower=0x%x upper", lower);
      errors += report_value(time, channel, addr, what, upper, prdata);
    }
    return errors;
  }
  if (addr == REG_CNT_OVERFLOWS && !cie_regs_ctr_in_doubt()) {
    errors += overflow_count_read(time, prdata);
  }
  if ((prdata & info.compare_mask) != (info.value & info.compare_mask)) {
    errors += report_value(time, channel, addr, "PRDATA", info.value & info.compare_mask,
                           prdata & info.compare_mask);
  }
  if (addr == REG_FAULT_COUNT || addr == REG_FAULT_DATA0 || addr == REG_FAULT_DATA1) {
    errors += fault_read(time, addr, prdata);
  }
  if (addr == REG_IRQ_STATUS) {
    errors += fault_irq_read(time, prdata);
  }
  observe_read(addr & 0xffcu, prdata);
  return errors;
}

/* Counter mode */

void cie_regs_tree_epoch(const uint8_t epoch[CIE_EPOCH_BYTES])
{
  memcpy(tree.epoch, epoch, CIE_EPOCH_BYTES);
  tree.epoch_known = 1;
}

unsigned cie_regs_tree_serial(void)
{
  return tree.serial;
}

int cie_regs_tree_known(void)
{
  return tree.epoch_known;
}

static int working_key(const key_slot_t *key, uint8_t working[CIE_KEY_BYTES])
{
  if (!tree.epoch_known || key->ctr_state == KEY_EMPTY) {
    return 0;
  }
  return cie_activate_ctr(key->master, tree.epoch, working) == 0;
}

/* The working keys of a counter-mode line, while its key ID keeps the generation it had. */
int cie_regs_ctr_keys(unsigned key_id, unsigned generation, uint8_t data_key[CIE_KEY_BYTES],
                      uint8_t tree_key[CIE_KEY_BYTES])
{
  const key_slot_t *key = &keys.slots[key_id % MAX_KEY_IDS];

  if (key->previous_valid && key->previous_generation == generation && tree.epoch_known) {
    return cie_activate_ctr(key->previous_master, tree.epoch, data_key) == 0 &&
           working_key(&keys.slots[config.key_ids], tree_key);
  }
  if (key->ctr_generation != generation) {
    return 0;
  }
  return working_key(key, data_key) && working_key(&keys.slots[config.key_ids], tree_key);
}

int cie_regs_tree_key(uint8_t tree_key[CIE_KEY_BYTES])
{
  return working_key(&keys.slots[config.key_ids], tree_key);
}

void cie_regs_ctr_used(unsigned key_id, unsigned generation)
{
  key_slot_t *key = &keys.slots[key_id % MAX_KEY_IDS];

  if (key->ctr_generation == generation) {
    key->ctr_used = 1;
  }
}

void cie_regs_layout(cie_ctr_layout_t *layout)
{
  uint64_t base[AREAS];
  int area;

  for (area = 0; area < AREAS; area++) {
    base[area] = ((uint64_t)(regs.area_hi[area] & 0xff) << 32) | (regs.area_lo[area] & ~1u);
  }
  layout->pages_log2 = config.pages_log2;
  layout->levels = config.tree_levels;
  layout->ctr_base = base[AREA_CTR];
  layout->tag_base = base[AREA_TAG];
  layout->tree_base = base[AREA_TREE];
  layout->prot_base = base[AREA_PROT];
}

/* Metadata that was lost or tampered with may fail any counter-mode line, and may fail the
 * tree, until the next initialization. */
int cie_regs_ctr_in_doubt(void)
{
  return tree.doubt;
}

void cie_regs_ctr_doubt(void)
{
  tree.doubt = 1;
  history.memory_errors++;
  cie_regs_fault_doubt();
}

/* A data tag mismatch logs a fault and locks the key ID if its lockdown is enabled. */
void cie_regs_tag_mismatch(uint64_t time, unsigned key_id)
{
  history.memory_errors++;
  cie_regs_fault_doubt();
  if (key_id < config.key_ids && ((regs.lockdown[key_id / 32] >> (key_id % 32)) & 1)) {
    slot_drop(time, key_id);
    keys.slots[key_id].locked = 1;
    history.locked = 1;
  }
}
