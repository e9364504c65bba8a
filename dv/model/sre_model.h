// =============================================================================
// sre_model.h : reference model and ground truth C interface
// =============================================================================
#ifndef SRE_MODEL_H
#define SRE_MODEL_H

#include <stdint.h>

// svdpi.h is used when the simulator provides it, so both views agree
#if defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#endif
#endif
#ifndef INCLUDED_SVDPI
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Sizes and limits
// -----------------------------------------------------------------------------
// Array bounds at the default size, which is also the largest. The size in
// use is set at run time by sre_model_init.
#define SRE_MODEL_TABLES       4
#define SRE_MODEL_BUCKETS      2048
#define SRE_MODEL_COUNTERS_MAX 65536
#define SRE_MODEL_ROWS         2
#define SRE_MODEL_LIGHT_WORDS  8192
#define SRE_MODEL_COLUMNS      76
#define SRE_MODEL_HEAVY_BEATS  4096
#define SRE_MODEL_LIGHT_BEATS  2048
#define SRE_MODEL_SLOT_BEATS   6144
#define SRE_MODEL_BEAT_WORDS   16
#define SRE_MODEL_REC_WORDS    12
#define SRE_MODEL_QRY_WORDS    5
#define SRE_MODEL_RSP_WORDS    4
#define SRE_MODEL_VOTE_MAX     ((UINT64_C(1) << 36) - 1)
#define SRE_MODEL_MASK48       ((UINT64_C(1) << 48) - 1)
#define SRE_MODEL_COUNTERS     6

// -----------------------------------------------------------------------------
// DPI-C imports
// -----------------------------------------------------------------------------
void sre_model_init(int tables, int depth, int counters);
void sre_model_reset(void);
void sre_model_csr_write(unsigned int addr, unsigned int data);
void sre_model_record(const svBitVecVal *rec);
void sre_model_query(const svBitVecVal *qry, svBitVecVal *rsp);
void sre_model_swap(void);
unsigned int sre_model_epoch(void);
void sre_model_epoch_completion(unsigned int epoch, int light_enable, svBitVecVal *comp);
void sre_model_epoch_beat(unsigned int epoch, unsigned int beat, svBitVecVal *data);
void sre_model_epoch_free(unsigned int epoch);
unsigned long long sre_model_counter(int n);
void sre_model_bucket_write(unsigned int table, unsigned int index, const svBitVecVal *word);

void sre_truth_reset(void);
void sre_truth_record(const svBitVecVal *rec, int key_mode, int count_mode);
unsigned int sre_truth_flows(void);
unsigned long long sre_truth_total(void);
unsigned long long sre_truth_count(const svBitVecVal *key);

// -----------------------------------------------------------------------------
// C-side views
// -----------------------------------------------------------------------------
struct sre_model_geometry {
  unsigned tables;
  unsigned depth;
  unsigned counters;
  unsigned heavy_bits;
  unsigned light_bits;
  unsigned light_words;             // per row
  unsigned columns;
  unsigned heavy_beats;
  unsigned light_beats;
  unsigned slot_beats;
};

struct sre_model_bucket {
  uint32_t key[4];
  uint64_t vote_plus;
  uint64_t vote_minus;
  int      flag;
  int      valid;
  uint16_t light_index[SRE_MODEL_ROWS];
};

struct sre_model_config {
  unsigned key_mode;
  unsigned count_mode;
  unsigned lambda_log2;
  uint32_t epoch_length;
  uint32_t matrix[SRE_MODEL_COLUMNS][4];
};

struct sre_model_epoch_info {
  uint32_t epoch;
  uint32_t generation;
  struct sre_model_config config;
  uint32_t records;
  uint32_t filtered;
  uint32_t evictions;
  uint64_t bytes;                   // 48 bits, records not filtered
  uint64_t counted;                 // records not filtered, unwrapped
  uint64_t lost[SRE_MODEL_ROWS];
  uint64_t rounding;
};

// Size in use, the default one until sre_model_init is called
void sre_model_geometry(struct sre_model_geometry *geometry);

// Bit field of a vector, bit 0 in the lowest bit of word 0 (width up to 64)
uint64_t sre_model_field_get(const svBitVecVal *vector, unsigned lsb, unsigned width);
void sre_model_field_put(svBitVecVal *vector, unsigned lsb, unsigned width, uint64_t value);

// Key of a record by key mode. Returns 1 when counted and 0 when filtered.
int sre_model_form_key(const svBitVecVal *rec, int key_mode, uint32_t key[4]);

// Indices of a key under the matrices of the active epoch
void sre_model_hash(const uint32_t key[4], unsigned heavy[SRE_MODEL_TABLES],
                    unsigned light[SRE_MODEL_ROWS]);

// Active and shadow configuration, generation and arm bit
void sre_model_active_config(struct sre_model_config *config);
void sre_model_shadow_config(struct sre_model_config *config);
unsigned sre_model_generation(void);
int sre_model_armed(void);

// Control bits and ring count as last written
int sre_model_export_enable(void);
int sre_model_light_enable(void);
unsigned sre_model_ring_count(void);

// State of the active or a kept closed epoch. Returns 0 on success.
int sre_model_bucket_get(unsigned epoch, unsigned table, unsigned index,
                         struct sre_model_bucket *bucket);
int sre_model_light_counter(unsigned epoch, unsigned row, unsigned index, unsigned *value);
int sre_model_light_word(unsigned epoch, unsigned row, unsigned word, uint64_t *value);
int sre_model_epoch_info(unsigned epoch, struct sre_model_epoch_info *info);

// Sum invariant of both rows. Returns a mask of the failing rows (bit r for row r),
// or -1 when the epoch is unknown. difference[r] is the left side minus the total
// modulo 2^48 and may be null.
int sre_model_sum_check(unsigned epoch, uint64_t difference[SRE_MODEL_ROWS]);

// Same check on an exported image: the completion record and every beat of the
// slot, beat n at slot[16 n]. The packet total is records minus filtered.
int sre_model_sum_check_image(const svBitVecVal *comp, const svBitVecVal *slot,
                              uint64_t difference[SRE_MODEL_ROWS]);

// A look-up of an epoch that is not kept, or of a beat outside the slot, returns
// all ones and counts as an error. Closed epochs are kept until freed.
unsigned long long sre_model_errors(void);
void sre_model_error(const char *message, unsigned value);

// Test only: overwrites one bucket of the active bank
void sre_model_debug_set_bucket(unsigned table, unsigned index,
                                const struct sre_model_bucket *bucket);

// Entry n of the ground truth in first-seen order. Returns 0 when n is in range.
// The signature fits an import with output bit [127:0] key and longint unsigned count.
int sre_truth_entry(unsigned int n, svBitVecVal *key, unsigned long long *count);

#ifdef __cplusplus
}
#endif

#endif
