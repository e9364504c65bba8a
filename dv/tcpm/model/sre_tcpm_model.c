// =============================================================================
// sre_tcpm_model.c : transaction-level reference model of the TCP monitor
// =============================================================================
#include <stdio.h>
#include <string.h>

#include "sre_tcpm_model.h"

// -----------------------------------------------------------------------------
// Register map and field positions
// -----------------------------------------------------------------------------
#define REG_ADDR_MASK      0xFFFu
#define REG_CTRL           0x008u
#define REG_IDLE_TIMEOUT   0x010u
#define REG_SAMPLE_TIMEOUT 0x014u

#define CTRL_ENABLE        0x1u
#define IDLE_RESET         0x00100000u
#define SAMPLE_RESET       0x00010000u
#define TIMEOUT_SHIFT      9

#define REC_SRC            0
#define REC_DST            128
#define REC_SPORT          256
#define REC_DPORT          272
#define REC_PROTO          288
#define REC_VERSION        312
#define PROTO_TCP          6u

#define USER_SEQ           0
#define USER_ACK           32
#define USER_PAYLOAD       64
#define USER_FLAGS         80

#define FLAG_FIN           0x01
#define FLAG_SYN           0x02
#define FLAG_RST           0x04
#define FLAG_ACK           0x10

#define TUPLE_LO_ADDR      0
#define TUPLE_LO_PORT      128
#define TUPLE_HI_ADDR      144
#define TUPLE_HI_PORT      272
#define TUPLE_V6           288

#define SIG_LSB            16
#define SIG_MASK           0x3FFFu

#define EVT_SRC            0
#define EVT_DST            128
#define EVT_SPORT          256
#define EVT_DPORT          272
#define EVT_VERSION        288
#define EVT_DIR            292
#define EVT_RETRANS        293
#define EVT_SAMPLE         294
#define EVT_TIME           320
#define EVT_PAYLOAD        368
#define EVT_SEQ            384
#define EVT_ACKED          416
#define EVT_RTT            448

#define SPLITMIX_SEED      UINT64_C(0x7463706D68617368)
#define SPLITMIX_GAMMA     UINT64_C(0x9E3779B97F4A7C15)
#define SPLITMIX_MUL1      UINT64_C(0xBF58476D1CE4E5B9)
#define SPLITMIX_MUL2      UINT64_C(0x94D049BB133111EB)

#define PENDING_MAX        64
#define ERROR_PRINT_MAX    20

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
struct registers {
  int      enable;
  uint64_t enable_time;
  uint32_t idle_timeout;
  uint32_t sample_timeout;
};

struct csr_write {
  unsigned addr;
  uint32_t data;
  uint64_t time;
};

static struct {
  int started;
  struct registers regs;

  // writes that apply from a time no record has reached yet
  struct csr_write pending[PENDING_MAX];
  unsigned pending_count;

  int      any_record;
  uint64_t last_record_time;

  uint64_t counter[SRE_TCPM_MODEL_COUNTERS];
} model;

// misuse is kept across resets, so a check at the end of a test sees all of it
static uint64_t errors;

// kept across resets, like the parameters of the design
static struct {
  unsigned conn_entries;
  unsigned track_slots;
} size = {SRE_TCPM_MODEL_SIZE_DEFAULT, SRE_TCPM_MODEL_SIZE_DEFAULT};

static struct sre_tcpm_model_entry table[SRE_TCPM_MODEL_SIZE_MAX];
static struct sre_tcpm_model_slot tracker[2][SRE_TCPM_MODEL_SIZE_MAX];

static int columns_ready;
static uint32_t conn_column[SRE_TCPM_MODEL_TUPLE_BITS];
static uint16_t slot_column[SRE_TCPM_MODEL_SLOT_BITS];

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static void model_error(const char *message, unsigned long long value)
{
  errors++;
  if (errors <= ERROR_PRINT_MAX) {
    fprintf(stderr, "sre_tcpm_model: %s (%llu)\n", message, value);
  }
}

static uint64_t field_get(const uint32_t *vector, unsigned lsb, unsigned width)
{
  uint64_t value = 0;
  unsigned done = 0;

  while (done < width) {
    unsigned bit = lsb + done;
    unsigned take = 32 - (bit & 31);

    if (take > width - done) {
      take = width - done;
    }
    value |= ((uint64_t)(vector[bit >> 5] >> (bit & 31)) & ((UINT64_C(1) << take) - 1)) << done;
    done += take;
  }
  return value;
}

