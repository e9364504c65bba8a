// =============================================================================
// sre_tcpm_model.h : TCP monitor reference model C interface
// =============================================================================
#ifndef SRE_TCPM_MODEL_H
#define SRE_TCPM_MODEL_H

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
// Sizes
// -----------------------------------------------------------------------------
// Array bounds at the largest size. The size in use is set at run time by
// sre_tcpm_model_init, and 4,096 entries and slots hold until then.
#define SRE_TCPM_MODEL_SIZE_MIN     16
#define SRE_TCPM_MODEL_SIZE_MAX     65536
#define SRE_TCPM_MODEL_SIZE_DEFAULT 4096
#define SRE_TCPM_MODEL_REC_WORDS    12
#define SRE_TCPM_MODEL_USER_WORDS   3
#define SRE_TCPM_MODEL_EVT_WORDS    16
#define SRE_TCPM_MODEL_TUPLE_WORDS  10
#define SRE_TCPM_MODEL_TUPLE_BITS   289
#define SRE_TCPM_MODEL_SLOT_BITS    64
#define SRE_TCPM_MODEL_MASK41       ((UINT64_C(1) << 41) - 1)
#define SRE_TCPM_MODEL_MASK48       ((UINT64_C(1) << 48) - 1)

// -----------------------------------------------------------------------------
// Result bits of sre_tcpm_model_core
// -----------------------------------------------------------------------------
#define SRE_TCPM_RES_HELD           (1 << 0)
#define SRE_TCPM_RES_INSTALL        (1 << 1)
#define SRE_TCPM_RES_REPLACE        (1 << 2)
#define SRE_TCPM_RES_UNTRACKED      (1 << 3)
#define SRE_TCPM_RES_DUP_ACK        (1 << 4)
#define SRE_TCPM_RES_RETRANS        (1 << 5)
#define SRE_TCPM_RES_INSERT         (1 << 6)
#define SRE_TCPM_RES_LOOKUP         (1 << 7)
#define SRE_TCPM_RES_SAMPLE_OK      (1 << 8)
#define SRE_TCPM_RES_SAMPLE         (1 << 9)
#define SRE_TCPM_RES_COLLISION      (1 << 10)

// -----------------------------------------------------------------------------
// Counters
// -----------------------------------------------------------------------------
#define SRE_TCPM_MODEL_CNT_RECORDS      0
#define SRE_TCPM_MODEL_CNT_TCP          1
#define SRE_TCPM_MODEL_CNT_HELD         2
#define SRE_TCPM_MODEL_CNT_INSTALLS     3
#define SRE_TCPM_MODEL_CNT_REPLACEMENTS 4
#define SRE_TCPM_MODEL_CNT_UNTRACKED    5
#define SRE_TCPM_MODEL_CNT_SAMPLES      6
#define SRE_TCPM_MODEL_CNT_RETRANS      7
#define SRE_TCPM_MODEL_CNT_DUP_ACKS     8
#define SRE_TCPM_MODEL_CNT_COLLISIONS   9
#define SRE_TCPM_MODEL_CNT_DROPPED      10
#define SRE_TCPM_MODEL_COUNTERS         11

// -----------------------------------------------------------------------------
// DPI-C imports
// -----------------------------------------------------------------------------
void sre_tcpm_model_init(int conn_entries, int track_slots);
void sre_tcpm_model_reset(void);
void sre_tcpm_model_csr_write(unsigned addr, unsigned data, long long time);
int sre_tcpm_model_record(const svBitVecVal *rec, const svBitVecVal *user, long long time,
                          svBitVecVal *evt);
long long sre_tcpm_model_counter(int n);
void sre_tcpm_model_event_dropped(void);
unsigned sre_tcpm_model_conn_hash(const svBitVecVal *tuple);
int sre_tcpm_model_slot_hash(unsigned tag, unsigned value);
int sre_tcpm_model_core(int conn_index, int signature, unsigned tag, int insert_slot,
                        int lookup_slot, int dir, int flags, unsigned seq, unsigned ack,
                        unsigned end, int data, long long time, long long idle_bound,
                        long long sample_bound, long long *rtt);
unsigned long long sre_tcpm_model_errors(void);

// -----------------------------------------------------------------------------
// C-side views
// -----------------------------------------------------------------------------
struct sre_tcpm_model_direction {
  uint32_t high_end;
  uint32_t high_ack;
  uint32_t karn;
  int      karn_active;
  int      data_seen;
  int      ack_seen;
  int      fin;
};

struct sre_tcpm_model_entry {
  int      valid;
  unsigned signature;
  uint64_t last;                    // 41 bits
  struct sre_tcpm_model_direction dir[2];
};

struct sre_tcpm_model_slot {
  int      valid;
  uint32_t tag;
  uint32_t end;
  uint64_t time;                    // 41 bits
};

// Registers as the next record will see them, with every write applied
struct sre_tcpm_model_registers {
  int      enable;
  uint64_t enable_time;
  uint32_t idle_timeout;
  uint32_t sample_timeout;
};

// Entry or slot at an index of the size in use. Returns 0 when in range.
int sre_tcpm_model_entry_get(unsigned index, struct sre_tcpm_model_entry *entry);
int sre_tcpm_model_slot_get(unsigned bank, unsigned index, struct sre_tcpm_model_slot *slot);
void sre_tcpm_model_registers_get(struct sre_tcpm_model_registers *registers);

// Liveness bounds for a record of time t under the registers it sees
uint64_t sre_tcpm_model_idle_bound(uint64_t time);
uint64_t sre_tcpm_model_sample_bound(uint64_t time);

#ifdef __cplusplus
}
#endif

#endif
