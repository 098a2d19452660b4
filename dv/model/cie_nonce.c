/* Caen-IME (session key, nonce) set */

#include "cie_crypto.h"

#include <stdlib.h>
#include <string.h>

#define ENTRY_BYTES (CIE_KEY_BYTES + CIE_BLOCK_BYTES)

typedef struct {
  uint8_t value[ENTRY_BYTES];
  int used;
} nonce_entry_t;

/* The set is never cleared, not even by an engine reset, because a pair
 * repeated across a reset is exactly the fault it must catch. */
static nonce_entry_t *entries;
static size_t capacity;
static size_t count;

static uint64_t entry_hash(const uint8_t *value)
{
  uint64_t hash = 0xcbf29ce484222325ull;
  int i;

  for (i = 0; i < ENTRY_BYTES; i++) {
    hash = (hash ^ value[i]) * 0x100000001b3ull;
  }
  return hash;
}

static int insert(nonce_entry_t *table, size_t size, const uint8_t *value)
{
  size_t slot = (size_t)(entry_hash(value) & (size - 1));

  while (table[slot].used) {
    if (memcmp(table[slot].value, value, ENTRY_BYTES) == 0) {
      return 1;
    }
    slot = (slot + 1) & (size - 1);
  }
  table[slot].used = 1;
  memcpy(table[slot].value, value, ENTRY_BYTES);
  return 0;
}

static void grow(void)
{
  size_t new_capacity = capacity ? 2 * capacity : 4096;
  nonce_entry_t *table = (nonce_entry_t *)calloc(new_capacity, sizeof(nonce_entry_t));
  size_t i;

  if (table == NULL) {
    abort();
  }
  for (i = 0; i < capacity; i++) {
    if (entries[i].used) {
      insert(table, new_capacity, entries[i].value);
    }
  }
  free(entries);
  entries = table;
  capacity = new_capacity;
}

int cie_nonce_set_add(const uint8_t key[CIE_KEY_BYTES], const uint8_t nonce[CIE_BLOCK_BYTES])
{
  uint8_t value[ENTRY_BYTES];

  if (2 * (count + 1) > capacity) {
    grow();
  }
  memcpy(value, key, CIE_KEY_BYTES);
  memcpy(value + CIE_KEY_BYTES, nonce, CIE_BLOCK_BYTES);
  if (insert(entries, capacity, value)) {
    return 1;
  }
  count++;
  return 0;
}

size_t cie_nonce_set_size(void)
{
  return count;
}
