// =============================================================================
// test_model.c : directed and random self-test of the reference model
// =============================================================================
#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sre_model.h"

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

#define VOTE_MAX   ((UINT64_C(1) << 36) - 1)
#define SLOT_WORDS (SRE_MODEL_SLOT_BEATS * SRE_MODEL_BEAT_WORDS)

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
struct record {
  uint32_t word[SRE_MODEL_REC_WORDS];
};

// Reserved bits and the upper bits of IPv4 address fields carry noise,
// because the block must ignore them.
static struct record make_record(unsigned version, const uint32_t source[4],
                                 const uint32_t destination[4], unsigned sport, unsigned dport,
                                 unsigned proto, unsigned length)
{
  struct record rec;
  unsigned i;

  for (i = 0; i < 4; i++) {
    rec.word[i] = source[i];
    rec.word[4 + i] = destination[i];
  }
  rec.word[8] = (sport & 0xFFFFu) | (dport & 0xFFFFu) << 16;
  rec.word[9] = (proto & 0xFFu) | (length & 0xFFFFu) << 8 | (version & 0xFu) << 24 | 0xA0000000u;
  rec.word[10] = 0xDEADBEEFu;
  rec.word[11] = 0x12345678u;
  return rec;
}

static struct record make_v4(uint32_t source, uint32_t destination, unsigned length)
{
  uint32_t s[4] = {source, 0x11111111u, 0x22222222u, 0x33333333u};
  uint32_t d[4] = {destination, 0x44444444u, 0x55555555u, 0x66666666u};

  return make_record(4, s, d, 1000, 80, 6, length);
}

static void send_v4(uint32_t source, unsigned length)
{
  struct record rec = make_v4(source, 0x0A000001u, length);

  sre_model_record(rec.word);
}

static void send_v4_times(uint32_t source, unsigned length, unsigned times)
{
  struct record rec = make_v4(source, 0x0A000001u, length);
  unsigned i;

  for (i = 0; i < times; i++) {
    sre_model_record(rec.word);
  }
}

// key of an IPv4 address in source or destination mode
static void mapped_key(uint32_t address, uint32_t key[4])
{
  key[0] = address;
  key[1] = 0xFFFFu;
  key[2] = 0;
  key[3] = 0;
}

struct response {
  uint32_t word[SRE_MODEL_RSP_WORDS];
  uint64_t estimate;
  unsigned tag;
  unsigned found;
  unsigned flag;
  unsigned count_mode;
  uint32_t epoch;
  unsigned generation;
  unsigned reserved;
};

static struct response query_key(const uint32_t key[4], unsigned tag)
{
  uint32_t qry[SRE_MODEL_QRY_WORDS] = {key[0], key[1], key[2], key[3], tag | 0xFFFF0000u};
  struct response rsp;

  memset(rsp.word, 0xA5, sizeof(rsp.word));
  sre_model_query(qry, rsp.word);
  rsp.tag = rsp.word[0] & 0xFFFFu;
  rsp.estimate = (rsp.word[0] >> 16) | (uint64_t)(rsp.word[1] & 0xFFFFFFu) << 16;
  rsp.found = (rsp.word[1] >> 24) & 1u;
  rsp.flag = (rsp.word[1] >> 25) & 1u;
  rsp.count_mode = (rsp.word[1] >> 26) & 1u;
  rsp.epoch = rsp.word[2];
  rsp.generation = rsp.word[3] & 0xFFFFu;
  rsp.reserved = (rsp.word[1] >> 27) | (rsp.word[3] >> 16);
  return rsp;
}

static struct response query_v4(uint32_t address, unsigned tag)
{
  uint32_t key[4];

  mapped_key(address, key);
  return query_key(key, tag);
}

// -----------------------------------------------------------------------------
// Configuration
// -----------------------------------------------------------------------------
static void csr(unsigned addr, unsigned data)
{
  sre_model_csr_write(addr, data);
}

static void set_column(unsigned column, uint32_t w0, uint32_t w1, uint32_t w2, uint32_t w3)
{
  csr(0x400 + 16 * column + 0, w0);
  csr(0x400 + 16 * column + 4, w1);
  csr(0x400 + 16 * column + 8, w2);
  csr(0x400 + 16 * column + 12, w3);
}

// light index r takes the address bits 16 r + 15 to 16 r, heavy indices stay zero
static void set_light_columns_by_address(void)
{
  unsigned j;

  for (j = 0; j < 16; j++) {
    set_column(44 + j, 1u << j, 0, 0, 0);
    set_column(60 + j, 1u << (16 + j), 0, 0, 0);
  }
}

// arms the shadow mode and commits it with a swap
static void start_epoch(unsigned key_mode, unsigned count_mode, unsigned lambda_log2)
{
  csr(0x020, key_mode | count_mode << 2 | lambda_log2 << 4);
  csr(0x008, 0x2);
  sre_model_swap();
}

static uint64_t counter(int n)
{
  return sre_model_counter(n);
}

static struct sre_model_bucket bucket_of(unsigned table, unsigned index)
{
  struct sre_model_bucket bucket;

  memset(&bucket, 0x5A, sizeof(bucket));
  CHECK_EQ(sre_model_bucket_get(sre_model_epoch(), table, index, &bucket), 0);
  return bucket;
}

static unsigned light_counter(unsigned row, unsigned index)
{
  unsigned value = 0xDEAD;

  CHECK_EQ(sre_model_light_counter(sre_model_epoch(), row, index, &value), 0);
  return value;
}

static void preload(unsigned table, unsigned index, uint32_t address, uint64_t vote_plus,
                    uint64_t vote_minus, int flag)
{
  struct sre_model_bucket bucket;

  memset(&bucket, 0, sizeof(bucket));
  mapped_key(address, bucket.key);
  bucket.vote_plus = vote_plus;
  bucket.vote_minus = vote_minus;
  bucket.flag = flag;
  bucket.valid = 1;
  sre_model_debug_set_bucket(table, index, &bucket);
}

static void comp_of(unsigned epoch, int light, uint32_t comp[SRE_MODEL_BEAT_WORDS])
{
  sre_model_epoch_completion(epoch, light, comp);
}

static uint64_t comp_field48(const uint32_t *comp, unsigned word)
{
  return comp[word] | (uint64_t)(comp[word + 1] & 0xFFFFu) << 32;
}

static void slot_of(unsigned epoch, uint32_t *slot)
{
  struct sre_model_geometry size;
  unsigned beat;

  sre_model_geometry(&size);
  for (beat = 0; beat < size.slot_beats; beat++) {
    sre_model_epoch_beat(epoch, beat, &slot[SRE_MODEL_BEAT_WORDS * beat]);
  }
}

