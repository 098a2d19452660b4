/* Caen-IME transaction-level model */

#include "cie_model.h"
#include "cie_crypto.h"
#include "cie_regs.h"

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LINE_BYTES 64
#define LINE_SHIFT 6
#define PAGE_SHIFT 12
#define ADDR_BITS 40
#define MEM_IDS 256

#define RESP_OKAY 0
#define RESP_SLVERR 2
#define RESP_ERROR_MIN 2
#define ERROR_RUN_BEATS 64
#define MEM_CACHE 3u

#define BURST_FIXED 0
#define BURST_INCR 1
#define BURST_WRAP 2

#define MAX_STRB 64
#define MEM_OPTIONS 8
#define FULL_LINE (~0ull)
#define BLOCK_BYTES 16

/* earlier data-line tags kept per line for tag-line copies that reach memory late */
#define CTR_TAG_HISTORY 8

typedef struct run run_t;
typedef struct burst burst_t;
typedef struct line_entry line_entry_t;
typedef struct mem_access mem_access_t;

/* beats of one burst that fall in one line */
struct run {
  burst_t *burst;
  uint64_t line_addr;
  unsigned first_beat;
  unsigned beats;
  unsigned beats_done;
  int policy;
  unsigned key_id;
  int access_fault;
  int fault;
  int unchecked;
  int needs_mem;
  int mem_assigned;
  mem_access_t *mem;
  mem_access_t *mem_option;
  int mem_done;
  int mem_error;
  int data_complete;
  unsigned pending_writes;
  uint8_t data[LINE_BYTES];
  uint64_t mask;
  uint64_t known;
  uint64_t lanes;

  /* XTS key at lookup, and a lookup or key drop that leaves the outcome open */
  int either;
  int either_error;
  unsigned either_beats;
  unsigned key_generation;
  uint8_t key1[CIE_KEY_BYTES];
  uint8_t key2[CIE_KEY_BYTES];

  /* XTS write: DRAM image it leaves, the image before it, and its read of a partial line */
  uint8_t image[LINE_BYTES];
  uint64_t image_known;
  uint64_t image_blocks;
  uint8_t previous[LINE_BYTES];
  uint64_t previous_known;
  int applied;
  int unresolved;
  int read_assigned;
  mem_access_t *read_mem;
  line_entry_t *line;
  run_t *line_prev;
  run_t *line_next;

  /* counter mode, with the key install count once its lookup is in */
  unsigned ctr_serial;
  uint64_t ctr_key_mark;
  int ctr_pristine;
  int ctr_read_optional;
  int ctr_tamper;

  /* fault log entry of the run, whether it may wait out the key-wait limit, and whether the log
   * was read while it could */
  unsigned fault_serial;
  int wait_state;
  int wait_log_read;
};

struct burst {
  int write;
  unsigned id;
  uint64_t addr;
  unsigned len;
  unsigned size;
  unsigned type;
  int illegal;
  unsigned beats_done;
  unsigned run_index;
  unsigned run_count;
  run_t *runs;
  uint64_t time;
  burst_t *id_next;
  burst_t *w_next;
};

struct line_entry {
  uint64_t line_addr;
  uint8_t raw[LINE_BYTES];
  uint64_t known;
  unsigned mem_reads;
  unsigned mem_writes;
  unsigned uncertain;
  uint64_t uncertain_bytes;
  run_t *head;
  run_t *tail;

  /* counter-mode data line, valid for one tree serial */
  unsigned ctr_serial;
  uint8_t plain[LINE_BYTES];
  uint64_t plain_known;
  uint8_t stored_plain[LINE_BYTES];
  uint64_t stored_known;
  unsigned minor;
  int ctr_written;
  int tag_known;
  uint8_t tag[CIE_TAG_BYTES];
  unsigned tag_history_count;
  uint8_t tag_history[CTR_TAG_HISTORY][CIE_TAG_BYTES];
  int tag_pending;
  uint8_t pending_tag[CIE_TAG_BYTES];

  /* page state, in the page's first line */
  uint64_t major;
  int job;
  uint64_t job_major;
  uint64_t job_lines;
  uint8_t job_minor[CIE_LINES_PER_PAGE];
  unsigned job_key_id;
  unsigned job_generation;
  int key_used;
  unsigned key_generation;
  uint64_t key_major;
  uint64_t key_mark;

  /* Metadata lines keep the tags of their last two images, because a parent can be written
   * back after its child has moved on once more. */
  int meta_written;
  uint8_t meta_tag[2][CIE_META_TAG_BYTES];
  int expect_pending;
  uint8_t expect_tag[CIE_META_TAG_BYTES];
};

struct mem_access {
  int write;
  unsigned id;
  unsigned mem_class;
  uint64_t line_addr;
  run_t *run;
  unsigned options;
  run_t *option[MEM_OPTIONS];
  unsigned beats;
  int error;
  uint64_t error_time;
  int data_done;
  int in_b_queue;
  uint8_t data[LINE_BYTES];
  uint64_t strb;
  mem_access_t *id_next;
  mem_access_t *w_next;
};

typedef struct {
  uint64_t data[MAX_STRB / 8];
  uint8_t bytes[MAX_STRB];
  uint64_t strb;
  int last;
} beat_t;

typedef struct {
  beat_t *items;
  size_t head;
  size_t count;
  size_t capacity;
} beat_queue_t;

typedef struct {
  burst_t *head;
  burst_t *tail;
} burst_queue_t;

typedef struct {
  mem_access_t *head;
  mem_access_t *tail;
} mem_queue_t;

static cie_model_config_t config;
static unsigned strb_w;
static unsigned beats_per_line;
static unsigned bus_size_log2;
static unsigned id_count;

static line_entry_t **lines;
static size_t line_capacity;
static size_t line_count;

static burst_queue_t *read_queue;
static burst_queue_t *write_queue;
static burst_t *w_head;
static burst_t *w_tail;
static beat_queue_t early_w;

static mem_queue_t mem_read_queue[MEM_IDS];
static mem_queue_t mem_b_queue[MEM_IDS];
static mem_access_t *mem_w_head;
static mem_access_t *mem_w_tail;
static beat_queue_t early_mem_w;

static uint64_t response_count;
static int open_run_id = -1;

/* traffic counters: lower counts what the engine must have counted, upper what it may have */
static uint32_t counter_lower[CIE_CNT_TRAFFIC];
static uint32_t counter_cycle_before[CIE_CNT_TRAFFIC];
static uint32_t counter_upper[CIE_CNT_TRAFFIC];

/* counter-mode job and unchecked writes */
static line_entry_t *job_page;
static uint64_t ctr_jobs;
static int ctr_minor_limit_seen;
static uint64_t ctr_unchecked;

/* tree epoch as handed over, and the health alarm as the raw bit shows it */
static uint8_t ctr_epoch[CIE_EPOCH_BYTES];
static unsigned ctr_stuck_cycles;
static int ctr_last_raw_bit = -1;
static int ctr_alarm_possible;
static int ctr_alarm_cleared;

/* Error reporting */

static void hex_bytes(char *text, const uint8_t *bytes, uint64_t known, unsigned count)
{
  static const char digits[] = "0123456789abcdef";
  unsigned i;

  for (i = 0; i < count; i++) {
    unsigned lane = count - 1 - i;
    int is_known = (known >> lane) & 1;

    text[2 * i] = is_known ? digits[bytes[lane] >> 4] : 'x';
    text[2 * i + 1] = is_known ? digits[bytes[lane] & 15] : 'x';
  }
  text[2 * count] = '\0';
}

static unsigned report(uint64_t time, const char *channel, unsigned id, uint64_t addr,
                       const char *what, const char *expected, const char *actual)
{
  printf("cie_scoreboard: ERROR t=%" PRIu64 " %s id=0x%02x addr=0x%010" PRIx64
         " %s expected=%s actual=%s\n",
         time, channel, id, addr, what, expected, actual);
  fflush(stdout);
  return 1;
}

static unsigned report_value(uint64_t time, const char *channel, unsigned id, uint64_t addr,
                             const char *what, uint64_t expected, uint64_t actual)
{
  char expected_text[24];
  char actual_text[24];

  snprintf(expected_text, sizeof expected_text, "0x%" PRIx64, expected);
  snprintf(actual_text, sizeof actual_text, "0x%" PRIx64, actual);
  return report(time, channel, id, addr, what, expected_text, actual_text);
}

/* DRAM initial contents */

