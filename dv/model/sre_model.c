// =============================================================================
// sre_model.c : transaction-level reference model of the sketch
// =============================================================================
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sre_model.h"

// -----------------------------------------------------------------------------
// Register map and field positions
// -----------------------------------------------------------------------------
#define REG_CTRL           0x008u
#define REG_CFG_MODE       0x020u
#define REG_CFG_EPOCH_LEN  0x024u
#define REG_RING_COUNT     0x04Cu
#define REG_MATRIX_BASE    0x400u

#define CTRL_ARM           0x2u
#define CTRL_EXPORT_EN     0x4u
#define CTRL_LIGHT_EN      0x8u

#define REC_SRC            0
#define REC_DST            128
#define REC_SPORT          256
#define REC_DPORT          272
#define REC_PROTO          288
#define REC_LENGTH         296
#define REC_VERSION        312

#define LAMBDA_LOG2_MIN    1u
#define LAMBDA_LOG2_MAX    5u
#define LAMBDA_LOG2_RESET  3u
#define BEAT_BYTES         64u
#define BUCKET_BYTES       32u

enum { COUNT_PACKETS = 0, COUNT_BYTES = 1 };

enum {
  CNT_RECORDS = 0,
  CNT_FILTERED,
  CNT_QUERIES,
  CNT_EVICTIONS,
  CNT_VPLUS_SAT,
  CNT_LIGHT_SAT
};

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
struct bank {
  struct sre_model_bucket heavy[SRE_MODEL_TABLES][SRE_MODEL_BUCKETS];
  uint64_t light[SRE_MODEL_ROWS][SRE_MODEL_LIGHT_WORDS];
  uint64_t lost[SRE_MODEL_ROWS];
  uint64_t rounding;

  struct sre_model_config config;
  uint64_t column[SRE_MODEL_COLUMNS][2];
  uint32_t epoch;
  uint32_t generation;

  uint32_t records;
  uint32_t filtered;
  uint32_t evictions;
  uint64_t bytes;
  uint64_t counted;

  struct bank *next;
};

static struct {
  int started;
  struct bank *active;
  struct bank *closed;
  struct bank *spare;

  struct sre_model_config shadow;
  struct sre_model_config current;
  int armed;
  uint32_t epoch;
  uint32_t generation;

  int export_enable;
  int light_enable;
  unsigned ring_count;

  uint64_t counter[SRE_MODEL_COUNTERS];
  uint64_t errors;
} model;

// kept across resets, like the parameters of the design
static struct sre_model_geometry size = {
    SRE_MODEL_TABLES, SRE_MODEL_BUCKETS, SRE_MODEL_COUNTERS_MAX, 11,
    16, SRE_MODEL_LIGHT_WORDS, SRE_MODEL_COLUMNS, SRE_MODEL_HEAVY_BEATS,
    SRE_MODEL_LIGHT_BEATS, SRE_MODEL_SLOT_BEATS};

// -----------------------------------------------------------------------------
// Bit vectors
// -----------------------------------------------------------------------------
uint64_t sre_model_field_get(const svBitVecVal *vector, unsigned lsb, unsigned width)
{
  uint64_t value = 0;
  unsigned done = 0;

  while (done < width) {
    unsigned bit = lsb + done;
    unsigned take = 32 - (bit & 31);
    uint64_t part;

    if (take > width - done) {
      take = width - done;
    }
    part = (uint64_t)(vector[bit >> 5] >> (bit & 31)) & ((UINT64_C(1) << take) - 1);
    value |= part << done;
    done += take;
  }
  return value;
}

void sre_model_field_put(svBitVecVal *vector, unsigned lsb, unsigned width, uint64_t value)
{
  unsigned done = 0;

  while (done < width) {
    unsigned bit = lsb + done;
    unsigned take = 32 - (bit & 31);
    uint64_t mask;

    if (take > width - done) {
      take = width - done;
    }
    mask = (UINT64_C(1) << take) - 1;
    vector[bit >> 5] &= ~(uint32_t)(mask << (bit & 31));
    vector[bit >> 5] |= (uint32_t)(((value >> done) & mask) << (bit & 31));
    done += take;
  }
}

static void fill_words(uint32_t *vector, unsigned words, uint32_t value)
{
  unsigned i;

  for (i = 0; i < words; i++) {
    vector[i] = value;
  }
}

static int parity64(uint64_t value)
{
  return __builtin_parityll(value);
}