// -----------------------------------------------------------------------------
// Keys and filter
// -----------------------------------------------------------------------------
static void test_keys(void)
{
  uint32_t v4_src[4] = {0xC0A80001u, 0x11111111u, 0x22222222u, 0x33333333u};
  uint32_t v4_dst[4] = {0x0A000002u, 0x44444444u, 0x55555555u, 0x66666666u};
  uint32_t v6_src[4] = {0x00000001u, 0x00000000u, 0x00010002u, 0x20010DB8u};
  uint32_t v6_dst[4] = {0x00000002u, 0x00000000u, 0x000000FFu, 0xFD000000u};
  struct record v4 = make_record(4, v4_src, v4_dst, 0x1234, 0x0050, 6, 1500);
  struct record v6 = make_record(6, v6_src, v6_dst, 0x1111, 0x2222, 17, 200);
  struct record v5 = make_record(5, v4_src, v4_dst, 1, 2, 3, 100);
  struct record v0 = make_record(0, v6_src, v6_dst, 1, 2, 3, 100);
  const uint32_t key_v4_tuple[4] = {0xC0A80001u, 0x0A000002u, 0x00501234u, 0x00000006u};
  const uint32_t key_v4_src[4] = {0xC0A80001u, 0x0000FFFFu, 0, 0};
  const uint32_t key_v4_dst[4] = {0x0A000002u, 0x0000FFFFu, 0, 0};
  const uint32_t key_v6_pair[4] = {0x00010002u, 0x20010DB8u, 0x000000FFu, 0xFD000000u};
  uint32_t key[4];
  int mode;

  test_name = "keys";
  sre_model_reset();

  CHECK_EQ(sre_model_form_key(v4.word, 0, key), 1);
  CHECK(memcmp(key, key_v4_tuple, sizeof(key)) == 0);
  CHECK_EQ(sre_model_form_key(v4.word, 1, key), 0);
  CHECK_EQ(sre_model_form_key(v4.word, 2, key), 1);
  CHECK(memcmp(key, key_v4_src, sizeof(key)) == 0);
  CHECK_EQ(sre_model_form_key(v4.word, 3, key), 1);
  CHECK(memcmp(key, key_v4_dst, sizeof(key)) == 0);

  CHECK_EQ(sre_model_form_key(v6.word, 0, key), 0);
  CHECK_EQ(sre_model_form_key(v6.word, 1, key), 1);
  CHECK(memcmp(key, key_v6_pair, sizeof(key)) == 0);
  CHECK_EQ(sre_model_form_key(v6.word, 2, key), 1);
  CHECK(memcmp(key, v6_src, sizeof(key)) == 0);
  CHECK_EQ(sre_model_form_key(v6.word, 3, key), 1);
  CHECK(memcmp(key, v6_dst, sizeof(key)) == 0);

  for (mode = 0; mode < 4; mode++) {
    CHECK_EQ(sre_model_form_key(v5.word, mode, key), 0);
    CHECK_EQ(sre_model_form_key(v0.word, mode, key), 0);
  }

  // ground truth, one record per mode
  for (mode = 0; mode < 4; mode++) {
    sre_truth_reset();
    sre_truth_record(v4.word, mode, 1);
    sre_truth_record(v6.word, mode, 1);
    sre_truth_record(v5.word, mode, 1);
    sre_truth_record(v0.word, mode, 0);
    switch (mode) {
      case 0:
        CHECK_EQ(sre_truth_flows(), 1);
        CHECK_EQ(sre_truth_count(key_v4_tuple), 1500);
        CHECK_EQ(sre_truth_total(), 1500);
        break;
      case 1:
        CHECK_EQ(sre_truth_flows(), 1);
        CHECK_EQ(sre_truth_count(key_v6_pair), 200);
        CHECK_EQ(sre_truth_total(), 200);
        break;
      case 2:
        CHECK_EQ(sre_truth_flows(), 2);
        CHECK_EQ(sre_truth_count(key_v4_src), 1500);
        CHECK_EQ(sre_truth_count(v6_src), 200);
        CHECK_EQ(sre_truth_total(), 1700);
        break;
      default:
        CHECK_EQ(sre_truth_flows(), 2);
        CHECK_EQ(sre_truth_count(key_v4_dst), 1500);
        CHECK_EQ(sre_truth_count(v6_dst), 200);
        CHECK_EQ(sre_truth_count(key_v4_src), 0);
        break;
    }
  }

  // model path in the reset mode: IPv4 5-tuple, packets, zero matrices
  sre_model_record(v4.word);
  sre_model_record(v6.word);
  sre_model_record(v5.word);
  sre_model_record(v4.word);
  {
    struct sre_model_bucket bucket = bucket_of(0, 0);
    uint32_t comp[SRE_MODEL_BEAT_WORDS];

    CHECK(memcmp(bucket.key, key_v4_tuple, sizeof(key)) == 0);
    CHECK_EQ(bucket.vote_plus, 2);
    CHECK_EQ(bucket.valid, 1);
    CHECK_EQ(bucket_of(1, 0).valid, 0);
    CHECK_EQ(counter(0), 4);
    CHECK_EQ(counter(1), 2);
    comp_of(0, 0, comp);
    CHECK_EQ(comp[4], 4);
    CHECK_EQ(comp[5], 2);
    CHECK_EQ(comp_field48(comp, 8), 3000);
  }
}

// -----------------------------------------------------------------------------
// Hashing and matrix registers
// -----------------------------------------------------------------------------
static void test_hash(void)
{
  const uint32_t key[4] = {0x00000021u, 0x00000002u, 0x00000001u, 0x80000001u};
  const uint32_t key_bit1[4] = {0x2u, 0, 0, 0};
  const uint32_t key_bits01[4] = {0x3u, 0, 0, 0};
  unsigned heavy[4];
  unsigned light[2];
  struct sre_model_config config;
  struct sre_model_bucket bucket;
  struct record rec;
  uint32_t none[4] = {0, 0, 0, 0};

  test_name = "hash";
  sre_model_reset();
  set_column(0, 0x20u, 0, 0, 0);
  set_column(1, 0, 0, 0, 0x80000000u);
  set_column(11, 0x3u, 0, 0, 0);
  set_column(43, 0, 0x2u, 0, 0);
  set_column(44, 0, 0, 0x1u, 0);
  set_column(59, 0x20u, 0, 0, 0x80000000u);
  set_column(60, 0, 0x4u, 0, 0);
  set_column(75, 0, 0, 0, 0x1u);

  sre_model_shadow_config(&config);
  CHECK_EQ(config.matrix[75][3], 1);
  CHECK_EQ(config.matrix[43][1], 2);

  // shadow matrices stay inactive until an armed commit
  sre_model_hash(key, heavy, light);
  CHECK_EQ(heavy[0] | heavy[1] | heavy[2] | heavy[3] | light[0] | light[1], 0);
  start_epoch(2, 0, 1);
  CHECK_EQ(sre_model_generation(), 1);

  sre_model_hash(key, heavy, light);
  CHECK_EQ(heavy[0], 3);
  CHECK_EQ(heavy[1], 1);
  CHECK_EQ(heavy[2], 0);
  CHECK_EQ(heavy[3], 1024);
  CHECK_EQ(light[0], 1);
  CHECK_EQ(light[1], 0x8000);
  sre_model_hash(key_bit1, heavy, light);
  CHECK_EQ(heavy[0], 0);
  CHECK_EQ(heavy[1], 1);
  CHECK_EQ(light[0] | light[1] | heavy[3], 0);
  sre_model_hash(key_bits01, heavy, light);
  CHECK_EQ(heavy[1], 0);

  // an IPv6 source key installs at its hashed bucket with its light indices
  rec = make_record(6, key, none, 0, 0, 0, 64);
  sre_model_record(rec.word);
  bucket = bucket_of(0, 3);
  CHECK_EQ(bucket.valid, 1);
  CHECK(memcmp(bucket.key, key, sizeof(bucket.key)) == 0);
  CHECK_EQ(bucket.light_index[0], 1);
  CHECK_EQ(bucket.light_index[1], 0x8000);
  CHECK_EQ(bucket_of(0, 0).valid, 0);
}

// -----------------------------------------------------------------------------
// Heavy rules in packet mode
// -----------------------------------------------------------------------------
static void test_heavy_packets(void)
{
  struct response rsp;
  struct sre_model_bucket bucket;
  uint64_t difference[2];

  test_name = "heavy packets";
  sre_model_reset();
  start_epoch(2, 0, 1);

  // install A to D into sub-tables 0 to 3, then match A
  send_v4(1, 60);
  send_v4(2, 60);
  send_v4(3, 60);
  send_v4(4, 60);
  send_v4(1, 60);
  CHECK_EQ(bucket_of(0, 0).vote_plus, 2);
  CHECK_EQ(bucket_of(1, 0).key[0], 2);
  CHECK_EQ(bucket_of(2, 0).key[0], 3);
  CHECK_EQ(bucket_of(3, 0).key[0], 4);

  // E charges the smallest vote+, tied over 1 to 3, so sub-table 1
  send_v4(5, 60);
  bucket = bucket_of(1, 0);
  CHECK_EQ(bucket.key[0], 2);
  CHECK_EQ(bucket.vote_minus, 1);
  CHECK_EQ(bucket_of(2, 0).vote_minus, 0);
  CHECK_EQ(light_counter(0, 0), 1);
  CHECK_EQ(light_counter(1, 0), 1);

  // 1 + 1 >= 2 * 1 evicts B and installs E with the flag set
  send_v4(5, 60);
  bucket = bucket_of(1, 0);
  CHECK_EQ(bucket.key[0], 5);
  CHECK_EQ(bucket.vote_plus, 1);
  CHECK_EQ(bucket.vote_minus, 0);
  CHECK_EQ(bucket.flag, 1);
  CHECK_EQ(light_counter(0, 0), 2);
  CHECK_EQ(light_counter(1, 0), 2);
  CHECK_EQ(counter(3), 1);

  // found with flag, absent, found without flag
  rsp = query_v4(5, 0x1234);
  CHECK_EQ(rsp.estimate, 3);
  CHECK_EQ(rsp.found, 1);
  CHECK_EQ(rsp.flag, 1);
  CHECK_EQ(rsp.tag, 0x1234);
  CHECK_EQ(rsp.epoch, 1);
  CHECK_EQ(rsp.generation, 1);
  CHECK_EQ(rsp.count_mode, 0);
  CHECK_EQ(rsp.reserved, 0);
  rsp = query_v4(2, 7);
  CHECK_EQ(rsp.estimate, 2);
  CHECK_EQ(rsp.found, 0);
  CHECK_EQ(rsp.flag, 0);
  rsp = query_v4(1, 8);
  CHECK_EQ(rsp.estimate, 2);
  CHECK_EQ(rsp.found, 1);
  CHECK_EQ(rsp.flag, 0);
  CHECK_EQ(counter(2), 3);

  // F: E, C and D tie at 1, so sub-table 1 is charged again
  send_v4(6, 60);
  CHECK_EQ(bucket_of(1, 0).vote_minus, 1);
  CHECK_EQ(bucket_of(2, 0).vote_minus, 0);
  CHECK_EQ(light_counter(0, 0), 3);
  CHECK_EQ(sre_model_sum_check(1, difference), 0);
  CHECK_EQ(difference[0], 0);
  CHECK_EQ(counter(0), 8);
}

