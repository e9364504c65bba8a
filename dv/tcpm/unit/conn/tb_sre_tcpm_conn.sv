// =============================================================================
// tb_sre_tcpm_conn.sv : connection table unit testbench against the model
// =============================================================================
`include "sre_tcpm_defs.vh"
`include "sre_tcpm_model_dpi.svh"

module tb_sre_tcpm_conn #(
    parameter int CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES
);

  localparam int CI = $clog2(CONN_ENTRIES);
  localparam int SIG_W = `SRE_TCPM_SIG_W;
  localparam int SEQ_W = `SRE_TCPM_SEQ_W;
  localparam int FLAGS_W = `SRE_TCPM_FLAGS_W;
  localparam int STAMP_W = `SRE_TCPM_STAMP_W;
  localparam int BOUND_W = `SRE_TCPM_BOUND_W;
  localparam longint LATENCY = `SRE_TCPM_HS_TO_CD;
  localparam int MODEL_SLOTS = `SRE_TCPM_TRACK_SLOTS;
  localparam int OUT_W = 10;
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

  localparam int FIN = `SRE_TCPM_FLAG_FIN;
  localparam int SYN = `SRE_TCPM_FLAG_SYN;
  localparam int RST = `SRE_TCPM_FLAG_RST;
  localparam int PSH = `SRE_TCPM_FLAG_PSH;
  localparam int ACK = `SRE_TCPM_FLAG_ACK;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit ports
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic               hs_active;
  logic [     CI-1:0] hs_conn_index;
  logic [  SIG_W-1:0] hs_signature;
  logic               hs_dir;
  logic [FLAGS_W-1:0] hs_flags;
  logic [  SEQ_W-1:0] hs_seq;
  logic [  SEQ_W-1:0] hs_ack;
  logic [  SEQ_W-1:0] hs_end;
  logic               hs_data;
  logic [STAMP_W-1:0] hs_time;
  logic [BOUND_W-1:0] hs_idle_bound;

  logic               cd_valid;
  logic               cd_held;
  logic               cd_install;
  logic               cd_replace;
  logic               cd_untracked;
  logic               cd_dup_ack;
  logic               cd_retrans;
  logic               cd_insert;
  logic               cd_lookup;
  logic               cd_sample_ok;
  logic               conn_init_done;

  sre_tcpm_conn #(
      .CONN_ENTRIES(CONN_ENTRIES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hs_active     (hs_active),
      .hs_conn_index (hs_conn_index),
      .hs_signature  (hs_signature),
      .hs_dir        (hs_dir),
      .hs_flags      (hs_flags),
      .hs_seq        (hs_seq),
      .hs_ack        (hs_ack),
      .hs_end        (hs_end),
      .hs_data       (hs_data),
      .hs_time       (hs_time),
      .hs_idle_bound (hs_idle_bound),
      .cd_valid      (cd_valid),
      .cd_held       (cd_held),
      .cd_install    (cd_install),
      .cd_replace    (cd_replace),
      .cd_untracked  (cd_untracked),
      .cd_dup_ack    (cd_dup_ack),
      .cd_retrans    (cd_retrans),
      .cd_insert     (cd_insert),
      .cd_lookup     (cd_lookup),
      .cd_sample_ok  (cd_sample_ok),
      .conn_init_done(conn_init_done)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // Records and flows
  // ---------------------------------------------------------------------------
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

  // Slot numbers only feed the model's tracker here, so any function of the
  // tag and the value will do.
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
    f.slot_span = MODEL_SLOTS;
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

  // ---------------------------------------------------------------------------
  // Record kinds
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // Control values and bounds
  // ---------------------------------------------------------------------------
  // The testbench plays the CSR block: a clock counter, the enable time and
  // both timeouts, turned into the idle bound of each record.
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

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  localparam int STAT_RECORDS = 0;
  localparam int STAT_HELD = 1;
  localparam int STAT_RST = 2;
  localparam int STAT_RESTART = 3;
  localparam int STAT_INSTALL = 4;
  localparam int STAT_INSTALL_OVER = 5;
  localparam int STAT_UNTRACKED = 6;
  localparam int STAT_IGNORED = 7;
  localparam int STAT_DUP_ACK = 8;
  localparam int STAT_RETRANS = 9;
  localparam int STAT_INSERT = 10;
  localparam int STAT_LOOKUP = 11;
  localparam int STAT_SAMPLE_OK = 12;
  localparam int STAT_KARN_BLOCK = 13;
  localparam int STAT_DISTANCE = 14;
  localparam int STATS = STAT_DISTANCE + 6;

  // Least count of each statistic for a pass. Distances count records that
  // follow an earlier record of the same index by 1 to 6 cycles.
  localparam int STAT_MINIMUM[STATS] = '{
      100000,
      20000,
      3000,
      3000,
      10000,
      5000,
      5000,
      1500,
      1500,
      3000,
      20000,
      20000,
      15000,
      1500,
      30000,
      5000,
      1500,
      1200,
      1000,
      1000
  };

  string STAT_NAME[STATS] = '{
      "records",
      "held",
      "rst",
      "restarts",
      "installs",
      "installs over valid",
      "untracked",
      "ignored",
      "duplicate acks",
      "retransmissions",
      "inserts",
      "lookups",
      "sample allowed",
      "sample blocked",
      "index distance 1",
      "index distance 2",
      "index distance 3",
      "index distance 4",
      "index distance 5",
      "index distance 6"
  };

  longint stats[STATS];
  longint last_on_index[longint];

  function automatic void tally(input record_t r, input int result);
    stats[STAT_RECORDS]++;
    if ((result & RES_HELD) != 0) begin
      if (r.flags[RST]) stats[STAT_RST]++;
      else if ((result & RES_REPLACE) != 0) stats[STAT_RESTART]++;
      else stats[STAT_HELD]++;
    end else if ((result & RES_INSTALL) != 0) begin
      stats[STAT_INSTALL]++;
      if ((result & RES_REPLACE) != 0) stats[STAT_INSTALL_OVER]++;
    end else if ((result & RES_UNTRACKED) != 0) begin
      stats[STAT_UNTRACKED]++;
    end else begin
      stats[STAT_IGNORED]++;
    end
    if ((result & RES_DUP_ACK) != 0) stats[STAT_DUP_ACK]++;
    if ((result & RES_RETRANS) != 0) stats[STAT_RETRANS]++;
    if ((result & RES_INSERT) != 0) stats[STAT_INSERT]++;
    if ((result & RES_LOOKUP) != 0) stats[STAT_LOOKUP]++;
    if ((result & RES_SAMPLE_OK) != 0) stats[STAT_SAMPLE_OK]++;
    if ((result & (RES_HELD | RES_LOOKUP | RES_SAMPLE_OK)) == (RES_HELD | RES_LOOKUP)) begin
      stats[STAT_KARN_BLOCK]++;
    end
    if (last_on_index.exists(longint'(r.index))) begin
      longint distance;
      distance = now() - last_on_index[longint'(r.index)];
      if (distance >= 1 && distance <= 6) stats[STAT_DISTANCE+int'(distance)-1]++;
    end
    last_on_index[longint'(r.index)] = now();
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  typedef struct {
    longint  issued;
    int      result;
    record_t rec;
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

  function automatic bit [OUT_W-1:0] expected_outputs(input int result);
    return {
      1'b1,
      (result & RES_HELD) != 0,
      (result & RES_INSTALL) != 0,
      (result & RES_REPLACE) != 0,
      (result & RES_UNTRACKED) != 0,
      (result & RES_DUP_ACK) != 0,
      (result & RES_RETRANS) != 0,
      (result & RES_INSERT) != 0,
      (result & RES_LOOKUP) != 0,
      (result & RES_SAMPLE_OK) != 0
    };
  endfunction

  function automatic string describe(input record_t r);
    return $sformatf(
        "index %0h sig %0h dir %0d flags %02h seq %08h ack %08h payload %0d",
        r.index,
        r.signature,
        r.dir,
        r.flags,
        r.seq,
        r.ack,
        r.payload
    );
  endfunction

  // The monitor reads each cycle's values at the edge that ends it. Outputs
  // are free in the first cycle of a reset, because they are registered and
  // cleared at its first edge.
  always @(posedge clk) begin
    longint             seen_cycle;
    bit     [OUT_W-1:0] seen;
    seen_cycle = now() - 1;
    seen = {
      cd_valid,
      cd_held,
      cd_install,
      cd_replace,
      cd_untracked,
      cd_dup_ack,
      cd_retrans,
      cd_insert,
      cd_lookup,
      cd_sample_ok
    };

    if (!rst_n) begin
      if (was_reset && seen != '0) fail($sformatf("outputs %b during reset", seen));
      was_reset = 1'b1;
    end else begin
      since_release = was_reset ? 0 : since_release + 1;
      was_reset = 1'b0;

      // initialization level
      if (conn_init_done != (since_release >= longint'(CONN_ENTRIES))) begin
        fail($sformatf("conn_init_done %0b in cycle %0d after reset", conn_init_done, since_release
             ));
      end
      if (since_release <= longint'(CONN_ENTRIES)) init_checks++;

      // decisions
      while (expected_q.size() != 0 && expected_q[0].issued + LATENCY < seen_cycle) begin
        fail($sformatf("no decision for the record issued at %0d", expected_q[0].issued));
        void'(expected_q.pop_front());
      end
      if (expected_q.size() != 0 && expected_q[0].issued + LATENCY == seen_cycle) begin
        expect_t             e;
        bit      [OUT_W-1:0] want;
        e = expected_q.pop_front();
        want = expected_outputs(e.result);
        checked++;
        if (seen != want) begin
          fail($sformatf(
               "record at %0d (%s): decision %b, model %b", e.issued, describe(e.rec), seen, want));
        end
      end else if (seen != '0) begin
        fail($sformatf("outputs %b for a bubble", seen));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // Called just after an edge, each task drives the cycle that follows and
  // waits for its end.
  task automatic issue(input record_t r, output int result);
    longint unsigned             clock;
    longint unsigned             stamp;
    longint unsigned             idle_limit;
    longint unsigned             sample_limit;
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
    expected_q.push_back(e);
    tally(r, e.result);

    hs_active     <= 1'b1;
    hs_conn_index <= r.index;
    hs_signature  <= r.signature;
    hs_dir        <= r.dir;
    hs_flags      <= r.flags;
    hs_seq        <= r.seq;
    hs_ack        <= r.ack;
    hs_end        <= seg_end;
    hs_data       <= data;
    hs_time       <= STAMP_W'(stamp);
    hs_idle_bound <= BOUND_W'(idle_limit);
    result = e.result;
  endtask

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

  // Bubbles carry random payload, which the unit must ignore
  task automatic idle(input int cycles);
    repeat (cycles) begin
      hs_active     <= 1'b0;
      hs_conn_index <= CI'(rnd64());
      hs_signature  <= SIG_W'(rnd64());
      hs_dir        <= 1'(rnd64());
      hs_flags      <= FLAGS_W'(rnd64());
      hs_seq        <= SEQ_W'(rnd64());
      hs_ack        <= SEQ_W'(rnd64());
      hs_end        <= SEQ_W'(rnd64());
      hs_data       <= 1'(rnd64());
      hs_time       <= STAMP_W'(rnd64());
      hs_idle_bound <= BOUND_W'(rnd64());
      @(posedge clk);
    end
  endtask

  // A disable for `gap` cycles, then an enable. Records of the disabled
  // cycles are bubbles, and every entry written before the enable is dead.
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
    last_on_index.delete();
    idle(CONN_ENTRIES + 3);
  endtask

  task automatic reset_in_traffic(input tcp_flow pool[$]);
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
    cycles = 1 + rnd(3);
    idle(cycles);
    start_after_reset(0);
    enable_time = clock_of(now());
    send_kind(pool[rnd(pool.size())], 1'(rnd(2)), KIND_SYN);
    $display("reset in traffic at %0d for %0d cycles", reset_cycle, cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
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

  task automatic open_flow(input tcp_flow f);
    record_t r;
    int      result;
    r = make_record(f, 1'b0, KIND_SYN);
    send(f, r, result);
    require("handshake SYN", result, RES_INSTALL | RES_INSERT, 0);
    r = make_record(f, 1'b1, KIND_SYN_ACK);
    send(f, r, result);
    require("handshake SYN-ACK", result, RES_HELD | RES_INSERT | RES_LOOKUP, 0);
    r = base_record(f, 1'b0);
    r.flags[ACK] = 1'b1;
    r.ack = f.next_seq[1];
    send(f, r, result);
    require("handshake ACK", result, RES_HELD | RES_LOOKUP, 0);
  endtask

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
        send_kind(o, 1'(rnd(2)), chance(50) ? KIND_DATA : rnd(KINDS));
      end
    end
  endtask

  function automatic record_t ack_of(input tcp_flow f, input bit dir, input bit [SEQ_W-1:0] ack);
    record_t r;
    r = base_record(f, dir);
    r.flags[ACK] = 1'b1;
    r.ack = ack;
    f.last_ack[dir] = ack;
    return r;
  endfunction

  // A data segment and its acknowledgment, a duplicate acknowledgment, and a
  // retransmission ahead of its acknowledgment, each pair at distances 1 to 6
  // with idle cycles and other connections between them.
  task automatic test_meeting_pairs();
    for (int distance = 1; distance <= 6; distance++) begin
      for (int mode = 0; mode < 3; mode++) begin
        tcp_flow             c;
        tcp_flow             others  [$];
        record_t             r;
        record_t             segment;
        int                  result;
        bit      [   CI-1:0] index;
        bit      [SEQ_W-1:0] acked;
        string               name;

        name = $sformatf("distance %0d fill %0d", distance, mode);
        reenable(1 + rnd(6));
        index = CI'(rnd64());
        c = new_flow(index, SIG_W'(rnd64()));
        others.delete();
        for (int k = 0; k < 3; k++) begin
          others.push_back(new_flow(other_index(index), SIG_W'(rnd64())));
        end
        others.push_back(new_flow(index, c.signature ^ SIG_W'(1 + rnd(16383))));
        open_flow(c);
        fill(rnd(4), 1, others);

        // data, then its ACK
        segment = make_record(c, 1'b0, KIND_DATA);
        send(c, segment, result);
        require({name, " data"}, result, RES_HELD | RES_INSERT, RES_RETRANS);
        fill(distance - 1, mode, others);
        acked = c.next_seq[0];
        send(c, ack_of(c, 1'b1, acked), result);
        require({name, " ACK of data"}, result, RES_HELD | RES_LOOKUP | RES_SAMPLE_OK, RES_DUP_ACK);

        // the same ACK again
        fill(distance - 1, mode, others);
        send(c, ack_of(c, 1'b1, acked), result);
        require({name, " duplicate ACK"}, result, RES_HELD | RES_LOOKUP | RES_DUP_ACK, 0);

        // retransmission, then the ACK of the retransmitted segment
        segment = make_record(c, 1'b0, KIND_DATA);
        send(c, segment, result);
        fill(rnd(3), mode, others);
        segment.flags[PSH] = chance(50);
        send(c, segment, result);
        require({name, " retransmission"}, result, RES_HELD | RES_RETRANS, RES_INSERT);
        fill(distance - 1, mode, others);
        send(c, ack_of(c, 1'b1, c.next_seq[0]), result);
        require({name, " ACK after retransmission"}, result, RES_HELD | RES_LOOKUP, RES_SAMPLE_OK);

        // new data behind the cleared Karn mark is timed again
        r = make_record(c, 1'b0, KIND_DATA);
        r.flags[ACK] = 1'b0;
        send(c, r, result);
        require({name, " data after Karn"}, result, RES_HELD | RES_INSERT, 0);
        fill(distance - 1, mode, others);
        send(c, ack_of(c, 1'b1, c.next_seq[0]), result);
        require({name, " ACK after Karn"}, result, RES_HELD | RES_LOOKUP | RES_SAMPLE_OK, 0);

        // piggybacked data and ACK
        fill(distance - 1, mode, others);
        r = make_record(c, 1'b1, KIND_DATA);
        r.flags[ACK] = 1'b1;
        r.ack = c.next_seq[0];
        send(c, r, result);
        require({name, " piggybacked data"}, result, RES_HELD | RES_INSERT | RES_LOOKUP, 0);
      end
    end
  endtask

  // Close both ways, then reuse the tuple with a lower and a higher ISN and
  // repeat the SYN, with the steps 1 to 6 cycles apart
  task automatic test_close_and_reuse();
    for (int distance = 1; distance <= 6; distance++) begin
      tcp_flow          c;
      tcp_flow          newcomer;
      tcp_flow          others   [$];
      record_t          r;
      int               result;
      bit      [CI-1:0] index;
      string            name;

      name = $sformatf("reuse distance %0d", distance);
      reenable(1 + rnd(6));
      index = CI'(rnd64());
      c = new_flow(index, SIG_W'(rnd64()));
      newcomer = new_flow(index, c.signature ^ SIG_W'(1 + rnd(16383)));
      others.delete();
      others.push_back(new_flow(other_index(index), SIG_W'(rnd64())));
      open_flow(c);
      send_kind(c, 1'b0, KIND_DATA);

      // another connection on the index is untracked while the entry lives
      fill(distance - 1, 2, others);
      send(newcomer, make_record(newcomer, 1'b0, KIND_SYN), result);
      require({name, " newcomer blocked"}, result, RES_UNTRACKED, RES_INSTALL);

      // FIN both ways
      fill(distance - 1, 2, others);
      send(c, make_record(c, 1'b0, KIND_FIN), result);
      require({name, " first FIN"}, result, RES_HELD, 0);
      fill(distance - 1, 2, others);
      send(c, make_record(c, 1'b1, KIND_FIN), result);
      require({name, " second FIN"}, result, RES_HELD, 0);

      // reuse with a lower ISN restarts the connection
      fill(distance - 1, 2, others);
      r = base_record(c, 1'b0);
      r.seq = c.next_seq[0] - 32'h1000_0000;
      r.flags[SYN] = 1'b1;
      c.isn[0] = r.seq;
      c.seg_count[0] = 0;
      remember(c, r);
      send(c, r, result);
      require({name, " lower ISN"}, result, RES_HELD | RES_REPLACE | RES_INSERT, RES_RETRANS);

      // the same SYN again is a retransmission
      fill(distance - 1, 2, others);
      send(c, r, result);
      require({name, " repeated SYN"}, result, RES_HELD | RES_RETRANS, RES_REPLACE);

      // a higher ISN restarts it again
      fill(distance - 1, 2, others);
      r.seq = r.seq + 32'h2000_0000;
      c.isn[0] = r.seq;
      c.seg_count[0] = 0;
      remember(c, r);
      send(c, r, result);
      require({name, " higher ISN"}, result, RES_HELD | RES_REPLACE | RES_INSERT, 0);

      // FIN both ways, then the other connection takes the entry
      fill(distance - 1, 2, others);
      send(c, make_record(c, 1'b0, KIND_FIN), result);
      fill(distance - 1, 2, others);
      send(c, make_record(c, 1'b1, KIND_FIN), result);
      fill(distance - 1, 2, others);
      send(newcomer, make_record(newcomer, 1'b0, KIND_SYN), result);
      require({name, " install over closed"}, result, RES_INSTALL | RES_REPLACE, 0);

      // RST frees it, and a second RST finds nothing
      fill(distance - 1, 2, others);
      send(newcomer, make_record(newcomer, 1'b1, KIND_RST), result);
      require({name, " RST"}, result, RES_HELD, RES_INSERT | RES_LOOKUP);
      fill(distance - 1, 2, others);
      send(newcomer, make_record(newcomer, 1'b0, KIND_RST), result);
      require({name, " RST on a free entry"}, result, 0,
              RES_HELD | RES_INSTALL | RES_UNTRACKED | RES_INSERT);
    end
  endtask

  // Entries around the idle limit of one timeout unit, entries written just
  // before an enable, and a zero idle timeout
  task automatic test_aging();
    tcp_flow         c;
    int              result;
    longint unsigned saved_idle;
    saved_idle = idle_timeout;

    // the table is still empty, and each age takes an index of its own
    if (since_enable(clock_of(now())) < 1024) idle(1024);
    idle_timeout = 1;
    for (int age = 508; age <= 516; age++) begin
      c = new_flow(CI'(age), SIG_W'(rnd64()));
      send_kind(c, 1'b0, KIND_SYN);
      idle(age - 1);
      send(c, make_record(c, 1'b0, KIND_DATA), result);
      require($sformatf("idle age %0d", age), result, age <= 512 ? RES_HELD : RES_INSTALL, 0);
    end

    idle_timeout = saved_idle;
    for (int gap = 1; gap <= 6; gap++) begin
      reenable(1);
      c = new_flow(CI'(rnd64()), SIG_W'(rnd64()));
      send_kind(c, 1'b0, KIND_SYN);
      reenable(gap);
      send(c, make_record(c, 1'b0, KIND_DATA), result);
      require($sformatf("enable between records %0d cycles apart", gap + 1), result,
              RES_INSTALL | RES_REPLACE, 0);
    end

    idle_timeout = 0;
    for (int distance = 1; distance <= 6; distance++) begin
      c = new_flow(CI'(rnd64()), SIG_W'(rnd64()));
      send_kind(c, 1'b0, KIND_SYN);
      idle(distance - 1);
      send(c, make_record(c, 1'b0, KIND_DATA), result);
      require($sformatf("zero idle timeout at distance %0d", distance), result,
              RES_INSTALL | RES_REPLACE, 0);
    end
    idle_timeout = saved_idle;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  tcp_flow pool       [    $];
  int      kind_weight[KINDS];

  // A pool spreads its flows over a few indices, one to three flows on each
  task automatic new_pool(input int indices, input int per_index);
    pool.delete();
    for (int i = 0; i < indices; i++) begin
      int             flows;
      bit [   CI-1:0] index;
      bit [SIG_W-1:0] signature;
      index = CI'(rnd64());
      signature = SIG_W'(rnd64());
      flows = 1 + rnd(per_index);
      for (int k = 0; k < flows; k++) begin
        pool.push_back(new_flow(index, signature));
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

  task automatic test_random(input longint target);
    int phase;
    phase = 0;
    while (stats[STAT_RECORDS] < target) begin
      int style;
      int gap_percent;
      bit long_gaps;
      phase++;
      new_pool(1 + rnd(chance(30) ? 2 : 6), 1 + rnd(3));

      // bulk data, connection churn, or garbage
      style = rnd(3);
      kind_weight = '{35, 30, 10, 5, 4, 5, 3, 8};
      if (style == 1) kind_weight = '{20, 20, 8, 15, 10, 12, 10, 5};
      if (style == 2) kind_weight = '{20, 15, 10, 10, 5, 5, 5, 30};

      idle_timeout = pick_timeout(IDLE_RESET);
      sample_timeout = pick_timeout(SAMPLE_RESET);
      long_gaps = idle_timeout == 1 && chance(50);
      gap_percent = chance(40) ? 0 : rnd(60);
      run_phase(500 + rnd(2500), gap_percent, 20 + rnd(60), long_gaps);
      if (phase % 19 == 7) reset_in_traffic(pool);
    end
    $display("random: %0d phases", phase);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned seed;
    longint          target;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("records=%d", target)) target = 150000;
    if (!$value$plusargs("errors_shown=%d", errors_shown)) errors_shown = 20;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
    $display("tb_sre_tcpm_conn: %0d entries, seed %0d, %0d records", CONN_ENTRIES, seed, target);
    $display(
        "decision bits: valid held install replace untracked dup_ack retrans insert lookup sample_ok");

    errors = 0;
    checked = 0;
    dropped = 0;
    init_checks = 0;
    directed_misses = 0;
    was_reset = 1'b0;
    since_release = 0;
    foreach (stats[s]) stats[s] = 0;
    sre_tcpm_model_init(CONN_ENTRIES, MODEL_SLOTS);

    rst_n = 1'b0;
    hs_active = 1'b0;
    idle(4);

    // The clock starts close to the 41-bit wrap, as after 95 minutes of
    // running, so stamps and ages wrap early in the test.
    idle_timeout   = IDLE_RESET;
    sample_timeout = SAMPLE_RESET;
    start_after_reset((64'd1 << STAMP_W) - 64'(20000 + rnd(20000)));
    enable_time = (clock_base - 64'(rnd(1 << 30))) & CLOCK_MASK;

    test_aging();
    test_meeting_pairs();
    test_close_and_reuse();
    $display("directed: %0d records, %0d missed their case", stats[STAT_RECORDS], directed_misses);
    test_random(target);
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
    if (init_checks < 2 * CONN_ENTRIES) fail("initialization was not checked after two resets");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL tb_sre_tcpm_conn: %0d errors", errors);
    end
    $finish;
  end

endmodule
