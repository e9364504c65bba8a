// =============================================================================
// test_tcpm_model.c : directed self-test of the TCP monitor model
// =============================================================================
#include <inttypes.h>
#include <stdio.h>
#include <string.h>

#include "sre_tcpm_model.h"

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------
static unsigned checks;
static unsigned failures;
static const char *test_name = "";

static void check_equal(uint64_t actual, uint64_t expected, const char *text, int line)
{
  checks++;
  if (actual != expected) {
    failures++;
    printf("FAIL %s line %d: %s is 0x%" PRIx64 ", expected 0x%" PRIx64 "\n", test_name, line,
           text, actual, expected);
  }
}

#define CHECK_EQ(actual, expected) \
  check_equal((uint64_t)(actual), (uint64_t)(expected), #actual, __LINE__)
#define CHECK(condition) check_equal((uint64_t)((condition) != 0), 1, #condition, __LINE__)

#define FIN 0x01
#define SYN 0x02
#define RST 0x04
#define PSH 0x08
#define ACK 0x10

#define HELD      SRE_TCPM_RES_HELD
#define INSTALL   SRE_TCPM_RES_INSTALL
#define REPLACE   SRE_TCPM_RES_REPLACE
#define UNTRACKED SRE_TCPM_RES_UNTRACKED
#define DUP_ACK   SRE_TCPM_RES_DUP_ACK
#define RETRANS   SRE_TCPM_RES_RETRANS
#define INSERT    SRE_TCPM_RES_INSERT
#define LOOKUP    SRE_TCPM_RES_LOOKUP
#define SAMPLE_OK SRE_TCPM_RES_SAMPLE_OK
#define SAMPLE    SRE_TCPM_RES_SAMPLE
#define COLLISION SRE_TCPM_RES_COLLISION

#define REG_ID             0x000u
#define REG_CTRL           0x008u
#define REG_STATUS         0x00Cu
#define REG_IDLE_TIMEOUT   0x010u
#define REG_SAMPLE_TIMEOUT 0x014u
#define REG_CNT_BASE       0x100u

#define TWO_41 (UINT64_C(1) << 41)

// -----------------------------------------------------------------------------
// Independent helpers
// -----------------------------------------------------------------------------
// Reference splitmix64, kept apart from the model's own generator
static uint64_t reference_state;

static uint64_t reference_next(void)
{
  uint64_t z = (reference_state += UINT64_C(0x9E3779B97F4A7C15));

  z = (z ^ (z >> 30)) * UINT64_C(0xBF58476D1CE4E5B9);
  z = (z ^ (z >> 27)) * UINT64_C(0x94D049BB133111EB);
  return z ^ (z >> 31);
}

// one bit at a time, so it shares nothing with the model's field code
static void bit_put(uint32_t *vector, unsigned lsb, unsigned width, uint64_t value)
{
  unsigned i;

  for (i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);

    if ((value >> i) & 1) {
      vector[bit / 32] |= mask;
    } else {
      vector[bit / 32] &= ~mask;
    }
  }
}

static uint64_t counter(int n)
{
  return (uint64_t)sre_tcpm_model_counter(n);
}

static struct sre_tcpm_model_entry entry_at(unsigned index)
{
  struct sre_tcpm_model_entry entry;

  memset(&entry, 0x5A, sizeof(entry));
  CHECK_EQ(sre_tcpm_model_entry_get(index, &entry), 0);
  return entry;
}

static struct sre_tcpm_model_slot slot_at(unsigned bank, unsigned index)
{
  struct sre_tcpm_model_slot slot;

  memset(&slot, 0x5A, sizeof(slot));
  CHECK_EQ(sre_tcpm_model_slot_get(bank, index, &slot), 0);
  return slot;
}

// -----------------------------------------------------------------------------
// Core stimulus
// -----------------------------------------------------------------------------
// A connection given by its tag at the default size. Slots are picked from the
// low bits of the value, so values with different low 12 bits never share one.
struct conn {
  uint32_t tag;
  int index;
  int signature;
};

static struct conn conn_make(uint32_t tag)
{
  struct conn conn;

  conn.tag = tag;
  conn.index = (int)(tag & 0xFFFu);
  conn.signature = (int)((tag >> 16) & 0x3FFFu);
  return conn;
}

static int slot_of(const struct conn *conn, uint32_t value)
{
  return (int)((value ^ conn->tag) & 0xFFFu);
}

static long long idle_bound = 1000000;
static long long sample_bound = 1000000;
static long long last_rtt;

static int step_at(const struct conn *conn, int dir, int flags, uint32_t seq, uint32_t ack,
                   unsigned payload, uint64_t time, int insert_slot, int lookup_slot)
{
  int syn = (flags & SYN) != 0;
  int fin = (flags & FIN) != 0;
  uint32_t end = seq + payload + (uint32_t)syn + (uint32_t)fin;
  int data = payload != 0 || syn || fin;

  last_rtt = -1;
  return sre_tcpm_model_core(conn->index, conn->signature, conn->tag, insert_slot, lookup_slot,
                             dir, flags, seq, ack, end, data, (long long)time, idle_bound,
                             sample_bound, &last_rtt);
}

static int step(const struct conn *conn, int dir, int flags, uint32_t seq, uint32_t ack,
                unsigned payload, uint64_t time)
{
  int syn = (flags & SYN) != 0;
  int fin = (flags & FIN) != 0;
  uint32_t end = seq + payload + (uint32_t)syn + (uint32_t)fin;

  return step_at(conn, dir, flags, seq, ack, payload, time, slot_of(conn, end),
                 slot_of(conn, ack));
}

static void core_start(void)
{
  sre_tcpm_model_init(4096, 4096);
  idle_bound = 1000000;
  sample_bound = 1000000;
}

// -----------------------------------------------------------------------------
// Record stimulus
// -----------------------------------------------------------------------------
struct host {
  uint32_t address[4];
  unsigned port;
};

static struct host host_v4(uint32_t address, unsigned port)
{
  struct host host = {{address, 0, 0, 0}, port};

  return host;
}

// Reserved bits, the length and the upper bits of IPv4 addresses carry noise,
// because the block must ignore them.
static void make_record(uint32_t rec[SRE_TCPM_MODEL_REC_WORDS], unsigned version, unsigned proto,
                        const struct host *source, const struct host *destination)
{
  unsigned i;

  for (i = 0; i < 4; i++) {
    rec[i] = source->address[i];
    rec[4 + i] = destination->address[i];
  }
  if (version != 6) {
    rec[1] = 0xFFFFFFFFu;
    rec[2] = 0x12345678u;
    rec[3] = 0x9ABCDEF0u;
    rec[5] = 0x0F0F0F0Fu;
    rec[6] = 0xFFFFFFFFu;
    rec[7] = 0x80000000u;
  }
  rec[8] = (source->port & 0xFFFFu) | (destination->port & 0xFFFFu) << 16;
  rec[9] = (proto & 0xFFu) | 0x05DC00u | (version & 0xFu) << 24 | 0xA0000000u;
  rec[10] = 0xDEADBEEFu;
  rec[11] = 0x12345678u;
}

static uint32_t event[SRE_TCPM_MODEL_EVT_WORDS];