uint64_t cie_model_splitmix64(uint64_t addr)
{
  uint64_t z = addr + 0x9E3779B97F4A7C15ull;

  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static void initial_line(uint64_t line_addr, uint8_t raw[LINE_BYTES])
{
  unsigned word;
  unsigned byte;

  for (word = 0; word < LINE_BYTES / 8; word++) {
    uint64_t value = cie_model_splitmix64((line_addr << LINE_SHIFT) + 8 * word);

    for (byte = 0; byte < 8; byte++) {
      raw[8 * word + byte] = (uint8_t)(value >> (8 * byte));
    }
  }
}

/* Line table */

static size_t line_slot(uint64_t line_addr, size_t capacity)
{
  return (size_t)((line_addr * 0x9E3779B97F4A7C15ull) >> 20) & (capacity - 1);
}

static void line_table_grow(void)
{
  size_t new_capacity = line_capacity ? 2 * line_capacity : 4096;
  line_entry_t **table = (line_entry_t **)calloc(new_capacity, sizeof(line_entry_t *));
  size_t i;

  if (table == NULL) {
    abort();
  }
  for (i = 0; i < line_capacity; i++) {
    if (lines[i] != NULL) {
      size_t slot = line_slot(lines[i]->line_addr, new_capacity);

      while (table[slot] != NULL) {
        slot = (slot + 1) & (new_capacity - 1);
      }
      table[slot] = lines[i];
    }
  }
  free(lines);
  lines = table;
  line_capacity = new_capacity;
}

static line_entry_t *line_find(uint64_t line_addr, int create)
{
  size_t slot;
  line_entry_t *entry;

  if (2 * (line_count + 1) > line_capacity) {
    line_table_grow();
  }
  slot = line_slot(line_addr, line_capacity);
  while (lines[slot] != NULL) {
    if (lines[slot]->line_addr == line_addr) {
      return lines[slot];
    }
    slot = (slot + 1) & (line_capacity - 1);
  }
  if (!create) {
    return NULL;
  }
  entry = (line_entry_t *)calloc(1, sizeof(line_entry_t));
  if (entry == NULL) {
    abort();
  }
  entry->line_addr = line_addr;
  initial_line(line_addr, entry->raw);
  entry->known = ~0ull;
  lines[slot] = entry;
  line_count++;
  return entry;
}

static void line_append(line_entry_t *entry, run_t *run)
{
  run->line = entry;
  run->line_prev = entry->tail;
  run->line_next = NULL;
  if (entry->tail != NULL) {
    entry->tail->line_next = run;
  } else {
    entry->head = run;
  }
  entry->tail = run;
}

static void line_remove(run_t *run)
{
  line_entry_t *entry = run->line;

  if (entry == NULL) {
    return;
  }
  if (run->line_prev != NULL) {
    run->line_prev->line_next = run->line_next;
  } else {
    entry->head = run->line_next;
  }
  if (run->line_next != NULL) {
    run->line_next->line_prev = run->line_prev;
  } else {
    entry->tail = run->line_prev;
  }
  run->line = NULL;
}

void cie_model_plain_line(uint64_t line_addr, uint8_t line[LINE_BYTES], uint64_t *known)
{
  line_entry_t *entry = line_find(line_addr, 0);

  if (entry == NULL) {
    initial_line(line_addr, line);
    *known = ~0ull;
    return;
  }
  memcpy(line, entry->raw, LINE_BYTES);
  *known = entry->known;
}

/* Counter-mode lines */

#define MEM_CLASS_TAG 1u
#define MEM_CLASS_META 2u
#define MEM_CLASS_REENC 3u

static int bytes_match(const uint8_t *actual, const uint8_t *expected, uint64_t mask);

/* A new tree starts every line at counter (0, 0), reading as zeros. */
static line_entry_t *ctr_line(uint64_t line_addr)
{
  line_entry_t *entry = line_find(line_addr, 1);
  unsigned serial = cie_regs_tree_serial();

  if (entry->ctr_serial != serial) {
    entry->ctr_serial = serial;
    memset(entry->plain, 0, LINE_BYTES);
    entry->plain_known = FULL_LINE;
    memset(entry->stored_plain, 0, LINE_BYTES);
    entry->stored_known = FULL_LINE;
    entry->minor = 0;
    entry->ctr_written = 0;
    entry->tag_known = 0;
    entry->tag_history_count = 0;
    entry->tag_pending = 0;
    entry->major = 0;
    entry->job = 0;
    entry->key_used = 0;
    entry->meta_written = 0;
    entry->expect_pending = 0;
  }
  return entry;
}

static line_entry_t *ctr_page(uint64_t line_addr)
{
  return ctr_line(line_addr & ~(uint64_t)(CIE_LINES_PER_PAGE - 1));
}

/* Keys that may have taken a page-key cache entry: page keys and XTS pairs not known to be cached,
 * and metadata accesses, each of which can need a tagger key. The replacement is not specified, so
 * any of them can evict a page key used before it. */
static uint64_t ctr_key_installs;

static void ctr_key_install(void)
{
  ctr_key_installs++;
}

static int ctr_key_cached(const line_entry_t *page, const run_t *run)
{
  return page->key_used && page->key_generation == run->key_generation &&
         page->key_major == page->major && page->key_mark == ctr_key_installs;
}

/* A page's session key has served a response, so it is in the page-key cache. */
static void ctr_key_seen(const run_t *run)
{
  line_entry_t *page = ctr_page(run->line_addr);

  if (run->ctr_serial != page->ctr_serial) {
    return;
  }
  page->key_used = 1;
  page->key_generation = run->key_generation;
  page->key_major = page->major;

  /* The key served the run some time after its lookup, and its response can come much later
   * behind an older request of its ID, so it is known cached only as of the lookup, whose own
   * install was counted then. */
  page->key_mark = run->ctr_key_mark;
}

/* A write at minor 127 starts a job that derives the page's next major, and its write fails
 * if that derivation reaches the key-wait limit. */
static int ctr_overflow_may_wait(const run_t *run)
{
  return run->burst->write && ctr_line(run->line_addr)->minor == CIE_MINOR_MAX;
}

/* A health alarm stops derivation, so a request whose page has not shown its session key under
 * this generation and major may wait past the key-wait limit. The walk's keys are taken to be
 * cached with the page's own key. */
static int ctr_key_may_wait(const run_t *run)
{
  line_entry_t *page = ctr_page(run->line_addr);

  return ctr_alarm_possible && (!ctr_key_cached(page, run) || ctr_overflow_may_wait(run));
}

static int ctr_session(const uint8_t data_key[CIE_KEY_BYTES], uint64_t line_addr, uint64_t major,
                       uint8_t session[CIE_KEY_BYTES])
{
  return cie_ctr_line_key(data_key, line_addr >> (PAGE_SHIFT - LINE_SHIFT), major, session);
}

static unsigned nonce_check(uint64_t time, const char *channel, unsigned id, uint64_t addr,
                            const uint8_t key[CIE_KEY_BYTES], const uint8_t iv[CIE_IV_BYTES])
{
  uint8_t nonce[CIE_BLOCK_BYTES];

  cie_ctr_nonce(iv, nonce);
  if (cie_nonce_set_add(key, nonce)) {
    return report(time, channel, id, addr, "(session key, nonce) pair used again", "new pair",
                  "repeat");
  }
  return 0;
}

/* Lines on the page move to the next major at minor 0. A committed job completes through a
 * zeroize of its key ID, so its writes are checked under the generation of the triggering
 * write rather than the one a lookup finds afterwards. */
static void ctr_overflow(line_entry_t *page, uint64_t line_addr, const run_t *run)
{
  uint64_t first = line_addr & ~(uint64_t)(CIE_LINES_PER_PAGE - 1);
  unsigned line;

  if (job_page != NULL) {
    job_page->job = 0;
  }
  page->job = 1;
  page->job_major = page->major;
  page->job_key_id = run->key_id;
  page->job_generation = run->key_generation;
  page->major++;
  ctr_jobs++;
  page->job_lines = 1ull << (line_addr & (CIE_LINES_PER_PAGE - 1));
  for (line = 0; line < CIE_LINES_PER_PAGE; line++) {
    line_entry_t *entry = ctr_line(first + line);

    page->job_minor[line] = (uint8_t)entry->minor;
    entry->minor = 0;
    entry->ctr_written = 1;
  }
  job_page = page;
}

/* Lines in flight may now fail, so their outcome is left open. */
static void ctr_doubt(void);

/* Check a data line written under counter mode, by a request (run) or by the overflow job
 * (run NULL), and move the line to the counter it used. A write that may have taken its counter
 * before a running job is tried under both majors. */
static unsigned ctr_data_write(uint64_t time, const mem_access_t *access, run_t *run)
{
  uint64_t addr = access->line_addr << LINE_SHIFT;
  unsigned line = (unsigned)(access->line_addr & (CIE_LINES_PER_PAGE - 1));
  line_entry_t *entry = ctr_line(access->line_addr);
  line_entry_t *page = ctr_page(access->line_addr);
  uint8_t data_key[CIE_KEY_BYTES];
  uint8_t tree_key[CIE_KEY_BYTES];
  uint64_t majors[2];
  unsigned minors[2];
  unsigned candidates = 0;
  unsigned found = 0;
  const uint8_t *plain;
  uint64_t plain_known;
  unsigned key_id;
  unsigned generation;
  unsigned errors = 0;

  if (access->strb != FULL_LINE) {
    errors += report_value(time, "memory W", access->id, addr, "WSTRB of a counter-mode line",
                           FULL_LINE, access->strb);
  }
  if (run != NULL && run->ctr_serial != entry->ctr_serial) {
    return errors;
  }

  /* counters the write may carry */
  if (run != NULL) {
    plain = run->image;
    plain_known = run->image_known;
    key_id = run->key_id;
    generation = run->key_generation;
    if (entry->minor == CIE_MINOR_MAX) {
      ctr_overflow(page, access->line_addr, run);
      majors[candidates] = page->major;
      minors[candidates++] = 0;
    } else {
      majors[candidates] = page->major;
      minors[candidates++] = entry->minor + 1;
      if (page->job && !((page->job_lines >> line) & 1) &&
          page->job_minor[line] < CIE_MINOR_MAX) {
        majors[candidates] = page->job_major;
        minors[candidates++] = page->job_minor[line] + 1u;
      }
    }
  } else {
    cie_line_attr_t attr = cie_regs_lookup(access->line_addr);

    if ((page != job_page || !page->job) && !cie_regs_ctr_in_doubt()) {
      errors += report(time, "memory W", access->id, addr,
                       "re-encryption write with no overflow job", "job", "none");
    }
    /* the job re-encrypts what memory holds, not a write still on its way */
    plain = entry->stored_plain;
    plain_known = entry->stored_known;
    key_id = attr.key_id;
    generation = attr.key_generation;
    if (page == job_page && page->job) {
      key_id = page->job_key_id;
      generation = page->job_generation;
    }
    majors[candidates] = page->major;
    minors[candidates++] = 0;
    page->job_lines |= 1ull << line;
  }

  if (cie_regs_ctr_keys(key_id, generation, data_key, tree_key)) {
    uint8_t session[CIE_KEY_BYTES];
    uint8_t cipher[LINE_BYTES];
    uint8_t tag[CIE_TAG_BYTES];
    uint8_t iv[CIE_IV_BYTES];
    unsigned candidate;

    for (candidate = candidates; candidate-- > 0;) {
      ctr_session(data_key, access->line_addr, majors[candidate], session);
      cie_ctr_line_seal(session, line, minors[candidate], plain, cipher, tag);
      if (bytes_match(access->data, cipher, plain_known)) {
        found = candidate;
        break;
      }
      if (candidate == 0) {
        char expected_text[2 * LINE_BYTES + 1];
        char actual_text[2 * LINE_BYTES + 1];

        hex_bytes(expected_text, cipher, plain_known, LINE_BYTES);
        hex_bytes(actual_text, access->data, FULL_LINE, LINE_BYTES);
        errors += report(time, "memory W", access->id, addr, "counter-mode ciphertext",
                         expected_text, actual_text);
      }
    }

    /* the tag the engine must store for what it wrote */
    ctr_session(data_key, access->line_addr, majors[found], session);
    cie_iv_data_line(line, minors[found], iv);
    cie_data_tag(session, iv, access->data, tag);
    if (entry->tag_pending && memcmp(entry->pending_tag, tag, CIE_TAG_BYTES) != 0) {
      char expected_text[2 * CIE_TAG_BYTES + 1];
      char actual_text[2 * CIE_TAG_BYTES + 1];

      hex_bytes(expected_text, tag, 0xff, CIE_TAG_BYTES);
      hex_bytes(actual_text, entry->pending_tag, 0xff, CIE_TAG_BYTES);
      errors += report(time, "memory W", access->id, addr, "tag written ahead of its data line",
                       expected_text, actual_text);
    }
    entry->tag_pending = 0;
    if (entry->tag_known) {
      memcpy(entry->tag_history[entry->tag_history_count++ % CTR_TAG_HISTORY], entry->tag,
             CIE_TAG_BYTES);
    }
    entry->tag_known = 1;
    memcpy(entry->tag, tag, CIE_TAG_BYTES);
    errors += nonce_check(time, "memory W", access->id, addr, session, iv);
  } else {
    ctr_unchecked++;
    entry->tag_known = 0;
    entry->tag_pending = 0;
  }

  /* a write from before the job leaves its line at minor 0 for the job to re-encrypt */
  entry->minor = found == 1 ? 0 : minors[found];
  entry->ctr_written = 1;
  if (entry->minor == CIE_MINOR_MAX) {
    ctr_minor_limit_seen = 1;
  }
  memcpy(entry->raw, access->data, LINE_BYTES);
  entry->known = FULL_LINE;
  if (plain != entry->stored_plain) {
    memcpy(entry->stored_plain, plain, LINE_BYTES);
  }
  entry->stored_known = plain_known;
  if (page->job && page->job_lines == FULL_LINE) {
    page->job = 0;
  }
  if (run != NULL) {
    cie_regs_ctr_used(run->key_id, run->key_generation);
  }
  return errors;
}

static void tag_line_target(const cie_ctr_layout_t *layout, uint64_t tag_line, unsigned slot,
                            uint64_t *line_addr)
{
  uint64_t global = CIE_TAGS_PER_LINE * tag_line + slot;

  *line_addr = (layout->prot_base >> LINE_SHIFT) + global;
}

static int ctr_tag_of_line(const line_entry_t *entry, const uint8_t tag[CIE_TAG_BYTES])
{
  unsigned kept = entry->tag_history_count < CTR_TAG_HISTORY ? entry->tag_history_count
                                                             : CTR_TAG_HISTORY;
  unsigned index;

  if (!entry->tag_known) {
    return 0;
  }
  if (memcmp(entry->tag, tag, CIE_TAG_BYTES) == 0) {
    return 1;
  }
  for (index = 0; index < kept; index++) {
    if (memcmp(entry->tag_history[index], tag, CIE_TAG_BYTES) == 0) {
      return 1;
    }
  }
  return 0;
}

/* Every strobed tag must be the tag of a data write of its line, or of one still on its way to
 * memory, which is then checked when it arrives. */
static unsigned ctr_tag_write(uint64_t time, const mem_access_t *access,
                              const cie_ctr_layout_t *layout, uint64_t tag_line)
{
  uint64_t addr = access->line_addr << LINE_SHIFT;
  line_entry_t *tag_entry = line_find(access->line_addr, 1);
  unsigned errors = 0;
  unsigned slot;
  unsigned byte;

  for (slot = 0; slot < CIE_TAGS_PER_LINE; slot++) {
    uint64_t strobes = (access->strb >> (CIE_TAG_BYTES * slot)) & 0xff;
    const uint8_t *tag = access->data + CIE_TAG_BYTES * slot;
    line_entry_t *entry;
    uint64_t line_addr;

    if (strobes == 0) {
      continue;
    }
    if (strobes != 0xff) {
      errors += report_value(time, "memory W", access->id, addr, "WSTRB of one tag", 0xff,
                             strobes);
    }
    tag_line_target(layout, tag_line, slot, &line_addr);
    entry = ctr_line(line_addr);
    if (!cie_regs_tree_known()) {
      ctr_unchecked++;
      continue;
    }
    /* A copy of the tag line taken before the line's last write can reach memory after it, while
     * the newer copy stays on chip, so an earlier tag of the line is accepted too. */
    if (ctr_tag_of_line(entry, tag)) {
      entry->tag_pending = 0;
      continue;
    }
    entry->tag_pending = 1;
    memcpy(entry->pending_tag, tag, CIE_TAG_BYTES);
  }
  for (byte = 0; byte < LINE_BYTES; byte++) {
    if ((access->strb >> byte) & 1) {
      tag_entry->raw[byte] = access->data[byte];
    }
  }
  tag_entry->known |= access->strb;
  return errors;
}

/* A child's tag in a written parent must match the child's last image in DRAM, or an image
 * still to be written, which is then checked when it arrives. */
static void expect_child(const cie_ctr_layout_t *layout, unsigned level, uint64_t index,
                         const uint8_t tag[CIE_META_TAG_BYTES])
{
  uint64_t addr = level == 0 ? cie_ctr_block_addr(layout, index)
                             : cie_ctr_node_addr(layout, level, index);
  line_entry_t *child = ctr_line(addr >> LINE_SHIFT);

  if (child->meta_written && (memcmp(child->meta_tag[0], tag, CIE_META_TAG_BYTES) == 0 ||
                              memcmp(child->meta_tag[1], tag, CIE_META_TAG_BYTES) == 0)) {
    child->expect_pending = 0;
    return;
  }
  child->expect_pending = 1;
  memcpy(child->expect_tag, tag, CIE_META_TAG_BYTES);
}

static unsigned ctr_meta_write(uint64_t time, const mem_access_t *access,
                               const cie_ctr_layout_t *layout, int kind, unsigned level,
                               uint64_t index)
{
  uint64_t addr = access->line_addr << LINE_SHIFT;
  line_entry_t *entry = ctr_line(access->line_addr);
  uint8_t tree_key[CIE_KEY_BYTES];
  uint8_t key[CIE_KEY_BYTES];
  uint8_t tag[CIE_META_TAG_BYTES];
  uint8_t iv[CIE_IV_BYTES];
  int have_key = cie_regs_tree_key(tree_key);
  int doubt = cie_regs_ctr_in_doubt();
  unsigned errors = 0;

  if (access->strb != FULL_LINE) {
    errors += report_value(time, "memory W", access->id, addr, "WSTRB of a metadata line",
                           FULL_LINE, access->strb);
  }
  if (kind == CIE_META_BLOCK) {
    cie_ctr_block_t block;
    line_entry_t *page = ctr_page((layout->prot_base >> LINE_SHIFT) + CIE_LINES_PER_PAGE * index);

    cie_ctr_block_unpack(access->data, &block);
    if (entry->meta_written) {
      cie_ctr_block_t old;
      unsigned line;

      cie_ctr_block_unpack(entry->raw, &old);
      if (block.major < old.major) {
        errors += report_value(time, "memory W", access->id, addr, "counter block major fell",
                               old.major, block.major);
      }
      for (line = 0; block.major == old.major && line < CIE_LINES_PER_PAGE; line++) {
        if (block.minor[line] < old.minor[line]) {
          errors += report_value(time, "memory W", access->id, addr, "counter block minor fell",
                                 old.minor[line], block.minor[line]);
          break;
        }
      }
    }
    if (block.major > page->major && !doubt) {
      errors += report_value(time, "memory W", access->id, addr,
                             "counter block major ahead of the page", page->major, block.major);
    }
    if (have_key) {
      cie_ctr_block_tag(tree_key, index, access->data, tag);
      cie_kdf(tree_key, CIE_DOMAIN_BLOCK, index, block.major, 2, key);
      cie_iv_counter_block(cie_ctr_minor_sum(&block), iv);
      errors += nonce_check(time, "memory W", access->id, addr, key, iv);
    }
  } else {
    cie_ctr_node_t node;
    unsigned slot;

    cie_ctr_node_unpack(access->data, &node);
    if (entry->meta_written) {
      cie_ctr_node_t old;

      cie_ctr_node_unpack(entry->raw, &old);
      if (node.version <= old.version) {
        errors += report_value(time, "memory W", access->id, addr, "node version did not rise",
                               old.version + 1, node.version);
      }
    }
    if (have_key) {
      cie_ctr_node_tag(tree_key, level, index, access->data, tag);
      cie_kdf(tree_key, CIE_DOMAIN_NODE, ((uint64_t)level << 40) | index, node.version >> 7, 2,
              key);
      cie_iv_tree_node(node.version, iv);
      errors += nonce_check(time, "memory W", access->id, addr, key, iv);
      for (slot = 0; slot < CIE_TREE_ARITY; slot++) {
        if (!cie_ctr_tag_pristine(node.child[slot])) {
          expect_child(layout, level - 1, CIE_TREE_ARITY * index + slot, node.child[slot]);
        }
      }
    }
  }

  if (have_key) {
    if (entry->expect_pending && memcmp(entry->expect_tag, tag, CIE_META_TAG_BYTES) == 0) {
      entry->expect_pending = 0;
    }
    memcpy(entry->meta_tag[1], entry->meta_tag[0], CIE_META_TAG_BYTES);
    memcpy(entry->meta_tag[0], tag, CIE_META_TAG_BYTES);
  } else {
    ctr_unchecked++;
  }
  entry->meta_written = 1;
  memcpy(entry->raw, access->data, LINE_BYTES);
  entry->known = FULL_LINE;
  return errors;
}

/* Memory traffic of classes 1 to 3 serves no request, so it is checked by its address. */
static unsigned ctr_side_kind(uint64_t time, const char *channel, unsigned id, uint64_t addr,
                              cie_ctr_layout_t *layout, int *kind, unsigned *level,
                              uint64_t *index)
{
  unsigned mem_class = id >> 6;
  int allowed;

  cie_regs_layout(layout);
  *kind = cie_ctr_locate(layout, addr, level, index);
  allowed = (mem_class == MEM_CLASS_TAG && *kind == CIE_META_TAG) ||
            (mem_class == MEM_CLASS_META && (*kind == CIE_META_BLOCK || *kind == CIE_META_NODE)) ||
            (mem_class == MEM_CLASS_REENC &&
             (*kind == CIE_META_TAG ||
              (*kind == CIE_META_NONE && cie_ctr_in_window(layout, addr))));
  if (!allowed) {
    return report_value(time, channel, id, addr, "access outside the area of its class", 0,
                        mem_class);
  }
  return 0;
}

static unsigned ctr_side_write(uint64_t time, const mem_access_t *access)
{
  cie_ctr_layout_t layout;
  unsigned level;
  uint64_t index;
  int kind;
  unsigned errors = ctr_side_kind(time, "memory W", access->id, access->line_addr << LINE_SHIFT,
                                  &layout, &kind, &level, &index);

  if (errors) {
    return errors;
  }
  if (kind == CIE_META_TAG) {
    return ctr_tag_write(time, access, &layout, index);
  }
  if (kind == CIE_META_NONE) {
    return ctr_data_write(time, access, NULL);
  }
  return ctr_meta_write(time, access, &layout, kind, level, index);
}

/* Metadata, tags and data read back unlike the engine wrote them mean tampering. */
static void ctr_side_read(const mem_access_t *access)
{
  line_entry_t *entry = line_find(access->line_addr, 1);

  if (access->error || !bytes_match(access->data, entry->raw, entry->known)) {
    ctr_doubt();
  }
}

/* merge a counter-mode write */
static void ctr_data_complete(run_t *run)
{
  line_entry_t *entry = ctr_line(run->line_addr);
  run_t *later;
  unsigned byte;

  memcpy(run->image, entry->plain, LINE_BYTES);
  run->image_known = entry->plain_known | run->mask;
  for (byte = 0; byte < LINE_BYTES; byte++) {
    if ((run->mask >> byte) & 1) {
      run->image[byte] = run->data[byte];
    }
  }
  if (run->ctr_serial == entry->ctr_serial) {
    memcpy(run->previous, entry->plain, LINE_BYTES);
    run->previous_known = entry->plain_known;
    memcpy(entry->plain, run->image, LINE_BYTES);
    entry->plain_known = run->either ? entry->plain_known & ~run->mask : run->image_known;
    run->applied = !run->either;
  }
  for (later = run->line_next; later != NULL; later = later->line_next) {
    if (later->burst->write) {
      continue;
    }
    for (byte = 0; byte < LINE_BYTES; byte++) {
      if ((run->mask >> byte) & 1) {
        later->data[byte] = run->data[byte];
      }
    }
    later->known = run->either ? later->known & ~run->mask : later->known | run->mask;
    later->pending_writes--;
  }
}

static int later_write_applied(const run_t *run);
static void mem_option_drop(mem_access_t *access, run_t *run);
static void later_reads_unknown(run_t *run, uint64_t bytes);

/* A write dropped after its data merged gives the line back its old plaintext. */
static void ctr_write_dropped(run_t *run)
{
  line_entry_t *entry = run->line;

  if (!run->applied || entry == NULL) {
    return;
  }
  run->applied = 0;
  later_reads_unknown(run, run->mask);
  if (later_write_applied(run)) {
    entry->plain_known &= ~run->mask;
    return;
  }
  memcpy(entry->plain, run->previous, LINE_BYTES);
  entry->plain_known = run->previous_known;
}

/* An open write that reached memory decides the plaintext after all. */
static void ctr_write_resolved(run_t *run)
{
  line_entry_t *entry = run->line;

  if (!run->either || entry == NULL || run->ctr_serial != entry->ctr_serial ||
      later_write_applied(run)) {
    return;
  }
  memcpy(entry->plain, run->image, LINE_BYTES);
  entry->plain_known = run->image_known;
}

/* compare a read with the last write */
static void ctr_read_back(uint64_t time, const mem_access_t *access, run_t *run)
{
  line_entry_t *entry = run->line;

  if (entry == NULL) {
    return;
  }
  if (run->ctr_pristine) {
    if (access->error) {
      run->mem_error = 0;
      run->either = 1;
    }
    return;
  }
  if (access->error) {
    return;
  }
  if (entry->known != FULL_LINE) {
    run->either = 1;
    return;
  }
  if (!bytes_match(access->data, entry->raw, FULL_LINE)) {
    run->ctr_tamper = 1;
    cie_regs_tag_mismatch(time, run->key_id);
  }
}

/* Beat queues */

static void beat_push(beat_queue_t *queue, const uint8_t *data, uint64_t strb, int last)
{
  beat_t *beat;

  if (queue->count == queue->capacity) {
    size_t new_capacity = queue->capacity ? 2 * queue->capacity : 64;
    beat_t *items = (beat_t *)malloc(new_capacity * sizeof(beat_t));
    size_t i;

    if (items == NULL) {
      abort();
    }
    for (i = 0; i < queue->count; i++) {
      items[i] = queue->items[(queue->head + i) % queue->capacity];
    }
    free(queue->items);
    queue->items = items;
    queue->head = 0;
    queue->capacity = new_capacity;
  }
  beat = &queue->items[(queue->head + queue->count) % queue->capacity];
  memcpy(beat->bytes, data, strb_w);
  beat->strb = strb;
  beat->last = last;
  queue->count++;
}

static beat_t *beat_front(beat_queue_t *queue)
{
  return queue->count ? &queue->items[queue->head] : NULL;
}

static void beat_pop(beat_queue_t *queue)
{
  queue->head = (queue->head + 1) % queue->capacity;
  queue->count--;
}

/* Bursts */

static int burst_illegal(unsigned len, unsigned size, unsigned type, uint64_t addr)
{
  unsigned beats = len + 1;

  if (size > bus_size_log2 || type == BURST_FIXED || type > BURST_WRAP) {
    return 1;
  }
  if (type == BURST_WRAP) {
    if (beats != 2 && beats != 4 && beats != 8 && beats != 16) {
      return 1;
    }
    if (addr & ((1ull << size) - 1)) {
      return 1;
    }
  }
  return 0;
}

static uint64_t beat_address(const burst_t *burst, unsigned beat)
{
  uint64_t bytes = 1ull << burst->size;
  uint64_t aligned = burst->addr & ~(bytes - 1);
  uint64_t addr;

  if (burst->type == BURST_WRAP) {
    uint64_t wrap_bytes = bytes * (burst->len + 1);
    uint64_t lower = burst->addr & ~(wrap_bytes - 1);

    addr = lower + ((burst->addr - lower + beat * bytes) & (wrap_bytes - 1));
  } else {
    addr = beat == 0 ? burst->addr : aligned + beat * bytes;
  }
  return addr & ((1ull << ADDR_BITS) - 1);
}

/* byte lanes of one beat on the bus, and the line offset of the bus chunk */
static uint64_t beat_lanes(const burst_t *burst, uint64_t addr)
{
  uint64_t bytes = 1ull << burst->size;
  unsigned first = (unsigned)(addr & (strb_w - 1));
  unsigned end = (unsigned)((addr & ~(bytes - 1) & (strb_w - 1)) + bytes);
  uint64_t upto = end >= 64 ? ~0ull : ((1ull << end) - 1);

  return upto & ~((1ull << first) - 1);
}

static unsigned chunk_offset(uint64_t addr)
{
  return (unsigned)(addr & (LINE_BYTES - 1) & ~(uint64_t)(strb_w - 1));
}

static run_t *burst_run(burst_t *burst, unsigned beat)
{
  while (burst->run_index < burst->run_count &&
         beat >= burst->runs[burst->run_index].first_beat + burst->runs[burst->run_index].beats) {
    burst->run_index++;
  }
  return burst->run_index < burst->run_count ? &burst->runs[burst->run_index] : NULL;
}

static burst_t *burst_create(uint64_t time, int write, unsigned id, uint64_t addr, unsigned len,
                             unsigned size, unsigned type)
{
  burst_t *burst = (burst_t *)calloc(1, sizeof(burst_t));
  unsigned beat;

  if (burst == NULL) {
    abort();
  }
  burst->write = write;
  burst->id = id;
  burst->addr = addr;
  burst->len = len;
  burst->size = size;
  burst->type = type;
  burst->time = time;
  burst->illegal = burst_illegal(len, size, type, addr);
  if (burst->illegal) {
    return burst;
  }

  /* split into runs of beats on one line */
  burst->runs = (run_t *)calloc(len + 1, sizeof(run_t));
  if (burst->runs == NULL) {
    abort();
  }
  for (beat = 0; beat <= len; beat++) {
    uint64_t beat_addr = beat_address(burst, beat);
    uint64_t line_addr = beat_addr >> LINE_SHIFT;
    uint64_t lanes = beat_lanes(burst, beat_addr) << chunk_offset(beat_addr);
    run_t *run = burst->run_count ? &burst->runs[burst->run_count - 1] : NULL;

    if (run == NULL || run->line_addr != line_addr) {
      run = &burst->runs[burst->run_count++];
      run->burst = burst;
      run->line_addr = line_addr;
      run->first_beat = beat;
    }
    run->beats++;
    run->lanes |= lanes;
  }
  return burst;
}

static void burst_queue_push(burst_queue_t *queue, burst_t *burst)
{
  burst->id_next = NULL;
  if (queue->tail != NULL) {
    queue->tail->id_next = burst;
  } else {
    queue->head = burst;
  }
  queue->tail = burst;
}

static void burst_queue_pop(burst_queue_t *queue)
{
  queue->head = queue->head->id_next;
  if (queue->head == NULL) {
    queue->tail = NULL;
  }
}

static void burst_free(burst_t *burst)
{
  unsigned i;

  for (i = 0; i < burst->run_count; i++) {
    line_remove(&burst->runs[i]);
    if (burst->runs[i].mem_option != NULL) {
      mem_option_drop(burst->runs[i].mem_option, &burst->runs[i]);
    }
    if (burst->runs[i].mem != NULL) {
      burst->runs[i].mem->run = NULL;
    }
    if (burst->runs[i].read_mem != NULL) {
      burst->runs[i].read_mem->run = NULL;
    }
  }
  free(burst->runs);
  free(burst);
}

static void run_attach(run_t *run)
{
  line_entry_t *entry = line_find(run->line_addr, 1);
  cie_line_attr_t attr = cie_regs_lookup(run->line_addr);
  run_t *other;

  run->policy = attr.policy;
  run->key_id = attr.key_id;
  run->access_fault = attr.access_fault;
  run->fault = attr.access_fault || attr.key_fault;
  run->needs_mem = !run->fault;
  run->either = !run->fault && attr.key_either;
  run->wait_state = run->fault ? CIE_WAIT_NONE : attr.key_wait;
  run->key_generation = attr.key_generation;
  if (attr.key_new && !run->fault) {
    ctr_key_install();
  }
  memcpy(run->key1, attr.key1, CIE_KEY_BYTES);
  memcpy(run->key2, attr.key2, CIE_KEY_BYTES);

  /* a read sees every write accepted before it, including those still waiting for data */
  run->ctr_serial = cie_regs_tree_serial();
  if (run->policy == CIE_POLICY_CTR && !run->fault) {
    cie_regs_ctr_looked_up();
    ctr_line(run->line_addr);
    run->ctr_pristine = !entry->ctr_written;
    if (!ctr_key_cached(ctr_page(run->line_addr), run)) {
      ctr_key_install();
    }
    run->ctr_key_mark = ctr_key_installs;
    if (ctr_key_may_wait(run)) {
      run->either = 1;
      /* a line answered SLVERR after waiting through the alarm logs a key-wait fault */
      if (run->wait_state == CIE_WAIT_NONE) {
        run->wait_state = CIE_WAIT_ALARM;
      }
    }
  }
  if (!run->burst->write) {
    int plain = run->policy == CIE_POLICY_CTR && !run->fault;

    memcpy(run->data, plain ? entry->plain : entry->raw, LINE_BYTES);
    run->known = plain ? entry->plain_known : entry->known & ~entry->uncertain_bytes;
    /* a line with no write in flight is still at (0, 0) when the engine looks up its counter */
    run->ctr_read_optional = plain && run->ctr_pristine;
    for (other = entry->head; other != NULL; other = other->line_next) {
      if (other->burst->write && (!other->fault || other->unchecked) && !other->data_complete) {
        run->pending_writes++;
      }
      if (other->burst->write && (!other->fault || other->unchecked)) {
        run->ctr_read_optional = 0;
      }
    }
  }
  line_append(entry, run);
}

unsigned cie_model_ar(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                      unsigned burst_type, int lock)
{
  burst_t *burst = burst_create(time, 0, id, addr, len, size, burst_type);
  unsigned i;

  (void)lock;
  for (i = 0; i < burst->run_count; i++) {
    run_attach(&burst->runs[i]);
  }
  burst_queue_push(&read_queue[id % id_count], burst);
  return 0;
}

/* Fault log events */

static void fault_memory(uint64_t time, run_t *run)
{
  cie_fault_t fault;

  if (run->fault_serial != 0) {
    return;
  }
  fault.line_addr = run->line_addr;
  fault.id = run->burst->id;
  fault.key_slot = run->key_id;
  fault.slot_known = run->policy != CIE_POLICY_BYPASS;
  fault.write = run->burst->write;
  fault.type = CIE_FAULT_DATA_MEMORY;
  run->fault_serial = cie_regs_fault_detect(time, &fault);
}

/* A run answered SLVERR that waited for its key through an alarm hit the key-wait limit, unless
 * something else could also have failed it. */
static void fault_response(uint64_t time, run_t *run, int error, int sole_wait)
{
  if (error && run->wait_state != CIE_WAIT_NONE && run->fault_serial == 0) {
    if (run->wait_state == CIE_WAIT_ALARM && sole_wait && !run->mem_error &&
        !run->wait_log_read) {
      cie_fault_t fault;

      fault.line_addr = run->line_addr;
      fault.id = run->burst->id;
      fault.key_slot = run->key_id;
      fault.slot_known = 1;
      fault.write = run->burst->write;
      fault.type = CIE_FAULT_KEY_WAIT;
      run->fault_serial = cie_regs_fault_detect(run->burst->time, &fault);
    } else {
      cie_regs_fault_doubt();
    }
  }

  /* A counter-mode line left open can fail its tag check, for example a line that a
   * re-encryption job skipped after its tag line read failed, so its entry is not predicted. */
  if (error && run->either && run->policy == CIE_POLICY_CTR && run->wait_state == CIE_WAIT_NONE &&
      run->fault_serial == 0) {
    cie_regs_fault_doubt();
  }
  if (run->fault_serial != 0) {
    cie_regs_fault_settle(time, run->fault_serial);
  }
}

/* A failed B names no line, so a key-wait fault is only predicted for a burst whose one waiting
 * run is the only possible cause. */
static void fault_write_response(uint64_t time, burst_t *burst, unsigned resp)
{
  unsigned waiting = 0;
  int other_cause = 0;
  unsigned i;

  for (i = 0; i < burst->run_count; i++) {
    const run_t *run = &burst->runs[i];

    if (run->wait_state != CIE_WAIT_NONE && run->fault_serial == 0) {
      waiting++;
    } else if (run->fault || run->mem_error || run->either || run->unchecked) {
      other_cause = 1;
    }
  }
  for (i = 0; i < burst->run_count; i++) {
    fault_response(time, &burst->runs[i], resp >= RESP_ERROR_MIN && !burst->illegal,
                   waiting == 1 && !other_cause);
  }
}

/* Traffic counters */

static void count(int counter, int lower, int upper)
{
  counter_lower[counter] += (uint32_t)lower;
  counter_upper[counter] += (uint32_t)upper;
}

static void count_policy(const run_t *run, int lower, int upper)
{
  static const int policy_counter[3] = {CIE_CNT_BYPASS, CIE_CNT_XTS, CIE_CNT_CTR};
  int policy;

  if (run->unchecked) {
    for (policy = 0; policy < 3; policy++) {
      count(policy_counter[policy], 0, upper);
    }
  } else if (!run->access_fault) {
    count(policy_counter[run->policy], lower, upper);
  }
}

void cie_model_counter_bounds(int counter, uint32_t *lower, uint32_t *upper)
{
  *lower = counter_lower[counter];
  *upper = counter_upper[counter];
}

/* The register file counts a run one cycle after its response, so a read shows the runs
   answered up to the cycle before the one before its setup. */
void cie_model_counter_snapshot(uint32_t lower[CIE_CNT_TRAFFIC])
{
  memcpy(lower, counter_cycle_before, sizeof counter_cycle_before);
}

void cie_model_counter_tick(void)
{
  memcpy(counter_cycle_before, counter_lower, sizeof counter_lower);
}

static int error_chunk_end(const burst_t *burst, unsigned beat)
{
  return beat == burst->len || (beat + 1) % ERROR_RUN_BEATS == 0;
}

/* Write data */

static void mark_unknown(run_t *run, uint64_t bytes)
{
  run_t *later;

  if (run->line == NULL) {
    return;
  }
  run->line->known &= ~bytes;
  for (later = run->line_next; later != NULL; later = later->line_next) {
    later->known &= ~bytes;
  }
}

/* XTS lines */

static uint64_t block_expand(uint64_t bytes)
{
  uint64_t blocks = 0;
  unsigned block;

  for (block = 0; block < LINE_BYTES / BLOCK_BYTES; block++) {
    if ((bytes >> (BLOCK_BYTES * block)) & 0xffffull) {
      blocks |= 0xffffull << (BLOCK_BYTES * block);
    }
  }
  return blocks;
}

/* blocks whose 16 bytes are all known */
static uint64_t block_whole(uint64_t bytes)
{
  uint64_t blocks = 0;
  unsigned block;

  for (block = 0; block < LINE_BYTES / BLOCK_BYTES; block++) {
    if (((bytes >> (BLOCK_BYTES * block)) & 0xffffull) == 0xffffull) {
      blocks |= 0xffffull << (BLOCK_BYTES * block);
    }
  }
  return blocks;
}

static void xts_crypt(const run_t *run, int encrypt, const uint8_t *in, uint8_t *out)
{
  if (cie_xts_line(encrypt, run->key1, run->key2, run->line_addr, in, out) != 0) {
    printf("cie_scoreboard: ERROR XTS model failed on line 0x%010" PRIx64 "\n",
           run->line_addr << LINE_SHIFT);
    memset(out, 0, LINE_BYTES);
  }
}

/* Only the blocks a write touches change, because decrypting and encrypting again under the
 * same key and tweak gives back the same ciphertext. */
static void xts_write_image(run_t *run, const uint8_t *old, uint64_t old_known)
{
  uint8_t plain[LINE_BYTES];
  uint8_t cipher[LINE_BYTES];
  uint64_t merged_known;
  unsigned byte;

  xts_crypt(run, 0, old, plain);
  for (byte = 0; byte < LINE_BYTES; byte++) {
    if ((run->mask >> byte) & 1) {
      plain[byte] = run->data[byte];
    }
  }
  merged_known = block_whole(run->mask | block_whole(old_known));
  xts_crypt(run, 1, plain, cipher);

  run->image_blocks = block_expand(run->mask);
  memcpy(run->image, old, LINE_BYTES);
  run->image_known = old_known & ~run->image_blocks;
  for (byte = 0; byte < LINE_BYTES; byte++) {
    if ((run->image_blocks >> byte) & 1) {
      run->image[byte] = cipher[byte];
    }
  }
  run->image_known |= merged_known & run->image_blocks;
}

static void image_apply(uint8_t *raw, uint64_t *known, const run_t *run)
{
  unsigned byte;

  for (byte = 0; byte < LINE_BYTES; byte++) {
    if ((run->image_blocks >> byte) & 1) {
      raw[byte] = run->image[byte];
    }
  }
  *known = (*known & ~run->image_blocks) | (run->image_known & run->image_blocks);
}

static int later_write_applied(const run_t *run)
{
  const run_t *later;

  for (later = run->line_next; later != NULL; later = later->line_next) {
    if (later->burst->write && later->applied) {
      return 1;
    }
  }
  return 0;
}

static void later_reads_unknown(run_t *run, uint64_t bytes)
{
  run_t *later;

  for (later = run->line_next; later != NULL; later = later->line_next) {
    if (!later->burst->write) {
      later->known &= ~bytes;
    }
  }
}

static void uncertain_open(run_t *run)
{
  run->line->uncertain++;
  run->line->uncertain_bytes |= run->image_blocks;
  run->unresolved = 1;
  later_reads_unknown(run, run->image_blocks);
}

/* An open write either reached memory or was dropped, and the DRAM image follows. */
static void uncertain_close(run_t *run, int written)
{
  line_entry_t *entry = run->line;

  if (!run->unresolved || entry == NULL) {
    return;
  }
  run->unresolved = 0;
  if (written) {
    if (later_write_applied(run)) {
      entry->known &= ~run->image_blocks;
    } else {
      image_apply(entry->raw, &entry->known, run);
    }
  }
  entry->uncertain--;
  if (entry->uncertain == 0) {
    entry->uncertain_bytes = 0;
  }
}

static void xts_data_complete(run_t *run)
{
  line_entry_t *entry = run->line;
  run_t *later;

  xts_write_image(run, entry->raw, entry->known & ~entry->uncertain_bytes);
  if (run->either) {
    count(CIE_CNT_WRITE, 0, 1);
    count(CIE_CNT_ERROR, 0, 1);
    count_policy(run, 0, 1);
    uncertain_open(run);
  } else {
    memcpy(run->previous, entry->raw, LINE_BYTES);
    run->previous_known = entry->known;
    image_apply(entry->raw, &entry->known, run);
    run->applied = 1;
  }
  for (later = run->line_next; later != NULL; later = later->line_next) {
    if (later->burst->write) {
      continue;
    }
    if (!run->either) {
      image_apply(later->data, &later->known, run);
    }
    later->pending_writes--;
  }
}

/* A partial write whose read failed gives the line back its old ciphertext. */
static void xts_write_dropped(run_t *run)
{
  line_entry_t *entry = run->line;
  unsigned byte;

  if (!run->applied || entry == NULL) {
    return;
  }
  run->applied = 0;
  later_reads_unknown(run, run->image_blocks);
  if (later_write_applied(run)) {
    mark_unknown(run, run->image_blocks);
    return;
  }
  for (byte = 0; byte < LINE_BYTES; byte++) {
    if ((run->image_blocks >> byte) & 1) {
      entry->raw[byte] = run->previous[byte];
    }
  }
  entry->known = (entry->known & ~run->image_blocks) | (run->previous_known & run->image_blocks);
}

/* A key slot went away. Requests of it in flight may now complete or fail, and a write that
 * has not reached memory may still be dropped, so the image it left is taken back. */
static void key_drop_run(run_t *run)
{
  if (run->wait_state != CIE_WAIT_NONE) {
    run->wait_state = CIE_WAIT_MIXED;
  }
  if (run->burst->write) {
    if (run->mem_assigned) {
      return;
    }
    run->either = 1;
    count(CIE_CNT_WRITE, 0, 1);
    count(CIE_CNT_ERROR, 0, 1);
    count_policy(run, 0, 1);
    if (run->policy == CIE_POLICY_CTR) {
      if (run->applied && run->line != NULL) {
        run->applied = 0;
        run->line->plain_known &= ~run->mask;
        later_reads_unknown(run, run->mask);
      }
      return;
    }
    if (run->applied && run->line != NULL) {
      run->applied = 0;
      if (later_write_applied(run)) {
        mark_unknown(run, run->image_blocks);
      } else {
        line_entry_t *entry = run->line;
        unsigned byte;

        for (byte = 0; byte < LINE_BYTES; byte++) {
          if ((run->image_blocks >> byte) & 1) {
            entry->raw[byte] = run->previous[byte];
          }
        }
        entry->known =
            (entry->known & ~run->image_blocks) | (run->previous_known & run->image_blocks);
        uncertain_open(run);
      }
    }
    return;
  }
  run->either = 1;
}

/* Runs of a zeroized key ID, gathered before any of them is dropped */
typedef struct {
  run_t **items;
  size_t count;
  size_t capacity;
} run_list_t;

static void run_list_push(run_list_t *list, run_t *run)
{
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 16;
    list->items = (run_t **)realloc(list->items, list->capacity * sizeof *list->items);
    if (list->items == NULL) {
      fprintf(stderr, "cie_model: out of memory\n");
      abort();
    }
  }
  list->items[list->count++] = run;
}