// -----------------------------------------------------------------------------
// Eviction to the stored light indices
// -----------------------------------------------------------------------------
static void test_eviction_indices(void)
{
  struct response rsp;

  test_name = "eviction indices";
  sre_model_reset();
  set_column(44, 0x1u, 0, 0, 0);
  set_column(45, 0x2u, 0, 0, 0);
  set_column(60, 0x4u, 0, 0, 0);
  start_epoch(2, 0, 1);

  // A = 1 (0, 1 in rows 0, 1 as 1, 0), E = 5 (1, 1)
  send_v4(1, 60);
  send_v4(2, 60);
  send_v4(3, 60);
  send_v4(4, 60);
  send_v4(5, 60);
  CHECK_EQ(light_counter(0, 1), 1);
  CHECK_EQ(light_counter(1, 1), 1);
  send_v4(5, 60);
  CHECK_EQ(bucket_of(0, 0).key[0], 5);
  CHECK_EQ(bucket_of(0, 0).light_index[0], 1);
  CHECK_EQ(bucket_of(0, 0).light_index[1], 1);
  CHECK_EQ(light_counter(0, 1), 2);
  CHECK_EQ(light_counter(1, 1), 1);
  CHECK_EQ(light_counter(1, 0), 1);

  rsp = query_v4(1, 1);
  CHECK_EQ(rsp.found, 0);
  CHECK_EQ(rsp.estimate, 1);
  rsp = query_v4(5, 2);
  CHECK_EQ(rsp.estimate, 2);
  rsp = query_v4(2, 3);
  CHECK_EQ(rsp.found, 1);
  CHECK_EQ(rsp.estimate, 1);
  rsp = query_v4(6, 4);
  CHECK_EQ(rsp.found, 0);
  CHECK_EQ(rsp.estimate, 0);
  CHECK_EQ(sre_model_sum_check(1, NULL), 0);
}

// -----------------------------------------------------------------------------
// Install after eviction into an empty higher sub-table
// -----------------------------------------------------------------------------
// The evicted key returns into an empty higher sub-table. Its lower bucket now
// holds the flagged evictor, so the install is flagged and the estimate keeps
// the light share.
static void test_reinstall(void)
{
  struct response rsp;
  struct sre_model_bucket bucket;

  test_name = "reinstall";
  sre_model_reset();
  set_column(0, 0x1u, 0, 0, 0);
  set_column(11, 0x2u, 0, 0, 0);
  set_column(22, 0x4u, 0, 0, 0);
  set_column(33, 0x8u, 0, 0, 0);
  start_epoch(2, 0, 1);

  // F at 0[0], A at 1[1], B at 2[1], D at 3[1]
  send_v4(0x00, 60);
  send_v4(0x02, 60);
  send_v4(0x06, 60);
  send_v4(0x1E, 60);
  CHECK_EQ(bucket_of(1, 1).key[0], 0x02);
  CHECK_EQ(bucket_of(2, 1).key[0], 0x06);
  CHECK_EQ(bucket_of(3, 1).key[0], 0x1E);

  // G shares only 0[0] with F and evicts it on its second record
  send_v4(0x0E, 60);
  send_v4(0x0E, 60);
  CHECK_EQ(bucket_of(0, 0).key[0], 0x0E);
  CHECK_EQ(counter(3), 1);
  CHECK_EQ(bucket_of(1, 0).valid, 0);

  // F returns into the empty 1[0] flagged, estimate 1 + 2 for 2 records
  send_v4(0x00, 60);
  bucket = bucket_of(1, 0);
  CHECK_EQ(bucket.key[0], 0x00);
  CHECK_EQ(bucket.flag, 1);
  rsp = query_v4(0x00, 9);
  CHECK_EQ(rsp.found, 1);
  CHECK_EQ(rsp.flag, 1);
  CHECK_EQ(rsp.estimate, 3);
  CHECK_EQ(light_counter(0, 0), 2);

  // a new key behind the flagged lower buckets is flagged as well
  send_v4(0x08, 60);
  bucket = bucket_of(2, 0);
  CHECK_EQ(bucket.key[0], 0x08);
  CHECK_EQ(bucket.flag, 1);
  CHECK_EQ(counter(5), 0);
  CHECK_EQ(sre_model_sum_check(1, NULL), 0);
}

// -----------------------------------------------------------------------------
// Byte mode, rounding tally, completion record
// -----------------------------------------------------------------------------
static void test_bytes(void)
{
  struct response rsp;
  uint32_t comp[SRE_MODEL_BEAT_WORDS];
  uint64_t lost_rounding;

  test_name = "bytes";
  sre_model_reset();
  start_epoch(2, 1, 1);

  send_v4(1, 100);
  send_v4(2, 64);
  send_v4(3, 1);
  send_v4(4, 0);
  CHECK_EQ(bucket_of(3, 0).valid, 1);
  CHECK_EQ(bucket_of(3, 0).vote_plus, 0);

  // 0 >= 2 * 0 evicts D, whose zero units change nothing
  send_v4(5, 130);
  CHECK_EQ(bucket_of(3, 0).key[0], 5);
  CHECK_EQ(bucket_of(3, 0).flag, 1);
  CHECK_EQ(light_counter(0, 0), 0);

  // C (vote+ 1) evicted as one unit with 63 of rounding
  send_v4(6, 65);
  CHECK_EQ(bucket_of(2, 0).key[0], 6);
  CHECK_EQ(light_counter(0, 0), 1);

  // G charges B: 100 < 128, two units and 28 of rounding
  send_v4(7, 100);
  CHECK_EQ(bucket_of(1, 0).vote_minus, 100);
  CHECK_EQ(light_counter(0, 0), 3);
  CHECK_EQ(light_counter(1, 1), 3);

  // 100 + 28 >= 128 evicts B (64 bytes, one unit)
  send_v4(7, 28);
  CHECK_EQ(bucket_of(1, 0).key[0], 7);
  CHECK_EQ(bucket_of(1, 0).vote_plus, 28);
  CHECK_EQ(light_counter(0, 0), 4);

  rsp = query_v4(7, 0xBEEF);
  CHECK_EQ(rsp.estimate, 28 + 4 * 64);
  CHECK_EQ(rsp.count_mode, 1);
  CHECK_EQ(rsp.flag, 1);
  rsp = query_v4(2, 0);
  CHECK_EQ(rsp.estimate, 256);
  CHECK_EQ(rsp.found, 0);
  rsp = query_v4(1, 0);
  CHECK_EQ(rsp.estimate, 100);
  CHECK_EQ(rsp.flag, 0);

  CHECK_EQ(sre_model_sum_check(1, NULL), 0);
  CHECK_EQ(counter(3), 3);

  // completion record, word by word
  comp_of(1, 1, comp);
  CHECK_EQ(comp[0], 1);
  CHECK_EQ(comp[1], 0x010E0001u);
  CHECK_EQ(comp[2], 0x7FFF);
  CHECK_EQ(comp[3], 0x7FFF);
  CHECK_EQ(comp[4], 8);
  CHECK_EQ(comp[5], 0);
  CHECK_EQ(comp[6], 3);
  CHECK_EQ(comp[7], 0);
  CHECK_EQ(comp[8], 488);
  CHECK_EQ(comp[9], 0);
  CHECK_EQ(comp[10] | comp[11] | comp[12] | comp[13], 0);
  CHECK_EQ(comp[14], 91);
  CHECK_EQ(comp[15], 0);
  comp_of(1, 0, comp);
  CHECK_EQ(comp[1], 0x000E0001u);
  lost_rounding = comp_field48(comp, 14);
  CHECK_EQ(lost_rounding, 91);
}