static void field_put(uint32_t *vector, unsigned lsb, unsigned width, uint64_t value)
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

static int serial_less(uint32_t a, uint32_t b)
{
  return ((a - b) & 0x80000000u) != 0;
}

static uint64_t age_of(uint64_t time, uint64_t stored)
{
  return (time - stored) & SRE_TCPM_MODEL_MASK41;
}

static int size_valid(int value)
{
  return value >= SRE_TCPM_MODEL_SIZE_MIN && value <= SRE_TCPM_MODEL_SIZE_MAX &&
         (value & (value - 1)) == 0;
}

// -----------------------------------------------------------------------------
// Hash columns
// -----------------------------------------------------------------------------
static uint64_t splitmix_next(uint64_t *state)
{
  uint64_t z;

  *state += SPLITMIX_GAMMA;
  z = *state;
  z = (z ^ (z >> 30)) * SPLITMIX_MUL1;
  z = (z ^ (z >> 27)) * SPLITMIX_MUL2;
  return z ^ (z >> 31);
}

static void columns_build(void)
{
  uint64_t state = SPLITMIX_SEED;
  unsigned j;

  for (j = 0; j < SRE_TCPM_MODEL_TUPLE_BITS; j++) {
    conn_column[j] = (uint32_t)splitmix_next(&state);
  }
  for (j = 0; j < SRE_TCPM_MODEL_SLOT_BITS; j++) {
    slot_column[j] = (uint16_t)splitmix_next(&state);
  }
  columns_ready = 1;
}

unsigned sre_tcpm_model_conn_hash(const svBitVecVal *tuple)
{
  uint32_t hash = 0;
  unsigned w;

  if (!columns_ready) {
    columns_build();
  }
  for (w = 0; w < SRE_TCPM_MODEL_TUPLE_WORDS; w++) {
    uint32_t bits = tuple[w];

    if (w == SRE_TCPM_MODEL_TUPLE_WORDS - 1) {
      bits &= 1u;
    }
    while (bits != 0) {
      unsigned j = 32 * w + (unsigned)__builtin_ctz(bits);
      hash ^= conn_column[j];
      bits &= bits - 1;
    }
  }
  return hash;
}

int sre_tcpm_model_slot_hash(unsigned tag, unsigned value)
{
  uint64_t vector = (uint64_t)value << 32 | tag;
  unsigned hash = 0;

  if (!columns_ready) {
    columns_build();
  }
  while (vector != 0) {
    hash ^= slot_column[__builtin_ctzll(vector)];
    vector &= vector - 1;
  }
  return (int)hash;
}

// -----------------------------------------------------------------------------
// Sizes and reset
// -----------------------------------------------------------------------------
void sre_tcpm_model_reset(void)
{
  if (!columns_ready) {
    columns_build();
  }
  memset(&model, 0, sizeof(model));
  memset(table, 0, sizeof(table[0]) * size.conn_entries);
  memset(tracker[0], 0, sizeof(tracker[0][0]) * size.track_slots);
  memset(tracker[1], 0, sizeof(tracker[1][0]) * size.track_slots);
  model.regs.idle_timeout = IDLE_RESET;
  model.regs.sample_timeout = SAMPLE_RESET;
  model.started = 1;
}

static void model_start(void)
{
  if (!model.started) {
    sre_tcpm_model_reset();
  }
}

void sre_tcpm_model_init(int conn_entries, int track_slots)
{
  if (!size_valid(conn_entries) || !size_valid(track_slots)) {
    fprintf(stderr, "sre_tcpm_model: %d entries and %d slots\n", conn_entries, track_slots);
    model_error("unsupported size, the previous one is kept", size.conn_entries);
    return;
  }
  size.conn_entries = (unsigned)conn_entries;
  size.track_slots = (unsigned)track_slots;
  sre_tcpm_model_reset();
}

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
static void register_apply(struct registers *regs, const struct csr_write *write)
{
  switch (write->addr) {
    case REG_CTRL:
      if ((write->data & CTRL_ENABLE) != 0 && !regs->enable) {
        regs->enable_time = write->time & SRE_TCPM_MODEL_MASK48;
      }
      regs->enable = (write->data & CTRL_ENABLE) != 0;
      break;
    case REG_IDLE_TIMEOUT:
      regs->idle_timeout = write->data;
      break;
    case REG_SAMPLE_TIMEOUT:
      regs->sample_timeout = write->data;
      break;
    default:
      // read-only, unmapped or misaligned, answered with SLVERR
      break;
  }
}