static unsigned log2_exact(unsigned value)
{
  unsigned bits = 0;

  while ((1u << bits) < value) {
    bits++;
  }
  return (1u << bits) == value ? bits : 0;
}

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
void sre_model_init(int tables, int depth, int counters)
{
  unsigned heavy_bits = depth > 0 ? log2_exact((unsigned)depth) : 0;
  unsigned light_bits = counters > 0 ? log2_exact((unsigned)counters) : 0;

  if ((tables != 2 && tables != 4) || heavy_bits < 2 || depth > SRE_MODEL_BUCKETS ||
      light_bits < 6 || counters > SRE_MODEL_COUNTERS_MAX || counters < 8 * depth) {
    fprintf(stderr, "sre_model: %d sub-tables of %d buckets and %d light counters\n", tables,
            depth, counters);
    sre_model_error("unsupported size, the previous one is kept", size.tables);
    return;
  }
  size.tables = (unsigned)tables;
  size.depth = (unsigned)depth;
  size.counters = (unsigned)counters;
  size.heavy_bits = heavy_bits;
  size.light_bits = light_bits;
  size.light_words = (unsigned)counters / 8;
  size.columns = size.tables * heavy_bits + SRE_MODEL_ROWS * light_bits;
  size.heavy_beats = BUCKET_BYTES * size.tables * size.depth / BEAT_BYTES;
  size.light_beats = SRE_MODEL_ROWS * size.counters / BEAT_BYTES;
  size.slot_beats = size.heavy_beats + size.light_beats;
  sre_model_reset();
}

void sre_model_geometry(struct sre_model_geometry *geometry)
{
  *geometry = size;
}

// -----------------------------------------------------------------------------
// Configuration
// -----------------------------------------------------------------------------
static void config_reset(struct sre_model_config *config)
{
  memset(config, 0, sizeof(*config));
  config->lambda_log2 = LAMBDA_LOG2_RESET;
}

static void bank_load_config(struct bank *bank, const struct sre_model_config *config)
{
  unsigned c;

  bank->config = *config;
  for (c = 0; c < size.columns; c++) {
    bank->column[c][0] = (uint64_t)config->matrix[c][1] << 32 | config->matrix[c][0];
    bank->column[c][1] = (uint64_t)config->matrix[c][3] << 32 | config->matrix[c][2];
  }
}

// -----------------------------------------------------------------------------
// Banks
// -----------------------------------------------------------------------------
static struct bank *bank_new(void)
{
  struct bank *bank = model.spare;

  if (bank != NULL) {
    model.spare = bank->next;
    memset(bank, 0, sizeof(*bank));
  } else {
    bank = (struct bank *)calloc(1, sizeof(*bank));
    if (bank == NULL) {
      fprintf(stderr, "sre_model: out of memory\n");
      abort();
    }
  }
  return bank;
}

static void bank_list_free(struct bank *bank)
{
  while (bank != NULL) {
    struct bank *next = bank->next;
    free(bank);
    bank = next;
  }
}

static void bank_open(void)
{
  struct bank *bank = bank_new();

  bank_load_config(bank, &model.current);
  bank->epoch = model.epoch;
  bank->generation = model.generation;
  model.active = bank;
}

static void model_start(void)
{
  if (!model.started) {
    sre_model_reset();
  }
}

static struct bank *bank_find(unsigned epoch)
{
  struct bank *bank;

  model_start();
  if (model.active->epoch == epoch) {
    return model.active;
  }
  for (bank = model.closed; bank != NULL; bank = bank->next) {
    if (bank->epoch == epoch) {
      return bank;
    }
  }
  return NULL;
}

// -----------------------------------------------------------------------------
// Keys and hashing
// -----------------------------------------------------------------------------
static void address_key(const uint32_t *rec, unsigned lsb, unsigned version, uint32_t key[4])
{
  if (version == 6) {
    key[0] = (uint32_t)sre_model_field_get(rec, lsb, 32);
    key[1] = (uint32_t)sre_model_field_get(rec, lsb + 32, 32);
    key[2] = (uint32_t)sre_model_field_get(rec, lsb + 64, 32);
    key[3] = (uint32_t)sre_model_field_get(rec, lsb + 96, 32);
  } else {
    key[0] = (uint32_t)sre_model_field_get(rec, lsb, 32);
    key[1] = 0xFFFFu;
    key[2] = 0;
    key[3] = 0;
  }
}