// -----------------------------------------------------------------------------
// DR-6: 41-bit eviction compare at lambda 32
// -----------------------------------------------------------------------------
static void test_wide_compare(void)
{
  const uint64_t big = (UINT64_C(1) << 31) + 100;
  uint64_t vote_minus;
  uint64_t units;
  uint64_t rounding;
  uint64_t bytes;
  uint64_t lost_updates;
  uint64_t saturations;
  uint64_t lost[2];
  struct sre_model_epoch_info info;
  uint32_t address;
  unsigned i;

  test_name = "wide compare";
  sre_model_reset();
  start_epoch(2, 1, 5);

  // four flows past 2^31 bytes with maximum-length records
  for (address = 1; address <= 4; address++) {
    send_v4_times(address, 65535, 32768);
    send_v4(address, 32868);
  }
  for (i = 0; i < 4; i++) {
    CHECK_EQ(bucket_of(i, 0).vote_plus, big);
  }

  // 32 * vote+ truncated to 36 bits would be 3,200, so three records would evict
  send_v4_times(5, 1500, 3);
  vote_minus = 4500;
  CHECK_EQ(bucket_of(0, 0).vote_minus, vote_minus);
  CHECK_EQ(bucket_of(0, 0).key[0], 1);
  CHECK_EQ(counter(3), 0);
  units = 3 * 24;
  rounding = 3 * 36;

  // charge up to 2^36 - 1 without saturating
  send_v4_times(5, 65535, 1048591);
  vote_minus += UINT64_C(65535) * 1048591;
  CHECK_EQ(vote_minus, VOTE_MAX - 61050);
  CHECK_EQ(bucket_of(0, 0).vote_minus, vote_minus);
  units += UINT64_C(1024) * 1048591;
  rounding += 1048591;
  send_v4(5, 61050);
  CHECK_EQ(bucket_of(0, 0).vote_minus, VOTE_MAX);
  units += 954;
  rounding += 6;

  // 2^36 - 1 + 3200 is one short of 2^36 + 3200, vote- saturates
  send_v4(5, 3200);
  CHECK_EQ(bucket_of(0, 0).vote_minus, VOTE_MAX);
  CHECK_EQ(bucket_of(0, 0).key[0], 1);
  CHECK_EQ(counter(3), 0);
  units += 50;

  // 2^36 - 1 + 3201 reaches the threshold
  send_v4(5, 3201);
  CHECK_EQ(bucket_of(0, 0).key[0], 5);
  CHECK_EQ(bucket_of(0, 0).vote_plus, 3201);
  CHECK_EQ(bucket_of(0, 0).vote_minus, 0);
  CHECK_EQ(bucket_of(0, 0).flag, 1);
  CHECK_EQ(counter(3), 1);
  units += (big + 63) / 64;
  rounding += 64 * ((big + 63) / 64) - big;

  // light counter 0 saturated from the 64th 65535-byte record on
  lost_updates = (1048591 - 63) + 3;
  CHECK_EQ(light_counter(0, 0), 65535);
  CHECK_EQ(sre_model_epoch_info(1, &info), 0);
  lost[0] = info.lost[0];
  lost[1] = info.lost[1];
  CHECK_EQ(lost[0], units - 65535);
  CHECK_EQ(lost[1], units - 65535);
  CHECK_EQ(info.rounding, rounding);
  saturations = counter(5);
  CHECK_EQ(saturations, lost_updates);

  bytes = 4 * big + 4500 + UINT64_C(65535) * 1048591 + 61050 + 3200 + 3201;
  CHECK_EQ(info.bytes, bytes);
  CHECK_EQ(sre_model_sum_check(1, NULL), 0);
}

// -----------------------------------------------------------------------------
// Vote+ overflow and vote- saturation
// -----------------------------------------------------------------------------
static void test_vote_limits(void)
{
  struct response rsp;
  struct sre_model_epoch_info info;
  uint64_t before;

  test_name = "vote limits";

  // packet mode overflow
  sre_model_reset();
  start_epoch(2, 0, 3);
  preload(0, 0, 1, VOTE_MAX - 1, 0, 0);
  send_v4(1, 60);
  CHECK_EQ(bucket_of(0, 0).vote_plus, VOTE_MAX);
  CHECK_EQ(bucket_of(0, 0).flag, 0);
  CHECK_EQ(counter(4), 0);
  send_v4(1, 60);
  CHECK_EQ(bucket_of(0, 0).vote_plus, VOTE_MAX);
  CHECK_EQ(bucket_of(0, 0).flag, 1);
  CHECK_EQ(light_counter(0, 0), 1);
  CHECK_EQ(light_counter(1, 0), 1);
  CHECK_EQ(counter(4), 1);
  rsp = query_v4(1, 0);
  CHECK_EQ(rsp.estimate, VOTE_MAX + 1);
  CHECK_EQ(rsp.flag, 1);

  // byte mode overflow carries its bytes as rounded units
  sre_model_reset();
  start_epoch(2, 1, 3);
  preload(0, 0, 1, VOTE_MAX - 100, 0, 0);
  send_v4(1, 100);
  CHECK_EQ(bucket_of(0, 0).vote_plus, VOTE_MAX);
  send_v4(1, 0);
  CHECK_EQ(bucket_of(0, 0).flag, 0);
  CHECK_EQ(counter(4), 0);
  send_v4(1, 1);
  CHECK_EQ(bucket_of(0, 0).vote_plus, VOTE_MAX);
  CHECK_EQ(bucket_of(0, 0).flag, 1);
  CHECK_EQ(light_counter(0, 0), 1);
  CHECK_EQ(counter(4), 1);
  CHECK_EQ(sre_model_epoch_info(1, &info), 0);
  CHECK_EQ(info.rounding, 63);
  rsp = query_v4(1, 0);
  CHECK_EQ(rsp.estimate, VOTE_MAX + 64);

  // packet mode vote- saturation: threshold 2^36 + 2 is never reached
  sre_model_reset();
  start_epoch(2, 0, 1);
  preload(0, 0, 1, (UINT64_C(1) << 35) + 1, VOTE_MAX - 1, 0);
  preload(1, 0, 2, (UINT64_C(1) << 35) + 1, 0, 0);
  preload(2, 0, 3, (UINT64_C(1) << 35) + 1, 0, 0);
  preload(3, 0, 4, (UINT64_C(1) << 35) + 1, 0, 0);
  send_v4(5, 60);
  CHECK_EQ(bucket_of(0, 0).vote_minus, VOTE_MAX);
  send_v4_times(5, 60, 2);
  CHECK_EQ(bucket_of(0, 0).vote_minus, VOTE_MAX);
  CHECK_EQ(bucket_of(0, 0).key[0], 1);
  CHECK_EQ(light_counter(0, 0), 3);
  CHECK_EQ(counter(3), 0);

  // threshold exactly 2^36: evicts, and 2^35 units saturate the light counter
  preload(0, 0, 1, UINT64_C(1) << 35, VOTE_MAX, 0);
  before = counter(5);
  send_v4(5, 60);
  CHECK_EQ(bucket_of(0, 0).key[0], 5);
  CHECK_EQ(counter(3), 1);
  CHECK_EQ(light_counter(0, 0), 255);
  CHECK_EQ(sre_model_epoch_info(1, &info), 0);
  CHECK_EQ(info.lost[0], 3 + (UINT64_C(1) << 35) - 255);
  CHECK_EQ(info.lost[1], 3 + (UINT64_C(1) << 35) - 255);
  CHECK_EQ(info.rounding, 0);
  CHECK_EQ(counter(5) - before, 1);
}

// -----------------------------------------------------------------------------
// Light saturation in both modes
// -----------------------------------------------------------------------------
static void test_light_saturation(void)
{
  uint32_t comp[SRE_MODEL_BEAT_WORDS];
  uint32_t address;

  test_name = "light saturation";
  sre_model_reset();
  start_epoch(2, 0, 1);
  for (address = 1; address <= 4; address++) {
    send_v4_times(address, 60, 200);
  }
  send_v4_times(5, 60, 300);
  CHECK_EQ(bucket_of(0, 0).vote_minus, 300);
  CHECK_EQ(light_counter(0, 0), 255);
  CHECK_EQ(light_counter(1, 0), 255);
  CHECK_EQ(counter(5), 45);
  comp_of(1, 0, comp);
  CHECK_EQ(comp[2], 65535);
  CHECK_EQ(comp[3], 65535);
  CHECK_EQ(comp_field48(comp, 10), 45);
  CHECK_EQ(comp_field48(comp, 12), 45);
  CHECK_EQ(comp_field48(comp, 14), 0);
  CHECK_EQ(sre_model_sum_check(1, NULL), 0);

  sre_model_reset();
  start_epoch(2, 1, 1);
  for (address = 1; address <= 4; address++) {
    send_v4_times(address, 65535, 40);
  }
  send_v4_times(5, 65535, 63);
  CHECK_EQ(light_counter(0, 0), 63 * 1024);
  CHECK_EQ(counter(5), 0);
  send_v4(5, 65535);
  CHECK_EQ(light_counter(0, 0), 65535);
  CHECK_EQ(counter(5), 1);
  send_v4(5, 65535);
  CHECK_EQ(counter(5), 2);
  CHECK_EQ(light_counter(1, 1), 65535);
  comp_of(1, 0, comp);
  CHECK_EQ(comp[2], 32767);
  CHECK_EQ(comp_field48(comp, 10), 1025);
  CHECK_EQ(comp_field48(comp, 12), 1025);
  CHECK_EQ(comp_field48(comp, 14), 65);
  CHECK_EQ(sre_model_sum_check(1, NULL), 0);
}

