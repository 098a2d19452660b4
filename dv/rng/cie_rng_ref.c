// Trivium reference for the randomness testbench

#include <stdint.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define TRIVIUM_STATES 16
#define TRIVIUM_BITS 288

// s[1] to s[288] as in the specification, s[0] unused
typedef struct {
  uint8_t s[TRIVIUM_BITS + 1];
} trivium_t;

static trivium_t states[TRIVIUM_STATES];

static int vector_bit(const svBitVecVal *vector, int bit) {
  return (int)((vector[bit / 32] >> (bit % 32)) & 1u);
}

// run one round and return its keystream bit
static int trivium_round(trivium_t *state) {
  uint8_t *s = state->s;
  int t1 = s[66] ^ s[93];
  int t2 = s[162] ^ s[177];
  int t3 = s[243] ^ s[288];
  int z = t1 ^ t2 ^ t3;
  t1 ^= (s[91] & s[92]) ^ s[171];
  t2 ^= (s[175] & s[176]) ^ s[264];
  t3 ^= (s[286] & s[287]) ^ s[69];
  memmove(&s[2], &s[1], 92);
  memmove(&s[95], &s[94], 83);
  memmove(&s[179], &s[178], 110);
  s[1] = (uint8_t)t3;
  s[94] = (uint8_t)t1;
  s[178] = (uint8_t)t2;
  return z;
}

// Key bit i of the vector is K(i+1), IV bit i is IV(i+1).
int cie_trivium_ref_load(int handle, const svBitVecVal *key, const svBitVecVal *iv) {
  if (handle < 0 || handle >= TRIVIUM_STATES) {
    return -1;
  }
  trivium_t *state = &states[handle];
  memset(state, 0, sizeof(*state));
  for (int i = 0; i < 80; i++) {
    state->s[1 + i] = (uint8_t)vector_bit(key, i);
    state->s[94 + i] = (uint8_t)vector_bit(iv, i);
  }
  state->s[286] = 1;
  state->s[287] = 1;
  state->s[288] = 1;
  for (int round = 0; round < 4 * TRIVIUM_BITS; round++) {
    (void)trivium_round(state);
  }
  return 0;
}

// Bit j of the word is the keystream bit z(j+1) of this block of 64.
int cie_trivium_ref_word(int handle, svBitVecVal *word) {
  if (handle < 0 || handle >= TRIVIUM_STATES) {
    return -1;
  }
  word[0] = 0;
  word[1] = 0;
  for (int bit = 0; bit < 64; bit++) {
    word[bit / 32] |= (svBitVecVal)trivium_round(&states[handle]) << (bit % 32);
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