static size_t run_depth(const run_t *run)
{
  const run_t *other;
  size_t depth = 0;

  if (run->line == NULL) {
    return 0;
  }
  for (other = run->line->head; other != NULL && other != run; other = other->line_next) {
    depth++;
  }
  return depth;
}

static void key_drop_gather(burst_queue_t *queue, unsigned key_id, run_list_t *list)
{
  burst_t *burst;
  unsigned i;

  for (burst = queue->head; burst != NULL; burst = burst->id_next) {
    for (i = 0; i < burst->run_count; i++) {
      run_t *run = &burst->runs[i];

      if (run->fault || run->unchecked || run->key_id != key_id ||
          run->policy == CIE_POLICY_BYPASS) {
        continue;
      }

      /* an open run that waited through an alarm may now fail by the zeroize instead */
      if (run->either) {
        if (run->wait_state != CIE_WAIT_NONE) {
          run->wait_state = CIE_WAIT_MIXED;
        }
        continue;
      }
      run_list_push(list, run);
    }
  }
}

/* Drop the youngest run of each line first. A dropped write gives its line back the image
 * of the write before it, and that write may be dropped next, which must then give back the
 * image from before both. Dropping the older write first would leave the younger one
 * restoring the older write's image as known. */
void cie_model_key_dropped(uint64_t time, unsigned key_id)
{
  run_list_t list = {NULL, 0, 0};
  size_t deepest = 0;
  size_t depth;
  size_t index;
  unsigned i;

  for (i = 0; i < id_count; i++) {
    key_drop_gather(&read_queue[i], key_id, &list);
    key_drop_gather(&write_queue[i], key_id, &list);
  }
  for (index = 0; index < list.count; index++) {
    depth = run_depth(list.items[index]);
    if (depth > deepest) {
      deepest = depth;
    }
  }
  for (depth = deepest + 1; depth-- > 0;) {
    for (index = 0; index < list.count; index++) {
      if (run_depth(list.items[index]) == depth) {
        key_drop_run(list.items[index]);
      }
    }
  }
  if (list.count) {
    printf("cie_scoreboard: note t=%" PRIu64 " key ID %u dropped under %zu lines in flight,"
           " each may complete or fail\n",
           time, key_id, list.count);
  }
  free(list.items);
}

