// =============================================================================
// sre_model_export.c : slot image, completion record and sum checks
// =============================================================================
#include <stddef.h>

#include "sre_model.h"

// -----------------------------------------------------------------------------
// Field positions
// -----------------------------------------------------------------------------
#define BKT_VPLUS          128
#define BKT_VMINUS         164
#define BKT_FLAG           200
#define BKT_VALID          201
#define BKT_LIDX0          202
#define BKT_LIDX1          218
#define BKT_WORDS          8

#define CMP_EPOCH          0
#define CMP_GENERATION     32
#define CMP_KEY_MODE       48
#define CMP_COUNT_MODE     50
#define CMP_LAMBDA         51
#define CMP_LIGHT          56
#define CMP_ZERO0          64
#define CMP_ZERO1          96
#define CMP_RECORDS        128
#define CMP_FILTERED       160
#define CMP_EVICTIONS      192
#define CMP_BYTES          256
#define CMP_LOST0          320
#define CMP_LOST1          384
#define CMP_ROUNDING       448

#define VOTE_W             36
#define TALLY_W            48
#define ZERO_W             17
#define BEAT_BITS          512

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static void clear_beat(svBitVecVal *data, uint32_t value)
{
  unsigned i;

  for (i = 0; i < SRE_MODEL_BEAT_WORDS; i++) {
    data[i] = value;
  }
}

static unsigned counter_width(unsigned count_mode)
{
  return count_mode ? 16 : 8;
}

// zero counters of one row, 8-bit or 16-bit by count mode
static unsigned zero_count(unsigned epoch, unsigned row, unsigned count_mode)
{
  struct sre_model_geometry size;
  unsigned width = counter_width(count_mode);
  uint64_t mask = (UINT64_C(1) << width) - 1;
  unsigned count = 0;
  unsigned w, shift;

  sre_model_geometry(&size);
  for (w = 0; w < size.light_words; w++) {
    uint64_t word = 0;
    sre_model_light_word(epoch, row, w, &word);
    for (shift = 0; shift < 64; shift += width) {
      count += ((word >> shift) & mask) == 0;
    }
  }
  return count;
}

static void pack_bucket(const struct sre_model_bucket *bucket, svBitVecVal *word)
{
  unsigned i;

  if (!bucket->valid) {
    return;
  }
  for (i = 0; i < 4; i++) {
    word[i] = bucket->key[i];
  }
  sre_model_field_put(word, BKT_VPLUS, VOTE_W, bucket->vote_plus);
  sre_model_field_put(word, BKT_VMINUS, VOTE_W, bucket->vote_minus);
  sre_model_field_put(word, BKT_FLAG, 1, (uint64_t)(bucket->flag != 0));
  sre_model_field_put(word, BKT_VALID, 1, 1);
  sre_model_field_put(word, BKT_LIDX0, 16, bucket->light_index[0]);
  sre_model_field_put(word, BKT_LIDX1, 16, bucket->light_index[1]);
}

// -----------------------------------------------------------------------------
// Completion record and slot beats
// -----------------------------------------------------------------------------
void sre_model_epoch_completion(unsigned int epoch, int light_enable, svBitVecVal *comp)
{
  struct sre_model_epoch_info info;
  unsigned mode;

  if (sre_model_epoch_info(epoch, &info) != 0) {
    sre_model_error("completion of an epoch that is not kept", epoch);
    clear_beat(comp, 0xFFFFFFFFu);
    return;
  }

  mode = info.config.count_mode;
  clear_beat(comp, 0);
  sre_model_field_put(comp, CMP_EPOCH, 32, info.epoch);
  sre_model_field_put(comp, CMP_GENERATION, 16, info.generation);
  sre_model_field_put(comp, CMP_KEY_MODE, 2, info.config.key_mode);
  sre_model_field_put(comp, CMP_COUNT_MODE, 1, mode);
  sre_model_field_put(comp, CMP_LAMBDA, 3, info.config.lambda_log2);
  sre_model_field_put(comp, CMP_LIGHT, 1, (uint64_t)(light_enable != 0));
  sre_model_field_put(comp, CMP_ZERO0, ZERO_W, zero_count(epoch, 0, mode));
  sre_model_field_put(comp, CMP_ZERO1, ZERO_W, zero_count(epoch, 1, mode));
  sre_model_field_put(comp, CMP_RECORDS, 32, info.records);
  sre_model_field_put(comp, CMP_FILTERED, 32, info.filtered);
  sre_model_field_put(comp, CMP_EVICTIONS, 32, info.evictions);
  sre_model_field_put(comp, CMP_BYTES, TALLY_W, info.bytes);
  sre_model_field_put(comp, CMP_LOST0, TALLY_W, info.lost[0]);
  sre_model_field_put(comp, CMP_LOST1, TALLY_W, info.lost[1]);
  sre_model_field_put(comp, CMP_ROUNDING, TALLY_W, info.rounding);
}