static int send_full(unsigned version, unsigned proto, const struct host *source,
                     const struct host *destination, int flags, uint32_t seq, uint32_t ack,
                     unsigned payload, uint64_t time)
{
  uint32_t rec[SRE_TCPM_MODEL_REC_WORDS];
  uint32_t user[SRE_TCPM_MODEL_USER_WORDS];

  make_record(rec, version, proto, source, destination);
  user[0] = seq;
  user[1] = ack;
  user[2] = (payload & 0xFFFFu) | ((unsigned)flags & 0xFFu) << 16 | 0xA5000000u;
  memset(event, 0xA5, sizeof(event));
  return sre_tcpm_model_record(rec, user, (long long)time, event);
}

static int send(const struct host *source, const struct host *destination, int flags,
                uint32_t seq, uint32_t ack, unsigned payload, uint64_t time)
{
  return send_full(4, 6, source, destination, flags, seq, ack, payload, time);
}

static int send_v6(const struct host *source, const struct host *destination, int flags,
                   uint32_t seq, uint32_t ack, unsigned payload, uint64_t time)
{
  return send_full(6, 6, source, destination, flags, seq, ack, payload, time);
}

static void make_tuple(uint32_t tuple[SRE_TCPM_MODEL_TUPLE_WORDS], const struct host *low,
                       const struct host *high, int v6)
{
  unsigned i;

  memset(tuple, 0, sizeof(uint32_t) * SRE_TCPM_MODEL_TUPLE_WORDS);
  for (i = 0; i < 4; i++) {
    bit_put(tuple, 32 * i, 32, low->address[i]);
    bit_put(tuple, 144 + 32 * i, 32, high->address[i]);
  }
  bit_put(tuple, 128, 16, low->port);
  bit_put(tuple, 272, 16, high->port);
  bit_put(tuple, 288, 1, (uint64_t)v6);
}

static uint32_t tag_of(const struct host *low, const struct host *high, int v6)
{
  uint32_t tuple[SRE_TCPM_MODEL_TUPLE_WORDS];

  make_tuple(tuple, low, high, v6);
  return sre_tcpm_model_conn_hash(tuple);
}

static void check_event(const uint32_t expected[SRE_TCPM_MODEL_EVT_WORDS], int line)
{
  unsigned i;

  for (i = 0; i < SRE_TCPM_MODEL_EVT_WORDS; i++) {
    check_equal(event[i], expected[i], "event word", line);
  }
}

// -----------------------------------------------------------------------------
// Hash columns
// -----------------------------------------------------------------------------
static void test_hash(void)
{
  uint32_t tuple[SRE_TCPM_MODEL_TUPLE_WORDS];
  uint32_t column[SRE_TCPM_MODEL_TUPLE_BITS];
  uint16_t slot_column[SRE_TCPM_MODEL_SLOT_BITS];
  uint32_t expected;
  unsigned j;
  unsigned wrong;

  test_name = "hash";
  core_start();

  // published outputs of splitmix64 from state 0
  reference_state = 0;
  CHECK_EQ(reference_next(), UINT64_C(0xE220A8397B1DCDAF));
  CHECK_EQ(reference_next(), UINT64_C(0x6E789E6AA1B965F4));
  CHECK_EQ(reference_next(), UINT64_C(0x06C45D188009454F));
  CHECK_EQ(reference_next(), UINT64_C(0xF88BB8A8724C81EC));

  // columns drawn from the monitor's seed
  reference_state = UINT64_C(0x7463706D68617368);
  CHECK_EQ(reference_next(), UINT64_C(0x204F8C38BB12E7EB));
  reference_state = UINT64_C(0x7463706D68617368);
  for (j = 0; j < SRE_TCPM_MODEL_TUPLE_BITS; j++) {
    column[j] = (uint32_t)reference_next();
  }
  for (j = 0; j < SRE_TCPM_MODEL_SLOT_BITS; j++) {
    slot_column[j] = (uint16_t)reference_next();
  }
  CHECK_EQ(column[0], 0xBB12E7EBu);
  CHECK_EQ(column[288], 0xAE1E2175u);
  CHECK_EQ(slot_column[0], 0xEFF3u);
  CHECK_EQ(slot_column[63], 0x1409u);

  // a one-hot input reads its column
  wrong = 0;
  for (j = 0; j < SRE_TCPM_MODEL_TUPLE_BITS; j++) {
    memset(tuple, 0, sizeof(tuple));
    bit_put(tuple, j, 1, 1);
    wrong += sre_tcpm_model_conn_hash(tuple) != column[j];
  }
  CHECK_EQ(wrong, 0);
  wrong = 0;
  for (j = 0; j < 32; j++) {
    wrong += sre_tcpm_model_slot_hash(1u << j, 0) != slot_column[j];
    wrong += sre_tcpm_model_slot_hash(0, 1u << j) != slot_column[32 + j];
  }
  CHECK_EQ(wrong, 0);

  // exclusive OR of columns, bits above 288 ignored
  memset(tuple, 0, sizeof(tuple));
  CHECK_EQ(sre_tcpm_model_conn_hash(tuple), 0);
  tuple[9] = 0xFFFFFFFEu;
  CHECK_EQ(sre_tcpm_model_conn_hash(tuple), 0);
  tuple[0] = 0x5;
  tuple[4] = 0x00010000u;
  tuple[9] = 0xFFFFFFFFu;
  expected = column[0] ^ column[2] ^ column[144] ^ column[288];
  CHECK_EQ(sre_tcpm_model_conn_hash(tuple), expected);
  CHECK_EQ(sre_tcpm_model_slot_hash(0x80000001u, 0x3u),
           slot_column[0] ^ slot_column[31] ^ slot_column[32] ^ slot_column[33]);
  CHECK_EQ(sre_tcpm_model_slot_hash(0, 0), 0);
}