static unsigned ctr_drop_queue(burst_queue_t *queue)
{
  unsigned dropped = 0;
  burst_t *burst;
  unsigned i;

  for (burst = queue->head; burst != NULL; burst = burst->id_next) {
    for (i = 0; i < burst->run_count; i++) {
      run_t *run = &burst->runs[i];

      if (run->fault || run->unchecked || run->either || run->policy != CIE_POLICY_CTR) {
        continue;
      }
      key_drop_run(run);
      dropped++;
    }
  }
  return dropped;
}

static unsigned ctr_drop_all(void)
{
  unsigned dropped = 0;
  unsigned i;

  for (i = 0; i < id_count; i++) {
    dropped += ctr_drop_queue(&read_queue[i]);
    dropped += ctr_drop_queue(&write_queue[i]);
  }
  return dropped;
}

void cie_model_tree_dropped(uint64_t time)
{
  unsigned dropped = ctr_drop_all();

  job_page = NULL;
  if (dropped) {
    printf("cie_scoreboard: note t=%" PRIu64 " tree initialization under %u counter-mode lines"
           " in flight, each may complete or fail\n",
           time, dropped);
  }
}

static void ctr_doubt(void)
{
  cie_regs_ctr_doubt();
  ctr_drop_all();
}

/* Same rule as the register model: a bit held this long trips the repetition count test. */
#define CTR_STUCK_CYCLES 40
#define CTR_REG_STATUS 0x014u
#define CTR_REG_HEALTH_CTRL 0x0D4u
#define CTR_STATUS_HEALTH_ALARM 0x04u
#define CTR_STATUS_STARTUP_DONE 0x08u

