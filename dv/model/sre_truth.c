// =============================================================================
// sre_truth.c : exact per-flow counts for accuracy figures
// =============================================================================
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sre_model.h"

#define TRUTH_INITIAL_SLOTS  (1u << 18)
#define TRUTH_EMPTY          0xFFFFFFFFu

struct truth_flow {
  uint64_t low;
  uint64_t high;
  uint64_t count;
};

// Flows are kept densely in first-seen order, and the open-addressed slot
// table holds their positions, so a rehash moves positions only.
static struct {
  struct truth_flow *flow;
  unsigned flows;
  unsigned capacity;
  uint32_t *slot;
  unsigned slots;
  uint64_t total;
} truth;

// -----------------------------------------------------------------------------
// Table
// -----------------------------------------------------------------------------
static void *truth_alloc(size_t bytes)
{
  void *memory = malloc(bytes);

  if (memory == NULL) {
    fprintf(stderr, "sre_truth: out of memory\n");
    abort();
  }
  return memory;
}

static uint64_t truth_hash(uint64_t low, uint64_t high)
{
  uint64_t h = low ^ (high * UINT64_C(0x9E3779B97F4A7C15));

  h ^= h >> 30;
  h *= UINT64_C(0xBF58476D1CE4E5B9);
  h ^= h >> 27;
  h *= UINT64_C(0x94D049BB133111EB);
  h ^= h >> 31;
  return h;
}

static void truth_rehash(unsigned slots)
{
  unsigned mask = slots - 1;
  unsigned n;

  free(truth.slot);
  truth.slot = (uint32_t *)truth_alloc(sizeof(uint32_t) * slots);
  memset(truth.slot, 0xFF, sizeof(uint32_t) * slots);
  truth.slots = slots;
  for (n = 0; n < truth.flows; n++) {
    unsigned s = (unsigned)truth_hash(truth.flow[n].low, truth.flow[n].high) & mask;
    while (truth.slot[s] != TRUTH_EMPTY) {
      s = (s + 1) & mask;
    }
    truth.slot[s] = n;
  }
}

static void truth_start(void)
{
  if (truth.slot == NULL) {
    sre_truth_reset();
  }
}

// position of a flow, added with a zero count when new and add is set
static int truth_find(uint64_t low, uint64_t high, int add)
{
  unsigned mask;
  unsigned s;

  truth_start();
  mask = truth.slots - 1;
  s = (unsigned)truth_hash(low, high) & mask;
  while (truth.slot[s] != TRUTH_EMPTY) {
    const struct truth_flow *flow = &truth.flow[truth.slot[s]];
    if (flow->low == low && flow->high == high) {
      return (int)truth.slot[s];
    }
    s = (s + 1) & mask;
  }
  if (!add) {
    return -1;
  }

  if (truth.flows == truth.capacity) {
    struct truth_flow *grown;
    truth.capacity *= 2;
    grown = (struct truth_flow *)realloc(truth.flow, sizeof(struct truth_flow) * truth.capacity);
    if (grown == NULL) {
      fprintf(stderr, "sre_truth: out of memory\n");
      abort();
    }
    truth.flow = grown;
  }
  truth.flow[truth.flows].low = low;
  truth.flow[truth.flows].high = high;
  truth.flow[truth.flows].count = 0;
  truth.slot[s] = truth.flows;
  truth.flows++;

  // keep the load at one half or below
  if (2 * truth.flows > truth.slots) {
    truth_rehash(2 * truth.slots);
  }
  return (int)truth.flows - 1;
}

// -----------------------------------------------------------------------------
// Record fields
// -----------------------------------------------------------------------------
static uint64_t pair(uint32_t low, uint32_t high)
{
  return (uint64_t)high << 32 | low;
}

// word 9 holds proto 7:0, length 23:8 and version 27:24 of the record
static int truth_key(const svBitVecVal *rec, int key_mode, uint64_t *low, uint64_t *high)
{
  unsigned version = (rec[9] >> 24) & 0xFu;
  unsigned base;

  switch (key_mode) {
    case 0:
      if (version != 4) {
        return 0;
      }
      *low = pair(rec[0], rec[4]);
      *high = pair(rec[8], rec[9] & 0xFFu);
      return 1;
    case 1:
      if (version != 6) {
        return 0;
      }
      *low = pair(rec[2], rec[3]);
      *high = pair(rec[6], rec[7]);
      return 1;
    case 2:
    case 3:
      base = key_mode == 2 ? 0 : 4;
      if (version == 6) {
        *low = pair(rec[base], rec[base + 1]);
        *high = pair(rec[base + 2], rec[base + 3]);
        return 1;
      }
      if (version == 4) {
        *low = pair(rec[base], 0xFFFFu);
        *high = 0;
        return 1;
      }
      return 0;
    default:
      return 0;
  }
}

// -----------------------------------------------------------------------------
// Interface
// -----------------------------------------------------------------------------
void sre_truth_reset(void)
{
  free(truth.flow);
  free(truth.slot);
  memset(&truth, 0, sizeof(truth));
  truth.capacity = TRUTH_INITIAL_SLOTS / 2;
  truth.flow = (struct truth_flow *)truth_alloc(sizeof(struct truth_flow) * truth.capacity);
  truth_rehash(TRUTH_INITIAL_SLOTS);
}

void sre_truth_record(const svBitVecVal *rec, int key_mode, int count_mode)
{
  uint64_t low, high;
  uint64_t amount = count_mode ? (rec[9] >> 8) & 0xFFFFu : 1;
  int n;

  if (!truth_key(rec, key_mode, &low, &high)) {
    return;
  }
  n = truth_find(low, high, 1);
  truth.flow[n].count += amount;
  truth.total += amount;
}

unsigned int sre_truth_flows(void)
{
  truth_start();
  return truth.flows;
}

unsigned long long sre_truth_total(void)
{
  truth_start();
  return truth.total;
}

unsigned long long sre_truth_count(const svBitVecVal *key)
{
  int n = truth_find(pair(key[0], key[1]), pair(key[2], key[3]), 0);

  return n < 0 ? 0 : truth.flow[n].count;
}

int sre_truth_entry(unsigned int n, svBitVecVal *key, unsigned long long *count)
{
  truth_start();
  if (n >= truth.flows) {
    return -1;
  }
  key[0] = (uint32_t)truth.flow[n].low;
  key[1] = (uint32_t)(truth.flow[n].low >> 32);
  key[2] = (uint32_t)truth.flow[n].high;
  key[3] = (uint32_t)(truth.flow[n].high >> 32);
  *count = truth.flow[n].count;
  return 0;
}