// -----------------------------------------------------------------------------
// Lookup outcomes
// -----------------------------------------------------------------------------
static void test_outcomes(void)
{
  struct conn c = conn_make(0x01230005u);
  struct conn other = conn_make(0x04560005u);
  struct sre_tcpm_model_entry entry;

  test_name = "outcomes";
  core_start();
  idle_bound = 1000;

  // ignored, RST on an invalid entry
  CHECK_EQ(step(&c, 0, RST, 100, 0, 0, 10), 0);
  CHECK_EQ(entry_at(5).valid, 0);

  // install on an invalid entry
  CHECK_EQ(step(&c, 0, SYN, 100, 0, 0, 20), INSTALL | INSERT);
  entry = entry_at(5);
  CHECK_EQ(entry.valid, 1);
  CHECK_EQ(entry.signature, 0x123);
  CHECK_EQ(entry.last, 20);
  CHECK_EQ(entry.dir[0].high_end, 101);
  CHECK_EQ(entry.dir[0].data_seen, 1);
  CHECK_EQ(entry.dir[1].data_seen, 0);

  // untracked, with and without RST
  CHECK_EQ(step(&other, 0, SYN, 7000, 0, 0, 30), UNTRACKED);
  CHECK_EQ(step(&other, 1, RST | ACK, 0, 7001, 0, 31), UNTRACKED);
  entry = entry_at(5);
  CHECK_EQ(entry.signature, 0x123);
  CHECK_EQ(entry.last, 20);

  // held, with a sample of the SYN
  CHECK_EQ(step(&c, 1, SYN | ACK, 900, 101, 0, 40),
           HELD | SAMPLE_OK | INSERT | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 20);

  // restart, then the same SYN again is a retransmission
  CHECK_EQ(step(&c, 0, SYN, 5000, 0, 0, 50), HELD | REPLACE | INSERT);
  entry = entry_at(5);
  CHECK_EQ(entry.dir[0].high_end, 5001);
  CHECK_EQ(entry.dir[1].data_seen, 0);
  CHECK_EQ(entry.dir[1].high_end, 0);
  CHECK_EQ(entry.last, 50);
  CHECK_EQ(step(&c, 0, SYN, 5000, 0, 0, 60), HELD | RETRANS);
  CHECK_EQ(last_rtt, 0);

  // RST clears the entry
  CHECK_EQ(step(&c, 1, RST, 0, 0, 0, 70), HELD);
  entry = entry_at(5);
  CHECK_EQ(entry.valid, 0);
  CHECK_EQ(entry.signature, 0);
  CHECK_EQ(entry.last, 0);
  CHECK_EQ(entry.dir[0].high_end, 0);
  CHECK_EQ(entry.dir[0].karn_active, 0);
  CHECK_EQ(step(&c, 1, RST, 0, 0, 0, 80), 0);

  // install over an idle entry, which stays live for ages below the bound
  CHECK_EQ(step(&c, 0, SYN, 100, 0, 0, 100), INSTALL | INSERT);
  CHECK_EQ(step(&other, 0, SYN, 7000, 0, 0, 1099), UNTRACKED);
  CHECK_EQ(step(&other, 0, RST, 7000, 0, 0, 1100), 0);
  CHECK_EQ(step(&other, 0, SYN, 7000, 0, 0, 1100), INSTALL | REPLACE | INSERT);
  CHECK_EQ(entry_at(5).signature, 0x456);

  // install over a connection closed both ways, and RST on it while closed
  CHECK_EQ(step(&other, 0, FIN | ACK, 7001, 0, 0, 1200), HELD | SAMPLE_OK | INSERT | LOOKUP);
  CHECK_EQ(step(&other, 1, FIN | ACK, 300, 7002, 0, 1210),
           HELD | SAMPLE_OK | INSERT | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 10);
  entry = entry_at(5);
  CHECK_EQ(entry.dir[0].fin, 1);
  CHECK_EQ(entry.dir[1].fin, 1);
  CHECK_EQ(step(&c, 0, RST, 100, 0, 0, 1220), UNTRACKED);
  CHECK_EQ(step(&c, 0, SYN, 100, 0, 0, 1230), INSTALL | REPLACE | INSERT | COLLISION);
  CHECK_EQ(step(&other, 0, ACK, 7002, 301, 0, 1240), UNTRACKED);
  CHECK_EQ(step(&c, 0, FIN, 101, 0, 0, 1250), HELD | INSERT);
  CHECK_EQ(step(&c, 1, FIN | ACK, 50, 102, 0, 1260),
           HELD | SAMPLE_OK | INSERT | LOOKUP | SAMPLE);
  CHECK_EQ(step(&c, 0, RST, 102, 0, 0, 1270), HELD);
  CHECK_EQ(entry_at(5).valid, 0);

  // install with ACK looks up but never samples
  CHECK_EQ(step(&c, 1, ACK, 60, 103, 0, 1280), INSTALL | LOOKUP);

  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_HELD), 9);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 5);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_REPLACEMENTS), 3);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_UNTRACKED), 5);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_SAMPLES), 3);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_RETRANS), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_COLLISIONS), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_RECORDS), 0);
  CHECK_EQ(sre_tcpm_model_errors(), 0);
}

// -----------------------------------------------------------------------------
// Retransmission and Karn mark
// -----------------------------------------------------------------------------
static void test_retransmission(void)
{
  struct conn c = conn_make(0x00070042u);
  struct sre_tcpm_model_entry entry;

  test_name = "retransmission";
  core_start();

  CHECK_EQ(step(&c, 0, PSH, 1000, 0, 100, 10), INSTALL | INSERT);
  CHECK_EQ(step(&c, 0, PSH, 1100, 0, 100, 11), HELD | INSERT);
  CHECK_EQ(step(&c, 0, PSH, 1100, 0, 100, 12), HELD | RETRANS);
  entry = entry_at(0x042);
  CHECK_EQ(entry.dir[0].karn, 1200);
  CHECK_EQ(entry.dir[0].karn_active, 1);
  CHECK_EQ(entry.dir[0].high_end, 1200);

  // a retransmission reaching past the highest end moves it, from the old mark
  CHECK_EQ(step(&c, 0, PSH, 1150, 0, 200, 13), HELD | RETRANS);
  entry = entry_at(0x042);
  CHECK_EQ(entry.dir[0].karn, 1200);
  CHECK_EQ(entry.dir[0].high_end, 1350);

  // a retransmission that starts exactly at the end is new data
  CHECK_EQ(step(&c, 0, PSH, 1350, 0, 10, 14), HELD | INSERT);
  CHECK_EQ(entry_at(0x042).dir[0].high_end, 1360);

  // no data, no retransmission
  CHECK_EQ(step(&c, 0, ACK, 1000, 0, 0, 15), HELD | SAMPLE_OK | LOOKUP);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_RETRANS), 2);
}