void sre_model_epoch_beat(unsigned int epoch, unsigned int beat, svBitVecVal *data)
{
  struct sre_model_geometry size;
  struct sre_model_epoch_info info;
  struct sre_model_bucket bucket;
  unsigned i;

  sre_model_geometry(&size);
  if (sre_model_epoch_info(epoch, &info) != 0) {
    sre_model_error("beat of an epoch that is not kept", epoch);
    clear_beat(data, 0xFFFFFFFFu);
    return;
  }
  if (beat >= size.slot_beats) {
    sre_model_error("beat outside the slot", beat);
    clear_beat(data, 0xFFFFFFFFu);
    return;
  }
  clear_beat(data, 0);

  // heavy area: entry T b + t, two entries a beat
  if (beat < size.heavy_beats) {
    for (i = 0; i < 2; i++) {
      unsigned entry = 2 * beat + i;
      sre_model_bucket_get(epoch, entry % size.tables, entry / size.tables, &bucket);
      pack_bucket(&bucket, &data[BKT_WORDS * i]);
    }
    return;
  }

  // light area: blocks of eight words, row 0 then row 1
  beat -= size.heavy_beats;
  for (i = 0; i < 8; i++) {
    uint64_t word = 0;
    sre_model_light_word(epoch, beat & 1, 8 * (beat >> 1) + i, &word);
    data[2 * i] = (uint32_t)word;
    data[2 * i + 1] = (uint32_t)(word >> 32);
  }
}

// -----------------------------------------------------------------------------
// Sum invariant
// -----------------------------------------------------------------------------
static int sum_compare(const uint64_t counters[SRE_MODEL_ROWS],
                       const uint64_t lost[SRE_MODEL_ROWS], uint64_t rounding,
                       uint64_t vote_plus, uint64_t total, unsigned count_mode,
                       uint64_t difference[SRE_MODEL_ROWS])
{
  int failing = 0;
  unsigned r;

  for (r = 0; r < SRE_MODEL_ROWS; r++) {
    uint64_t units = counters[r] + lost[r];
    uint64_t left = count_mode ? 64 * units - rounding + vote_plus : units + vote_plus;
    uint64_t delta = (left - total) & SRE_MODEL_MASK48;

    if (difference != NULL) {
      difference[r] = delta;
    }
    if (delta != 0) {
      failing |= 1 << r;
    }
  }
  return failing;
}

int sre_model_sum_check(unsigned epoch, uint64_t difference[SRE_MODEL_ROWS])
{
  struct sre_model_geometry size;
  struct sre_model_epoch_info info;
  struct sre_model_bucket bucket;
  uint64_t counters[SRE_MODEL_ROWS] = {0, 0};
  uint64_t vote_plus = 0;
  unsigned step;
  unsigned t, b, r, i;

  sre_model_geometry(&size);
  if (sre_model_epoch_info(epoch, &info) != 0) {
    return -1;
  }
  for (t = 0; t < size.tables; t++) {
    for (b = 0; b < size.depth; b++) {
      sre_model_bucket_get(epoch, t, b, &bucket);
      if (bucket.valid) {
        vote_plus += bucket.vote_plus;
      }
    }
  }

  // one index of each fused pair in byte mode
  step = info.config.count_mode ? 2 : 1;
  for (r = 0; r < SRE_MODEL_ROWS; r++) {
    for (i = 0; i < size.counters; i += step) {
      unsigned value = 0;
      sre_model_light_counter(epoch, r, i, &value);
      counters[r] += value;
    }
  }
  return sum_compare(counters, info.lost, info.rounding, vote_plus,
                     (info.config.count_mode ? info.bytes : info.counted) & SRE_MODEL_MASK48,
                     info.config.count_mode, difference);
}

int sre_model_sum_check_image(const svBitVecVal *comp, const svBitVecVal *slot,
                              uint64_t difference[SRE_MODEL_ROWS])
{
  struct sre_model_geometry size;
  unsigned count_mode = (unsigned)sre_model_field_get(comp, CMP_COUNT_MODE, 1);
  unsigned width = counter_width(count_mode);
  uint64_t counters[SRE_MODEL_ROWS] = {0, 0};
  uint64_t lost[SRE_MODEL_ROWS];
  uint64_t vote_plus = 0;
  uint64_t total;
  unsigned beat, entry, bit;

  sre_model_geometry(&size);
  for (entry = 0; entry < 2 * size.heavy_beats; entry++) {
    const svBitVecVal *word = &slot[BKT_WORDS * entry];
    if (sre_model_field_get(word, BKT_VALID, 1)) {
      vote_plus += sre_model_field_get(word, BKT_VPLUS, VOTE_W);
    }
  }
  for (beat = 0; beat < size.light_beats; beat++) {
    const svBitVecVal *data = &slot[SRE_MODEL_BEAT_WORDS * (size.heavy_beats + beat)];
    for (bit = 0; bit < BEAT_BITS; bit += width) {
      counters[beat & 1] += sre_model_field_get(data, bit, width);
    }
  }

  lost[0] = sre_model_field_get(comp, CMP_LOST0, TALLY_W);
  lost[1] = sre_model_field_get(comp, CMP_LOST1, TALLY_W);
  if (count_mode) {
    total = sre_model_field_get(comp, CMP_BYTES, TALLY_W);
  } else {
    total = (sre_model_field_get(comp, CMP_RECORDS, 32) -
             sre_model_field_get(comp, CMP_FILTERED, 32)) & 0xFFFFFFFFu;
  }
  return sum_compare(counters, lost, sre_model_field_get(comp, CMP_ROUNDING, TALLY_W), vote_plus,
                     total, count_mode, difference);
}