/* Counter-mode runs already waiting for a session key when an alarm becomes possible may now
 * wait past the key-wait limit, like runs looked up during the alarm. */
static void ctr_alarm_queue(burst_queue_t *queue)
{
  burst_t *burst;
  unsigned i;

  for (burst = queue->head; burst != NULL; burst = burst->id_next) {
    for (i = 0; i < burst->run_count; i++) {
      run_t *run = &burst->runs[i];
      int state = run->wait_state;

      if (run->fault || run->unchecked || run->either || run->policy != CIE_POLICY_CTR ||
          !ctr_key_may_wait(run)) {
        continue;
      }
      key_drop_run(run);
      run->wait_state = state == CIE_WAIT_NONE ? CIE_WAIT_ALARM : state;
    }
  }
}

/* Count the runs of a queue that may still log a key-wait entry, and mark them when the log is
 * read while they wait. */
static unsigned key_waiters_in(burst_queue_t *queue, int log_read)
{
  burst_t *burst;
  unsigned waiters = 0;
  unsigned i;

  for (burst = queue->head; burst != NULL; burst = burst->id_next) {
    for (i = 0; i < burst->run_count; i++) {
      run_t *run = &burst->runs[i];

      if (run->wait_state != CIE_WAIT_NONE && run->fault_serial == 0) {
        run->wait_log_read |= log_read;
        waiters++;
      }
    }
  }
  return waiters;
}

static unsigned key_waiters(int log_read)
{
  unsigned waiters = 0;
  unsigned i;

  for (i = 0; i < id_count; i++) {
    waiters += key_waiters_in(&read_queue[i], log_read) + key_waiters_in(&write_queue[i], log_read);
  }
  return waiters;
}

/* Runs that may still log a key-wait entry. The engine can log such an entry before the run's
 * response, so the register model cannot place an entry it sees while one of them is open. */
unsigned cie_model_key_waiters(void)
{
  return key_waiters(0);
}

static void ctr_alarm_rises(void)
{
  unsigned i;

  for (i = 0; i < id_count; i++) {
    ctr_alarm_queue(&read_queue[i]);
    ctr_alarm_queue(&write_queue[i]);
  }
}

void cie_model_entropy(int raw_bit)
{
  cie_regs_entropy(raw_bit);
  if (raw_bit == ctr_last_raw_bit) {
    ctr_stuck_cycles++;
  } else {
    ctr_stuck_cycles = 1;
    ctr_last_raw_bit = raw_bit;
  }
  if (ctr_stuck_cycles >= CTR_STUCK_CYCLES) {
    if (!ctr_alarm_possible) {
      ctr_alarm_possible = 1;
      ctr_alarm_rises();
    }
    ctr_alarm_cleared = 0;
  }
}

/* The alarm is over once a STATUS read after its clear shows the DRBG seeded again. */
static void ctr_alarm_watch(int write, unsigned addr, uint32_t wdata, uint32_t prdata, int pslverr)
{
  if (pslverr) {
    return;
  }
  if (write && addr == CTR_REG_HEALTH_CTRL && (wdata & 1) && ctr_alarm_possible) {
    ctr_alarm_cleared = 1;
  }
  if (!write && addr == CTR_REG_STATUS && ctr_alarm_cleared &&
      (prdata & CTR_STATUS_STARTUP_DONE) && !(prdata & CTR_STATUS_HEALTH_ALARM) &&
      ctr_stuck_cycles < CTR_STUCK_CYCLES) {
    ctr_alarm_possible = 0;
    ctr_alarm_cleared = 0;
  }
}

static void run_data_complete(run_t *run)
{
  line_entry_t *entry = run->line;
  run_t *later;
  unsigned byte;

  run->data_complete = 1;
  if (run->fault && !run->unchecked) {
    count(CIE_CNT_WRITE, 0, 1);
    count(CIE_CNT_ERROR, 0, 1);
    count_policy(run, 0, 1);
    return;
  }
  if (run->unchecked) {
    count(CIE_CNT_WRITE, 0, 1);
    count(CIE_CNT_ERROR, 0, 1);
    count_policy(run, 0, 1);
  }
  if (entry == NULL) {
    return;
  }
  if (run->policy == CIE_POLICY_XTS && !run->unchecked) {
    xts_data_complete(run);
    return;
  }
  if (run->policy == CIE_POLICY_CTR && !run->unchecked) {
    ctr_data_complete(run);
    return;
  }
  if (!run->unchecked) {
    for (byte = 0; byte < LINE_BYTES; byte++) {
      if ((run->mask >> byte) & 1) {
        entry->raw[byte] = run->data[byte];
      }
    }
    entry->known |= run->mask;
    run->applied = 1;
  }

  for (later = run->line_next; later != NULL; later = later->line_next) {
    if (later->burst->write) {
      continue;
    }
    for (byte = 0; byte < LINE_BYTES; byte++) {
      if ((run->mask >> byte) & 1) {
        later->data[byte] = run->data[byte];
      }
    }
    later->known |= run->mask;
    later->pending_writes--;
  }
  if (run->unchecked) {
    mark_unknown(run, block_expand(run->lanes));
  }
}

static void write_beat(burst_t *burst, const uint8_t *data, uint64_t strb)
{
  unsigned beat = burst->beats_done;

  if (burst->illegal) {
    if (error_chunk_end(burst, beat)) {
      count(CIE_CNT_WRITE, 0, 1);
      count(CIE_CNT_ERROR, 0, 1);
    }
  } else {
    uint64_t addr = beat_address(burst, beat);
    uint64_t lanes = beat_lanes(burst, addr) & strb;
    unsigned offset = chunk_offset(addr);
    run_t *run = burst_run(burst, beat);
    unsigned lane;

    for (lane = 0; lane < strb_w; lane++) {
      if ((lanes >> lane) & 1) {
        run->data[offset + lane] = data[lane];
        run->mask |= 1ull << (offset + lane);
      }
    }
    run->beats_done++;
    if (run->beats_done == run->beats) {
      run_data_complete(run);
    }
  }
  burst->beats_done++;
  if (burst->beats_done == burst->len + 1) {
    w_head = burst->w_next;
    if (w_head == NULL) {
      w_tail = NULL;
    }
  }
}

unsigned cie_model_aw(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                      unsigned burst_type, int lock)
{
  burst_t *burst = burst_create(time, 1, id, addr, len, size, burst_type);
  beat_t *beat;
  unsigned i;

  (void)lock;
  for (i = 0; i < burst->run_count; i++) {
    run_attach(&burst->runs[i]);
  }
  burst_queue_push(&write_queue[id % id_count], burst);
  burst->w_next = NULL;
  if (w_tail != NULL) {
    w_tail->w_next = burst;
  } else {
    w_head = burst;
  }
  w_tail = burst;

  while (w_head != NULL && (beat = beat_front(&early_w)) != NULL) {
    write_beat(w_head, beat->bytes, beat->strb);
    beat_pop(&early_w);
  }
  return 0;
}

unsigned cie_model_w(uint64_t time, const uint8_t *data, uint64_t strb, int last)
{
  (void)last;
  if (w_head == NULL) {
    beat_push(&early_w, data, strb, last);
    return report(time, "W", 0, 0, "beat accepted before its AW", "AW first", "W first");
  }
  write_beat(w_head, data, strb);
  return 0;
}

/* LLC responses */

static void retire(burst_queue_t *queue)
{
  burst_t *burst = queue->head;

  burst_queue_pop(queue);
  burst_free(burst);
  response_count++;
}

static unsigned compare_beat(uint64_t time, unsigned id, uint64_t addr, const uint8_t *expected,
                             uint64_t compare, const uint8_t *actual)
{
  char expected_text[2 * MAX_STRB + 1];
  char actual_text[2 * MAX_STRB + 1];
  unsigned lane;

  for (lane = 0; lane < strb_w; lane++) {
    if (((compare >> lane) & 1) && actual[lane] != expected[lane]) {
      hex_bytes(expected_text, expected, compare, strb_w);
      hex_bytes(actual_text, actual, ~0ull, strb_w);
      return report(time, "R", id, addr, "RDATA", expected_text, actual_text);
    }
  }
  return 0;
}