static void test_karn(void)
{
  struct conn c = conn_make(0x00110077u);
  struct sre_tcpm_model_entry entry;

  test_name = "karn";
  core_start();

  // mark across the wrap at 2^32 blocks the acknowledgments up to it
  CHECK_EQ(step(&c, 0, PSH, 0xFFFFFF00u, 0, 0x80, 10), INSTALL | INSERT);
  CHECK_EQ(step(&c, 0, PSH, 0xFFFFFF80u, 0, 0x100, 20), HELD | INSERT);
  CHECK_EQ(entry_at(0x077).dir[0].high_end, 0x80);
  CHECK_EQ(step(&c, 0, PSH, 0xFFFFFF80u, 0, 0x100, 30), HELD | RETRANS);
  entry = entry_at(0x077);
  CHECK_EQ(entry.dir[0].karn, 0x80);
  CHECK_EQ(entry.dir[0].karn_active, 1);
  CHECK_EQ(entry.dir[0].high_end, 0x80);

  CHECK_EQ(step(&c, 1, ACK, 0, 0xFFFFFF80u, 0, 40), HELD | LOOKUP);
  CHECK_EQ(last_rtt, 0);
  CHECK_EQ(slot_at(0, (unsigned)slot_of(&c, 0xFFFFFF80u)).valid, 0);
  CHECK_EQ(entry_at(0x077).dir[0].karn_active, 1);
  CHECK_EQ(step(&c, 1, ACK, 0, 0x80, 0, 50), HELD | LOOKUP);
  CHECK_EQ(slot_at(0, (unsigned)slot_of(&c, 0x80)).valid, 0);
  CHECK_EQ(entry_at(0x077).dir[0].karn_active, 0);

  // with the mark cleared the next segment is sampled
  CHECK_EQ(step(&c, 0, PSH, 0x80, 0, 0x100, 60), HELD | INSERT);
  CHECK_EQ(step(&c, 1, ACK, 0, 0x180, 0, 70), HELD | SAMPLE_OK | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 10);

  // an active mark allows an acknowledgment above it
  CHECK_EQ(step(&c, 0, PSH, 0x180, 0, 0x10, 80), HELD | INSERT);
  CHECK_EQ(step(&c, 0, PSH, 0x190, 0, 0x10, 81), HELD | INSERT);
  CHECK_EQ(step(&c, 0, PSH, 0x180, 0, 0x10, 82), HELD | RETRANS);
  CHECK_EQ(entry_at(0x077).dir[0].karn, 0x1A0);
  CHECK_EQ(step(&c, 0, PSH, 0x1A0, 0, 0x10, 83), HELD | INSERT);
  CHECK_EQ(step(&c, 1, ACK, 0, 0x190, 0, 90), HELD | LOOKUP);
  CHECK_EQ(step(&c, 1, ACK, 0, 0x1A0, 0, 91), HELD | LOOKUP);
  CHECK_EQ(entry_at(0x077).dir[0].karn_active, 0);
  CHECK_EQ(step(&c, 0, PSH, 0x1B0, 0, 0x10, 92), HELD | INSERT);
  CHECK_EQ(step(&c, 0, PSH, 0x1B0, 0, 0x10, 93), HELD | RETRANS);
  CHECK_EQ(step(&c, 0, PSH, 0x1C0, 0, 0x10, 94), HELD | INSERT);
  CHECK_EQ(step(&c, 1, ACK, 0, 0x1D0, 0, 99), HELD | SAMPLE_OK | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 5);
  CHECK_EQ(entry_at(0x077).dir[0].karn_active, 0);

  // the same with the mark just past the wrap
  CHECK_EQ(step(&c, 1, PSH, 0xFFFFFFE0u, 0, 0x10, 100), HELD | INSERT);
  CHECK_EQ(step(&c, 1, PSH, 0xFFFFFFF0u, 0, 0x20, 101), HELD | INSERT);
  CHECK_EQ(step(&c, 1, PSH, 0xFFFFFFE0u, 0, 0x10, 102), HELD | RETRANS);
  CHECK_EQ(entry_at(0x077).dir[1].karn, 0x10);
  CHECK_EQ(step(&c, 1, PSH, 0x10, 0, 0x10, 103), HELD | INSERT);
  CHECK_EQ(step(&c, 0, ACK, 0x1D0, 0xFFFFFFF0u, 0, 110), HELD | LOOKUP);
  CHECK_EQ(entry_at(0x077).dir[1].karn_active, 1);
  CHECK_EQ(step(&c, 0, ACK, 0x1D0, 0x20, 0, 120), HELD | SAMPLE_OK | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 17);
  CHECK_EQ(entry_at(0x077).dir[1].karn_active, 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_SAMPLES), 3);
}

// -----------------------------------------------------------------------------
// Duplicate acknowledgments
// -----------------------------------------------------------------------------
static void test_dup_acks(void)
{
  struct conn c = conn_make(0x00220100u);
  struct conn d = conn_make(0x00330200u);
  struct sre_tcpm_model_entry entry;

  test_name = "dup_acks";
  core_start();

  CHECK_EQ(step(&c, 0, PSH, 100, 0, 10, 10), INSTALL | INSERT);
  CHECK_EQ(step(&c, 1, ACK, 500, 110, 0, 20), HELD | SAMPLE_OK | LOOKUP | SAMPLE);
  CHECK_EQ(step(&c, 1, ACK, 500, 110, 0, 30), HELD | SAMPLE_OK | LOOKUP | DUP_ACK);
  CHECK_EQ(step(&c, 1, PSH | ACK, 500, 110, 5, 31), HELD | SAMPLE_OK | INSERT | LOOKUP);
  CHECK_EQ(step(&c, 1, ACK, 505, 105, 0, 32), HELD | SAMPLE_OK | LOOKUP);
  CHECK_EQ(entry_at(0x100).dir[0].high_ack, 110);
  CHECK_EQ(step(&c, 1, FIN | ACK, 505, 110, 0, 33), HELD | SAMPLE_OK | INSERT | LOOKUP);
  CHECK_EQ(step(&c, 1, ACK, 506, 110, 0, 34), HELD | SAMPLE_OK | LOOKUP | DUP_ACK);
  CHECK_EQ(step(&c, 0, ACK, 110, 506, 0, 35), HELD | SAMPLE_OK | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 2);
  CHECK_EQ(step(&c, 0, ACK, 110, 506, 0, 36), HELD | SAMPLE_OK | LOOKUP | DUP_ACK);

  // the first acknowledgment of zero is not a duplicate
  CHECK_EQ(step(&d, 1, ACK, 0, 0, 0, 40), INSTALL | LOOKUP);
  CHECK_EQ(step(&d, 0, ACK, 0, 0, 0, 41), HELD | SAMPLE_OK | LOOKUP);
  entry = entry_at(0x200);
  CHECK_EQ(entry.dir[0].ack_seen, 1);
  CHECK_EQ(entry.dir[1].ack_seen, 1);
  CHECK_EQ(step(&d, 1, ACK, 0, 0, 0, 42), HELD | SAMPLE_OK | LOOKUP | DUP_ACK);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_DUP_ACKS), 4);
}

// -----------------------------------------------------------------------------
// Close and restart
// -----------------------------------------------------------------------------
static void close_both_ways(const struct conn *c, uint64_t time)
{
  struct sre_tcpm_model_entry entry;
  uint32_t end0;
  uint32_t end1;

  entry = entry_at((unsigned)c->index);
  end0 = entry.dir[0].high_end;
  end1 = entry.dir[1].high_end;
  CHECK_EQ(step(c, 0, FIN | ACK, end0, end1, 0, time) & (HELD | INSERT), HELD | INSERT);
  CHECK_EQ(step(c, 1, FIN | ACK, end1, end0 + 1, 0, time + 1) & (HELD | INSERT), HELD | INSERT);
  entry = entry_at((unsigned)c->index);
  CHECK_EQ(entry.dir[0].fin, 1);
  CHECK_EQ(entry.dir[1].fin, 1);
}

