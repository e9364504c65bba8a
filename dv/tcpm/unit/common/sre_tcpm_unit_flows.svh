// =============================================================================
// sre_tcpm_unit_flows.svh : TCP monitor unit testbench flows, drivers and checks
// =============================================================================
`ifndef SRE_TCPM_UNIT_FLOWS_SVH
`define SRE_TCPM_UNIT_FLOWS_SVH

// This file is included inside a testbench module, after the module has
// declared CONN_ENTRIES, TRACK_SLOTS, LATENCY, INIT_CYCLES, FILL_DATA_PERCENT
// and the statistics constants. The module supplies idle, issue, hold_reset,
// setup_phase, tally, open_flow, directed_flow and filler_flow. Because of
// the guard, a build can hold only one such testbench.

// -----------------------------------------------------------------------------
// Widths and constants
// -----------------------------------------------------------------------------
localparam int CI = $clog2(CONN_ENTRIES);
localparam int SIG_W = `SRE_TCPM_SIG_W;
localparam int SEQ_W = `SRE_TCPM_SEQ_W;
localparam int FLAGS_W = `SRE_TCPM_FLAGS_W;
localparam int STAMP_W = `SRE_TCPM_STAMP_W;
localparam int BOUND_W = `SRE_TCPM_BOUND_W;
localparam int RING = 8;

localparam longint unsigned CLOCK_MASK = (64'd1 << `SRE_TCPM_TIME_W) - 1;
localparam longint unsigned STAMP_MASK = (64'd1 << STAMP_W) - 1;
localparam longint unsigned TIMEOUT_MAX = (64'd1 << `SRE_TCPM_TIMEOUT_W) - 1;
localparam longint unsigned IDLE_RESET = 64'(`SRE_TCPM_IDLE_RESET);
localparam longint unsigned SAMPLE_RESET = 64'(`SRE_TCPM_SAMPLE_RESET);

// result bits of sre_tcpm_model_core
localparam int RES_HELD = 1 << 0;
localparam int RES_INSTALL = 1 << 1;
localparam int RES_REPLACE = 1 << 2;
localparam int RES_UNTRACKED = 1 << 3;
localparam int RES_DUP_ACK = 1 << 4;
localparam int RES_RETRANS = 1 << 5;
localparam int RES_INSERT = 1 << 6;
localparam int RES_LOOKUP = 1 << 7;
localparam int RES_SAMPLE_OK = 1 << 8;
localparam int RES_SAMPLE = 1 << 9;
localparam int RES_COLLISION = 1 << 10;

localparam int FIN = `SRE_TCPM_FLAG_FIN;
localparam int SYN = `SRE_TCPM_FLAG_SYN;
localparam int RST = `SRE_TCPM_FLAG_RST;
localparam int PSH = `SRE_TCPM_FLAG_PSH;
localparam int ACK = `SRE_TCPM_FLAG_ACK;

// -----------------------------------------------------------------------------
// Clock and reset
// -----------------------------------------------------------------------------
logic clk;
logic rst_n;

initial clk = 1'b0;
always #1 clk = ~clk;

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
longint unsigned rng_state;

function automatic longint unsigned rnd64();
  rng_state = rng_state ^ (rng_state << 13);
  rng_state = rng_state ^ (rng_state >> 7);
  rng_state = rng_state ^ (rng_state << 17);
  return rng_state;
endfunction

function automatic int rnd(input int range);
  return int'(rnd64() % 64'(range));
endfunction

function automatic bit chance(input int percent);
  return rnd(100) < percent;
endfunction

function automatic bit chance_permille(input int permille);
  return rnd(1000) < permille;
endfunction

// -----------------------------------------------------------------------------
// Records and flows
// -----------------------------------------------------------------------------
typedef struct {
  bit [CI-1:0]      index;
  bit [SIG_W-1:0]   signature;
  bit [31:0]        tag;
  int               insert_slot;
  int               lookup_slot;
  bit               dir;
  bit [FLAGS_W-1:0] flags;
  bit [SEQ_W-1:0]   seq;
  bit [SEQ_W-1:0]   ack;
  bit [15:0]        payload;
} record_t;

class tcp_flow;
  bit [     CI-1:0] index;
  bit [  SIG_W-1:0] signature;
  bit [       31:0] tag;
  int               slot_base;
  int               slot_span;
  bit [  SEQ_W-1:0] isn        [2];
  bit [  SEQ_W-1:0] next_seq   [2];
  bit [  SEQ_W-1:0] last_ack   [2];
  bit [  SEQ_W-1:0] seg_seq    [2] [RING];
  bit [       15:0] seg_payload[2] [RING];
  bit [FLAGS_W-1:0] seg_flags  [2] [RING];
  int               seg_count  [2];
endclass

function automatic bit [SEQ_W-1:0] segment_end(input record_t r);
  return r.seq + SEQ_W'(r.payload) + SEQ_W'(r.flags[SYN]) + SEQ_W'(r.flags[FIN]);
endfunction

function automatic bit carries_data(input record_t r);
  return r.payload != 0 || r.flags[SYN] || r.flags[FIN];
endfunction

// A slot is a function of the tag and the value, so an acknowledgment finds
// the slot of the segment end that it names. A flow can be held to a region
// of slots, where its segments collide with those of its neighbours.
function automatic int slot_of(input tcp_flow f, input bit [SEQ_W-1:0] value);
  bit [63:0] mixed;
  mixed = {value, f.tag} * 64'h9E37_79B9_7F4A_7C15;
  return f.slot_base + int'(64'(mixed[63:32]) % 64'(f.slot_span));
endfunction

function automatic bit [SEQ_W-1:0] pick_isn();
  int pick;
  pick = rnd(100);
  if (pick < 40) return 32'hFFFF_FFFF - SEQ_W'(rnd(4000));
  if (pick < 50) return 32'h7FFF_FFFF - SEQ_W'(rnd(4000));
  return SEQ_W'(rnd64());
endfunction

function automatic tcp_flow new_flow(input bit [CI-1:0] index, input bit [SIG_W-1:0] signature);
  tcp_flow f;
  bit [15:0] low;
  f = new();
  low = 16'(rnd64());
  low[CI-1:0] = index;
  f.index = index;
  f.signature = signature;
  f.tag = {2'(rnd64()), signature, low};
  f.slot_base = 0;
  f.slot_span = TRACK_SLOTS;
  for (int d = 0; d < 2; d++) begin
    f.isn[d] = pick_isn();
    f.next_seq[d] = f.isn[d];
    f.last_ack[d] = 0;
    f.seg_count[d] = 0;
  end
  return f;
endfunction

function automatic void remember(input tcp_flow f, input record_t r);
  int k;
  k = f.seg_count[r.dir] % RING;
  f.seg_seq[r.dir][k] = r.seq;
  f.seg_payload[r.dir][k] = r.payload;
  f.seg_flags[r.dir][k] = r.flags & FLAGS_W'((1 << SYN) | (1 << FIN));
  f.seg_count[r.dir]++;
  f.next_seq[r.dir] = segment_end(r);
endfunction

function automatic bit [SEQ_W-1:0] sent_end(input tcp_flow f, input bit dir, input int k);
  record_t r;
  r.seq = f.seg_seq[dir][k];
  r.payload = f.seg_payload[dir][k];
  r.flags = f.seg_flags[dir][k];
  return segment_end(r);
endfunction

function automatic int recent_segment(input tcp_flow f, input bit dir);
  int held;
  held = f.seg_count[dir] < RING ? f.seg_count[dir] : RING;
  return (f.seg_count[dir] - 1 - rnd(held)) % RING;
endfunction

// Acknowledgments mostly name real segment ends of the other direction
function automatic bit [SEQ_W-1:0] choose_ack(input tcp_flow f, input bit dir);
  bit other;
  int pick;
  other = !dir;
  pick  = rnd(100);
  if (pick < 50) return f.next_seq[other];
  if (pick < 70 && f.seg_count[other] != 0) return sent_end(f, other, recent_segment(f, other));
  if (pick < 85) return f.last_ack[dir];
  if (pick < 92) return f.next_seq[other] - SEQ_W'(rnd(3000));
  if (pick < 97) return f.next_seq[other] + 32'h8000_0000 + SEQ_W'(rnd(3)) - 1;
  return SEQ_W'(rnd64());
endfunction

function automatic bit [15:0] payload_length();
  int pick;
  pick = rnd(100);
  if (pick < 70) return 16'(1 + rnd(1460));
  if (pick < 85) return 16'(1 + rnd(64));
  if (pick < 95) return 16'(9000 + rnd(56536));
  return 16'hFFFF;
endfunction

function automatic record_t base_record(input tcp_flow f, input bit dir);
  record_t r;
  r.index = f.index;
  r.signature = f.signature;
  r.tag = f.tag;
  r.dir = dir;
  r.flags = '0;
  r.seq = f.next_seq[dir];
  r.ack = '0;
  r.payload = '0;
  return r;
endfunction

// -----------------------------------------------------------------------------
// Record kinds
// -----------------------------------------------------------------------------
localparam int KIND_DATA = 0;
localparam int KIND_ACK = 1;
localparam int KIND_RETRANS = 2;
localparam int KIND_SYN = 3;
localparam int KIND_SYN_ACK = 4;
localparam int KIND_FIN = 5;
localparam int KIND_RST = 6;
localparam int KIND_WILD = 7;
localparam int KINDS = 8;

function automatic record_t make_record(input tcp_flow f, input bit dir, input int kind);
  record_t r;
  int      k;
  r = base_record(f, dir);
  case (kind)
    KIND_DATA: begin
      r.payload = payload_length();
      r.flags[ACK] = chance(90);
      r.flags[PSH] = chance(50);
      if (r.flags[ACK]) r.ack = choose_ack(f, dir);
      remember(f, r);
    end
    KIND_ACK: begin
      r.flags[ACK] = 1'b1;
      r.ack = choose_ack(f, dir);
    end
    KIND_RETRANS: begin
      if (f.seg_count[dir] == 0) return make_record(f, dir, KIND_DATA);
      k = recent_segment(f, dir);
      r.seq = f.seg_seq[dir][k];
      r.payload = f.seg_payload[dir][k];
      r.flags = f.seg_flags[dir][k];
      if (!r.flags[SYN] || chance(50)) begin
        r.flags[ACK] = 1'b1;
        r.ack = choose_ack(f, dir);
      end
    end
    KIND_SYN: begin
      if (f.seg_count[dir] != 0 && chance(30)) begin
        // the SYN once more, with the same ISN
        r.seq = f.isn[dir];
        r.flags[SYN] = 1'b1;
      end else begin
        f.isn[dir] = pick_isn();
        f.seg_count[dir] = 0;
        r.seq = f.isn[dir];
        r.flags[SYN] = 1'b1;
        remember(f, r);
      end
    end
    KIND_SYN_ACK: begin
      f.isn[dir] = pick_isn();
      f.seg_count[dir] = 0;
      r.seq = f.isn[dir];
      r.flags[SYN] = 1'b1;
      r.flags[ACK] = 1'b1;
      r.ack = f.next_seq[!dir];
      remember(f, r);
    end
    KIND_FIN: begin
      r.payload = chance(50) ? 16'd0 : payload_length();
      r.flags[FIN] = 1'b1;
      r.flags[ACK] = 1'b1;
      r.ack = choose_ack(f, dir);
      remember(f, r);
    end
    KIND_RST: begin
      r.flags[RST] = 1'b1;
      if (chance(50)) begin
        r.flags[ACK] = 1'b1;
        r.ack = choose_ack(f, dir);
      end
      if (chance(20)) r.seq = SEQ_W'(rnd64());
    end
    default: begin
      r.flags = FLAGS_W'(rnd64());
      r.payload = chance(50) ? 16'd0 : payload_length();
      k = rnd(4);
      case (k)
        0: r.seq = f.next_seq[dir] + 32'h8000_0000;
        1: r.seq = f.next_seq[dir] + 32'h7FFF_FFFF;
        2: r.seq = f.next_seq[dir] - 1;
        default: r.seq = SEQ_W'(rnd64());
      endcase
      r.ack = chance(50) ? choose_ack(f, dir) : SEQ_W'(rnd64());
    end
  endcase

  // flags that the unit must ignore
  if (chance(10)) r.flags = r.flags | (FLAGS_W'(rnd64()) & 8'hE8);
  if (r.flags[ACK]) f.last_ack[dir] = r.ack;
  return r;
endfunction

// -----------------------------------------------------------------------------
// Control values and bounds
// -----------------------------------------------------------------------------
// The testbench plays the CSR block: a clock counter, the enable time and
// both timeouts, turned into the bounds of each record.
longint unsigned clock_base;
longint          release_cycle;
longint unsigned enable_time;
longint unsigned idle_timeout;
longint unsigned sample_timeout;

function automatic longint now();
  return longint'($time / 2);
endfunction

function automatic longint unsigned clock_of(input longint cycle);
  return (clock_base + longint'(cycle - release_cycle)) & CLOCK_MASK;
endfunction

function automatic longint unsigned since_enable(input longint unsigned clock);
  longint unsigned age;
  age = (clock - enable_time) & CLOCK_MASK;
  return age > STAMP_MASK ? STAMP_MASK : age;
endfunction

function automatic longint unsigned idle_bound(input longint unsigned clock);
  longint unsigned limit;
  longint unsigned since;
  limit = idle_timeout << `SRE_TCPM_TIMEOUT_SHIFT;
  since = since_enable(clock);
  return (limit < since ? limit : since) + 1;
endfunction

function automatic longint unsigned sample_bound(input longint unsigned clock);
  longint unsigned limit;
  longint unsigned since;
  limit = sample_timeout << `SRE_TCPM_TIMEOUT_SHIFT;
  since = since_enable(clock) + 1;
  return limit < since ? limit : since;
endfunction

function automatic longint unsigned pick_timeout(input longint unsigned reset_value);
  int pick;
  pick = rnd(6);
  case (pick)
    0: return 0;
    1: return 1;
    2: return 2;
    3: return TIMEOUT_MAX;
    default: return reset_value;
  endcase
endfunction

// -----------------------------------------------------------------------------
// Statistics
// -----------------------------------------------------------------------------
longint stats   [STATS];
longint last_use[longint];

// Counts a use of one index or slot that follows the last use of the same
// key by 1 to 6 cycles
function automatic void count_distance(input longint key);
  if (last_use.exists(key)) begin
    longint distance;
    distance = now() - last_use[key];
    if (distance >= 1 && distance <= 6) stats[STAT_DISTANCE+int'(distance)-1]++;
  end
  last_use[key] = now();
endfunction

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
typedef struct {
  longint          issued;
  int              result;
  longint unsigned rtt;
  record_t         rec;
} expect_t;

expect_t expected_q    [$];
longint  errors;
longint  errors_shown;
longint  checked;
longint  dropped;
longint  init_checks;
bit      was_reset;
longint  since_release;

task automatic fail(input string message);
  errors++;
  if (errors <= errors_shown) $display("ERROR t=%0d: %s", now(), message);
endtask

// Model call for a record driven in this cycle
function automatic expect_t predict(input record_t r, output longint unsigned stamp,
                                    output longint unsigned idle_limit,
                                    output longint unsigned sample_limit);
  longint unsigned             clock;
  longint                      rtt;
  bit              [SEQ_W-1:0] seg_end;
  bit                          data;
  expect_t                     e;
  clock = clock_of(now());
  stamp = clock & STAMP_MASK;
  idle_limit = idle_bound(clock);
  sample_limit = sample_bound(clock);
  seg_end = segment_end(r);
  data = carries_data(r);
  e.issued = now();
  e.rec = r;
  e.result = sre_tcpm_model_core(
      int'(r.index),
      int'(r.signature),
      r.tag,
      r.insert_slot,
      r.lookup_slot,
      int'(r.dir),
      int'(r.flags),
      r.seq,
      r.ack,
      seg_end,
      int'(data),
      longint'(stamp),
      longint'(idle_limit),
      longint'(sample_limit),
      rtt
  );
  e.rtt = longint'(rtt);
  expected_q.push_back(e);
  return e;
endfunction

// Cycle count since reset and the initialization level
task automatic check_init(input bit init_done, input string name);
  since_release = was_reset ? 0 : since_release + 1;
  was_reset = 1'b0;
  if (init_done != (since_release >= longint'(INIT_CYCLES))) begin
    fail($sformatf("%s %0b in cycle %0d after reset", name, init_done, since_release));
  end
  if (since_release <= longint'(INIT_CYCLES)) init_checks++;
endtask

// Takes the record whose results are due in seen_cycle, if there is one
task automatic take_expected(input longint seen_cycle, output bit due, output expect_t e);
  while (expected_q.size() != 0 && expected_q[0].issued + LATENCY < seen_cycle) begin
    fail($sformatf("no decision for the record issued at %0d", expected_q[0].issued));
    void'(expected_q.pop_front());
  end
  due = expected_q.size() != 0 && expected_q[0].issued + LATENCY == seen_cycle;
  if (due) begin
    e = expected_q.pop_front();
    checked++;
  end
endtask

// -----------------------------------------------------------------------------
// Drivers
// -----------------------------------------------------------------------------
task automatic send(input tcp_flow f, input record_t r, output int result);
  r.insert_slot = slot_of(f, segment_end(r));
  r.lookup_slot = slot_of(f, r.ack);
  issue(r, result);
  @(posedge clk);
endtask

task automatic send_kind(input tcp_flow f, input bit dir, input int kind);
  int result;
  send(f, make_record(f, dir, kind), result);
endtask

// A disable for `gap` cycles, then an enable. Records of the disabled
// cycles are bubbles, and every entry and slot written before the enable
// is dead.
task automatic reenable(input int gap);
  idle(gap);
  enable_time = clock_of(now());
endtask

// The first record reaches the unit three cycles after the first ready
// cycle of the record port, so that is the earliest one driven.
task automatic start_after_reset(input longint unsigned base);
  rst_n <= 1'b1;
  release_cycle = now();
  clock_base = base;
  sre_tcpm_model_reset();
  last_use.delete();
  idle(INIT_CYCLES + 3);
endtask

// The clock starts close to the 41-bit wrap, as after 95 minutes of
// running, so stamps, ages and round-trip times wrap early in the test.
task automatic leave_first_reset();
  idle(4);
  idle_timeout   = IDLE_RESET;
  sample_timeout = SAMPLE_RESET;
  start_after_reset((64'd1 << STAMP_W) - 64'(20000 + rnd(20000)));
  enable_time = (clock_base - 64'(rnd(1 << 30))) & CLOCK_MASK;
endtask

// -----------------------------------------------------------------------------
// Directed cases
// -----------------------------------------------------------------------------
longint directed_misses;

// A directed case checks that the model took the path it was built for,
// so a stimulus that misses its hazard cannot pass unnoticed.
task automatic require(input string name, input int result, input int must, input int never);
  if ((result & must) != must || (result & never) != 0) begin
    directed_misses++;
    fail($sformatf(
         "directed case %s: model result %03h, built for %03h without %03h",
         name,
         result,
         must,
         never
         ));
  end
endtask

function automatic bit [CI-1:0] other_index(input bit [CI-1:0] index);
  return index + CI'(1 + rnd(CONN_ENTRIES - 1));
endfunction

function automatic record_t ack_of(input tcp_flow f, input bit dir, input bit [SEQ_W-1:0] ack);
  record_t r;
  r = base_record(f, dir);
  r.flags[ACK] = 1'b1;
  r.ack = ack;
  f.last_ack[dir] = ack;
  return r;
endfunction

// Cycles between two records of the directed flow: idle only, records of
// other connections only, or both, including untracked records of a
// connection that shares the directed flow's index.
task automatic fill(input int cycles, input int mode, input tcp_flow others[$]);
  for (int i = 0; i < cycles; i++) begin
    if (mode == 0 || (mode == 2 && chance(40))) begin
      idle(1);
    end else begin
      tcp_flow o;
      o = others[rnd(others.size())];
      send_kind(o, 1'(rnd(2)), chance(FILL_DATA_PERCENT) ? KIND_DATA : rnd(KINDS));
    end
  end
endtask

// A directed flow with three neighbours on other indices and one on its own
// index, opened and followed by a little traffic of the neighbours
task automatic start_pair_case(output tcp_flow c, output tcp_flow others[$]);
  bit [CI-1:0] index;
  reenable(1 + rnd(6));
  index = CI'(rnd64());
  c = directed_flow(index);
  others.delete();
  for (int k = 0; k < 3; k++) begin
    others.push_back(filler_flow(other_index(index), SIG_W'(rnd64())));
  end
  others.push_back(filler_flow(index, c.signature ^ SIG_W'(1 + rnd(16383))));
  open_flow(c);
  fill(rnd(4), 1, others);
endtask

// -----------------------------------------------------------------------------
// Random traffic
// -----------------------------------------------------------------------------
tcp_flow pool       [    $];
int      kind_weight[KINDS];

// A pool spreads its flows over a few connection indices, one to three
// flows on each, and over the slots from base to base + span - 1
task automatic new_pool(input int indices, input int per_index, input int base, input int span);
  pool.delete();
  for (int i = 0; i < indices; i++) begin
    int             flows;
    bit [   CI-1:0] index;
    bit [SIG_W-1:0] signature;
    index = CI'(rnd64());
    signature = SIG_W'(rnd64());
    flows = 1 + rnd(per_index);
    for (int k = 0; k < flows; k++) begin
      tcp_flow f;
      f = new_flow(index, signature);
      f.slot_base = base;
      f.slot_span = span;
      pool.push_back(f);
      signature = signature + SIG_W'(1 + rnd(100));
    end
  end
endtask

function automatic int pick_kind();
  int total;
  int pick;
  total = 0;
  foreach (kind_weight[k]) total += kind_weight[k];
  pick = rnd(total);
  foreach (kind_weight[k]) begin
    if (pick < kind_weight[k]) return k;
    pick -= kind_weight[k];
  end
  return KIND_DATA;
endfunction

// Most steps answer the last data segment of a flow from the other side,
// after a short round trip.
task automatic run_phase(input int records, input int gap_percent, input int locality,
                         input bit long_gaps);
  tcp_flow f;
  bit      dir;
  f   = pool[0];
  dir = 1'b0;
  for (int i = 0; i < records; i++) begin
    if (chance(gap_percent)) idle(chance(80) ? 1 : 2 + rnd(5));
    if (long_gaps && chance_permille(3)) idle(505 + rnd(16));
    if (chance_permille(4)) reenable(1 + rnd(6));
    if (chance_permille(10)) idle_timeout = pick_timeout(IDLE_RESET);
    if (chance_permille(10)) sample_timeout = pick_timeout(SAMPLE_RESET);
    if (chance(locality)) begin
      dir = chance(60) ? !dir : dir;
    end else begin
      f   = pool[rnd(pool.size())];
      dir = 1'(rnd(2));
    end
    send_kind(f, dir, pick_kind());
  end
endtask

task automatic reset_in_traffic();
  longint reset_cycle;
  int     cycles;
  int     records;
  records = 2 + rnd(6);
  for (int i = 0; i < records; i++) begin
    tcp_flow f;
    f = pool[rnd(pool.size())];
    send_kind(f, 1'(rnd(2)), rnd(KINDS));
  end
  reset_cycle = now();
  rst_n <= 1'b0;
  while (expected_q.size() != 0 && expected_q[$].issued + LATENCY >= reset_cycle) begin
    void'(expected_q.pop_back());
    dropped++;
  end
  hold_reset(cycles);
  start_after_reset(0);
  enable_time = clock_of(now());
  send_kind(pool[rnd(pool.size())], 1'(rnd(2)), KIND_SYN);
  $display("reset in traffic at %0d for %0d cycles", reset_cycle, cycles);
endtask

task automatic test_random(input longint target);
  int phase;
  phase = 0;
  while (stats[STAT_RECORDS] < target) begin
    int gap_percent;
    bit long_gaps;
    phase++;
    setup_phase(long_gaps);
    gap_percent = chance(40) ? 0 : rnd(60);
    run_phase(500 + rnd(2500), gap_percent, 20 + rnd(60), long_gaps);
    if (phase % 19 == 7) reset_in_traffic();
  end
  $display("random: %0d phases", phase);
endtask

// -----------------------------------------------------------------------------
// Start and end of a test
// -----------------------------------------------------------------------------
task automatic begin_test(output longint unsigned seed, output longint target);
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("records=%d", target)) target = 150000;
  if (!$value$plusargs("errors_shown=%d", errors_shown)) errors_shown = 20;
  rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'hBF58_476D_1CE4_E5B9);
  if (rng_state == 0) rng_state = 1;

  errors = 0;
  checked = 0;
  dropped = 0;
  init_checks = 0;
  directed_misses = 0;
  was_reset = 1'b0;
  since_release = 0;
  foreach (stats[s]) stats[s] = 0;
  sre_tcpm_model_init(CONN_ENTRIES, TRACK_SLOTS);
  rst_n = 1'b0;
endtask

task automatic end_test(input string name);
  idle(int'(LATENCY) + 3);

  for (int s = 0; s < STATS; s++) begin
    $display("  %-22s %8d (least %0d)", STAT_NAME[s], stats[s], STAT_MINIMUM[s]);
  end
  $display("checked %0d decisions, dropped %0d at resets, %0d initialization cycles", checked,
           dropped, init_checks);
  if (sre_tcpm_model_errors() != 0) begin
    fail($sformatf("the model reports %0d calls out of its range", sre_tcpm_model_errors()));
  end
  if (expected_q.size() != 0) fail("decisions left outstanding");
  if (checked + dropped != stats[STAT_RECORDS]) fail("decisions checked and records differ");
  for (int s = 0; s < STATS; s++) begin
    if (stats[s] < longint'(STAT_MINIMUM[s])) fail($sformatf("too few %s", STAT_NAME[s]));
  end
  if (init_checks < 2 * INIT_CYCLES) fail("initialization was not checked after two resets");
  if (errors == 0) begin
    $display("PASS");
  end else begin
    $display("FAIL %s: %0d errors", name, errors);
  end
  $finish;
endtask

`endif