unsigned cie_model_r(uint64_t time, unsigned id, const uint8_t *data, unsigned resp, int last)
{
  burst_queue_t *queue = &read_queue[id % id_count];
  burst_t *burst = queue->head;
  unsigned errors = 0;
  unsigned expected_resp = RESP_SLVERR;
  uint8_t expected[MAX_STRB];
  uint64_t compare = ~0ull >> (64 - strb_w);
  int check_resp = 1;
  run_t *run = NULL;
  unsigned beat;
  uint64_t addr;

  if (open_run_id >= 0 && (unsigned)open_run_id != id) {
    errors += report_value(time, "R", id, 0, "beat inside a run of another ID", open_run_id, id);
  }
  open_run_id = -1;
  if (burst == NULL) {
    return errors + report(time, "R", id, 0, "response without a request", "none", "beat");
  }
  beat = burst->beats_done;
  addr = beat_address(burst, beat);
  memset(expected, 0, sizeof expected);

  if (!burst->illegal) {
    unsigned offset = chunk_offset(addr);

    run = burst_run(burst, beat);
    if (run->either && beat == run->first_beat) {
      run->either_error = resp >= RESP_ERROR_MIN;
    }
    if (run->unchecked) {
      check_resp = 0;
      compare = 0;
    } else if (!run->fault && !(run->either && run->either_error)) {
      if (!run->mem_done && !run->either &&
          !(run->policy == CIE_POLICY_CTR && run->ctr_pristine)) {
        errors += report(time, "R", id, addr, "data before its memory read completed", "memory R",
                         "none");
      }
      if (run->pending_writes && !run->either) {
        errors += report_value(time, "R", id, addr, "data before earlier writes to the line",
                               0, run->pending_writes);
      }
      if (run->pending_writes) {
        compare = 0;
      }
      if (run->policy == CIE_POLICY_XTS && beat == run->first_beat) {
        uint8_t plain[LINE_BYTES];

        xts_crypt(run, 0, run->data, plain);
        memcpy(run->data, plain, LINE_BYTES);
        run->known = block_whole(run->known);
      }
      if (!run->mem_error && !run->ctr_tamper) {
        expected_resp = RESP_OKAY;
        memcpy(expected, run->data + offset, strb_w);
        compare &= run->known >> offset;
        if (run->policy == CIE_POLICY_XTS && resp == RESP_OKAY) {
          cie_regs_key_used(run->key_id, run->key_generation);
        }
        if (run->policy == CIE_POLICY_CTR && resp == RESP_OKAY) {
          cie_regs_ctr_used(run->key_id, run->key_generation);
          if (!run->ctr_pristine) {
            ctr_key_seen(run);
          }
        }
      }
    }
    if (beat + 1 < run->first_beat + run->beats) {
      open_run_id = (int)id;
    }
  }

  if (check_resp && resp != expected_resp) {
    errors += report_value(time, "R", id, addr, "RRESP", expected_resp, resp);
  }
  if ((last != 0) != (beat == burst->len)) {
    errors += report_value(time, "R", id, addr, "RLAST on beat", burst->len, beat);
  }
  errors += compare_beat(time, id, addr, expected, compare, data);

  /* count a run at its last beat */
  if (run != NULL ? beat + 1 == run->first_beat + run->beats : error_chunk_end(burst, beat)) {
    if (run != NULL) {
      fault_response(time, run, resp >= RESP_ERROR_MIN, 1);
    }
    count(CIE_CNT_READ, 1, 1);
    if (resp >= RESP_ERROR_MIN) {
      count(CIE_CNT_ERROR, 1, 1);
    }
    if (run != NULL) {
      count_policy(run, 1, 1);
    }
  }

  burst->beats_done++;
  if (burst->beats_done == burst->len + 1) {
    retire(queue);
  }
  return errors;
}

unsigned cie_model_b(uint64_t time, unsigned id, unsigned resp)
{
  burst_queue_t *queue = &write_queue[id % id_count];
  burst_t *burst = queue->head;
  unsigned errors = 0;
  unsigned expected_resp = RESP_OKAY;
  int check_resp = 1;
  unsigned i;

  if (burst == NULL) {
    return report(time, "B", id, 0, "response without a request", "none", "B");
  }
  if (burst->beats_done != burst->len + 1) {
    errors += report_value(time, "B", id, burst->addr, "response before all W beats",
                           burst->len + 1, burst->beats_done);
  }
  if (burst->illegal) {
    expected_resp = RESP_SLVERR;
    count(CIE_CNT_WRITE, (int)((burst->len + ERROR_RUN_BEATS) / ERROR_RUN_BEATS), 0);
    count(CIE_CNT_ERROR, (int)((burst->len + ERROR_RUN_BEATS) / ERROR_RUN_BEATS), 0);
  }
  fault_write_response(time, burst, resp);
  for (i = 0; i < burst->run_count; i++) {
    run_t *run = &burst->runs[i];
    int error = run->fault || run->mem_error;

    count(CIE_CNT_WRITE, 1, 0);
    if (run->unchecked) {
      check_resp = 0;
      continue;
    }

    /* an open write that never reached memory was dropped */
    if (run->either && !run->fault && !run->mem_assigned) {
      error = 1;
      uncertain_close(run, 0);
    }
    if (!error && resp == RESP_OKAY && run->policy == CIE_POLICY_CTR) {
      ctr_key_seen(run);
    }
    if (error) {
      expected_resp = RESP_SLVERR;
      count(CIE_CNT_ERROR, 1, 0);
    } else if (!run->mem_done) {
      errors += report(time, "B", id, run->line_addr << LINE_SHIFT,
                       "response before the memory write completed", "memory B", "none");
    }
    count_policy(run, 1, 0);
  }
  if (check_resp && resp != expected_resp) {
    errors += report_value(time, "B", id, burst->addr, "BRESP", expected_resp, resp);
  }
  if (burst->beats_done != burst->len + 1) {
    burst_t **link = &w_head;
    burst_t *previous = NULL;

    /* take a burst that still waits for data off the W queue */
    while (*link != burst) {
      previous = *link;
      link = &(*link)->w_next;
    }
    *link = burst->w_next;
    if (w_tail == burst) {
      w_tail = previous;
    }
  }
  retire(queue);
  return errors;
}

/* Register file */

#define CTR_REG_IRQ_STATUS 0x018u
#define CTR_REG_FAULT_COUNT 0x0E0u
#define CTR_REG_FAULT_DATA1 0x0E8u

/* A request logs its key-wait entry before its response, and an older request with its ID can
 * hold that response back for long. The log is left open while one may still time out, and its
 * entry is not predicted at its response, because the read may already have popped it. */
static void fault_read_doubt(int write, unsigned addr)
{
  if (write || (addr != CTR_REG_IRQ_STATUS &&
                (addr < CTR_REG_FAULT_COUNT || addr > CTR_REG_FAULT_DATA1))) {
    return;
  }
  if (key_waiters(1) != 0) {
    cie_regs_fault_doubt();
  }
}

unsigned cie_model_apb(uint64_t time, int write, unsigned addr, uint32_t wdata, unsigned strb,
                       uint32_t prdata, int pslverr)
{
  ctr_alarm_watch(write, addr, wdata, prdata, pslverr);
  fault_read_doubt(write, addr);
  return cie_regs_apb(time, write, addr, wdata, strb, prdata, pslverr);
}

void cie_model_apb_setup(void)
{
  cie_regs_apb_setup();
}

static unsigned recheck_bursts(burst_queue_t *queue)
{
  unsigned changed = 0;
  burst_t *burst;
  unsigned i;

  for (burst = queue->head; burst != NULL; burst = burst->id_next) {
    for (i = 0; i < burst->run_count; i++) {
      run_t *run = &burst->runs[i];
      cie_line_attr_t attr = cie_regs_lookup(run->line_addr);
      int fault = attr.access_fault || attr.key_fault;

      if (run->unchecked || (run->policy == attr.policy && run->key_id == attr.key_id &&
                             run->access_fault == attr.access_fault && run->fault == fault)) {
        continue;
      }
      run->unchecked = 1;
      changed++;
      if (burst->write && run->data_complete) {
        mark_unknown(run, block_expand(run->lanes));
      }
    }
  }
  return changed;
}

/* Lines in flight may be looked up with either setting, so their outcome is not checked. */
unsigned cie_model_settings_changed(uint64_t time)
{
  unsigned changed = 0;
  unsigned i;

  for (i = 0; i < id_count; i++) {
    changed += recheck_bursts(&read_queue[i]);
    changed += recheck_bursts(&write_queue[i]);
  }
  if (changed) {
    printf("cie_scoreboard: note t=%" PRIu64 " lookup setting changed under %u lines in flight,"
           " their outcome is not checked\n",
           time, changed);
  }
  return 0;
}

/* Memory port */

static unsigned mem_shape(uint64_t time, const char *channel, unsigned id, uint64_t addr,
                          unsigned len, unsigned size, unsigned burst_type, unsigned lock,
                          unsigned cache, unsigned prot)
{
  unsigned errors = 0;

  if (addr & (LINE_BYTES - 1)) {
    errors += report_value(time, channel, id, addr, "address not line-aligned", 0,
                           addr & (LINE_BYTES - 1));
  }
  if (len != beats_per_line - 1) {
    errors += report_value(time, channel, id, addr, "AxLEN", beats_per_line - 1, len);
  }
  if (size != bus_size_log2) {
    errors += report_value(time, channel, id, addr, "AxSIZE", bus_size_log2, size);
  }
  if (burst_type != BURST_INCR) {
    errors += report_value(time, channel, id, addr, "AxBURST", BURST_INCR, burst_type);
  }
  if (lock != 0 || cache != MEM_CACHE || prot != 0) {
    errors += report_value(time, channel, id, addr, "AxLOCK AxCACHE AxPROT", MEM_CACHE << 3,
                           (lock << 7) | (cache << 3) | prot);
  }
  return errors;
}

static mem_access_t *mem_create(int write, unsigned id, uint64_t addr)
{
  mem_access_t *access = (mem_access_t *)calloc(1, sizeof(mem_access_t));

  if (access == NULL) {
    abort();
  }
  access->write = write;
  access->id = id;
  access->mem_class = id >> 6;
  access->line_addr = addr >> LINE_SHIFT;
  return access;
}

static void mem_queue_push(mem_queue_t *queue, mem_access_t *access)
{
  access->id_next = NULL;
  if (queue->tail != NULL) {
    queue->tail->id_next = access;
  } else {
    queue->head = access;
  }
  queue->tail = access;
}

static void mem_queue_pop(mem_queue_t *queue)
{
  queue->head = queue->head->id_next;
  if (queue->head == NULL) {
    queue->tail = NULL;
  }
}

/* A partial XTS write reads its line first, a whole-line write never does. */
static int write_may_read(const run_t *run)
{
  if (run->read_assigned || (!run->needs_mem && !run->unchecked)) {
    return 0;
  }
  if (run->unchecked) {
    return 1;
  }
  return (run->policy == CIE_POLICY_XTS || run->policy == CIE_POLICY_CTR) &&
         !(run->data_complete && run->mask == FULL_LINE);
}

static int write_open(const run_t *run)
{
  return run->either && !run->fault && !run->unchecked;
}

/* Give a data read to the oldest run on its line that needs one. A counter-mode read of a line
 * at (0, 0) may skip its memory read, so it takes one only when no other run needs it, because
 * it stays on the line until its whole burst is answered and a later read or partial write on
 * the line must not lose its own read. */
static run_t *mem_read_match(line_entry_t *entry)
{
  run_t *run;
  run_t *skipped = NULL;

  for (run = entry->head; run != NULL; run = run->line_next) {
    if (!run->burst->write && (run->needs_mem || run->unchecked) && !run->mem_assigned) {
      if (!run->ctr_read_optional || run->unchecked) {
        return run;
      }
      if (skipped == NULL) {
        skipped = run;
      }
    }
    if (run->burst->write && !run->mem_assigned && write_may_read(run)) {
      return run;
    }
    /* A run behind a write that has not reached memory reads only after it, so a read seen
     * now belongs to the skipped run. */
    if (skipped != NULL && run->burst->write && (run->needs_mem || run->unchecked) &&
        !run->mem_assigned && run->mem_option == NULL && !write_open(run)) {
      return skipped;
    }
  }
  return skipped;
}

static void mem_assign(mem_access_t *access, run_t *run)
{
  access->run = run;
  if (run != NULL) {
    run->mem = access;
    run->mem_assigned = 1;
  }
}

/* settle a memory write on one of its options */
static void mem_option_take(mem_access_t *access, unsigned index)
{
  run_t *run = access->option[index];
  unsigned i;

  for (i = 0; i < access->options; i++) {
    access->option[i]->mem_option = NULL;
  }
  access->options = 0;
  mem_assign(access, run);
}

/* An option whose LLC response has gone out made no memory access. */
static void mem_option_drop(mem_access_t *access, run_t *run)
{
  unsigned i;
  unsigned kept = 0;

  run->mem_option = NULL;
  for (i = 0; i < access->options; i++) {
    if (access->option[i] != run) {
      access->option[kept++] = access->option[i];
    }
  }
  access->options = kept;
  if (kept == 1) {
    mem_option_take(access, 0);
  }
}

/* An open write may have been dropped, so the memory write can belong to any write on the line
 * up to the first one that must reach memory. The choice is left until the write data is seen. */