static void test_restart(void)
{
  struct conn c = conn_make(0x3FFF0ABCu);
  struct sre_tcpm_model_entry entry;

  test_name = "restart";
  core_start();

  CHECK_EQ(step(&c, 0, SYN, 0x90000000u, 0, 0, 10), INSTALL | INSERT);
  CHECK_EQ(step(&c, 1, SYN | ACK, 0x100, 0x90000001u, 0, 20),
           HELD | SAMPLE_OK | INSERT | LOOKUP | SAMPLE);
  CHECK_EQ(step(&c, 0, PSH | ACK, 0x90000001u, 0x101, 0x1000, 30),
           HELD | SAMPLE_OK | INSERT | LOOKUP | SAMPLE);
  close_both_ways(&c, 40);

  // a lower ISN from the lower endpoint starts afresh
  CHECK_EQ(step(&c, 0, SYN, 0x80001234u, 0, 0, 60), HELD | REPLACE | INSERT);
  entry = entry_at(0xABC);
  CHECK_EQ(entry.valid, 1);
  CHECK_EQ(entry.signature, 0x3FFF);
  CHECK_EQ(entry.last, 60);
  CHECK_EQ(entry.dir[0].high_end, 0x80001235u);
  CHECK_EQ(entry.dir[0].fin, 0);
  CHECK_EQ(entry.dir[1].fin, 0);
  CHECK_EQ(entry.dir[1].data_seen, 0);
  CHECK_EQ(entry.dir[0].ack_seen, 0);

  // the repeated SYN is a retransmission, and new data below the old end is timed
  CHECK_EQ(step(&c, 0, SYN, 0x80001234u, 0, 0, 65), HELD | RETRANS);
  CHECK_EQ(step(&c, 0, PSH, 0x80001235u, 0, 100, 70), HELD | INSERT);
  CHECK_EQ(step(&c, 1, SYN | ACK, 0x200, 0x80001299u, 0, 75),
           HELD | SAMPLE_OK | INSERT | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 5);
  close_both_ways(&c, 80);

  // a higher ISN from the higher endpoint starts afresh too
  CHECK_EQ(step(&c, 1, SYN, 0xA0000567u, 0, 0, 100), HELD | REPLACE | INSERT);
  entry = entry_at(0xABC);
  CHECK_EQ(entry.dir[1].high_end, 0xA0000568u);
  CHECK_EQ(entry.dir[0].data_seen, 0);
  CHECK_EQ(entry.dir[0].high_end, 0);
  CHECK_EQ(step(&c, 1, SYN, 0xA0000567u, 0, 0, 101), HELD | RETRANS);

  // A SYN with ACK never restarts. Its acknowledgment of the repeated SYN
  // matches and is not sampled, and a SYN with another end restarts.
  CHECK_EQ(step(&c, 0, SYN | ACK, 0x5432, 0xA0000568u, 0, 110), HELD | INSERT | LOOKUP);
  CHECK_EQ(slot_at(1, (unsigned)slot_of(&c, 0xA0000568u)).valid, 0);
  CHECK_EQ(step(&c, 1, SYN, 0xA0000567u, 0, 8, 120), HELD | REPLACE | INSERT);
  CHECK_EQ(entry_at(0xABC).dir[0].data_seen, 0);

  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_REPLACEMENTS), 3);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_RETRANS), 2);
}

// -----------------------------------------------------------------------------
// Tracker
// -----------------------------------------------------------------------------
static void test_tracker(void)
{
  struct conn c = conn_make(0x00440300u);
  struct conn other = conn_make(0x00550400u);
  struct sre_tcpm_model_slot slot;

  test_name = "tracker";
  core_start();
  sample_bound = 100;

  // insert over a live slot
  CHECK_EQ(step_at(&c, 0, PSH, 1000, 0, 10, 10, 7, 0), INSTALL | INSERT);
  CHECK_EQ(step_at(&c, 0, PSH, 1010, 0, 10, 20, 7, 0), HELD | INSERT | COLLISION);
  slot = slot_at(0, 7);
  CHECK_EQ(slot.valid, 1);
  CHECK_EQ(slot.tag, 0x00440300u);
  CHECK_EQ(slot.end, 1020);
  CHECK_EQ(slot.time, 20);
  CHECK_EQ(step_at(&c, 1, ACK, 0, 1010, 0, 30, 0, 7), HELD | SAMPLE_OK | LOOKUP);
  CHECK_EQ(slot_at(0, 7).valid, 1);
  CHECK_EQ(step_at(&c, 1, ACK, 0, 1020, 0, 40, 0, 7), HELD | SAMPLE_OK | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 20);
  CHECK_EQ(slot_at(0, 7).valid, 0);

  // age-out at the sample bound, for insert and for lookup
  CHECK_EQ(step_at(&c, 0, PSH, 1020, 0, 10, 100, 9, 0), HELD | INSERT);
  CHECK_EQ(step_at(&c, 0, PSH, 1030, 0, 10, 200, 9, 0), HELD | INSERT);
  CHECK_EQ(step_at(&c, 1, ACK, 0, 1040, 0, 299, 0, 9), HELD | SAMPLE_OK | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 99);
  CHECK_EQ(step_at(&c, 0, PSH, 1040, 0, 10, 300, 11, 0), HELD | INSERT);
  CHECK_EQ(step_at(&c, 1, ACK, 0, 1050, 0, 400, 0, 11), HELD | SAMPLE_OK | LOOKUP);
  CHECK_EQ(slot_at(0, 11).valid, 1);
  CHECK_EQ(step_at(&c, 0, PSH, 1050, 0, 10, 401, 11, 0), HELD | INSERT);

  // another tag in the same slot does not match, and its own insert collides
  CHECK_EQ(step_at(&c, 0, PSH, 1060, 0, 10, 410, 13, 0), HELD | INSERT);
  CHECK_EQ(step_at(&other, 1, ACK, 0, 1070, 0, 411, 0, 13), INSTALL | LOOKUP);
  CHECK_EQ(slot_at(0, 13).valid, 1);
  CHECK_EQ(step_at(&c, 1, ACK, 0, 1070, 0, 412, 0, 13), HELD | SAMPLE_OK | LOOKUP | SAMPLE);
  CHECK_EQ(last_rtt, 2);
  CHECK_EQ(step_at(&c, 1, PSH, 0, 0, 10, 420, 13, 0), HELD | INSERT);
  CHECK_EQ(step_at(&other, 1, PSH, 0, 0, 10, 421, 13, 0), HELD | INSERT | COLLISION);

  // the banks are apart
  CHECK_EQ(slot_at(1, 13).tag, 0x00550400u);
  CHECK_EQ(slot_at(0, 13).valid, 0);

  // a sample bound of zero keeps every slot dead
  sample_bound = 0;
  CHECK_EQ(step_at(&c, 0, PSH, 1070, 0, 10, 430, 15, 0), HELD | INSERT);
  CHECK_EQ(step_at(&c, 0, PSH, 1080, 0, 10, 431, 15, 0), HELD | INSERT);
  CHECK_EQ(step_at(&c, 1, ACK, 10, 1090, 0, 432, 0, 15), HELD | SAMPLE_OK | LOOKUP);

  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_COLLISIONS), 2);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_SAMPLES), 3);
}

// -----------------------------------------------------------------------------
// Canonical order and direction
// -----------------------------------------------------------------------------
// A SYN from source to destination is installed at the canonical tuple's
// index, and the data-seen bit gives its direction.
static void check_direction(const struct host *source, const struct host *destination,
                            const struct host *low, const struct host *high, int v6, int dir,
                            int line)
{
  uint32_t tag = tag_of(low, high, v6);
  struct sre_tcpm_model_entry entry;

  sre_tcpm_model_init(4096, 4096);
  sre_tcpm_model_csr_write(REG_CTRL, 1, 1);
  if (v6) {
    check_equal(send_v6(source, destination, SYN, 100, 0, 0, 10), 0, "v6 SYN event", line);
  } else {
    check_equal(send(source, destination, SYN, 100, 0, 0, 10), 0, "SYN event", line);
  }
  check_equal(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 1, "installs", line);
  entry = entry_at(tag & 0xFFFu);
  check_equal(entry.valid, 1, "valid at the tuple's index", line);
  check_equal(entry.signature, (tag >> 16) & 0x3FFFu, "signature", line);
  check_equal(entry.dir[dir].data_seen, 1, "data seen in the expected direction", line);
  check_equal(entry.dir[dir ^ 1].data_seen, 0, "data seen in the other direction", line);
}