// -----------------------------------------------------------------------------
// Counter layout and light beats
// -----------------------------------------------------------------------------
static void test_light_layout(void)
{
  uint32_t beat[SRE_MODEL_BEAT_WORDS];
  uint32_t comp[SRE_MODEL_BEAT_WORDS];
  uint64_t word;
  uint32_t address;
  unsigned i;

  test_name = "light layout";
  sre_model_reset();
  set_light_columns_by_address();
  start_epoch(2, 0, 5);
  for (address = 0x100; address < 0x104; address++) {
    send_v4_times(address, 60, 100);
  }
  send_v4(0x00020005u, 60);
  send_v4(0x00090005u, 60);
  send_v4(0xFFFFFFF8u, 60);

  CHECK_EQ(sre_model_light_word(1, 0, 0, &word), 0);
  CHECK_EQ(word, UINT64_C(0x0000020000000000));
  CHECK_EQ(sre_model_light_word(1, 1, 0, &word), 0);
  CHECK_EQ(word, UINT64_C(0x0000000000010000));
  CHECK_EQ(sre_model_light_word(1, 1, 1, &word), 0);
  CHECK_EQ(word, UINT64_C(0x0000000000000100));

  sre_model_epoch_beat(1, 4096, beat);
  CHECK_EQ(beat[0], 0);
  CHECK_EQ(beat[1], 0x00000200u);
  for (i = 2; i < 16; i++) {
    CHECK_EQ(beat[i], 0);
  }
  sre_model_epoch_beat(1, 4097, beat);
  CHECK_EQ(beat[0], 0x00010000u);
  CHECK_EQ(beat[2], 0x00000100u);
  sre_model_epoch_beat(1, 6142, beat);
  CHECK_EQ(beat[14], 0x1u);
  CHECK_EQ(beat[15], 0);
  sre_model_epoch_beat(1, 6143, beat);
  CHECK_EQ(beat[14], 0);
  CHECK_EQ(beat[15], 0x01000000u);
  sre_model_epoch_beat(1, 4098, beat);
  for (i = 0; i < 16; i++) {
    CHECK_EQ(beat[i], 0);
  }

  CHECK_EQ(query_v4(0x00020005u, 0).estimate, 1);
  CHECK_EQ(query_v4(0x00010005u, 0).estimate, 0);
  comp_of(1, 1, comp);
  CHECK_EQ(comp[2], 65534);
  CHECK_EQ(comp[3], 65533);
  CHECK_EQ(sre_model_sum_check(1, NULL), 0);

  // byte mode fuses indices 2 i and 2 i + 1 into one 16-bit counter
  start_epoch(2, 1, 5);
  for (address = 0x100; address < 0x104; address++) {
    send_v4_times(address, 1000, 100);
  }
  send_v4(0x00020005u, 100);
  send_v4(0x00030004u, 64);
  send_v4(0xFFFFFFF8u, 1);
  CHECK_EQ(sre_model_light_word(2, 0, 0, &word), 0);
  CHECK_EQ(word, UINT64_C(0x0000000300000000));
  CHECK_EQ(sre_model_light_word(2, 1, 0, &word), 0);
  CHECK_EQ(word, UINT64_C(0x0000000000030000));
  CHECK_EQ(sre_model_light_word(2, 0, 8191, &word), 0);
  CHECK_EQ(word, UINT64_C(0x0000000000000001));
  CHECK_EQ(sre_model_light_word(2, 1, 8191, &word), 0);
  CHECK_EQ(word, UINT64_C(0x0001000000000000));
  sre_model_epoch_beat(2, 6143, beat);
  CHECK_EQ(beat[15], 0x00010000u);
  CHECK_EQ(query_v4(0x00030004u, 0).estimate, 192);
  CHECK_EQ(query_v4(0x00020005u, 0).estimate, 192);
  comp_of(2, 0, comp);
  CHECK_EQ(comp[2], 32766);
  CHECK_EQ(comp[3], 32766);
  CHECK_EQ(comp_field48(comp, 14), 28 + 0 + 63);
  CHECK_EQ(sre_model_sum_check(2, NULL), 0);

  // the packet epoch is kept as it was
  CHECK_EQ(sre_model_light_word(1, 0, 0, &word), 0);
  CHECK_EQ(word, UINT64_C(0x0000020000000000));
}

// -----------------------------------------------------------------------------
// Heavy beats
// -----------------------------------------------------------------------------
static void test_heavy_layout(void)
{
  uint32_t beat[SRE_MODEL_BEAT_WORDS];
  struct sre_model_bucket bucket;
  unsigned j;

  test_name = "heavy layout";
  sre_model_reset();
  for (j = 0; j < 11; j++) {
    set_column(j, 1u << j, 0, 0, 0);
    set_column(11 + j, 1u << j, 0, 0, 0);
    set_column(22 + j, 1u << j, 0, 0, 0);
    set_column(33 + j, 1u << j, 0, 0, 0);
  }
  for (j = 0; j < 16; j++) {
    set_column(44 + j, 1u << j, 0, 0, 0);
    set_column(60 + j, 1u << (16 + j), 0, 0, 0);
  }
  start_epoch(2, 0, 3);

  send_v4_times(0x00000001u, 60, 3);
  send_v4(0x00010001u, 60);
  send_v4(0x000007FFu, 60);
  send_v4(0x000107FFu, 60);
  send_v4(0x000207FFu, 60);
  memset(&bucket, 0, sizeof(bucket));
  bucket.key[0] = 0x11111111u;
  bucket.key[1] = 0x22222222u;
  bucket.key[2] = 0x33333333u;
  bucket.key[3] = 0x44444444u;
  bucket.vote_plus = UINT64_C(0x987654321);
  bucket.vote_minus = UINT64_C(0xABCDEF012);
  bucket.flag = 1;
  bucket.valid = 1;
  bucket.light_index[0] = 0xBEEF;
  bucket.light_index[1] = 0xCAFE;
  sre_model_debug_set_bucket(3, 2047, &bucket);

  // bucket 1: sub-tables 0 and 1 in beat 2
  sre_model_epoch_beat(1, 2, beat);
  CHECK_EQ(beat[0], 0x00000001u);
  CHECK_EQ(beat[1], 0x0000FFFFu);
  CHECK_EQ(beat[2], 0);
  CHECK_EQ(beat[3], 0);
  CHECK_EQ(beat[4], 3);
  CHECK_EQ(beat[5], 0);
  CHECK_EQ(beat[6], 0x00000600u);
  CHECK_EQ(beat[7], 0);
  CHECK_EQ(beat[8], 0x00010001u);
  CHECK_EQ(beat[12], 1);
  CHECK_EQ(beat[14], 0x04000600u);
  CHECK_EQ(beat[15], 0);
  sre_model_epoch_beat(1, 3, beat);
  for (j = 0; j < 16; j++) {
    CHECK_EQ(beat[j], 0);
  }

  // bucket 2047: sub-tables 0, 1 in beat 4094 and 2, 3 in beat 4095
  sre_model_epoch_beat(1, 4094, beat);
  CHECK_EQ(beat[0], 0x000007FFu);
  CHECK_EQ(beat[8], 0x000107FFu);
  CHECK_EQ(beat[14], 0x041FFE00u);
  sre_model_epoch_beat(1, 4095, beat);
  CHECK_EQ(beat[0], 0x000207FFu);
  CHECK_EQ(beat[8], 0x11111111u);
  CHECK_EQ(beat[9], 0x22222222u);
  CHECK_EQ(beat[10], 0x33333333u);
  CHECK_EQ(beat[11], 0x44444444u);
  CHECK_EQ(beat[12], 0x87654321u);
  CHECK_EQ(beat[13], 0xCDEF0129u);
  CHECK_EQ(beat[14], 0xFAFBBFABu);
  CHECK_EQ(beat[15], 0x0000032Bu);
  sre_model_epoch_beat(1, 0, beat);
  for (j = 0; j < 16; j++) {
    CHECK_EQ(beat[j], 0);
  }
}