static void mem_write_match(mem_access_t *access, line_entry_t *entry)
{
  run_t *run;

  for (run = entry->head; run != NULL && access->options < MEM_OPTIONS; run = run->line_next) {
    if (!run->burst->write || !(run->needs_mem || run->unchecked) || run->mem_assigned ||
        run->mem_option != NULL) {
      continue;
    }
    access->option[access->options++] = run;
    run->mem_option = access;
    if (!write_open(run)) {
      break;
    }
  }
  if (access->options == 1) {
    mem_option_take(access, 0);
  }
}

/* ciphertext of a counter-mode write under each counter it may carry */
static int ctr_write_fits(const mem_access_t *access, const run_t *run)
{
  unsigned line = (unsigned)(access->line_addr & (CIE_LINES_PER_PAGE - 1));
  line_entry_t *entry = ctr_line(access->line_addr);
  line_entry_t *page = ctr_page(access->line_addr);
  uint8_t data_key[CIE_KEY_BYTES];
  uint8_t tree_key[CIE_KEY_BYTES];
  uint8_t session[CIE_KEY_BYTES];
  uint8_t cipher[LINE_BYTES];
  uint8_t tag[CIE_TAG_BYTES];
  uint64_t majors[2];
  unsigned minors[2];
  unsigned candidates = 0;
  unsigned candidate;

  if (run->ctr_serial != entry->ctr_serial || run->image_known == 0 ||
      !cie_regs_ctr_keys(run->key_id, run->key_generation, data_key, tree_key)) {
    return 1;
  }
  if (entry->minor == CIE_MINOR_MAX) {
    majors[candidates] = page->major + 1;
    minors[candidates++] = 0;
  } else {
    majors[candidates] = page->major;
    minors[candidates++] = entry->minor + 1;
    if (page->job && !((page->job_lines >> line) & 1) && page->job_minor[line] < CIE_MINOR_MAX) {
      majors[candidates] = page->job_major;
      minors[candidates++] = page->job_minor[line] + 1u;
    }
  }
  for (candidate = 0; candidate < candidates; candidate++) {
    ctr_session(data_key, access->line_addr, majors[candidate], session);
    cie_ctr_line_seal(session, line, minors[candidate], run->image, cipher, tag);
    if (bytes_match(access->data, cipher, run->image_known)) {
      return 2;
    }
  }
  return 0;
}

/* How well a write run explains a memory write: 0 not at all, 1 nothing to compare, 2 data
 * matches. */
static int mem_write_fits(const mem_access_t *access, const run_t *run)
{
  if (!run->data_complete) {
    return 0;
  }
  if (run->unchecked) {
    return 1;
  }
  if (run->policy == CIE_POLICY_XTS) {
    if (access->strb != FULL_LINE || !bytes_match(access->data, run->image, run->image_known)) {
      return 0;
    }
    return run->image_known ? 2 : 1;
  }
  if (run->policy == CIE_POLICY_CTR) {
    return ctr_write_fits(access, run);
  }
  return access->strb == run->mask && bytes_match(access->data, run->data, run->mask) ? 2 : 0;
}

/* Take the oldest option whose data matches, else the oldest one that can't be told apart.
 * With no fit the oldest is taken and its checks report the data. */
static void mem_write_settle(mem_access_t *access)
{
  unsigned best = 0;
  int best_fit = 0;
  unsigned i;

  for (i = 0; i < access->options; i++) {
    int fit = mem_write_fits(access, access->option[i]);

    if (fit > best_fit) {
      best = i;
      best_fit = fit;
    }
  }
  mem_option_take(access, best);
}

unsigned cie_model_mem_ar(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                          unsigned burst_type, unsigned lock, unsigned cache, unsigned prot)
{
  unsigned errors = mem_shape(time, "memory AR", id, addr, len, size, burst_type, lock, cache, prot);
  mem_access_t *access = mem_create(0, id, addr);
  line_entry_t *entry = line_find(access->line_addr, 1);
  run_t *run;

  if (entry->mem_writes) {
    errors += report_value(time, "memory AR", id, addr, "read while a write is outstanding", 0,
                           entry->mem_writes);
  }
  entry->mem_reads++;
  if (access->mem_class != 0) {
    cie_ctr_layout_t layout;
    unsigned level;
    uint64_t index;
    int kind;

    errors += ctr_side_kind(time, "memory AR", id, addr, &layout, &kind, &level, &index);
    if (kind == CIE_META_BLOCK || kind == CIE_META_NODE) {
      ctr_key_install();
    }
    mem_queue_push(&mem_read_queue[id % MEM_IDS], access);
    return errors;
  }
  run = mem_read_match(entry);
  if (run != NULL && run->burst->write) {
    access->run = run;
    run->read_mem = access;
    run->read_assigned = 1;
  } else {
    mem_assign(access, run);
  }
  if (access->run == NULL) {
    errors += report(time, "memory AR", id, addr, "read with no request that needs it", "none",
                     "read");
  }
  mem_queue_push(&mem_read_queue[id % MEM_IDS], access);
  return errors;
}

unsigned cie_model_mem_r(uint64_t time, unsigned id, const uint8_t *data, unsigned resp, int last)
{
  mem_queue_t *queue = &mem_read_queue[id % MEM_IDS];
  mem_access_t *access = queue->head;
  line_entry_t *entry;

  /* RLAST is ignored, the beats are counted per ID */
  (void)last;
  if (access == NULL) {
    return report(time, "memory R", id, 0, "data without a read", "none", "beat");
  }
  memcpy(access->data + access->beats * strb_w, data, strb_w);
  access->beats++;
  if (resp >= RESP_ERROR_MIN && !access->error) {
    access->error_time = time;
  }
  access->error |= resp >= RESP_ERROR_MIN;
  if (access->beats < beats_per_line) {
    return 0;
  }
  if (access->error && access->mem_class == 0 && access->run != NULL) {
    fault_memory(access->error_time, access->run);
  }

  entry = line_find(access->line_addr, 1);
  entry->mem_reads--;
  if (access->mem_class != 0) {
    ctr_side_read(access);
  } else if (access->run != NULL && access->run->burst->write) {
    run_t *run = access->run;
    int failed = access->error;

    /* a partial counter-mode write checks its line first, unless the line is at (0, 0) */
    if (run->policy == CIE_POLICY_CTR && !run->unchecked && !run->fault) {
      if (run->ctr_pristine) {
        if (failed) {
          run->either = 1;
        }
        failed = 0;
      } else if (!failed && entry->known != FULL_LINE) {
        run->either = 1;
      } else if (!failed && !bytes_match(access->data, entry->raw, FULL_LINE)) {
        failed = 1;
        cie_regs_tag_mismatch(time, run->key_id);
      }
    }

    /* a partial write whose read fails is answered SLVERR and never written */
    run->read_mem = NULL;
    if (failed && !run->unchecked) {
      run->mem_error = 1;
      run->needs_mem = 0;
      count(CIE_CNT_WRITE, 0, 1);
      count(CIE_CNT_ERROR, 0, 1);
      count_policy(run, 0, 1);
      if (run->policy == CIE_POLICY_CTR) {
        ctr_write_dropped(run);
      } else if (run->policy == CIE_POLICY_XTS) {
        xts_write_dropped(run);
      }
    }
  } else if (access->run != NULL) {
    access->run->mem_done = 1;
    access->run->mem_error = access->error;
    access->run->mem = NULL;
    if (access->run->policy == CIE_POLICY_CTR && !access->run->unchecked &&
        !access->run->fault) {
      ctr_read_back(time, access, access->run);
    }
  }
  if (access->error) {
    cie_regs_note_memory_error();
  }
  mem_queue_pop(queue);
  free(access);
  return 0;
}

static int bytes_match(const uint8_t *actual, const uint8_t *expected, uint64_t mask)
{
  unsigned byte;

  for (byte = 0; byte < LINE_BYTES; byte++) {
    if (((mask >> byte) & 1) && actual[byte] != expected[byte]) {
      return 0;
    }
  }
  return 1;
}

/* Name the write request whose data the engine sent instead, to tell order faults from data faults. */
static unsigned explain_write(uint64_t time, const mem_access_t *access, const run_t *expected)
{
  run_t *other;

  for (other = expected->line->head; other != NULL; other = other->line_next) {
    if (other != expected && other->burst->write && other->data_complete &&
        access->strb == other->mask && bytes_match(access->data, other->data, other->mask)) {
      char expected_text[48];
      char actual_text[48];

      snprintf(expected_text, sizeof expected_text, "id=0x%02x,t=%" PRIu64, expected->burst->id,
               expected->burst->time);
      snprintf(actual_text, sizeof actual_text, "id=0x%02x,t=%" PRIu64, other->burst->id,
               other->burst->time);
      return report(time, "memory W", access->id, access->line_addr << LINE_SHIFT,
                    "line written for another request, accepted", expected_text, actual_text);
    }
  }
  return 0;
}

static unsigned mem_write_check(uint64_t time, mem_access_t *access)
{
  run_t *run = access->run;
  uint64_t addr = access->line_addr << LINE_SHIFT;
  unsigned errors = 0;
  unsigned byte;
  int mismatch = 0;

  access->data_done = 1;
  if (access->mem_class != 0) {
    return ctr_side_write(time, access);
  }
  if (access->options > 1) {
    mem_write_settle(access);
    run = access->run;
  }
  if (run == NULL) {
    return 0;
  }
  if (!run->data_complete) {
    errors += report(time, "memory W", access->id, addr, "line written before its LLC data",
                     "LLC W", "none");
  }
  if (run->unchecked) {
    return errors;
  }
  if (run->policy == CIE_POLICY_CTR) {
    if (run->data_complete) {
      errors += ctr_data_write(time, access, run);
      ctr_write_resolved(run);
    }
    if (run->data_complete && run->mask != FULL_LINE && !run->ctr_pristine &&
        (!run->read_assigned || run->read_mem)) {
      errors += report(time, "memory W", access->id, addr,
                       "partial counter-mode line written unread", "memory R first", "none");
    }
    return errors;
  }
  if (run->policy == CIE_POLICY_XTS) {
    if (access->strb != FULL_LINE) {
      errors += report_value(time, "memory W", access->id, addr, "WSTRB of an XTS line", FULL_LINE,
                             access->strb);
    }
    if (run->data_complete && !bytes_match(access->data, run->image, run->image_known)) {
      char expected_text[2 * LINE_BYTES + 1];
      char actual_text[2 * LINE_BYTES + 1];

      hex_bytes(expected_text, run->image, run->image_known, LINE_BYTES);
      hex_bytes(actual_text, access->data, access->strb, LINE_BYTES);
      errors += report(time, "memory W", access->id, addr, "XTS ciphertext", expected_text,
                       actual_text);
    }
    if (run->data_complete && run->mask != FULL_LINE && (!run->read_assigned || run->read_mem)) {
      errors += report(time, "memory W", access->id, addr, "partial XTS line written unread",
                       "memory R first", "none");
    }
    uncertain_close(run, 1);
    cie_regs_key_used(run->key_id, run->key_generation);
    return errors;
  }
  if (access->strb != run->mask || !bytes_match(access->data, run->data, run->mask)) {
    errors += explain_write(time, access, run);
  }
  if (access->strb != run->mask) {
    errors += report_value(time, "memory W", access->id, addr, "WSTRB", run->mask, access->strb);
  }
  for (byte = 0; byte < LINE_BYTES; byte++) {
    if (((run->mask >> byte) & 1) && access->data[byte] != run->data[byte]) {
      mismatch = 1;
    }
  }
  if (mismatch) {
    char expected_text[2 * LINE_BYTES + 1];
    char actual_text[2 * LINE_BYTES + 1];

    hex_bytes(expected_text, run->data, run->mask, LINE_BYTES);
    hex_bytes(actual_text, access->data, access->strb, LINE_BYTES);
    errors += report(time, "memory W", access->id, addr, "WDATA", expected_text, actual_text);
  }
  return errors;
}

static unsigned mem_write_beat(uint64_t time, const uint8_t *data, uint64_t strb, int last)
{
  mem_access_t *access = mem_w_head;
  unsigned offset = access->beats * strb_w;
  unsigned errors = 0;
  unsigned lane;

  for (lane = 0; lane < strb_w; lane++) {
    access->data[offset + lane] = data[lane];
    if ((strb >> lane) & 1) {
      access->strb |= 1ull << (offset + lane);
    }
  }
  access->beats++;
  if ((last != 0) != (access->beats == beats_per_line)) {
    errors += report_value(time, "memory W", access->id, access->line_addr << LINE_SHIFT,
                           "WLAST on beat", beats_per_line - 1, access->beats - 1);
  }
  if (access->beats == beats_per_line) {
    errors += mem_write_check(time, access);
    mem_w_head = access->w_next;
    if (mem_w_head == NULL) {
      mem_w_tail = NULL;
    }
    if (!access->in_b_queue) {
      free(access);
    }
  }
  return errors;
}