static void test_canonical(void)
{
  struct host a = host_v4(0x0A000001u, 5000);
  struct host b = host_v4(0x0A000002u, 80);
  struct host web = host_v4(0x0A000001u, 80);
  struct host tls = host_v4(0x0A000001u, 443);
  struct host v6_low = {{0xFFFFFFFFu, 0xFFFFFFFFu, 0x00000000u, 0x20010DB8u}, 9000};
  struct host v6_high = {{0x00000000u, 0x00000000u, 0x00000001u, 0x20010DB8u}, 22};
  const uint32_t expected[SRE_TCPM_MODEL_EVT_WORDS] = {
      0x0A000001u, 0, 0, 0, 0x0A000001u, 0, 0, 0, 0x13881388u, 0x24u, 12, 0x00010000u,
      101, 0, 0, 0};

  test_name = "canonical";

  // Address decides ahead of port, both ways. The noise in the upper words
  // of the IPv4 source would make a the higher endpoint if it counted.
  check_direction(&a, &b, &a, &b, 0, 0, __LINE__);
  check_direction(&b, &a, &a, &b, 0, 1, __LINE__);

  // same address, port decides
  check_direction(&tls, &web, &web, &tls, 0, 1, __LINE__);
  check_direction(&web, &tls, &web, &tls, 0, 0, __LINE__);

  // IPv6 compares from the top word, and the version enters the hash
  check_direction(&v6_high, &v6_low, &v6_low, &v6_high, 1, 1, __LINE__);
  check_direction(&v6_low, &v6_high, &v6_low, &v6_high, 1, 0, __LINE__);
  CHECK(tag_of(&a, &b, 0) != tag_of(&a, &b, 1));

  // equal endpoints give direction 0, seen in a retransmission event
  check_direction(&a, &a, &a, &a, 0, 0, __LINE__);
  CHECK_EQ(send(&a, &a, PSH, 101, 0, 1, 11), 0);
  CHECK_EQ(send(&a, &a, PSH, 101, 0, 1, 12), 1);
  check_event(expected, __LINE__);
}

// -----------------------------------------------------------------------------
// Events
// -----------------------------------------------------------------------------
static void test_events(void)
{
  const uint64_t base = UINT64_C(0xABCD00000000);
  struct host client = host_v4(0x0A000001u, 40000);
  struct host server = host_v4(0x0A000002u, 80);
  struct host v6_client = {{0x00000001u, 0x00000002u, 0x00000003u, 0xFD000000u}, 0x1234};
  struct host v6_server = {{0x00000005u, 0x00000006u, 0x00000007u, 0xFD000000u}, 0x0050};
  const uint32_t synack[SRE_TCPM_MODEL_EVT_WORDS] = {
      0x0A000002u, 0, 0, 0, 0x0A000001u, 0, 0, 0, 0x9C400050u, 0x54u, 210, 0x0000ABCDu,
      0, 1001, 10, 0};
  const uint32_t both[SRE_TCPM_MODEL_EVT_WORDS] = {
      0x0A000001u, 0, 0, 0, 0x0A000002u, 0, 0, 0, 0x00509C40u, 0x64u, 250, 0x0064ABCDu,
      1001, 5011, 10, 0};
  const uint32_t retrans[SRE_TCPM_MODEL_EVT_WORDS] = {
      0x0A000001u, 0, 0, 0, 0x0A000002u, 0, 0, 0, 0x00509C40u, 0x24u, 260, 0x0064ABCDu,
      1001, 0, 0, 0};
  const uint32_t adjacent[SRE_TCPM_MODEL_EVT_WORDS] = {
      0x00000005u, 0x00000006u, 0x00000007u, 0xFD000000u,
      0x00000001u, 0x00000002u, 0x00000003u, 0xFD000000u,
      0x12340050u, 0x56u, 301, 0x0000ABCDu, 0, 0x77777778u, 1, 0};
  const uint32_t zero[SRE_TCPM_MODEL_EVT_WORDS] = {0};

  test_name = "events";
  sre_tcpm_model_init(4096, 4096);
  sre_tcpm_model_csr_write(REG_CTRL, 1, (long long)(base + 100));

  // handshake, with samples on both sides
  CHECK_EQ(send(&client, &server, SYN, 1000, 0, 0, base + 200), 0);
  check_event(zero, __LINE__);
  CHECK_EQ(send(&server, &client, SYN | ACK, 5000, 1001, 0, base + 210), 1);
  check_event(synack, __LINE__);
  CHECK_EQ(send(&client, &server, ACK, 1001, 5001, 0, base + 220), 1);
  CHECK_EQ(event[9], 0x44u);
  CHECK_EQ(event[14], 10);

  // data both ways, then a retransmission that carries a matching acknowledgment
  CHECK_EQ(send(&client, &server, PSH | ACK, 1001, 5001, 100, base + 230), 0);
  CHECK_EQ(send(&server, &client, PSH | ACK, 5001, 1101, 10, base + 240), 1);
  CHECK_EQ(event[13], 1101);
  CHECK_EQ(event[14], 10);
  CHECK_EQ(send(&client, &server, PSH | ACK, 1001, 5011, 100, base + 250), 1);
  check_event(both, __LINE__);
  CHECK_EQ(send(&client, &server, PSH, 1001, 0x55555555u, 100, base + 260), 1);
  check_event(retrans, __LINE__);

  // duplicate acknowledgments give no event
  CHECK_EQ(send(&server, &client, ACK, 5011, 1101, 0, base + 270), 0);
  CHECK_EQ(send(&server, &client, ACK, 5011, 1101, 0, base + 271), 0);

  // non-TCP records between them
  CHECK_EQ(send_full(4, 17, &client, &server, PSH, 1101, 0, 100, base + 272), 0);
  CHECK_EQ(send_full(5, 6, &client, &server, PSH, 1101, 0, 100, base + 273), 0);
  CHECK_EQ(send_full(0, 6, &client, &server, PSH, 1101, 0, 100, base + 274), 0);

  // IPv6, acknowledged one record later
  CHECK_EQ(send_v6(&v6_client, &v6_server, SYN, 0x77777777u, 0, 0, base + 300), 0);
  CHECK_EQ(send_v6(&v6_server, &v6_client, SYN | ACK, 0x10, 0x77777778u, 0, base + 301), 1);
  check_event(adjacent, __LINE__);

  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_RECORDS), 14);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_TCP), 11);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_HELD), 9);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 2);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_REPLACEMENTS), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_UNTRACKED), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_SAMPLES), 5);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_RETRANS), 2);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_DUP_ACKS), 2);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_COLLISIONS), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_DROPPED), 0);
  CHECK_EQ(sre_tcpm_model_errors(), 0);
}