int sre_model_form_key(const svBitVecVal *rec, int key_mode, uint32_t key[4])
{
  unsigned version = (unsigned)sre_model_field_get(rec, REC_VERSION, 4);

  key[0] = key[1] = key[2] = key[3] = 0;
  switch (key_mode & 3) {
    case 0:
      if (version != 4) {
        return 0;
      }
      key[0] = (uint32_t)sre_model_field_get(rec, REC_SRC, 32);
      key[1] = (uint32_t)sre_model_field_get(rec, REC_DST, 32);
      key[2] = (uint32_t)(sre_model_field_get(rec, REC_DPORT, 16) << 16 | sre_model_field_get(rec, REC_SPORT, 16));
      key[3] = (uint32_t)sre_model_field_get(rec, REC_PROTO, 8);
      return 1;
    case 1:
      if (version != 6) {
        return 0;
      }
      key[0] = (uint32_t)sre_model_field_get(rec, REC_SRC + 64, 32);
      key[1] = (uint32_t)sre_model_field_get(rec, REC_SRC + 96, 32);
      key[2] = (uint32_t)sre_model_field_get(rec, REC_DST + 64, 32);
      key[3] = (uint32_t)sre_model_field_get(rec, REC_DST + 96, 32);
      return 1;
    default:
      if (version != 4 && version != 6) {
        return 0;
      }
      address_key(rec, (key_mode & 3) == 2 ? REC_SRC : REC_DST, version, key);
      return 1;
  }
}

static unsigned hash_index(const struct bank *bank, uint64_t low, uint64_t high,
                           unsigned first_column, unsigned width)
{
  unsigned index = 0;
  unsigned j;

  for (j = 0; j < width; j++) {
    const uint64_t *column = bank->column[first_column + j];
    index |= (unsigned)parity64((low & column[0]) ^ (high & column[1])) << j;
  }
  return index;
}

static void hash_key(const struct bank *bank, const uint32_t key[4],
                     unsigned heavy[SRE_MODEL_TABLES], unsigned light[SRE_MODEL_ROWS])
{
  uint64_t low = (uint64_t)key[1] << 32 | key[0];
  uint64_t high = (uint64_t)key[3] << 32 | key[2];
  unsigned light_base = size.tables * size.heavy_bits;
  unsigned t, r;

  for (t = 0; t < SRE_MODEL_TABLES; t++) {
    heavy[t] = t < size.tables ? hash_index(bank, low, high, size.heavy_bits * t, size.heavy_bits) : 0;
  }
  for (r = 0; r < SRE_MODEL_ROWS; r++) {
    light[r] = hash_index(bank, low, high, light_base + size.light_bits * r, size.light_bits);
  }
}

void sre_model_hash(const uint32_t key[4], unsigned heavy[SRE_MODEL_TABLES],
                    unsigned light[SRE_MODEL_ROWS])
{
  model_start();
  hash_key(model.active, key, heavy, light);
}

// -----------------------------------------------------------------------------
// Light part
// -----------------------------------------------------------------------------
static unsigned counter_shift(unsigned count_mode, unsigned index)
{
  return count_mode == COUNT_BYTES ? 16 * ((index >> 1) & 3) : 8 * (index & 7);
}

static uint64_t counter_max(unsigned count_mode)
{
  return count_mode == COUNT_BYTES ? 0xFFFFu : 0xFFu;
}

static uint64_t counter_read(const struct bank *bank, unsigned row, unsigned index)
{
  unsigned mode = bank->config.count_mode;

  return (bank->light[row][index >> 3] >> counter_shift(mode, index)) & counter_max(mode);
}

// one light update of units at both rows, with bytes carried in byte mode
static void light_update(struct bank *bank, const unsigned index[SRE_MODEL_ROWS],
                         uint64_t units, uint64_t bytes)
{
  unsigned mode = bank->config.count_mode;
  uint64_t maximum = counter_max(mode);
  int lost_any = 0;
  unsigned r;

  if (units == 0) {
    return;
  }
  for (r = 0; r < SRE_MODEL_ROWS; r++) {
    unsigned shift = counter_shift(mode, index[r]);
    uint64_t *word = &bank->light[r][index[r] >> 3];
    uint64_t sum = ((*word >> shift) & maximum) + units;

    if (sum > maximum) {
      bank->lost[r] = (bank->lost[r] + sum - maximum) & SRE_MODEL_MASK48;
      sum = maximum;
      lost_any = 1;
    }
    *word = (*word & ~(maximum << shift)) | sum << shift;
  }
  if (mode == COUNT_BYTES) {
    bank->rounding = (bank->rounding + 64 * units - bytes) & SRE_MODEL_MASK48;
  }
  if (lost_any) {
    model.counter[CNT_LIGHT_SAT]++;
  }
}