// Registers seen by a record of the given time, without retiring any write
static void registers_at(uint64_t time, struct registers *regs)
{
  unsigned i;

  *regs = model.regs;
  for (i = 0; i < model.pending_count && model.pending[i].time <= time; i++) {
    register_apply(regs, &model.pending[i]);
  }
}

static void registers_retire(uint64_t time)
{
  unsigned done = 0;

  while (done < model.pending_count && model.pending[done].time <= time) {
    register_apply(&model.regs, &model.pending[done]);
    done++;
  }
  if (done != 0) {
    memmove(model.pending, model.pending + done,
            sizeof(model.pending[0]) * (model.pending_count - done));
    model.pending_count -= done;
  }
}

void sre_tcpm_model_csr_write(unsigned addr, unsigned data, long long time)
{
  struct csr_write write;

  model_start();
  write.addr = addr & REG_ADDR_MASK;
  write.data = data;
  write.time = (uint64_t)time;
  if (model.any_record && write.time <= model.last_record_time) {
    model_error("register write applies before a record already taken", (unsigned long long)time);
  }
  if (model.pending_count != 0 && write.time < model.pending[model.pending_count - 1].time) {
    model_error("register write older than the one before", (unsigned long long)time);
    write.time = model.pending[model.pending_count - 1].time;
  }
  if (model.pending_count == PENDING_MAX) {
    register_apply(&model.regs, &model.pending[0]);
    memmove(model.pending, model.pending + 1, sizeof(model.pending[0]) * (PENDING_MAX - 1));
    model.pending_count--;
  }
  model.pending[model.pending_count++] = write;
}

void sre_tcpm_model_registers_get(struct sre_tcpm_model_registers *registers)
{
  struct registers regs;

  model_start();
  registers_at(UINT64_MAX, &regs);
  registers->enable = regs.enable;
  registers->enable_time = regs.enable_time;
  registers->idle_timeout = regs.idle_timeout;
  registers->sample_timeout = regs.sample_timeout;
}

// -----------------------------------------------------------------------------
// Liveness bounds
// -----------------------------------------------------------------------------
static uint64_t since_enable(const struct registers *regs, uint64_t time)
{
  uint64_t since = (time - regs->enable_time) & SRE_TCPM_MODEL_MASK48;

  return since > SRE_TCPM_MODEL_MASK41 ? SRE_TCPM_MODEL_MASK41 : since;
}

static uint64_t idle_bound_of(const struct registers *regs, uint64_t time)
{
  uint64_t timeout = (uint64_t)regs->idle_timeout << TIMEOUT_SHIFT;
  uint64_t since = since_enable(regs, time);

  return (timeout < since ? timeout : since) + 1;
}

static uint64_t sample_bound_of(const struct registers *regs, uint64_t time)
{
  uint64_t timeout = (uint64_t)regs->sample_timeout << TIMEOUT_SHIFT;
  uint64_t since = since_enable(regs, time) + 1;

  return timeout < since ? timeout : since;
}

uint64_t sre_tcpm_model_idle_bound(uint64_t time)
{
  struct registers regs;

  model_start();
  registers_at(time, &regs);
  return idle_bound_of(&regs, time);
}

uint64_t sre_tcpm_model_sample_bound(uint64_t time)
{
  struct registers regs;

  model_start();
  registers_at(time, &regs);
  return sample_bound_of(&regs, time);
}

// -----------------------------------------------------------------------------
// Connection table and tracker
// -----------------------------------------------------------------------------
static void entry_fresh(struct sre_tcpm_model_entry *entry, unsigned signature, uint64_t stamp)
{
  memset(entry, 0, sizeof(*entry));
  entry->valid = 1;
  entry->signature = signature;
  entry->last = stamp;
}

