// =============================================================================
// tb_sre_tcpm_conn.sv : connection table unit testbench against the model
// =============================================================================
`include "sre_tcpm_defs.vh"
`include "sre_tcpm_model_dpi.svh"

module tb_sre_tcpm_conn #(
    parameter int CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES
);

  localparam int TRACK_SLOTS = `SRE_TCPM_TRACK_SLOTS;
  localparam longint LATENCY = `SRE_TCPM_HS_TO_CD;
  localparam int INIT_CYCLES = CONN_ENTRIES;
  localparam int FILL_DATA_PERCENT = 50;
  localparam int OUT_W = 10;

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

  `include "sre_tcpm_unit_flows.svh"

  // ---------------------------------------------------------------------------
  // Unit ports
  // ---------------------------------------------------------------------------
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
  // Tally
  // ---------------------------------------------------------------------------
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
    count_distance(longint'(r.index));
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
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
    longint              seen_cycle;
    bit      [OUT_W-1:0] seen;
    bit      [OUT_W-1:0] want;
    bit                  due;
    expect_t             e;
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
      check_init(conn_init_done, "conn_init_done");

      // decisions
      take_expected(seen_cycle, due, e);
      if (due) begin
        want = expected_outputs(e.result);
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
    expect_t         e;
    longint unsigned stamp;
    longint unsigned idle_limit;
    longint unsigned sample_limit;
    e = predict(r, stamp, idle_limit, sample_limit);
    tally(r, e.result);

    hs_active     <= 1'b1;
    hs_conn_index <= r.index;
    hs_signature  <= r.signature;
    hs_dir        <= r.dir;
    hs_flags      <= r.flags;
    hs_seq        <= r.seq;
    hs_ack        <= r.ack;
    hs_end        <= segment_end(r);
    hs_data       <= carries_data(r);
    hs_time       <= STAMP_W'(stamp);
    hs_idle_bound <= BOUND_W'(idle_limit);
    result = e.result;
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

  task automatic hold_reset(output int cycles);
    cycles = 1 + rnd(3);
    idle(cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // Every flow may use the whole tracker here
  function automatic tcp_flow directed_flow(input bit [CI-1:0] index);
    return new_flow(index, SIG_W'(rnd64()));
  endfunction

  function automatic tcp_flow filler_flow(input bit [CI-1:0] index,
                                          input bit [SIG_W-1:0] signature);
    return new_flow(index, signature);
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
        bit      [SEQ_W-1:0] acked;
        string               name;

        name = $sformatf("distance %0d fill %0d", distance, mode);
        start_pair_case(c, others);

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
  task automatic setup_phase(output bit long_gaps);
    int style;
    new_pool(1 + rnd(chance(30) ? 2 : 6), 1 + rnd(3), 0, TRACK_SLOTS);

    // bulk data, connection churn, or garbage
    style = rnd(3);
    kind_weight = '{35, 30, 10, 5, 4, 5, 3, 8};
    if (style == 1) kind_weight = '{20, 20, 8, 15, 10, 12, 10, 5};
    if (style == 2) kind_weight = '{20, 15, 10, 10, 5, 5, 5, 30};

    idle_timeout = pick_timeout(IDLE_RESET);
    sample_timeout = pick_timeout(SAMPLE_RESET);
    long_gaps = idle_timeout == 1 && chance(50);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned seed;
    longint          target;

    begin_test(seed, target);
    $display("tb_sre_tcpm_conn: %0d entries, seed %0d, %0d records", CONN_ENTRIES, seed, target);
    $display(
        "decision bits: valid held install replace untracked dup_ack retrans insert lookup sample_ok");
    hs_active = 1'b0;
    leave_first_reset();

    test_aging();
    test_meeting_pairs();
    test_close_and_reuse();
    $display("directed: %0d records, %0d missed their case", stats[STAT_RECORDS], directed_misses);
    test_random(target);
    end_test("tb_sre_tcpm_conn");
  end

endmodule