static uint64_t light_minimum(const struct bank *bank, const unsigned index[SRE_MODEL_ROWS])
{
  uint64_t row0 = counter_read(bank, 0, index[0]);
  uint64_t row1 = counter_read(bank, 1, index[1]);

  return row0 < row1 ? row0 : row1;
}

// -----------------------------------------------------------------------------
// Heavy part
// -----------------------------------------------------------------------------
static int key_equal(const uint32_t *a, const uint32_t *b)
{
  return a[0] == b[0] && a[1] == b[1] && a[2] == b[2] && a[3] == b[3];
}

static struct sre_model_bucket *heavy_match(struct bank *bank, const uint32_t key[4],
                                            const unsigned heavy[SRE_MODEL_TABLES])
{
  unsigned t;

  for (t = 0; t < size.tables; t++) {
    struct sre_model_bucket *bucket = &bank->heavy[t][heavy[t]];
    if (bucket->valid && key_equal(bucket->key, key)) {
      return bucket;
    }
  }
  return NULL;
}

static void heavy_install(struct sre_model_bucket *bucket, const uint32_t key[4],
                          const unsigned light[SRE_MODEL_ROWS], uint64_t increment, int flag)
{
  memset(bucket, 0, sizeof(*bucket));
  memcpy(bucket->key, key, sizeof(bucket->key));
  bucket->vote_plus = increment;
  bucket->flag = flag;
  bucket->valid = 1;
  bucket->light_index[0] = (uint16_t)light[0];
  bucket->light_index[1] = (uint16_t)light[1];
}

static void heavy_update(struct bank *bank, const uint32_t key[4],
                         const unsigned heavy[SRE_MODEL_TABLES],
                         const unsigned light[SRE_MODEL_ROWS], uint64_t increment,
                         uint64_t units)
{
  struct sre_model_bucket *bucket;
  struct sre_model_bucket *smallest;
  unsigned flagged;
  unsigned t;

  // match
  bucket = heavy_match(bank, key, heavy);
  if (bucket != NULL) {
    if (bucket->vote_plus + increment <= SRE_MODEL_VOTE_MAX) {
      bucket->vote_plus += increment;
    } else {
      bucket->flag = 1;
      light_update(bank, light, units, increment);
      model.counter[CNT_VPLUS_SAT]++;
    }
    return;
  }

  // install, flagged behind a flagged lower bucket
  flagged = 0;
  for (t = 0; t < size.tables; t++) {
    bucket = &bank->heavy[t][heavy[t]];
    if (!bucket->valid) {
      heavy_install(bucket, key, light, increment, flagged);
      return;
    }
    flagged |= bucket->flag;
  }

  // charge
  smallest = &bank->heavy[0][heavy[0]];
  for (t = 1; t < size.tables; t++) {
    bucket = &bank->heavy[t][heavy[t]];
    if (bucket->vote_plus < smallest->vote_plus) {
      smallest = bucket;
    }
  }
  if (smallest->vote_minus + increment >= smallest->vote_plus << bank->config.lambda_log2) {
    unsigned stored[SRE_MODEL_ROWS];
    uint64_t evicted = smallest->vote_plus;
    uint64_t evicted_units = bank->config.count_mode == COUNT_BYTES ? (evicted + 63) / 64 : evicted;

    stored[0] = smallest->light_index[0];
    stored[1] = smallest->light_index[1];
    light_update(bank, stored, evicted_units, evicted);
    heavy_install(smallest, key, light, increment, 1);
    bank->evictions++;
    model.counter[CNT_EVICTIONS]++;
  } else {
    uint64_t charged = smallest->vote_minus + increment;
    smallest->vote_minus = charged > SRE_MODEL_VOTE_MAX ? SRE_MODEL_VOTE_MAX : charged;
    light_update(bank, light, units, increment);
  }
}

// -----------------------------------------------------------------------------
// Operations
// -----------------------------------------------------------------------------
void sre_model_reset(void)
{
  if (model.started) {
    bank_list_free(model.active);
    bank_list_free(model.closed);
    bank_list_free(model.spare);
  }
  memset(&model, 0, sizeof(model));
  model.started = 1;
  config_reset(&model.shadow);
  config_reset(&model.current);
  bank_open();
}