static int slot_live(const struct sre_tcpm_model_slot *slot, uint64_t stamp,
                     uint64_t sample_bound)
{
  return slot->valid && age_of(stamp, slot->time) < sample_bound;
}

int sre_tcpm_model_core(int conn_index, int signature, unsigned tag, int insert_slot,
                        int lookup_slot, int dir, int flags, unsigned seq, unsigned ack,
                        unsigned end, int data, long long time, long long idle_bound,
                        long long sample_bound, long long *rtt)
{
  struct sre_tcpm_model_entry *entry;
  struct sre_tcpm_model_direction *own;
  struct sre_tcpm_model_direction *other;
  uint64_t stamp = (uint64_t)time & SRE_TCPM_MODEL_MASK41;
  unsigned sig = (unsigned)signature & SIG_MASK;
  int d = dir & 1;
  int e = d ^ 1;
  int rst = (flags & FLAG_RST) != 0;
  int syn = (flags & FLAG_SYN) != 0;
  int has_ack = (flags & FLAG_ACK) != 0;
  int live;
  int holds;
  int karn_ok;
  int result;

  model_start();
  *rtt = 0;
  if (conn_index < 0 || (unsigned)conn_index >= size.conn_entries || insert_slot < 0 ||
      (unsigned)insert_slot >= size.track_slots || lookup_slot < 0 ||
      (unsigned)lookup_slot >= size.track_slots) {
    model_error("index outside the tables", (unsigned)conn_index);
    return 0;
  }
  entry = &table[conn_index];
  own = &entry->dir[d];
  other = &entry->dir[e];
  live = entry->valid && age_of(stamp, entry->last) < (uint64_t)idle_bound;
  holds = live && entry->signature == sig;

  // Karn check on the state before the record
  karn_ok = !other->karn_active || serial_less(other->karn, ack);

  // lookup
  if (rst && holds) {
    memset(entry, 0, sizeof(*entry));
    model.counter[SRE_TCPM_MODEL_CNT_HELD]++;
    return SRE_TCPM_RES_HELD;
  }
  if (syn && !has_ack && holds && !(own->data_seen && end == own->high_end)) {
    entry_fresh(entry, sig, stamp);
    result = SRE_TCPM_RES_HELD | SRE_TCPM_RES_REPLACE;
  } else if (holds) {
    result = SRE_TCPM_RES_HELD | (has_ack && karn_ok ? SRE_TCPM_RES_SAMPLE_OK : 0);
  } else if (!rst && (!live || (entry->dir[0].fin && entry->dir[1].fin))) {
    result = SRE_TCPM_RES_INSTALL | (entry->valid ? SRE_TCPM_RES_REPLACE : 0);
    entry_fresh(entry, sig, stamp);
  } else if (live) {
    model.counter[SRE_TCPM_MODEL_CNT_UNTRACKED]++;
    return SRE_TCPM_RES_UNTRACKED;
  } else {
    return 0;
  }

  // data
  if (data) {
    if (own->data_seen && serial_less(seq, own->high_end)) {
      result |= SRE_TCPM_RES_RETRANS;
      own->karn = own->high_end;
      own->karn_active = 1;
      if (serial_less(own->high_end, end)) {
        own->high_end = end;
      }
    } else {
      result |= SRE_TCPM_RES_INSERT;
      own->high_end = end;
      own->data_seen = 1;
    }
  }

  // acknowledgment
  if (has_ack) {
    if (!other->ack_seen || serial_less(other->high_ack, ack)) {
      other->high_ack = ack;
      other->ack_seen = 1;
    } else if (ack == other->high_ack && !data) {
      result |= SRE_TCPM_RES_DUP_ACK;
    }
    if (other->karn_active && !serial_less(ack, other->karn)) {
      other->karn_active = 0;
    }
    result |= SRE_TCPM_RES_LOOKUP;
  }

  // close and time
  if ((flags & FLAG_FIN) != 0) {
    own->fin = 1;
  }
  entry->last = stamp;

  // tracker insert in bank d
  if (result & SRE_TCPM_RES_INSERT) {
    struct sre_tcpm_model_slot *slot = &tracker[d][insert_slot];

    if (slot_live(slot, stamp, (uint64_t)sample_bound)) {
      result |= SRE_TCPM_RES_COLLISION;
    }
    slot->valid = 1;
    slot->tag = tag;
    slot->end = end;
    slot->time = stamp;
  }

  // tracker match in bank e
  if (result & SRE_TCPM_RES_LOOKUP) {
    struct sre_tcpm_model_slot *slot = &tracker[e][lookup_slot];

    if (slot_live(slot, stamp, (uint64_t)sample_bound) && slot->tag == tag && slot->end == ack) {
      if (result & SRE_TCPM_RES_SAMPLE_OK) {
        result |= SRE_TCPM_RES_SAMPLE;
        *rtt = (long long)age_of(stamp, slot->time);
      }
      memset(slot, 0, sizeof(*slot));
    }
  }

  // counters
  if (result & SRE_TCPM_RES_HELD) {
    model.counter[SRE_TCPM_MODEL_CNT_HELD]++;
  }
  if (result & SRE_TCPM_RES_INSTALL) {
    model.counter[SRE_TCPM_MODEL_CNT_INSTALLS]++;
  }
  if (result & SRE_TCPM_RES_REPLACE) {
    model.counter[SRE_TCPM_MODEL_CNT_REPLACEMENTS]++;
  }
  if (result & SRE_TCPM_RES_DUP_ACK) {
    model.counter[SRE_TCPM_MODEL_CNT_DUP_ACKS]++;
  }
  if (result & SRE_TCPM_RES_RETRANS) {
    model.counter[SRE_TCPM_MODEL_CNT_RETRANS]++;
  }
  if (result & SRE_TCPM_RES_SAMPLE) {
    model.counter[SRE_TCPM_MODEL_CNT_SAMPLES]++;
  }
  if (result & SRE_TCPM_RES_COLLISION) {
    model.counter[SRE_TCPM_MODEL_CNT_COLLISIONS]++;
  }
  return result;
}