// -----------------------------------------------------------------------------
// Swaps, arm bit, generation and epoch totals
// -----------------------------------------------------------------------------
static void test_epochs(void)
{
  struct sre_model_config config;
  struct response rsp;
  uint32_t comp[SRE_MODEL_BEAT_WORDS];
  uint32_t comp_again[SRE_MODEL_BEAT_WORDS];
  uint32_t *slot = (uint32_t *)malloc(sizeof(uint32_t) * SLOT_WORDS);
  uint32_t *slot_again = (uint32_t *)malloc(sizeof(uint32_t) * SLOT_WORDS);
  uint32_t v6_src[4] = {1, 2, 3, 4};
  struct record v6 = make_record(6, v6_src, v6_src, 1, 2, 3, 700);
  unsigned long long errors;
  unsigned i;

  test_name = "epochs";
  sre_model_reset();
  CHECK_EQ(sre_model_epoch(), 0);
  CHECK_EQ(sre_model_generation(), 0);
  sre_model_active_config(&config);
  CHECK_EQ(config.key_mode, 0);
  CHECK_EQ(config.count_mode, 0);
  CHECK_EQ(config.lambda_log2, 3);
  CHECK_EQ(config.epoch_length, 0);

  // lambda clamp
  csr(0x020, 0x00);
  sre_model_shadow_config(&config);
  CHECK_EQ(config.lambda_log2, 1);
  csr(0x020, 0x76);
  sre_model_shadow_config(&config);
  CHECK_EQ(config.lambda_log2, 5);
  CHECK_EQ(config.key_mode, 2);
  CHECK_EQ(config.count_mode, 1);
  csr(0x020, 0x61);
  sre_model_shadow_config(&config);
  CHECK_EQ(config.lambda_log2, 5);
  CHECK_EQ(config.key_mode, 1);
  CHECK_EQ(config.count_mode, 0);

  // a shadow write after arming disarms, so the commit keeps the active set
  csr(0x008, 0x2);
  CHECK_EQ(sre_model_armed(), 1);
  csr(0x020, 0x61);
  CHECK_EQ(sre_model_armed(), 0);
  csr(0x008, 0x2);
  csr(0x024, 5000);
  CHECK_EQ(sre_model_armed(), 0);
  sre_model_record(v6.word);
  sre_model_swap();
  CHECK_EQ(sre_model_epoch(), 1);
  CHECK_EQ(sre_model_generation(), 0);
  sre_model_active_config(&config);
  CHECK_EQ(config.key_mode, 0);
  CHECK_EQ(config.epoch_length, 0);

  // writing 0 to arm, or other control bits, leaves the arm bit set
  csr(0x008, 0x2);
  csr(0x008, 0x0);
  CHECK_EQ(sre_model_armed(), 1);
  csr(0x008, 0xC);
  CHECK_EQ(sre_model_armed(), 1);
  CHECK_EQ(sre_model_export_enable(), 1);
  CHECK_EQ(sre_model_light_enable(), 1);
  csr(0x04C, 0x12345);
  CHECK_EQ(sre_model_ring_count(), 0x2345);
  csr(0x028, 0x00);
  csr(0x022, 0x00);
  CHECK_EQ(sre_model_armed(), 1);
  sre_model_swap();
  CHECK_EQ(sre_model_epoch(), 2);
  CHECK_EQ(sre_model_generation(), 1);
  CHECK_EQ(sre_model_armed(), 0);
  sre_model_active_config(&config);
  CHECK_EQ(config.key_mode, 1);
  CHECK_EQ(config.lambda_log2, 5);
  CHECK_EQ(config.epoch_length, 5000);

  // a matrix write also disarms
  csr(0x008, 0x2);
  csr(0x8BC, 1);
  CHECK_EQ(sre_model_armed(), 0);

  // epoch 2: IPv6 pairs in packet mode, IPv4 filtered
  sre_model_record(v6.word);
  sre_model_record(v6.word);
  send_v4(9, 100);
  rsp = query_key(v6_src, 5);
  CHECK_EQ(rsp.epoch, 2);
  CHECK_EQ(rsp.generation, 1);

  // epoch 3: IPv4 source in byte mode
  start_epoch(2, 1, 2);
  CHECK_EQ(sre_model_epoch(), 3);
  CHECK_EQ(sre_model_generation(), 2);
  send_v4(9, 100);
  send_v4(9, 300);
  sre_model_record(v6.word);
  sre_model_record(v6.word);
  sre_model_record(v6.word);
  send_v4(10, 0);
  CHECK_EQ(query_v4(9, 0).estimate, 400);
  CHECK_EQ(query_v4(9, 0).count_mode, 1);

  // closed epochs keep their own totals and configuration
  comp_of(1, 0, comp);
  CHECK_EQ(comp[0], 1);
  CHECK_EQ(comp[1], 0x00180000u);
  CHECK_EQ(comp[4], 0);
  comp_of(0, 0, comp);
  CHECK_EQ(comp[0], 0);
  CHECK_EQ(comp[4], 1);
  CHECK_EQ(comp[5], 1);
  CHECK_EQ(comp_field48(comp, 8), 0);
  comp_of(2, 1, comp);
  CHECK_EQ(comp[0], 2);
  CHECK_EQ(comp[1], 0x01290001u);
  CHECK_EQ(comp[4], 3);
  CHECK_EQ(comp[5], 1);
  CHECK_EQ(comp[6], 0);
  CHECK_EQ(comp_field48(comp, 8), 1400);
  slot_of(2, slot);
  CHECK_EQ(sre_model_sum_check_image(comp, slot, NULL), 0);

  // epoch 4 reuses the bank of epoch 2, which stays kept until freed
  start_epoch(2, 1, 2);
  send_v4(11, 1000);
  comp_of(2, 1, comp_again);
  slot_of(2, slot_again);
  CHECK(memcmp(comp, comp_again, sizeof(comp)) == 0);
  CHECK(memcmp(slot, slot_again, sizeof(uint32_t) * SLOT_WORDS) == 0);
  comp_of(3, 0, comp);
  CHECK_EQ(comp[4], 6);
  CHECK_EQ(comp[5], 0);
  CHECK_EQ(comp_field48(comp, 8), 100 + 300 + 3 * 700);
  CHECK_EQ(sre_model_sum_check(3, NULL), 0);
  CHECK_EQ(sre_model_sum_check(4, NULL), 0);
  comp_of(4, 0, comp);
  CHECK_EQ(comp[4], 1);
  CHECK_EQ(comp_field48(comp, 8), 1000);
  CHECK_EQ(comp[2], 32768);

  // the new bank starts cleared apart from its one bucket
  slot_of(4, slot);
  CHECK_EQ(slot[0], 11);
  CHECK_EQ(slot[1], 0xFFFF);
  CHECK_EQ(slot[4], 1000);
  CHECK_EQ(slot[6], 0x200);
  for (i = 8; i < SLOT_WORDS && slot[i] == 0; i++) {
  }
  CHECK_EQ(i, SLOT_WORDS);

  // freed epochs are gone and a look-up of them cannot match
  printf("three model errors are expected next\n");
  fflush(stdout);
  errors = sre_model_errors();
  sre_model_epoch_free(2);
  comp_of(2, 0, comp);
  CHECK_EQ(sre_model_errors(), errors + 1);
  CHECK_EQ(comp[0] & comp[7] & comp[15], 0xFFFFFFFFu);
  sre_model_epoch_beat(3, 6144, comp);
  CHECK_EQ(sre_model_errors(), errors + 2);
  sre_model_epoch_free(2);
  CHECK_EQ(sre_model_errors(), errors + 3);
  CHECK_EQ(sre_model_sum_check(2, NULL), -1);
  CHECK_EQ(counter(6), ~0ULL);
  CHECK_EQ(counter(-1), ~0ULL);

  // counters since reset
  CHECK_EQ(counter(0), 1 + 3 + 6 + 1);
  CHECK_EQ(counter(1), 1 + 1);
  CHECK_EQ(counter(2), 3);

  // the generation wraps at 16 bits
  for (i = 0; i < 65533; i++) {
    csr(0x008, 0x2);
    sre_model_swap();
    sre_model_epoch_free(sre_model_epoch() - 1);
  }
  CHECK_EQ(sre_model_generation(), 0);
  CHECK_EQ(sre_model_epoch(), 4 + 65533);
  rsp = query_v4(11, 0);
  CHECK_EQ(rsp.generation, 0);
  CHECK_EQ(rsp.epoch, 4 + 65533);
  CHECK_EQ(rsp.found, 0);

  free(slot);
  free(slot_again);
}

// -----------------------------------------------------------------------------
// Random runs: sum invariant, one entry per key, no underestimate
// -----------------------------------------------------------------------------
static uint64_t random_state;