void sre_model_csr_write(unsigned int addr, unsigned int data)
{
  model_start();
  addr &= 0xFFFu;
  if (addr & 3u) {
    return;
  }
  if (addr == REG_CFG_MODE) {
    unsigned lambda_log2 = (data >> 4) & 7u;
    if (lambda_log2 < LAMBDA_LOG2_MIN) {
      lambda_log2 = LAMBDA_LOG2_MIN;
    }
    if (lambda_log2 > LAMBDA_LOG2_MAX) {
      lambda_log2 = LAMBDA_LOG2_MAX;
    }
    model.shadow.key_mode = data & 3u;
    model.shadow.count_mode = (data >> 2) & 1u;
    model.shadow.lambda_log2 = lambda_log2;
    model.armed = 0;
  } else if (addr == REG_CFG_EPOCH_LEN) {
    model.shadow.epoch_length = data;
    model.armed = 0;
  } else if (addr >= REG_MATRIX_BASE && addr < REG_MATRIX_BASE + 16u * size.columns) {
    unsigned offset = addr - REG_MATRIX_BASE;
    model.shadow.matrix[offset >> 4][(offset >> 2) & 3u] = data;
    model.armed = 0;
  } else if (addr == REG_CTRL) {
    if (data & CTRL_ARM) {
      model.armed = 1;
    }
    model.export_enable = (data & CTRL_EXPORT_EN) != 0;
    model.light_enable = (data & CTRL_LIGHT_EN) != 0;
  } else if (addr == REG_RING_COUNT) {
    model.ring_count = data & 0xFFFFu;
  }
}

void sre_model_record(const svBitVecVal *rec)
{
  struct bank *bank;
  uint32_t key[4];
  unsigned heavy[SRE_MODEL_TABLES];
  unsigned light[SRE_MODEL_ROWS];
  uint64_t length;
  uint64_t increment;
  uint64_t units;

  model_start();
  bank = model.active;
  bank->records++;
  model.counter[CNT_RECORDS]++;
  if (!sre_model_form_key(rec, (int)bank->config.key_mode, key)) {
    bank->filtered++;
    model.counter[CNT_FILTERED]++;
    return;
  }

  length = sre_model_field_get(rec, REC_LENGTH, 16);
  bank->counted++;
  bank->bytes = (bank->bytes + length) & SRE_MODEL_MASK48;
  if (bank->config.count_mode == COUNT_BYTES) {
    increment = length;
    units = (length + 63) / 64;
  } else {
    increment = 1;
    units = 1;
  }

  hash_key(bank, key, heavy, light);
  heavy_update(bank, key, heavy, light, increment, units);
}

void sre_model_query(const svBitVecVal *qry, svBitVecVal *rsp)
{
  struct bank *bank;
  struct sre_model_bucket *bucket;
  uint32_t key[4];
  unsigned heavy[SRE_MODEL_TABLES];
  unsigned light[SRE_MODEL_ROWS];
  uint64_t scale;
  uint64_t minimum;
  uint64_t estimate;

  model_start();
  bank = model.active;
  model.counter[CNT_QUERIES]++;
  memcpy(key, qry, sizeof(key));

  hash_key(bank, key, heavy, light);
  bucket = heavy_match(bank, key, heavy);
  scale = bank->config.count_mode == COUNT_BYTES ? 64 : 1;
  minimum = light_minimum(bank, light) * scale;
  if (bucket == NULL) {
    estimate = minimum;
  } else if (bucket->flag) {
    estimate = bucket->vote_plus + minimum;
  } else {
    estimate = bucket->vote_plus;
  }

  fill_words(rsp, SRE_MODEL_RSP_WORDS, 0);
  sre_model_field_put(rsp, 0, 16, sre_model_field_get(qry, 128, 16));
  sre_model_field_put(rsp, 16, 40, estimate);
  sre_model_field_put(rsp, 56, 1, bucket != NULL);
  sre_model_field_put(rsp, 57, 1, bucket != NULL && bucket->flag);
  sre_model_field_put(rsp, 58, 1, bank->config.count_mode);
  sre_model_field_put(rsp, 64, 32, bank->epoch);
  sre_model_field_put(rsp, 96, 16, bank->generation);
}

void sre_model_swap(void)
{
  model_start();
  model.active->next = model.closed;
  model.closed = model.active;

  model.epoch++;
  if (model.armed) {
    model.current = model.shadow;
    model.generation = (model.generation + 1) & 0xFFFFu;
    model.armed = 0;
  }
  bank_open();
}

unsigned int sre_model_epoch(void)
{
  model_start();
  return model.epoch;
}