// -----------------------------------------------------------------------------
// Records
// -----------------------------------------------------------------------------
struct endpoint {
  uint32_t address[4];
  uint32_t port;
};

static void endpoint_read(const uint32_t *rec, unsigned address_lsb, unsigned port_lsb, int v6,
                          struct endpoint *point)
{
  unsigned i;

  for (i = 0; i < 4; i++) {
    point->address[i] = i == 0 || v6 ? (uint32_t)field_get(rec, address_lsb + 32 * i, 32) : 0;
  }
  point->port = (uint32_t)field_get(rec, port_lsb, 16);
}

// Compares {address, port} as one 144-bit number
static int endpoint_compare(const struct endpoint *a, const struct endpoint *b)
{
  int i;

  for (i = 3; i >= 0; i--) {
    if (a->address[i] != b->address[i]) {
      return a->address[i] < b->address[i] ? -1 : 1;
    }
  }
  if (a->port != b->port) {
    return a->port < b->port ? -1 : 1;
  }
  return 0;
}

static void endpoint_put(uint32_t *vector, unsigned address_lsb, unsigned port_lsb,
                         const struct endpoint *point)
{
  unsigned i;

  for (i = 0; i < 4; i++) {
    field_put(vector, address_lsb + 32 * i, 32, point->address[i]);
  }
  field_put(vector, port_lsb, 16, point->port);
}