static uint64_t random_next(void)
{
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

static struct sre_model_geometry geometry(void)
{
  struct sre_model_geometry size;

  sre_model_geometry(&size);
  return size;
}

static void random_matrices(void)
{
  unsigned c;

  for (c = 0; c < geometry().columns; c++) {
    uint64_t low = random_next();
    uint64_t high = random_next();
    set_column(c, (uint32_t)low, (uint32_t)(low >> 32), (uint32_t)high, (uint32_t)(high >> 32));
  }
}

static struct record random_flow_record(unsigned flow, unsigned length)
{
  uint32_t s[4] = {0x0A000000u + flow * 2654435761u, 0x11111111u * (flow & 15), 0, 0};
  uint32_t d[4] = {0xC0000000u ^ (flow * 40503u), 0, 0x12u, 0};
  unsigned version = flow % 97 == 0 ? 6 : 4;

  return make_record(version, s, d, flow & 0xFFFF, (flow >> 16) + 1, 17, length);
}

// every valid bucket sits where its key hashes, with its own light indices,
// and no key owns two entries
static void check_placement(unsigned epoch)
{
  struct sre_model_geometry size = geometry();
  unsigned t, b, u;
  unsigned heavy[4];
  unsigned light[2];
  unsigned misplaced = 0;
  unsigned doubled = 0;

  for (t = 0; t < size.tables; t++) {
    for (b = 0; b < size.depth; b++) {
      struct sre_model_bucket bucket;
      sre_model_bucket_get(epoch, t, b, &bucket);
      if (!bucket.valid) {
        continue;
      }
      sre_model_hash(bucket.key, heavy, light);
      if (heavy[t] != b || light[0] != bucket.light_index[0] ||
          light[1] != bucket.light_index[1]) {
        misplaced++;
      }
      for (u = t + 1; u < size.tables; u++) {
        struct sre_model_bucket other;
        sre_model_bucket_get(epoch, u, heavy[u], &other);
        if (other.valid && memcmp(other.key, bucket.key, sizeof(other.key)) == 0) {
          doubled++;
        }
      }
    }
  }
  CHECK_EQ(misplaced, 0);
  CHECK_EQ(doubled, 0);
}

static unsigned random_run(unsigned count_mode, unsigned lambda_log2, uint64_t seed, unsigned records,
                        unsigned flows, int expect_no_saturation)
{
  struct sre_model_geometry size = geometry();
  uint32_t comp[SRE_MODEL_BEAT_WORDS];
  uint32_t *slot = (uint32_t *)malloc(sizeof(uint32_t) * SRE_MODEL_BEAT_WORDS * size.slot_beats);
  uint64_t difference[2] = {1, 1};
  uint64_t saturations;
  unsigned epoch;
  unsigned filtered = 0;
  unsigned underestimated = 0;
  unsigned unexplained = 0;
  unsigned light_word;
  unsigned vote_word;
  unsigned n;

  random_state = seed;
  random_matrices();
  saturations = counter(4) + counter(5);
  start_epoch(3, count_mode, lambda_log2);
  epoch = sre_model_epoch();
  sre_truth_reset();

  for (n = 0; n < records; n++) {
    uint64_t r = random_next();
    unsigned rank = (unsigned)((r & 0xFFFFF) * (r & 0xFFFFF) >> 20);
    unsigned flow = (unsigned)((uint64_t)rank * flows >> 20);
    unsigned length = (unsigned)((r >> 24) % 1519) + (n % 1000 == 0 ? 64000 : 0);
    struct record rec = random_flow_record(flow, length);

    if (n % 5000 == 0) {
      rec.word[9] = (rec.word[9] & 0xF0FFFFFFu) | 0x05000000u;
      filtered++;
    }
    sre_model_record(rec.word);
    sre_truth_record(rec.word, 3, (int)count_mode);
  }

  CHECK_EQ(sre_model_sum_check(epoch, difference), 0);
  CHECK_EQ(difference[0] | difference[1], 0);
  check_placement(epoch);

  // estimates against the truth
  for (n = 0; n < sre_truth_flows(); n++) {
    uint32_t key[4];
    unsigned long long truth;
    struct response rsp;

    sre_truth_entry(n, key, &truth);
    rsp = query_key(key, n);
    if (rsp.estimate < truth) {
      underestimated++;
      unexplained++;
    }
  }
  if (expect_no_saturation) {
    CHECK_EQ(counter(4) + counter(5) - saturations, 0);
    CHECK_EQ(unexplained, 0);
  }

  // totals, and the invariant on the exported image
  sre_model_swap();
  comp_of(epoch, 1, comp);
  slot_of(epoch, slot);
  CHECK_EQ(comp[4], records);
  CHECK_EQ(comp[5], filtered);
  if (count_mode) {
    CHECK_EQ(comp_field48(comp, 8), sre_truth_total());
  } else {
    CHECK_EQ(records - filtered, sre_truth_total());
  }
  CHECK(comp[6] > 0);
  CHECK_EQ(sre_model_sum_check_image(comp, slot, difference), 0);
  CHECK_EQ(difference[0] | difference[1], 0);

  // A corrupted image must fail the check: a row 0 counter, then the vote+
  // of the first valid bucket.
  light_word = 16 * (size.heavy_beats + 2 * (size.light_beats / 4)) + 3;
  slot[light_word] ^= 0x00010000u;
  CHECK_EQ(sre_model_sum_check_image(comp, slot, NULL), 1);
  slot[light_word] ^= 0x00010000u;
  for (vote_word = 4; vote_word < 16 * size.heavy_beats && !(slot[vote_word + 2] & 0x200u);
       vote_word += 8) {
  }
  CHECK(vote_word < 16 * size.heavy_beats);
  slot[vote_word] ^= 1u;
  CHECK(sre_model_sum_check_image(comp, slot, NULL) != 0);
  printf("random run count mode %u lambda %u: %u flows, %u evictions, %u underestimated\n",
         count_mode, 1u << lambda_log2, sre_truth_flows(), comp[6], underestimated);
  sre_model_epoch_free(epoch);
  free(slot);
  return underestimated;
}

static void test_random(void)
{
  test_name = "random";
  sre_model_reset();
  random_run(0, 1, UINT64_C(0x9E3779B97F4A7C15), 200000, 30000, 0);
  // this seed re-installs evicted keys, and none of them may fall short
  CHECK_EQ(random_run(1, 3, UINT64_C(0x0123456789ABCDEF), 200000, 30000, 1), 0);
  CHECK_EQ(random_run(0, 5, UINT64_C(0x5EED5EED5EED5EED), 60000, 20000, 1), 0);
  random_run(1, 1, UINT64_C(0xC0FFEE00C0FFEE00), 300000, 100000, 0);
}

// -----------------------------------------------------------------------------
// Reduced size
// -----------------------------------------------------------------------------
// Two sub-tables of 16 buckets and rows of 256 counters: 24 hash columns (4
// per heavy index, 8 per light index), a slot of 16 heavy and 8 light beats.
// Heavy index 0 takes address bits 3:0, heavy index 1 bits 7:4, light index 0
// bits 15:8 and light index 1 bits 23:16, in source address mode.
static void test_reduced(void)
{
  const uint32_t a = 0x0057A13Cu;
  const uint32_t b = 0x0000FF5Cu;
  const uint32_t c = 0x0001203Cu;
  const uint32_t d = 0x0002403Cu;
  struct sre_model_geometry size;
  struct sre_model_config config;
  struct sre_model_bucket bucket;
  struct response rsp;
  uint32_t beat[SRE_MODEL_BEAT_WORDS];
  uint32_t comp[SRE_MODEL_BEAT_WORDS];
  uint32_t slot[24 * SRE_MODEL_BEAT_WORDS];
  uint32_t key[4];
  unsigned heavy[4];
  unsigned light[2];
  unsigned long long errors;
  uint64_t word;
  unsigned value;
  unsigned i, j;

  test_name = "reduced size";
  sre_model_init(2, 16, 256);
  size = geometry();
  CHECK_EQ(size.tables, 2);
  CHECK_EQ(size.depth, 16);
  CHECK_EQ(size.counters, 256);
  CHECK_EQ(size.heavy_bits, 4);
  CHECK_EQ(size.light_bits, 8);
  CHECK_EQ(size.light_words, 32);
  CHECK_EQ(size.columns, 24);
  CHECK_EQ(size.heavy_beats, 16);
  CHECK_EQ(size.light_beats, 8);
  CHECK_EQ(size.slot_beats, 24);

  // matrix registers end with column 23 at 0x57C
  for (j = 0; j < 8; j++) {
    set_column(j, 1u << j, 0, 0, 0);
    set_column(8 + j, 1u << (8 + j), 0, 0, 0);
    set_column(16 + j, 1u << (16 + j), 0, 0, 0);
  }
  set_column(24, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu);
  sre_model_shadow_config(&config);
  CHECK_EQ(config.matrix[23][0], 1u << 23);
  CHECK_EQ(config.matrix[24][0] | config.matrix[24][3], 0);
  start_epoch(2, 0, 1);

  mapped_key(a, key);
  sre_model_hash(key, heavy, light);
  CHECK_EQ(heavy[0], 12);
  CHECK_EQ(heavy[1], 3);
  CHECK_EQ(heavy[2] | heavy[3], 0);
  CHECK_EQ(light[0], 161);
  CHECK_EQ(light[1], 87);

  // A installs in 0[12], B in 1[5], C in 1[3]; D charges C and then evicts it
  send_v4_times(a, 60, 3);
  send_v4(b, 60);
  send_v4(c, 60);
  send_v4(d, 60);
  CHECK_EQ(bucket_of(1, 3).vote_minus, 1);
  CHECK_EQ(light_counter(0, 64), 1);
  CHECK_EQ(light_counter(1, 2), 1);
  send_v4(d, 60);
  bucket = bucket_of(1, 3);
  CHECK_EQ(bucket.key[0], d);
  CHECK_EQ(bucket.flag, 1);
  CHECK_EQ(bucket.light_index[0], 64);
  CHECK_EQ(bucket.light_index[1], 2);
  CHECK_EQ(bucket_of(1, 5).key[0], b);
  CHECK_EQ(bucket_of(1, 5).flag, 0);
  CHECK_EQ(light_counter(0, 32), 1);
  CHECK_EQ(light_counter(1, 1), 1);
  CHECK_EQ(counter(3), 1);

  rsp = query_v4(a, 1);
  CHECK_EQ(rsp.found, 1);
  CHECK_EQ(rsp.flag, 0);
  CHECK_EQ(rsp.estimate, 3);
  rsp = query_v4(c, 2);
  CHECK_EQ(rsp.found, 0);
  CHECK_EQ(rsp.estimate, 1);
  rsp = query_v4(d, 3);
  CHECK_EQ(rsp.flag, 1);
  CHECK_EQ(rsp.estimate, 2);

  // bucket b of sub-table t at byte 32 (2 b + t): A in beat 12, D in beat 3
  sre_model_epoch_beat(1, 12, beat);
  CHECK_EQ(beat[0], a);
  CHECK_EQ(beat[1], 0xFFFFu);
  CHECK_EQ(beat[4], 3);
  CHECK_EQ(beat[5], 0);
  CHECK_EQ(beat[6], 0x5C028600u);
  CHECK_EQ(beat[7], 1);
  for (i = 8; i < 16; i++) {
    CHECK_EQ(beat[i], 0);
  }
  sre_model_epoch_beat(1, 3, beat);
  CHECK_EQ(beat[0] | beat[4] | beat[6], 0);
  CHECK_EQ(beat[8], d);
  CHECK_EQ(beat[12], 1);
  CHECK_EQ(beat[14], 0x08010300u);
  CHECK_EQ(beat[15], 0);

  // light area from beat 16: row 0 words 0 to 7, row 1 words 0 to 7, ...
  sre_model_epoch_beat(1, 16, beat);
  CHECK_EQ(beat[8], 1);
  sre_model_epoch_beat(1, 17, beat);
  CHECK_EQ(beat[0], 0x00010100u);
  sre_model_epoch_beat(1, 18, beat);
  CHECK_EQ(beat[0], 1);
  sre_model_epoch_beat(1, 22, beat);
  for (i = 0; i < 16; i++) {
    CHECK_EQ(beat[i], 0);
  }

  comp_of(1, 1, comp);
  CHECK_EQ(comp[1], 0x010A0001u);
  CHECK_EQ(comp[2], 254);
  CHECK_EQ(comp[3], 254);
  CHECK_EQ(comp[4], 7);
  CHECK_EQ(comp[6], 1);
  CHECK_EQ(comp[8], 420);
  CHECK_EQ(sre_model_sum_check(1, NULL), 0);
  for (i = 0; i < 24; i++) {
    sre_model_epoch_beat(1, i, &slot[SRE_MODEL_BEAT_WORDS * i]);
  }
  CHECK_EQ(sre_model_sum_check_image(comp, slot, NULL), 0);

  // nothing exists past the reduced arrays
  printf("two model errors are expected next\n");
  fflush(stdout);
  errors = sre_model_errors();
  sre_model_epoch_beat(1, 24, beat);
  CHECK_EQ(sre_model_errors(), errors + 1);
  CHECK_EQ(sre_model_bucket_get(1, 2, 0, &bucket), -1);
  CHECK_EQ(sre_model_bucket_get(1, 0, 16, &bucket), -1);
  CHECK_EQ(sre_model_light_counter(1, 0, 256, &value), -1);
  CHECK_EQ(sre_model_light_word(1, 1, 32, &word), -1);
  sre_model_init(3, 16, 256);
  CHECK_EQ(sre_model_errors(), errors + 2);
  CHECK_EQ(geometry().tables, 2);

  // byte mode: 128 fused counters a row, A charged by the tie, D's 3 units
  start_epoch(2, 1, 1);
  send_v4(a, 1000);
  send_v4(c, 1000);
  send_v4(d, 130);
  CHECK_EQ(bucket_of(0, 12).vote_minus, 130);
  CHECK_EQ(sre_model_light_word(2, 0, 8, &word), 0);
  CHECK_EQ(word, 3);
  CHECK_EQ(sre_model_light_word(2, 1, 0, &word), 0);
  CHECK_EQ(word, 0x30000);
  CHECK_EQ(query_v4(d, 4).estimate, 192);
  sre_model_epoch_beat(2, 18, beat);
  CHECK_EQ(beat[0], 3);
  comp_of(2, 0, comp);
  CHECK_EQ(comp[2], 127);
  CHECK_EQ(comp[3], 127);
  CHECK_EQ(comp[8], 2130);
  CHECK_EQ(comp[14], 62);
  CHECK_EQ(sre_model_sum_check(2, NULL), 0);

  // a bucket word written into the active bank, B at its own 1[5]
  memset(beat, 0, sizeof(beat));
  beat[0] = b;
  beat[1] = 0xFFFFu;
  beat[4] = 0xFFFFFFFDu;
  beat[5] = 0xF;
  beat[6] = 0x200u | 255u << 10;
  sre_model_bucket_write(1, 5, beat);
  bucket = bucket_of(1, 5);
  CHECK_EQ(bucket.valid, 1);
  CHECK_EQ(bucket.vote_plus, VOTE_MAX - 2);
  CHECK_EQ(bucket.light_index[0], 255);
  CHECK_EQ(bucket.light_index[1], 0);
  send_v4(b, 2);
  send_v4(b, 0);
  CHECK_EQ(bucket_of(1, 5).vote_plus, VOTE_MAX);
  CHECK_EQ(bucket_of(1, 5).flag, 0);
  send_v4(b, 1);
  CHECK_EQ(bucket_of(1, 5).vote_plus, VOTE_MAX);
  CHECK_EQ(bucket_of(1, 5).flag, 1);
  CHECK_EQ(light_counter(0, 255), 1);
  CHECK_EQ(counter(4), 1);
  rsp = query_v4(b, 5);
  CHECK_EQ(rsp.estimate, VOTE_MAX + 64);

  // random runs of two and four sub-tables
  random_run(0, 1, UINT64_C(0x2545F4914F6CDD1D), 40000, 3000, 0);
  sre_model_init(4, 128, 1024);
  random_run(1, 3, UINT64_C(0x0DDB1A5E5BAD5EED), 60000, 8000, 0);
  random_run(0, 2, UINT64_C(0x123456789ABCDEF1), 30000, 400, 0);

  sre_model_init(4, 2048, 65536);
  size = geometry();
  CHECK_EQ(size.columns, 76);
  CHECK_EQ(size.slot_beats, 6144);
}

// -----------------------------------------------------------------------------
// Ground truth at 150,000 flows
// -----------------------------------------------------------------------------
static void test_truth(void)
{
  const unsigned flows = 150000;
  uint64_t total = 0;
  unsigned wrong = 0;
  unsigned n;

  test_name = "truth";
  sre_truth_reset();
  for (n = 0; n < 3 * flows; n++) {
    unsigned flow = (n * 7919u) % flows;
    unsigned length = flow % 1500;
    struct record rec = random_flow_record(flow, length);
    rec.word[9] = (rec.word[9] & 0xF0FFFFFFu) | 0x04000000u;
    sre_truth_record(rec.word, 0, 1);
    total += length;
  }
  CHECK_EQ(sre_truth_flows(), flows);
  CHECK_EQ(sre_truth_total(), total);
  for (n = 0; n < flows; n++) {
    struct record rec = random_flow_record(n, 0);
    uint32_t key[4] = {rec.word[0], rec.word[4], rec.word[8], rec.word[9] & 0xFFu};
    if (sre_truth_count(key) != 3 * (uint64_t)(n % 1500)) {
      wrong++;
    }
  }
  CHECK_EQ(wrong, 0);
  {
    uint32_t key[4];
    unsigned long long count;
    uint32_t absent[4] = {1, 2, 3, 4};
    CHECK_EQ(sre_truth_entry(0, key, &count), 0);
    CHECK_EQ(count, 0);
    CHECK_EQ(sre_truth_entry(flows, key, &count), -1);
    CHECK_EQ(sre_truth_count(absent), 0);
  }
  sre_truth_reset();
  CHECK_EQ(sre_truth_flows(), 0);
  CHECK_EQ(sre_truth_total(), 0);
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(void)
{
  test_keys();
  test_hash();
  test_heavy_packets();
  test_eviction_indices();
  test_reinstall();
  test_bytes();
  test_wide_compare();
  test_vote_limits();
  test_light_saturation();
  test_light_layout();
  test_heavy_layout();
  test_epochs();
  test_random();
  test_reduced();
  test_truth();

  printf("%u checks, %u failures\n", checks, failures);
  if (failures != 0 || checks == 0) {
    printf("FAIL\n");
    return 1;
  }
  printf("PASS\n");
  return 0;
}