void sre_model_epoch_free(unsigned int epoch)
{
  struct bank **link;

  model_start();
  for (link = &model.closed; *link != NULL; link = &(*link)->next) {
    if ((*link)->epoch == epoch) {
      struct bank *bank = *link;
      *link = bank->next;
      bank->next = model.spare;
      model.spare = bank;
      return;
    }
  }
  sre_model_error("free of an epoch that is not kept", epoch);
}

unsigned long long sre_model_counter(int n)
{
  model_start();
  if (n < 0 || n >= SRE_MODEL_COUNTERS) {
    // counters the model does not keep never compare equal
    return ~0ULL;
  }
  return model.counter[n] & SRE_MODEL_MASK48;
}

// -----------------------------------------------------------------------------
// C-side views
// -----------------------------------------------------------------------------
void sre_model_active_config(struct sre_model_config *config)
{
  model_start();
  *config = model.current;
}

void sre_model_shadow_config(struct sre_model_config *config)
{
  model_start();
  *config = model.shadow;
}

unsigned sre_model_generation(void)
{
  model_start();
  return model.generation;
}

int sre_model_armed(void)
{
  model_start();
  return model.armed;
}

int sre_model_export_enable(void)
{
  model_start();
  return model.export_enable;
}

int sre_model_light_enable(void)
{
  model_start();
  return model.light_enable;
}

unsigned sre_model_ring_count(void)
{
  model_start();
  return model.ring_count;
}

int sre_model_bucket_get(unsigned epoch, unsigned table, unsigned index,
                         struct sre_model_bucket *bucket)
{
  struct bank *bank = bank_find(epoch);

  if (bank == NULL || table >= size.tables || index >= size.depth) {
    return -1;
  }
  *bucket = bank->heavy[table][index];
  return 0;
}

int sre_model_light_counter(unsigned epoch, unsigned row, unsigned index, unsigned *value)
{
  struct bank *bank = bank_find(epoch);

  if (bank == NULL || row >= SRE_MODEL_ROWS || index >= size.counters) {
    return -1;
  }
  *value = (unsigned)counter_read(bank, row, index);
  return 0;
}

int sre_model_epoch_info(unsigned epoch, struct sre_model_epoch_info *info)
{
  struct bank *bank = bank_find(epoch);

  if (bank == NULL) {
    return -1;
  }
  info->epoch = bank->epoch;
  info->generation = bank->generation;
  info->config = bank->config;
  info->records = bank->records;
  info->filtered = bank->filtered;
  info->evictions = bank->evictions;
  info->bytes = bank->bytes;
  info->counted = bank->counted;
  info->lost[0] = bank->lost[0];
  info->lost[1] = bank->lost[1];
  info->rounding = bank->rounding;
  return 0;
}

int sre_model_light_word(unsigned epoch, unsigned row, unsigned word, uint64_t *value)
{
  struct bank *bank = bank_find(epoch);

  if (bank == NULL || row >= SRE_MODEL_ROWS || word >= size.light_words) {
    return -1;
  }
  *value = bank->light[row][word];
  return 0;
}

void sre_model_error(const char *message, unsigned value)
{
  model.errors++;
  fprintf(stderr, "sre_model: %s (%u)\n", message, value);
}

unsigned long long sre_model_errors(void)
{
  return model.errors;
}

void sre_model_debug_set_bucket(unsigned table, unsigned index,
                                const struct sre_model_bucket *bucket)
{
  model_start();
  if (table < size.tables && index < size.depth) {
    model.active->heavy[table][index] = *bucket;
  }
}

void sre_model_bucket_write(unsigned int table, unsigned int index, const svBitVecVal *word)
{
  struct sre_model_bucket bucket;
  unsigned i;

  model_start();
  if (table >= size.tables || index >= size.depth) {
    sre_model_error("bucket write outside the heavy part", table << 16 | index);
    return;
  }
  memset(&bucket, 0, sizeof(bucket));
  if (sre_model_field_get(word, 201, 1)) {
    for (i = 0; i < 4; i++) {
      bucket.key[i] = word[i];
    }
    bucket.vote_plus = sre_model_field_get(word, 128, 36);
    bucket.vote_minus = sre_model_field_get(word, 164, 36);
    bucket.flag = (int)sre_model_field_get(word, 200, 1);
    bucket.valid = 1;
    bucket.light_index[0] = (uint16_t)sre_model_field_get(word, 202, 16);
    bucket.light_index[1] = (uint16_t)sre_model_field_get(word, 218, 16);
  }
  model.active->heavy[table][index] = bucket;
}