int sre_tcpm_model_record(const svBitVecVal *rec, const svBitVecVal *user, long long time,
                          svBitVecVal *evt)
{
  struct registers *regs = &model.regs;
  struct endpoint source;
  struct endpoint destination;
  uint32_t tuple[SRE_TCPM_MODEL_TUPLE_WORDS];
  uint64_t now = (uint64_t)time & SRE_TCPM_MODEL_MASK48;
  unsigned version = (unsigned)field_get(rec, REC_VERSION, 4);
  unsigned proto = (unsigned)field_get(rec, REC_PROTO, 8);
  uint32_t seq = (uint32_t)field_get(user, USER_SEQ, 32);
  uint32_t ack = (uint32_t)field_get(user, USER_ACK, 32);
  unsigned payload = (unsigned)field_get(user, USER_PAYLOAD, 16);
  unsigned flags = (unsigned)field_get(user, USER_FLAGS, 8);
  unsigned syn = (flags & FLAG_SYN) != 0;
  unsigned fin = (flags & FLAG_FIN) != 0;
  uint32_t end = seq + payload + syn + fin;
  int data = payload != 0 || syn || fin;
  int v6 = version == 6;
  int dir;
  uint32_t tag;
  long long rtt;
  int result;

  model_start();
  memset(evt, 0, sizeof(evt[0]) * SRE_TCPM_MODEL_EVT_WORDS);
  if (model.any_record && now <= model.last_record_time) {
    model_error("record time not after the previous record", now);
  }
  model.any_record = 1;
  model.last_record_time = now;
  registers_retire(now);

  // filter
  model.counter[SRE_TCPM_MODEL_CNT_RECORDS]++;
  if ((version != 4 && version != 6) || proto != PROTO_TCP) {
    return 0;
  }
  model.counter[SRE_TCPM_MODEL_CNT_TCP]++;
  if (!regs->enable) {
    return 0;
  }

  // canonical tuple and direction
  endpoint_read(rec, REC_SRC, REC_SPORT, v6, &source);
  endpoint_read(rec, REC_DST, REC_DPORT, v6, &destination);
  dir = endpoint_compare(&source, &destination) > 0;
  memset(tuple, 0, sizeof(tuple));
  endpoint_put(tuple, TUPLE_LO_ADDR, TUPLE_LO_PORT, dir ? &destination : &source);
  endpoint_put(tuple, TUPLE_HI_ADDR, TUPLE_HI_PORT, dir ? &source : &destination);
  field_put(tuple, TUPLE_V6, 1, (uint64_t)v6);
  tag = sre_tcpm_model_conn_hash(tuple);

  // rules
  result = sre_tcpm_model_core(
      (int)(tag & (size.conn_entries - 1)), (int)((tag >> SIG_LSB) & SIG_MASK), tag,
      sre_tcpm_model_slot_hash(tag, end) & (int)(size.track_slots - 1),
      sre_tcpm_model_slot_hash(tag, ack) & (int)(size.track_slots - 1), dir, (int)flags, seq,
      ack, end, data, (long long)now, (long long)idle_bound_of(regs, now),
      (long long)sample_bound_of(regs, now), &rtt);
  if ((result & (SRE_TCPM_RES_RETRANS | SRE_TCPM_RES_SAMPLE)) == 0) {
    return 0;
  }

  // event
  endpoint_put(evt, EVT_SRC, EVT_SPORT, &source);
  endpoint_put(evt, EVT_DST, EVT_DPORT, &destination);
  field_put(evt, EVT_VERSION, 4, version);
  field_put(evt, EVT_DIR, 1, (uint64_t)dir);
  field_put(evt, EVT_TIME, 48, now);
  if (result & SRE_TCPM_RES_RETRANS) {
    field_put(evt, EVT_RETRANS, 1, 1);
    field_put(evt, EVT_PAYLOAD, 16, payload);
    field_put(evt, EVT_SEQ, 32, seq);
  }
  if (result & SRE_TCPM_RES_SAMPLE) {
    field_put(evt, EVT_SAMPLE, 1, 1);
    field_put(evt, EVT_ACKED, 32, ack);
    field_put(evt, EVT_RTT, 48, (uint64_t)rtt);
  }
  return 1;
}

// -----------------------------------------------------------------------------
// Counters and views
// -----------------------------------------------------------------------------
long long sre_tcpm_model_counter(int n)
{
  model_start();
  if (n < 0 || n >= SRE_TCPM_MODEL_COUNTERS) {
    // a counter the block does not have never compares equal
    model_error("counter number out of range", (unsigned)n);
    return -1;
  }
  return (long long)(model.counter[n] & SRE_TCPM_MODEL_MASK48);
}

void sre_tcpm_model_event_dropped(void)
{
  model_start();
  model.counter[SRE_TCPM_MODEL_CNT_DROPPED]++;
}

unsigned long long sre_tcpm_model_errors(void)
{
  return errors;
}

int sre_tcpm_model_entry_get(unsigned index, struct sre_tcpm_model_entry *entry)
{
  model_start();
  if (index >= size.conn_entries) {
    return -1;
  }
  *entry = table[index];
  return 0;
}

int sre_tcpm_model_slot_get(unsigned bank, unsigned index, struct sre_tcpm_model_slot *slot)
{
  model_start();
  if (bank > 1 || index >= size.track_slots) {
    return -1;
  }
  *slot = tracker[bank][index];
  return 0;
}
