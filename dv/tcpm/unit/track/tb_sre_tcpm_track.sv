// =============================================================================
// tb_sre_tcpm_track.sv : segment tracker unit testbench against the model
// =============================================================================
`include "sre_tcpm_defs.vh"
`include "sre_tcpm_model_dpi.svh"

module tb_sre_tcpm_track #(
    parameter int TRACK_SLOTS = `SRE_TCPM_TRACK_SLOTS
);

  localparam int SI = $clog2(TRACK_SLOTS);
  localparam int CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES;
  localparam longint CD_DELAY = `SRE_TCPM_HS_TO_CD;
  localparam longint LATENCY = `SRE_TCPM_HS_TO_KD;
  localparam int INIT_CYCLES = TRACK_SLOTS;
  localparam int FILL_DATA_PERCENT = 60;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  localparam int STAT_RECORDS = 0;
  localparam int STAT_INSERT = 1;
  localparam int STAT_LOOKUP = 2;
  localparam int STAT_SAMPLE = 3;
  localparam int STAT_NO_SAMPLE = 4;
  localparam int STAT_COLLISION = 5;
  localparam int STAT_RETRANS = 6;
  localparam int STAT_UNTRACKED = 7;
  localparam int STAT_BOTH = 8;
  localparam int STAT_RTT = 9;
  localparam int STAT_DISTANCE = STAT_RTT + 6;
  localparam int STATS = STAT_DISTANCE + 6;

  // Least count of each statistic for a pass. A round-trip time of 1 to 6
  // counts samples whose segment was inserted that many cycles earlier, and
  // a slot distance counts operations that follow an earlier operation on the
  // same slot of the same bank by 1 to 6 cycles.
  localparam int STAT_MINIMUM[STATS] = '{
      100000,
      20000,
      25000,
      5000,
      20000,
      7000,
      3000,
      5000,
      15000,
      1500,
      700,
      300,
      200,
      150,
      120,
      10000,
      6000,
      3000,
      2000,
      1500,
      1200
  };

  string STAT_NAME[STATS] = '{
      "records",
      "inserts",
      "lookups",
      "samples",
      "lookups without sample",
      "collisions",
      "retransmissions",
      "untracked",
      "insert and lookup",
      "round trip 1",
      "round trip 2",
      "round trip 3",
      "round trip 4",
      "round trip 5",
      "round trip 6",
      "slot distance 1",
      "slot distance 2",
      "slot distance 3",
      "slot distance 4",
      "slot distance 5",
      "slot distance 6"
  };

  `include "sre_tcpm_unit_flows.svh"

  // ---------------------------------------------------------------------------
  // Unit ports
  // ---------------------------------------------------------------------------
  logic               hs_active;
  logic               hs_dir;
  logic [       31:0] hs_tag;
  logic [     SI-1:0] hs_insert_index;
  logic [     SI-1:0] hs_lookup_index;
  logic [  SEQ_W-1:0] hs_end;
  logic [  SEQ_W-1:0] hs_ack;
  logic [STAMP_W-1:0] hs_time;
  logic [BOUND_W-1:0] hs_sample_bound;

  logic               cd_valid;
  logic               cd_insert;
  logic               cd_lookup;
  logic               cd_sample_ok;

  logic               kd_sample;
  logic [STAMP_W-1:0] kd_rtt;
  logic               kd_collision;
  logic               track_init_done;

  sre_tcpm_track #(
      .TRACK_SLOTS(TRACK_SLOTS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .hs_active      (hs_active),
      .hs_dir         (hs_dir),
      .hs_tag         (hs_tag),
      .hs_insert_index(hs_insert_index),
      .hs_lookup_index(hs_lookup_index),
      .hs_end         (hs_end),
      .hs_ack         (hs_ack),
      .hs_time        (hs_time),
      .hs_sample_bound(hs_sample_bound),
      .cd_valid       (cd_valid),
      .cd_insert      (cd_insert),
      .cd_lookup      (cd_lookup),
      .cd_sample_ok   (cd_sample_ok),
      .kd_sample      (kd_sample),
      .kd_rtt         (kd_rtt),
      .kd_collision   (kd_collision),
      .track_init_done(track_init_done)
  );

  // ---------------------------------------------------------------------------
  // Tally
  // ---------------------------------------------------------------------------
  function automatic void tally(input record_t r, input int result, input longint rtt);
    stats[STAT_RECORDS]++;
    if ((result & RES_INSERT) != 0) begin
      stats[STAT_INSERT]++;
      count_distance(longint'(r.dir) * TRACK_SLOTS + longint'(r.insert_slot));
    end
    if ((result & RES_LOOKUP) != 0) begin
      stats[STAT_LOOKUP]++;
      count_distance(longint'(!r.dir) * TRACK_SLOTS + longint'(r.lookup_slot));
      if ((result & RES_SAMPLE) == 0) stats[STAT_NO_SAMPLE]++;
    end
    if ((result & RES_SAMPLE) != 0) begin
      stats[STAT_SAMPLE]++;
      if (rtt >= 1 && rtt <= 6) stats[STAT_RTT+int'(rtt)-1]++;
    end
    if ((result & RES_COLLISION) != 0) stats[STAT_COLLISION]++;
    if ((result & RES_RETRANS) != 0) stats[STAT_RETRANS]++;
    if ((result & RES_UNTRACKED) != 0) stats[STAT_UNTRACKED]++;
    if ((result & (RES_INSERT | RES_LOOKUP)) == (RES_INSERT | RES_LOOKUP)) stats[STAT_BOTH]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  function automatic string describe(input record_t r);
    return $sformatf(
        "tag %08h dir %0d flags %02h seq %08h ack %08h payload %0d insert slot %0d lookup slot %0d",
        r.tag,
        r.dir,
        r.flags,
        r.seq,
        r.ack,
        r.payload,
        r.insert_slot,
        r.lookup_slot
    );
  endfunction

  // The monitor reads each cycle's values at the edge that ends it. Outputs
  // are free in the first cycle of a reset, because they are registered and
  // cleared at its first edge.
  always @(posedge clk) begin
    longint          seen_cycle;
    bit              due;
    expect_t         e;
    bit              sample;
    bit              collision;
    longint unsigned rtt;
    string           what;
    seen_cycle = now() - 1;

    if (!rst_n) begin
      if (was_reset && (kd_sample || kd_collision || kd_rtt != '0)) begin
        fail($sformatf(
             "sample %0b rtt %0d collision %0b during reset", kd_sample, kd_rtt, kd_collision));
      end
      was_reset = 1'b1;
    end else begin
      check_init(track_init_done, "track_init_done");

      // decisions
      take_expected(seen_cycle, due, e);
      if (due) begin
        what = describe(e.rec);
        sample = (e.result & RES_SAMPLE) != 0;
        collision = (e.result & RES_COLLISION) != 0;
        rtt = sample ? e.rtt : 0;
        if (kd_sample != sample || kd_collision != collision || 64'(kd_rtt) != rtt) begin
          fail($sformatf(
               "record at %0d (%s): sample %0b rtt %0d collision %0b, model %0b %0d %0b",
               e.issued,
               what,
               kd_sample,
               kd_rtt,
               kd_collision,
               sample,
               rtt,
               collision
               ));
        end
      end else if (kd_sample || kd_collision || kd_rtt != '0) begin
        fail($sformatf(
             "sample %0b rtt %0d collision %0b for a bubble", kd_sample, kd_rtt, kd_collision));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // Called just after an edge, each task drives the cycle that follows and
  // waits for its end. The connection decision of a record is driven four
  // cycles after its hash results, from the model bits of the same record.
  typedef struct {
    longint cycle;
    bit     valid;
    bit     insert;
    bit     lookup;
    bit     sample_ok;
  } decision_t;

  decision_t decision_line[8];

  task automatic drive_decision(input decision_t now_decision);
    decision_t d;
    d = decision_line[int'((now()-CD_DELAY)&7)];
    if (d.cycle != now() - CD_DELAY) d = '{default: 0};
    cd_valid     <= d.valid;
    cd_insert    <= d.insert;
    cd_lookup    <= d.lookup;
    cd_sample_ok <= d.sample_ok;
    decision_line[int'(now()&7)] = now_decision;
  endtask

  task automatic forget_decisions();
    foreach (decision_line[k]) decision_line[k] = '{cycle: -1, default: 0};
  endtask

  task automatic issue(input record_t r, output int result);
    expect_t         e;
    decision_t       d;
    longint unsigned stamp;
    longint unsigned idle_limit;
    longint unsigned sample_limit;
    e = predict(r, stamp, idle_limit, sample_limit);
    tally(r, e.result, e.rtt);

    hs_active       <= 1'b1;
    hs_dir          <= r.dir;
    hs_tag          <= r.tag;
    hs_insert_index <= SI'(r.insert_slot);
    hs_lookup_index <= SI'(r.lookup_slot);
    hs_end          <= segment_end(r);
    hs_ack          <= r.ack;
    hs_time         <= STAMP_W'(stamp);
    hs_sample_bound <= BOUND_W'(sample_limit);
    d.cycle = now();
    d.valid = 1'b1;
    d.insert = (e.result & RES_INSERT) != 0;
    d.lookup = (e.result & RES_LOOKUP) != 0;
    d.sample_ok = (e.result & RES_SAMPLE_OK) != 0;
    drive_decision(d);
    result = e.result;
  endtask

  // Bubbles carry random payload, which the unit must ignore
  task automatic idle(input int cycles);
    repeat (cycles) begin
      hs_active       <= 1'b0;
      hs_dir          <= 1'(rnd64());
      hs_tag          <= 32'(rnd64());
      hs_insert_index <= SI'(rnd64());
      hs_lookup_index <= SI'(rnd64());
      hs_end          <= SEQ_W'(rnd64());
      hs_ack          <= SEQ_W'(rnd64());
      hs_time         <= STAMP_W'(rnd64());
      hs_sample_bound <= BOUND_W'(rnd64());
      drive_decision('{cycle: now(), default: 0});
      @(posedge clk);
    end
  endtask

  // The decision of a record in flight still reaches the unit in the first
  // cycle of the reset, as the connection table's registered outputs would.
  task automatic hold_reset(output int cycles);
    idle(1);
    forget_decisions();
    cycles = 1 + rnd(3);
    idle(cycles - 1);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // Flows of the directed cases keep slot 0 of both banks to themselves, and
  // every other flow keeps out of it.
  function automatic tcp_flow directed_flow(input bit [CI-1:0] index);
    tcp_flow f;
    f = new_flow(index, SIG_W'(rnd64()));
    f.slot_base = 0;
    f.slot_span = 1;
    return f;
  endfunction

  function automatic tcp_flow filler_flow(input bit [CI-1:0] index,
                                          input bit [SIG_W-1:0] signature);
    tcp_flow f;
    f = new_flow(index, signature);
    f.slot_base = 1;
    f.slot_span = TRACK_SLOTS - 1;
    return f;
  endfunction

  function automatic record_t data_of(input tcp_flow f, input bit dir);
    record_t r;
    r = base_record(f, dir);
    r.payload = payload_length();
    r.flags[PSH] = chance(50);
    remember(f, r);
    return r;
  endfunction

  // The SYN keeps the flow's ISN, so a case can place later segment ends
  task automatic open_flow(input tcp_flow f);
    record_t r;
    int      result;
    r = base_record(f, 1'b0);
    r.seq = f.isn[0];
    r.flags[SYN] = 1'b1;
    f.seg_count[0] = 0;
    remember(f, r);
    send(f, r, result);
    require("handshake SYN", result, RES_INSTALL | RES_INSERT, 0);
    r = make_record(f, 1'b1, KIND_SYN_ACK);
    send(f, r, result);
    require("handshake SYN-ACK", result, RES_HELD | RES_INSERT | RES_SAMPLE, 0);
    send(f, ack_of(f, 1'b0, f.next_seq[1]), result);
    require("handshake ACK", result, RES_HELD | RES_SAMPLE, 0);
  endtask

  // A data segment and its acknowledgment, a duplicate acknowledgment, a
  // retransmission ahead of its acknowledgment, and two segments on one
  // slot, each pair at distances 1 to 6 with idle cycles and other
  // connections between them.
  task automatic test_meeting_pairs();
    for (int distance = 1; distance <= 6; distance++) begin
      for (int mode = 0; mode < 3; mode++) begin
        tcp_flow             c;
        tcp_flow             others    [$];
        record_t             segment;
        int                  result;
        bit      [SEQ_W-1:0] first_end;
        string               name;

        name = $sformatf("distance %0d fill %0d", distance, mode);
        start_pair_case(c, others);

        // data, then its ACK
        send(c, data_of(c, 1'b0), result);
        require({name, " data"}, result, RES_INSERT, 0);
        fill(distance - 1, mode, others);
        send(c, ack_of(c, 1'b1, c.next_seq[0]), result);
        require({name, " ACK of data"}, result, RES_LOOKUP | RES_SAMPLE, 0);

        // the same ACK again finds the slot freed
        fill(distance - 1, mode, others);
        send(c, ack_of(c, 1'b1, c.next_seq[0]), result);
        require({name, " duplicate ACK"}, result, RES_LOOKUP | RES_DUP_ACK, RES_SAMPLE);

        // a retransmission, then its ACK, which matches without a sample
        segment = data_of(c, 1'b0);
        send(c, segment, result);
        fill(rnd(3), mode, others);
        send(c, segment, result);
        require({name, " retransmission"}, result, RES_RETRANS, RES_INSERT);
        fill(distance - 1, mode, others);
        send(c, ack_of(c, 1'b1, c.next_seq[0]), result);
        require({name, " ACK after retransmission"}, result, RES_LOOKUP,
                RES_SAMPLE_OK | RES_SAMPLE);

        // the slot it freed takes the next segment without a collision
        fill(distance - 1, mode, others);
        send(c, data_of(c, 1'b0), result);
        require({name, " insert after free"}, result, RES_INSERT, RES_COLLISION);

        // a second segment on the slot displaces the first
        first_end = c.next_seq[0];
        fill(distance - 1, mode, others);
        send(c, data_of(c, 1'b0), result);
        require({name, " second segment"}, result, RES_INSERT | RES_COLLISION, 0);
        fill(distance - 1, mode, others);
        send(c, ack_of(c, 1'b1, first_end), result);
        require({name, " ACK of displaced segment"}, result, RES_LOOKUP, RES_SAMPLE);
        fill(distance - 1, mode, others);
        send(c, ack_of(c, 1'b1, c.next_seq[0]), result);
        require({name, " ACK of second segment"}, result, RES_LOOKUP | RES_SAMPLE, 0);

        // piggybacked data and ACK both ways
        send(c, data_of(c, 1'b1), result);
        fill(distance - 1, mode, others);
        segment = data_of(c, 1'b0);
        segment.flags[ACK] = 1'b1;
        segment.ack = c.next_seq[1];
        send(c, segment, result);
        require({name, " piggybacked ACK"}, result, RES_INSERT | RES_LOOKUP | RES_SAMPLE, 0);
        fill(distance - 1, mode, others);
        segment = data_of(c, 1'b1);
        segment.flags[ACK] = 1'b1;
        segment.ack = c.next_seq[0];
        send(c, segment, result);
        require({name, " piggybacked answer"}, result, RES_INSERT | RES_LOOKUP | RES_SAMPLE, 0);
      end
    end
  endtask

  // A segment of another connection with the same end on the same slot must
  // not match, and its own acknowledgment must
  task automatic test_foreign_tag();
    for (int distance = 1; distance <= 6; distance++) begin
      tcp_flow             c;
      tcp_flow             stranger;
      record_t             segment;
      record_t             r;
      int                  result;
      bit      [SEQ_W-1:0] acked;
      string               name;

      name = $sformatf("foreign tag distance %0d", distance);
      reenable(1 + rnd(6));
      c = directed_flow(CI'(rnd64()));
      stranger = directed_flow(other_index(c.index));
      open_flow(c);
      segment = data_of(c, 1'b0);
      acked = c.next_seq[0];

      // the stranger's first data segment ends where c's does
      r = base_record(stranger, 1'b0);
      r.payload = 16'(1 + rnd(1000));
      stranger.isn[0] = acked - SEQ_W'(r.payload) - 1;
      stranger.next_seq[0] = stranger.isn[0];
      open_flow(stranger);
      r.seq = stranger.next_seq[0];
      remember(stranger, r);

      send(c, segment, result);
      idle(rnd(3));
      send(stranger, r, result);
      require({name, " stranger segment"}, result, RES_INSERT | RES_COLLISION, 0);
      idle(distance - 1);
      send(c, ack_of(c, 1'b1, acked), result);
      require({name, " ACK with the stranger's end"}, result, RES_LOOKUP, RES_SAMPLE);
      idle(distance - 1);
      send(stranger, ack_of(stranger, 1'b1, acked), result);
      require({name, " stranger's own ACK"}, result, RES_LOOKUP | RES_SAMPLE, 0);
    end
  endtask

  // Segments around the age limit of one timeout unit, segments written just
  // before an enable, and a zero sample timeout
  task automatic test_aging();
    tcp_flow         c;
    tcp_flow         others       [$];
    int              result;
    longint unsigned saved_sample;
    saved_sample = sample_timeout;

    if (since_enable(clock_of(now())) < 1024) idle(1024);
    sample_timeout = 1;
    c = directed_flow(CI'(rnd64()));
    open_flow(c);
    for (int age = 509; age <= 515; age++) begin
      send(c, data_of(c, 1'b0), result);
      idle(age - 1);
      send(c, ack_of(c, 1'b1, c.next_seq[0]), result);
      require($sformatf("slot age %0d", age), result, age < 512 ? RES_SAMPLE : RES_LOOKUP,
              age < 512 ? 0 : RES_SAMPLE);
    end

    // A segment left in slot 0 is dead for the next record after an
    // enable, so a new connection's segment takes the slot quietly.
    sample_timeout = saved_sample;
    for (int gap = 1; gap <= 6; gap++) begin
      tcp_flow newcomer;
      reenable(1);
      c = directed_flow(CI'(rnd64()));
      send(c, make_record(c, 1'b0, KIND_SYN), result);
      require($sformatf("segment before an enable %0d", gap), result, RES_INSERT, 0);
      reenable(gap);
      newcomer = directed_flow(other_index(c.index));
      send(newcomer, make_record(newcomer, 1'b0, KIND_SYN), result);
      require($sformatf("segment after an enable %0d", gap), result, RES_INSERT, RES_COLLISION);
    end

    reenable(1);
    c = directed_flow(CI'(rnd64()));
    open_flow(c);
    sample_timeout = 0;
    for (int distance = 1; distance <= 6; distance++) begin
      send(c, data_of(c, 1'b0), result);
      idle(distance - 1);
      send(c, ack_of(c, 1'b1, c.next_seq[0]), result);
      require($sformatf("zero sample timeout at distance %0d", distance), result, RES_LOOKUP,
              RES_SAMPLE | RES_COLLISION);
    end
    sample_timeout = saved_sample;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function automatic int pick_span();
    int pick;
    pick = rnd(6);
    case (pick)
      0: return 1;
      1: return 2;
      2: return 4;
      3: return TRACK_SLOTS < 16 ? TRACK_SLOTS : 16;
      default: return TRACK_SLOTS;
    endcase
  endfunction

  // Each phase confines its pool to one slot, a few slots, or the whole bank
  task automatic setup_phase(output bit long_gaps);
    int indices;
    int per_index;
    int span;
    int style;
    indices = 1 + rnd(chance(30) ? 2 : 6);
    per_index = 1 + rnd(3);
    span = pick_span();
    new_pool(indices, per_index, rnd(TRACK_SLOTS - span + 1), span);

    // bulk data, connection churn, or garbage
    style = rnd(3);
    kind_weight = '{40, 35, 8, 4, 3, 4, 2, 4};
    if (style == 1) kind_weight = '{25, 20, 8, 15, 10, 10, 7, 5};
    if (style == 2) kind_weight = '{25, 20, 10, 10, 5, 5, 5, 20};

    idle_timeout = chance(80) ? IDLE_RESET : pick_timeout(IDLE_RESET);
    sample_timeout = pick_timeout(SAMPLE_RESET);
    long_gaps = sample_timeout == 1 && chance(50);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned seed;
    longint          target;

    begin_test(seed, target);
    $display("tb_sre_tcpm_track: %0d slots, seed %0d, %0d records", TRACK_SLOTS, seed, target);
    forget_decisions();
    hs_active = 1'b0;
    leave_first_reset();

    test_aging();
    test_meeting_pairs();
    test_foreign_tag();
    $display("directed: %0d records, %0d missed their case", stats[STAT_RECORDS], directed_misses);
    test_random(target);
    end_test("tb_sre_tcpm_track");
  end

endmodule