// -----------------------------------------------------------------------------
// Registers, timeouts and enable
// -----------------------------------------------------------------------------
static void test_registers(void)
{
  struct sre_tcpm_model_registers regs;
  struct host client = host_v4(0xC0A80001u, 1234);
  struct host server = host_v4(0xC0A80002u, 80);

  test_name = "registers";
  sre_tcpm_model_init(4096, 4096);
  sre_tcpm_model_registers_get(&regs);
  CHECK_EQ(regs.enable, 0);
  CHECK_EQ(regs.idle_timeout, 0x00100000u);
  CHECK_EQ(regs.sample_timeout, 0x00010000u);

  // read-only, misaligned and unmapped writes change nothing
  sre_tcpm_model_csr_write(REG_ID, 1, 1);
  sre_tcpm_model_csr_write(REG_STATUS, 3, 2);
  sre_tcpm_model_csr_write(REG_CTRL + 1, 1, 3);
  sre_tcpm_model_csr_write(REG_IDLE_TIMEOUT + 2, 7, 4);
  sre_tcpm_model_csr_write(0x0FC, 1, 5);
  sre_tcpm_model_csr_write(REG_CNT_BASE, 0, 6);
  sre_tcpm_model_csr_write(REG_CTRL, 0xFFFFFFFEu, 7);
  sre_tcpm_model_registers_get(&regs);
  CHECK_EQ(regs.enable, 0);
  CHECK_EQ(regs.idle_timeout, 0x00100000u);
  CHECK_EQ(regs.sample_timeout, 0x00010000u);

  // a disabled block counts and changes nothing
  CHECK_EQ(send(&client, &server, SYN, 0, 0, 0, 8), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_TCP), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 0);

  // the enable time is latched only by a write that sets a clear enable
  sre_tcpm_model_csr_write(REG_CTRL, 3, 20);
  sre_tcpm_model_csr_write(REG_CTRL, 1, 30);
  sre_tcpm_model_registers_get(&regs);
  CHECK_EQ(regs.enable, 1);
  CHECK_EQ(regs.enable_time, 20);
  sre_tcpm_model_csr_write(REG_CTRL, 0, 40);
  sre_tcpm_model_csr_write(REG_CTRL, 1, 50);
  sre_tcpm_model_registers_get(&regs);
  CHECK_EQ(regs.enable_time, 50);

  // writes apply from their own time, and a record just before sees the old value
  CHECK_EQ(send(&client, &server, SYN, 0, 0, 0, 19), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 0);
  CHECK_EQ(send(&client, &server, SYN, 0, 0, 0, 20), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 1);
  CHECK_EQ(send(&client, &server, ACK, 1, 0, 0, 35), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_HELD), 1);
  CHECK_EQ(send(&client, &server, SYN, 0, 0, 0, 45), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_HELD), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_TCP), 5);

  // liveness bounds after an enable at 1000
  sre_tcpm_model_init(4096, 4096);
  sre_tcpm_model_csr_write(REG_IDLE_TIMEOUT, 1, 10);
  sre_tcpm_model_csr_write(REG_SAMPLE_TIMEOUT, 1, 11);
  sre_tcpm_model_csr_write(REG_CTRL, 1, 1000);
  CHECK_EQ(sre_tcpm_model_idle_bound(1000), 1);
  CHECK_EQ(sre_tcpm_model_idle_bound(1300), 301);
  CHECK_EQ(sre_tcpm_model_idle_bound(2000), 513);
  CHECK_EQ(sre_tcpm_model_sample_bound(1000), 1);
  CHECK_EQ(sre_tcpm_model_sample_bound(1300), 301);
  CHECK_EQ(sre_tcpm_model_sample_bound(2000), 512);
  sre_tcpm_model_csr_write(REG_IDLE_TIMEOUT, 0xFFFFFFFFu, 3000);
  sre_tcpm_model_csr_write(REG_SAMPLE_TIMEOUT, 0xFFFFFFFFu, 3000);
  CHECK_EQ(sre_tcpm_model_idle_bound(2999), 513);
  CHECK_EQ(sre_tcpm_model_idle_bound(3000), 2001);
  CHECK_EQ(sre_tcpm_model_sample_bound(3000), 2001);
  CHECK_EQ(sre_tcpm_model_idle_bound(1000 + TWO_41 - 600), TWO_41 - 599);
  CHECK_EQ(sre_tcpm_model_sample_bound(1000 + TWO_41 - 600), TWO_41 - 599);
  CHECK_EQ(sre_tcpm_model_idle_bound(1000 + TWO_41 + 20), TWO_41 - 511);
  CHECK_EQ(sre_tcpm_model_sample_bound(1000 + TWO_41 + 20), TWO_41 - 512);
  CHECK_EQ(sre_tcpm_model_errors(), 0);
}

static void test_liveness(void)
{
  struct host client = host_v4(0xC0A80001u, 1234);
  struct host server = host_v4(0xC0A80002u, 80);
  struct host other = host_v4(0xC0A80003u, 80);
  const uint64_t enable = 6000;
  uint32_t tag = tag_of(&client, &server, 0);
  struct sre_tcpm_model_entry entry;

  test_name = "liveness";
  sre_tcpm_model_init(4096, 4096);
  sre_tcpm_model_csr_write(REG_IDLE_TIMEOUT, 1, 10);
  sre_tcpm_model_csr_write(REG_SAMPLE_TIMEOUT, 1, 11);
  sre_tcpm_model_csr_write(REG_CTRL, 1, 1000);

  // idle timeout of 512 cycles, sample timeout of 512 cycles
  CHECK_EQ(send(&client, &server, SYN, 0, 0, 0, 2000), 0);
  CHECK_EQ(send(&server, &client, SYN | ACK, 0, 1, 0, 2511), 1);
  CHECK_EQ(event[14], 511);
  CHECK_EQ(send(&client, &server, ACK, 1, 1, 0, 3023), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_HELD), 2);
  CHECK_EQ(send(&client, &server, ACK, 1, 1, 0, 3536), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 2);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_REPLACEMENTS), 1);
  CHECK_EQ(send(&client, &server, PSH, 1, 0, 10, 4000), 0);
  CHECK_EQ(send(&server, &client, ACK, 1, 11, 0, 4512), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_HELD), 4);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_SAMPLES), 1);

  // disabled, then enabled again: the old entry and slot are not live
  sre_tcpm_model_csr_write(REG_CTRL, 0, 5000);
  CHECK_EQ(send(&client, &server, PSH, 11, 0, 10, 5005), 0);
  CHECK_EQ(entry_at(tag & 0xFFFu).last, 4512);
  sre_tcpm_model_csr_write(REG_IDLE_TIMEOUT, 0xFFFFFFFFu, 5500);
  sre_tcpm_model_csr_write(REG_SAMPLE_TIMEOUT, 0xFFFFFFFFu, 5500);
  sre_tcpm_model_csr_write(REG_CTRL, 1, (long long)enable);
  CHECK_EQ(send(&client, &server, PSH, 21, 0, 10, enable + 3), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 3);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_REPLACEMENTS), 2);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_RETRANS), 0);
  CHECK_EQ(send(&server, &client, ACK, 1, 31, 0, enable + 4), 1);
  CHECK_EQ(event[14], 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_COLLISIONS), 0);

  // the time since enable saturates, so an entry 120 cycles old stays live
  // even where that time modulo 2^41 would be 20
  CHECK_EQ(send(&client, &other, SYN, 0x1000, 0, 0, enable + TWO_41 - 100), 0);
  CHECK_EQ(send(&other, &client, SYN | ACK, 0x9000, 0x1001, 0, enable + TWO_41 + 20), 1);
  CHECK_EQ(event[14], 120);
  entry = entry_at(tag_of(&client, &other, 0) & 0xFFFu);
  CHECK_EQ(entry.dir[1].data_seen, 1);
  CHECK_EQ(entry.last, (enable + 20) & SRE_TCPM_MODEL_MASK41);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 4);
  CHECK_EQ(sre_tcpm_model_errors(), 0);
}