unsigned cie_model_mem_aw(uint64_t time, unsigned id, uint64_t addr, unsigned len, unsigned size,
                          unsigned burst_type, unsigned lock, unsigned cache, unsigned prot)
{
  unsigned errors = mem_shape(time, "memory AW", id, addr, len, size, burst_type, lock, cache, prot);
  mem_access_t *access = mem_create(1, id, addr);
  line_entry_t *entry = line_find(access->line_addr, 1);
  beat_t *beat;

  if (entry->mem_reads || entry->mem_writes) {
    errors += report_value(time, "memory AW", id, addr,
                           "write while an access to the line is outstanding", 0,
                           entry->mem_reads + entry->mem_writes);
  }
  entry->mem_writes++;
  if (access->mem_class != 0) {
    cie_ctr_layout_t layout;
    unsigned level;
    uint64_t index;
    int kind;

    errors += ctr_side_kind(time, "memory AW", id, addr, &layout, &kind, &level, &index);
    if (kind == CIE_META_BLOCK || kind == CIE_META_NODE) {
      ctr_key_install();
    }
  } else {
    mem_write_match(access, entry);
  }
  if (access->run == NULL && access->options == 0 && access->mem_class == 0) {
    errors += report(time, "memory AW", id, addr, "write with no request that needs it", "none",
                     "write");
  }
  mem_queue_push(&mem_b_queue[id % MEM_IDS], access);
  access->in_b_queue = 1;
  access->w_next = NULL;
  if (mem_w_tail != NULL) {
    mem_w_tail->w_next = access;
  } else {
    mem_w_head = access;
  }
  mem_w_tail = access;

  while (mem_w_head != NULL && (beat = beat_front(&early_mem_w)) != NULL) {
    errors += mem_write_beat(time, beat->bytes, beat->strb, beat->last);
    beat_pop(&early_mem_w);
  }
  return errors;
}

unsigned cie_model_mem_w(uint64_t time, const uint8_t *data, uint64_t strb, int last)
{
  if (mem_w_head == NULL) {
    beat_push(&early_mem_w, data, strb, last);
    return 0;
  }
  return mem_write_beat(time, data, strb, last);
}

unsigned cie_model_mem_b(uint64_t time, unsigned id, unsigned resp)
{
  mem_queue_t *queue = &mem_b_queue[id % MEM_IDS];
  mem_access_t *access = queue->head;
  line_entry_t *entry;
  run_t *run;
  unsigned errors = 0;

  if (access == NULL) {
    return report(time, "memory B", id, 0, "response without a write", "none", "B");
  }
  if (!access->data_done) {
    errors += report(time, "memory B", id, access->line_addr << LINE_SHIFT,
                     "response before write data", "W", "none");
  }
  entry = line_find(access->line_addr, 1);
  entry->mem_writes--;
  if (access->options > 1) {
    mem_option_take(access, 0);
  }
  run = access->run;
  if (run != NULL) {
    run->mem_done = 1;
    run->mem_error = resp >= RESP_ERROR_MIN;
    run->mem = NULL;
    count(CIE_CNT_WRITE, 0, 1);
    if (run->mem_error) {
      count(CIE_CNT_ERROR, 0, 1);
    }
    if (!run->unchecked) {
      count_policy(run, 0, 1);
    }

    /* After a failed write the DRAM content of the written bytes is unknown. */
    if (run->mem_error) {
      mark_unknown(run, run->mask);
      if (access->mem_class == 0) {
        fault_memory(time, run);
      }
    }
  }
  if (resp >= RESP_ERROR_MIN) {
    cie_regs_note_memory_error();
  }

  /* a metadata or tag line whose write failed holds unknown content */
  if (access->mem_class != 0 && resp >= RESP_ERROR_MIN) {
    entry->known = 0;
    ctr_doubt();
  }
  mem_queue_pop(queue);
  access->in_b_queue = 0;

  /* an access still waiting for W beats stays on the W queue */
  if (access->data_done) {
    free(access);
  } else {
    access->run = NULL;
  }
  return errors;
}

/* Reset, set-up and end of test */

static void drop_bursts(burst_queue_t *queue, int write)
{
  while (queue->head != NULL) {
    burst_t *burst = queue->head;
    unsigned i;

    /* A write cut off by reset may or may not have reached DRAM. */
    for (i = 0; write && i < burst->run_count; i++) {
      run_t *run = &burst->runs[i];

      if ((!run->fault || run->unchecked) && !run->mem_done && run->line != NULL) {
        run->line->known &= ~(run->policy == CIE_POLICY_BYPASS && !run->unchecked
                                  ? run->lanes
                                  : block_expand(run->lanes));
      }
    }
    burst_queue_pop(queue);
    burst_free(burst);
  }
}

static void drop_mem_queue(mem_queue_t *queue)
{
  while (queue->head != NULL) {
    mem_access_t *access = queue->head;

    mem_queue_pop(queue);
    free(access);
  }
}

void cie_model_reset(uint64_t time)
{
  mem_access_t *access;
  size_t slot;
  unsigned i;

  (void)time;
  for (i = 0; i < id_count; i++) {
    drop_bursts(&read_queue[i], 0);
    drop_bursts(&write_queue[i], 1);
  }
  w_head = NULL;
  w_tail = NULL;
  early_w.count = 0;
  open_run_id = -1;

  access = mem_w_head;
  while (access != NULL) {
    mem_access_t *next = access->w_next;

    if (!access->in_b_queue) {
      free(access);
    }
    access = next;
  }
  mem_w_head = NULL;
  mem_w_tail = NULL;
  early_mem_w.count = 0;
  for (i = 0; i < MEM_IDS; i++) {
    drop_mem_queue(&mem_read_queue[i]);
    drop_mem_queue(&mem_b_queue[i]);
  }
  for (slot = 0; slot < line_capacity; slot++) {
    if (lines[slot] != NULL) {
      lines[slot]->known &= ~lines[slot]->uncertain_bytes;
      lines[slot]->mem_reads = 0;
      lines[slot]->mem_writes = 0;
      lines[slot]->uncertain = 0;
      lines[slot]->uncertain_bytes = 0;
    }
  }

  memset(counter_lower, 0, sizeof counter_lower);
  memset(counter_cycle_before, 0, sizeof counter_cycle_before);
  memset(counter_upper, 0, sizeof counter_upper);
  job_page = NULL;
  ctr_alarm_possible = 0;
  ctr_alarm_cleared = 0;
  ctr_stuck_cycles = 0;
  ctr_last_raw_bit = -1;
  cie_regs_reset();
}

void cie_model_init(const cie_model_config_t *new_config)
{
  if (read_queue != NULL) {
    cie_model_reset(0);
    free(read_queue);
    free(write_queue);
  }
  config = *new_config;
  strb_w = config.data_w / 8;
  beats_per_line = LINE_BYTES / strb_w;
  bus_size_log2 = 0;
  while ((1u << bus_size_log2) < strb_w) {
    bus_size_log2++;
  }
  id_count = 1u << config.axi_id_w;
  read_queue = (burst_queue_t *)calloc(id_count, sizeof(burst_queue_t));
  write_queue = (burst_queue_t *)calloc(id_count, sizeof(burst_queue_t));
  if (read_queue == NULL || write_queue == NULL) {
    abort();
  }
  response_count = 0;
  ctr_unchecked = 0;
  cie_regs_init(&config);
}

static unsigned final_bursts(uint64_t time, burst_queue_t *queue, const char *channel)
{
  unsigned errors = 0;
  burst_t *burst;

  for (burst = queue->head; burst != NULL; burst = burst->id_next) {
    char accepted[32];

    snprintf(accepted, sizeof accepted, "t=%" PRIu64, burst->time);
    errors += report(time, channel, burst->id, burst->addr, "no response at end of test, accepted",
                     accepted, "none");
  }
  return errors;
}

/* report dangling tags and unchecked writes */
static unsigned ctr_final(uint64_t time)
{
  unsigned serial = cie_regs_tree_serial();
  unsigned errors = 0;
  size_t slot;

  if (ctr_unchecked) {
    errors += report_value(time, "memory W", 0, 0,
                           "counter-mode writes not checked, tree epoch not given", 0,
                           ctr_unchecked);
  }
  for (slot = 0; slot < line_capacity && !cie_regs_ctr_in_doubt(); slot++) {
    line_entry_t *entry = lines[slot];

    if (entry == NULL || entry->ctr_serial != serial) {
      continue;
    }
    if (entry->tag_pending) {
      errors += report(time, "memory W", 0, entry->line_addr << LINE_SHIFT,
                       "tag stored for a data line never written with it", "data write", "none");
    }
    if (entry->expect_pending) {
      errors += report(time, "memory W", 0, entry->line_addr << LINE_SHIFT,
                       "parent holds a tag no image of this line matches", "image", "none");
    }
  }
  return errors;
}

unsigned cie_model_final(uint64_t time)
{
  unsigned errors = 0;
  unsigned i;

  for (i = 0; i < id_count; i++) {
    errors += final_bursts(time, &read_queue[i], "R");
    errors += final_bursts(time, &write_queue[i], "B");
  }
  if (early_w.count) {
    errors += report_value(time, "W", 0, 0, "W beats without AW", 0, early_w.count);
  }
  errors += ctr_final(time);
  if (early_mem_w.count) {
    errors += report_value(time, "memory W", 0, 0, "W beats without AW", 0, early_mem_w.count);
  }
  for (i = 0; i < MEM_IDS; i++) {
    mem_access_t *access;

    for (access = mem_read_queue[i].head; access != NULL; access = access->id_next) {
      errors += report(time, "memory R", i, access->line_addr << LINE_SHIFT,
                       "read without data at end of test", "data", "none");
    }
    for (access = mem_b_queue[i].head; access != NULL; access = access->id_next) {
      errors += report(time, "memory B", i, access->line_addr << LINE_SHIFT,
                       "write without response at end of test", "B", "none");
    }
  }
  return errors;
}

uint64_t cie_model_response_count(void)
{
  return response_count;
}

unsigned cie_model_outstanding(void)
{
  unsigned total = 0;
  unsigned i;

  for (i = 0; i < id_count; i++) {
    burst_t *burst;

    for (burst = read_queue[i].head; burst != NULL; burst = burst->id_next) {
      total++;
    }
    for (burst = write_queue[i].head; burst != NULL; burst = burst->id_next) {
      total++;
    }
  }
  return total;
}

/* Counter mode */

void cie_model_tree_epoch(const uint8_t epoch[CIE_EPOCH_BYTES])
{
  memcpy(ctr_epoch, epoch, CIE_EPOCH_BYTES);
  cie_regs_tree_epoch(epoch);
}

int cie_model_tree_epoch_known(uint8_t epoch[CIE_EPOCH_BYTES])
{
  memcpy(epoch, ctr_epoch, CIE_EPOCH_BYTES);
  return cie_regs_tree_known();
}

uint64_t cie_model_nonce_count(void)
{
  return (uint64_t)cie_nonce_set_size();
}

int cie_model_ctr_counter(uint64_t line_addr, uint64_t *major, unsigned *minor)
{
  line_entry_t *entry = ctr_line(line_addr);

  *major = ctr_page(line_addr)->major;
  *minor = entry->minor;
  return entry->ctr_written;
}

uint64_t cie_model_ctr_unchecked(void)
{
  return ctr_unchecked;
}

/* Re-encryption jobs seen through their triggering write, counted since the first reset */
uint64_t cie_model_ctr_jobs(void)
{
  return ctr_jobs;
}

int cie_model_ctr_job_running(void)
{
  return job_page != NULL && job_page->job;
}

/* A line has reached minor 127, so a job may start, or be abandoned, without a memory write */
int cie_model_ctr_overflow_possible(void)
{
  return ctr_minor_limit_seen;
}

static int image_line(void *context, uint64_t addr, uint8_t line[LINE_BYTES])
{
  line_entry_t *entry = line_find(addr >> LINE_SHIFT, 0);

  (void)context;
  if (entry == NULL) {
    initial_line(addr >> LINE_SHIFT, line);
    return 0;
  }
  memcpy(line, entry->raw, LINE_BYTES);
  return entry->known == FULL_LINE ? 0 : -1;
}

/* The metadata the engine has written, checked against the top-level nodes it last wrote.
 * DRAM is consistent only where no dirty counter block or node is held on chip. */
unsigned cie_model_ctr_image_check(uint64_t time)
{
  static const char *const outcome[3] = {"unreadable", "consistent", "tag mismatch"};
  unsigned serial = cie_regs_tree_serial();
  uint8_t tree_key[CIE_KEY_BYTES];
  cie_ctr_layout_t layout;
  cie_ctr_verify_t result;
  cie_ctr_root_t root;
  unsigned slot;
  int status;

  cie_regs_layout(&layout);
  if (!cie_regs_tree_key(tree_key)) {
    return report(time, "memory W", 0, layout.tree_base, "metadata image check not run",
                  "tree key and epoch", "unknown");
  }
  memset(&root, 0, sizeof root);
  for (slot = 0; slot < CIE_TREE_ARITY; slot++) {
    uint64_t top_addr = cie_ctr_node_addr(&layout, layout.levels, slot);
    line_entry_t *top = line_find(top_addr >> LINE_SHIFT, 0);

    if (top != NULL && top->ctr_serial == serial && top->meta_written) {
      memcpy(root.slot[slot], top->meta_tag[0], CIE_META_TAG_BYTES);
    }
  }
  status = cie_ctr_image_verify(&layout, tree_key, &root, image_line, NULL, &result);
  printf("cie_scoreboard: note t=%" PRIu64 " metadata image: %" PRIu64
         " counter blocks and %" PRIu64 " nodes verified\n",
         time, result.blocks, result.nodes);
  if (status != 0) {
    char where[48];

    snprintf(where, sizeof where, "level %u index %" PRIu64, result.level, result.index);
    return report(time, "memory W", 0, result.addr, where, outcome[1], outcome[status < 0 ? 0 : 2]);
  }
  return 0;
}