// -----------------------------------------------------------------------------
// Small tables: sharing an entry and a slot
// -----------------------------------------------------------------------------
static void test_small(void)
{
  struct host server = host_v4(0x0A0000FEu, 443);
  struct host first = host_v4(0x0A000001u, 1024);
  struct host second = host_v4(0x0A000001u, 1025);
  uint32_t first_tag = tag_of(&first, &server, 0);
  uint32_t second_tag = 0;
  unsigned payload = 2;
  unsigned port;
  int sent;

  test_name = "small";
  sre_tcpm_model_init(16, 16);

  // a second connection with the same index and another signature
  for (port = 1025; port < 65536; port++) {
    second.port = port;
    second_tag = tag_of(&second, &server, 0);
    if ((second_tag & 15) == (first_tag & 15) &&
        ((second_tag ^ first_tag) & 0x3FFF0000u) != 0) {
      break;
    }
  }
  CHECK(port < 65536);

  // a second segment end in the slot of the first
  while (payload < 1000 && (sre_tcpm_model_slot_hash(first_tag, 101 + payload) & 15) !=
                               (sre_tcpm_model_slot_hash(first_tag, 101) & 15)) {
    payload++;
  }
  CHECK(payload < 1000);

  sre_tcpm_model_csr_write(REG_CTRL, 1, 5);
  CHECK_EQ(send(&first, &server, SYN, 100, 0, 0, 10), 0);
  CHECK_EQ(send(&second, &server, SYN, 700, 0, 0, 11), 0);
  CHECK_EQ(send(&server, &second, RST | ACK, 0, 701, 0, 12), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_UNTRACKED), 2);
  CHECK_EQ(entry_at(first_tag & 15).signature, (first_tag >> 16) & 0x3FFFu);

  CHECK_EQ(send(&first, &server, PSH, 101, 0, payload, 20), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_COLLISIONS), 1);
  CHECK_EQ(send(&server, &first, ACK, 900, 101, 0, 30), 0);
  sent = send(&server, &first, ACK, 900, 101 + payload, 0, 31);
  CHECK_EQ(sent, 1);
  CHECK_EQ(event[14], 11);

  // every entry and slot of the size in use, and none beyond it
  {
    struct sre_tcpm_model_entry entry;
    struct sre_tcpm_model_slot slot;
    CHECK_EQ(sre_tcpm_model_entry_get(15, &entry), 0);
    CHECK_EQ(sre_tcpm_model_entry_get(16, &entry), -1);
    CHECK_EQ(sre_tcpm_model_slot_get(1, 15, &slot), 0);
    CHECK_EQ(sre_tcpm_model_slot_get(1, 16, &slot), -1);
    CHECK_EQ(sre_tcpm_model_slot_get(2, 0, &slot), -1);
  }
  CHECK_EQ(sre_tcpm_model_errors(), 0);
}

// -----------------------------------------------------------------------------
// Counters and misuse
// -----------------------------------------------------------------------------
static void test_counters(void)
{
  struct host client = host_v4(0x0A000001u, 40000);
  struct host server = host_v4(0x0A000002u, 80);
  long long rtt = 0;
  unsigned i;

  test_name = "counters";
  sre_tcpm_model_init(4096, 4096);
  for (i = 0; i < SRE_TCPM_MODEL_COUNTERS; i++) {
    CHECK_EQ(counter((int)i), 0);
  }

  // counts from one short run, each worked out by hand
  CHECK_EQ(send(&client, &server, SYN, 0, 0, 0, 1), 0);
  sre_tcpm_model_csr_write(REG_CTRL, 1, 2);
  CHECK_EQ(send_full(6, 17, &client, &server, 0, 0, 0, 0, 2), 0);
  CHECK_EQ(send(&client, &server, SYN, 0, 0, 0, 3), 0);
  CHECK_EQ(send(&client, &server, SYN, 0, 0, 0, 4), 1);
  CHECK_EQ(send(&server, &client, SYN | ACK, 0, 1, 0, 5), 0);
  CHECK_EQ(send(&client, &server, ACK, 1, 1, 0, 6), 1);
  CHECK_EQ(send(&client, &server, ACK, 1, 1, 0, 7), 0);
  CHECK_EQ(send(&client, &server, SYN, 1000, 0, 0, 8), 0);
  CHECK_EQ(send(&server, &client, RST, 1, 0, 0, 9), 0);
  sre_tcpm_model_event_dropped();
  sre_tcpm_model_event_dropped();

  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_RECORDS), 9);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_TCP), 8);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_HELD), 6);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_REPLACEMENTS), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_UNTRACKED), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_SAMPLES), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_RETRANS), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_DUP_ACKS), 1);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_COLLISIONS), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_DROPPED), 2);
  CHECK_EQ(sre_tcpm_model_errors(), 0);

  // misuse is counted and never passes for a result
  CHECK_EQ(sre_tcpm_model_counter(SRE_TCPM_MODEL_COUNTERS), -1);
  CHECK_EQ(sre_tcpm_model_counter(-1), -1);
  CHECK_EQ(sre_tcpm_model_errors(), 2);
  CHECK_EQ(sre_tcpm_model_core(4096, 0, 0, 0, 0, 0, SYN, 0, 0, 1, 1, 20, 10, 10, &rtt), 0);
  CHECK_EQ(sre_tcpm_model_core(0, 0, 0, 0, -1, 0, SYN, 0, 0, 1, 1, 20, 10, 10, &rtt), 0);
  CHECK_EQ(sre_tcpm_model_errors(), 4);
  CHECK_EQ(send(&client, &server, ACK, 1, 1, 0, 9), 0);
  CHECK_EQ(sre_tcpm_model_errors(), 5);
  sre_tcpm_model_csr_write(REG_CTRL, 0, 9);
  CHECK_EQ(sre_tcpm_model_errors(), 6);
  sre_tcpm_model_init(100, 16);
  CHECK_EQ(sre_tcpm_model_errors(), 7);
  {
    struct sre_tcpm_model_entry entry;
    CHECK_EQ(sre_tcpm_model_entry_get(4095, &entry), 0);
  }

  // reset clears the state and keeps the count of misuse
  sre_tcpm_model_reset();
  for (i = 0; i < SRE_TCPM_MODEL_COUNTERS; i++) {
    CHECK_EQ(counter((int)i), 0);
  }
  CHECK_EQ(sre_tcpm_model_errors(), 7);
  CHECK_EQ(entry_at(tag_of(&client, &server, 0) & 0xFFFu).valid, 0);
  CHECK_EQ(send(&client, &server, SYN, 0, 0, 0, 1), 0);
  CHECK_EQ(counter(SRE_TCPM_MODEL_CNT_INSTALLS), 0);
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(void)
{
  test_hash();
  test_outcomes();
  test_retransmission();
  test_karn();
  test_dup_acks();
  test_restart();
  test_tracker();
  test_canonical();
  test_events();
  test_registers();
  test_liveness();
  test_small();
  test_counters();

  printf("%u checks, %u failures\n", checks, failures);
  if (failures != 0 || checks == 0) {
    printf("FAIL\n");
    return 1;
  }
  printf("PASS\n");
  return 0;
}
