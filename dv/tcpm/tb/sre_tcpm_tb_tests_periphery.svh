// =============================================================================
// sre_tcpm_tb_tests_periphery.svh : event FIFO, reset, register and timeout tests
// =============================================================================

class sre_tcpm_tb_tests_periphery extends sre_tcpm_tb_tests;

  localparam int unsigned FLOOD_RECORDS = 10000;

  int unsigned idle_values[] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_5A5A, 32'h8000_0001};

  function new(sre_tcpm_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // waits until the queue is empty and its last record was taken
  local task wait_sent();
    longint start;
    start = env.ctl.ticks;
    while (queue.items.size() != 0 || env.holding) begin
      @(posedge env.ctl.clk);
      if (env.ctl.ticks - start > 100000) $fatal(1, "queued records not accepted");
    end
  endtask

  // waits for the edge after which a valid driven at once is seen in cycle
  // target
  local task wait_cycle(longint target);
    while (env.ctl.cycle + 1 < target) @(posedge env.ctl.clk);
    if (env.ctl.cycle + 1 != target) $fatal(1, "cycle %0d already passed", target);
  endtask

  // waits for an event on m_axis_evt while another is on its way to the FIFO
  local task wait_events_in_flight(string what);
    longint start;
    start = env.ctl.ticks;
    while (env.evt_vif.tvalid !== 1'b1 || env.sb.pending.size() == 0) begin
      @(posedge env.ctl.clk);
      if (env.ctl.ticks - start > 20000) begin
        env.error($sformatf("%s: no events in flight within 20000 cycles", what));
        return;
      end
    end
  endtask

  // rst_n low at one edge, then a register read in cycle 0
  local task one_cycle_reset(string what, int unsigned address, int unsigned expected);
    int unsigned       value;
    bit          [1:0] resp;
    env.reset(1);
    env.csr.read_plan(address, 0, 0, value, resp);
    if (env.csr.last_ar != 0 || resp != AXIL_OKAY || value != expected)
      env.error($sformatf(
                "%s: read of 0x%03h in cycle %0d returned 0x%08h with response %0d, expected 0x%08h",
                what,
                address,
                env.csr.last_ar,
                value,
                resp,
                expected
                ));
  endtask

  local task expect_register(string what, int unsigned address, int unsigned expected);
    int unsigned value;
    env.read_ok(address, value);
    if (value != expected)
      env.error($sformatf(
                "%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, address, value, expected
                ));
  endtask

  local task expect_response(string what, bit write, int unsigned address, bit [1:0] expected);
    int unsigned       value;
    bit          [1:0] resp;
    if (write) env.write_reg(address, rng.next32(), resp);
    else env.read_reg(address, value, resp);
    if (resp != expected)
      env.error($sformatf(
                "%s: %s of 0x%03h answered %0d, expected %0d",
                what,
                write ? "write" : "read",
                address,
                resp,
                expected
                ));
    if (!write && resp == AXIL_SLVERR && value != 0)
      env.error($sformatf(
                "%s: read of 0x%03h answered SLVERR with data 0x%08h", what, address, value));
  endtask

  // values after reset, read before initialization ends
  local task expect_reset_values(string what);
    int unsigned value;
    expect_register(what, `SRE_TCPM_REG_CTRL, 0);
    expect_register(what, `SRE_TCPM_REG_IDLE_TIMEOUT, `SRE_TCPM_IDLE_RESET);
    expect_register(what, `SRE_TCPM_REG_SAMPLE_TIMEOUT, `SRE_TCPM_SAMPLE_RESET);
    for (int n = 0; n < `SRE_TCPM_COUNTERS; n++) begin
      env.read_ok(`SRE_TCPM_REG_CNT_BASE + 8 * n, value);
      if (value != 0) env.error($sformatf("%s: counter %0d low word reads %0d", what, n, value));
      env.read_ok(`SRE_TCPM_REG_CNT_BASE + 8 * n + 4, value);
      if (value != 0) env.error($sformatf("%s: counter %0d high word reads %0d", what, n, value));
    end
  endtask

  // a short exchange on a new connection
  local function void exchange(sre_tcpm_tb_conn_t conn, int unsigned rounds);
    bit [31:0] isn_a;
    bit [31:0] isn_b;
    isn_a = rng.next32();
    isn_b = rng.next32();
    open_conn(conn, isn_a, isn_b, rng.below(2));
    for (int unsigned k = 0; k < rounds; k++) begin
      void'(send(conn, 1'b0, isn_a + 1 + 32'(100 * k), isn_b + 1, 16'd100, TCP_ACK, rng.below(3)));
      void'(send(conn, 1'b1, isn_b + 1, isn_a + 101 + 32'(100 * k), 16'd0, TCP_ACK, rng.below(3)));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // evt_fifo_full
  // ---------------------------------------------------------------------------
  // m_axis_evt_tready is held low while 10,000 retransmissions arrive at full
  // rate, one event each. The scoreboard fails the test on any cycle of
  // s_axis_rec_tready low, the FIFO takes EVT_DEPTH events and every other
  // one is dropped and counted. A phase of
  // random traffic with a slow sink follows, with drops predicted cycle by
  // cycle.
  task evt_fifo_full();
    sre_tcpm_tb_conn_t            conn;
    sre_tcpm_tb_mix_source        mix;
    bit                    [31:0] isn_a;
    bit                    [31:0] isn_b;
    longint                       drops_before;
    longint                       offered_before;
    longint                       start;

    bring_up();
    conn  = new_conn(1'b1);
    isn_a = rng.next32();
    isn_b = rng.next32();
    open_conn(conn, isn_a, isn_b);
    void'(send(conn, 1'b0, isn_a + 1, isn_b + 1, 16'd100, TCP_ACK));
    send_all();

    // flood with the sink stalled
    env.set_evt_ready_percent(0);
    env.run_cycles(2);
    drops_before   = env.sb.total_drops;
    offered_before = env.sb.events_offered;
    start          = env.ctl.cycle;
    for (int unsigned k = 0; k < FLOOD_RECORDS; k++)
      void'(send(conn, 1'b0, isn_a + 1, isn_b + 1, 16'd100, TCP_ACK));
    wait_sent();
    env.run_cycles(20);
    if (env.ctl.cycle - start < FLOOD_RECORDS)
      env.error($sformatf("%0d records took %0d cycles", FLOOD_RECORDS, env.ctl.cycle - start));
    if (env.sb.events_offered - offered_before != FLOOD_RECORDS)
      env.error($sformatf(
                "%0d events offered by %0d retransmissions",
                env.sb.events_offered - offered_before,
                FLOOD_RECORDS
                ));
    if (env.sb.total_drops - drops_before != FLOOD_RECORDS - env.evt_depth)
      env.error($sformatf(
                "%0d events dropped, expected %0d",
                env.sb.total_drops - drops_before,
                FLOOD_RECORDS - env.evt_depth
                ));
    env.set_evt_ready_percent(100);
    env.check_counters();

    // random traffic into a slow sink
    mix = new(rng.next64(), 8, 30, 20000);
    mix.retransmit_percent = 40;
    env.set_evt_ready_percent(15);
    env.set_source(mix);
    while (!mix.done() || env.holding) env.run_cycles(100);
    env.drain();
    if (env.sb.total_drops - drops_before <= FLOOD_RECORDS - env.evt_depth)
      env.error("no drop under random traffic into a slow sink");
    env.finish("evt_fifo_full", FLOOD_RECORDS + 20000, 2 * env.evt_depth);
  endtask

  // ---------------------------------------------------------------------------
  // reset_traffic
  // ---------------------------------------------------------------------------
  // Resets of 1 to 8 cycles at random points of full-rate traffic, one of
  // them during a register write, each followed by initialization, the
  // enable and a counter check.
  task reset_traffic();
    sre_tcpm_tb_mix_source mix;

    mix = new(rng.next64(), 32, 40, 1_000_000_000);
    env.bring_up();
    env.set_source(mix);
    for (int round = 0; round < 4; round++) begin
      env.set_evt_ready_percent(rng.range(30, 100));
      env.run_cycles(rng.range(2000, 6000));
      if (round == 3) break;
      if (round % 2 == 1) begin
        fork
          begin
            bit [1:0] resp;
            env.write_reg(`SRE_TCPM_REG_SAMPLE_TIMEOUT, rng.range(1, 8), resp);
          end
        join_none
        env.run_cycles(rng.below(5));
      end
      env.reset(rng.range(1, 8));
      env.wait_ready();
      env.enable(1'b1);
      env.check_counters();
    end
    mix.limit = mix.sent;
    env.drain();
    env.finish("reset_traffic", 10000, 500);
  endtask

  // ---------------------------------------------------------------------------
  // reset_alone
  // ---------------------------------------------------------------------------
  // Resets of 1, 2 and 7 cycles with nothing in flight, after the registers
  // were changed and connections opened. Every register and counter is back
  // at its reset value before initialization ends, tready rises in cycle
  // max(CONN_ENTRIES, TRACK_SLOTS), and no entry survives.
  task reset_alone();
    int                lengths[3] = '{1, 2, 7};
    sre_tcpm_tb_conn_t conns  [$];

    bring_up();
    foreach (lengths[i]) begin
      longint rise;

      env.write_ok(`SRE_TCPM_REG_IDLE_TIMEOUT, rng.next32());
      env.write_ok(`SRE_TCPM_REG_SAMPLE_TIMEOUT, rng.next32());
      conns.push_back(new_conn(i % 2 == 1));
      exchange(conns[i], 4);
      send_all();
      env.check_counters();

      env.reset(lengths[i]);
      rise = -1;
      fork
        begin
          while (env.rec_vif.tready !== 1'b1) @(posedge env.ctl.clk);
          rise = env.ctl.cycle;
        end
        begin
          int unsigned status;
          env.read_ok(`SRE_TCPM_REG_STATUS, status);
          if (env.csr.last_ar + 1 < env.init_cycles && status != 0)
            env.error($sformatf(
                      "STATUS reads 0x%08h in cycle %0d after reset", status, env.csr.last_ar + 1));
          expect_reset_values($sformatf("reset of %0d cycles", lengths[i]));
        end
      join
      if (rise != env.init_cycles)
        env.error($sformatf(
                  "s_axis_rec_tready rose in cycle %0d, expected %0d", rise, env.init_cycles));
      expect_register("STATUS after initialization", `SRE_TCPM_REG_STATUS,
                      1 << `SRE_TCPM_STAT_READY_BIT);
      env.enable(1'b1);

      // the earlier connections start afresh
      foreach (conns[c]) exchange(conns[c], 2);
      send_all();
    end
    env.finish("reset_alone", 75, 42);
  endtask

  // ---------------------------------------------------------------------------
  // reset_one_cycle
  // ---------------------------------------------------------------------------
  // Resets of exactly one cycle: four in full-rate traffic, one of them
  // during a register write, three during initialization, each in the one
  // that the reset before it started (mid-way, in its last cycle and in the
  // cycle in which tready would rise) with a record waiting on the port, and
  // one with the event FIFO full behind a stalled sink. A register is read
  // in cycle 0 after each reset, and the traffic after each phase is checked
  // against the model, event by event and by the counters.
  task reset_one_cycle();
    sre_tcpm_tb_mix_source        mix;
    sre_tcpm_tb_conn_t            conn;
    bit                    [31:0] isn_a;
    bit                    [31:0] isn_b;
    longint                       targets        [3];
    longint                       rise;
    longint                       offered_before;
    longint                       start;
    int unsigned                  resets_before;
    int                           data_index;
    int                           ack_index;
    longint                       rtt;

    mix = new(rng.next64(), 24, 40, 1_000_000_000);
    env.bring_up();
    env.set_source(mix);
    resets_before = env.sb.resets;

    // in traffic
    for (int round = 0; round < 3; round++) begin
      string what;
      what = $sformatf("reset %0d in traffic", round + 1);
      env.set_evt_ready_percent(rng.range(30, 100));
      env.run_cycles(rng.range(2000, 5000));
      if (round == 1) begin
        fork
          begin
            bit [1:0] resp;
            env.write_reg(`SRE_TCPM_REG_SAMPLE_TIMEOUT, rng.range(1, 8), resp);
          end
        join_none
        env.run_cycles(rng.below(4));
      end else begin
        wait_events_in_flight(what);
      end
      one_cycle_reset(what, `SRE_TCPM_REG_ID, `SRE_TCPM_ID_VALUE);
      env.wait_ready();
      env.enable(1'b1);
      env.run_cycles(rng.range(1000, 3000));
      env.check_counters();
    end

    // during initialization
    targets[0] = rng.range(24, 32'(env.init_cycles) - 2);
    targets[1] = env.init_cycles - 1;
    targets[2] = env.init_cycles;
    env.early_records = 1'b1;
    wait_events_in_flight("reset before initialization");
    one_cycle_reset("reset before initialization", `SRE_TCPM_REG_IDLE_TIMEOUT,
                    `SRE_TCPM_IDLE_RESET);
    foreach (targets[i]) begin
      env.write_ok(`SRE_TCPM_REG_IDLE_TIMEOUT, rng.range(1, 1000));
      wait_cycle(targets[i]);
      one_cycle_reset($sformatf("reset in initialization cycle %0d", targets[i]),
                      `SRE_TCPM_REG_IDLE_TIMEOUT, `SRE_TCPM_IDLE_RESET);
    end
    start = env.ctl.ticks;
    while (env.rec_vif.tready !== 1'b1) begin
      @(posedge env.ctl.clk);
      if (env.ctl.ticks - start > env.init_cycles + 100) $fatal(1, "s_axis_rec_tready never rose");
    end
    rise = env.ctl.cycle;
    if (rise != env.init_cycles)
      env.error($sformatf(
                "s_axis_rec_tready rose in cycle %0d after the last reset, expected %0d",
                rise,
                env.init_cycles
                ));
    env.early_records = 1'b0;
    env.wait_ready();
    env.enable(1'b1);
    env.run_cycles(rng.range(1000, 3000));
    env.check_counters();

    // with the event FIFO full
    env.set_source(queue);
    queue.clear();
    conn  = new_conn(1'b1);
    isn_a = rng.next32();
    isn_b = rng.next32();
    open_conn(conn, isn_a, isn_b);
    void'(send(conn, 1'b0, isn_a + 1, isn_b + 1, 16'd100, TCP_ACK));
    send_all();
    env.set_evt_ready_percent(0);
    env.run_cycles(2);
    offered_before = env.sb.events_offered;
    for (int unsigned k = 0; k < 4 * env.evt_depth; k++)
      void'(send(conn, 1'b0, isn_a + 1, isn_b + 1, 16'd100, TCP_ACK));
    start = env.ctl.ticks;
    while (env.sb.events_offered - offered_before < env.evt_depth + 16) begin
      @(posedge env.ctl.clk);
      if (env.ctl.ticks - start > 20 * env.evt_depth) $fatal(1, "retransmissions not offered");
    end
    if (env.sb.fill != env.evt_depth || env.evt_vif.tvalid !== 1'b1)
      env.error($sformatf(
                "event FIFO holds %0d of %0d events before the reset", env.sb.fill, env.evt_depth));
    one_cycle_reset("reset with the event FIFO full", `SRE_TCPM_REG_ID, `SRE_TCPM_ID_VALUE);
    queue.clear();
    env.set_evt_ready_percent(100);
    env.wait_ready();
    env.enable(1'b1);

    // The flooded segment again is new to the monitor, and no event of the
    // flood may leave after the reset.
    data_index = send(conn, 1'b0, isn_a + 1, isn_b + 1, 16'd100, TCP_ACK);
    ack_index  = send(conn, 1'b1, isn_b + 1, isn_a + 101, 16'd0, TCP_ACK, 3);
    send_all();
    expect_retransmissions("flooded connection after the reset", conn, 1'b0, isn_a + 1, 0);
    rtt = time_of(ack_index) - time_of(data_index);
    expect_sample("flooded connection after the reset", conn, 1'b1, isn_a + 101, rtt);

    // random traffic
    mix = new(rng.next64(), 24, 40, 20000);
    run_mix(mix, 1'b1);
    if (env.sb.resets - resets_before != 8)
      env.error($sformatf("%0d resets seen, expected 8", env.sb.resets - resets_before));
    env.finish("reset_one_cycle", 25000, 1500);
  endtask

  // ---------------------------------------------------------------------------
  // first_cycle
  // ---------------------------------------------------------------------------
  // In cycle 0 a read of ID and a write of CTRL.enable are both accepted, and
  // a record held from the first cycles is taken in cycle
  // max(CONN_ENTRIES, TRACK_SLOTS). STATUS is read once in the cycle before
  // and once in that cycle. Two passes, one per STATUS read.
  task first_cycle();
    sre_tcpm_tb_conn_t conn;

    env.set_source(queue);
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned       id_value;
      int unsigned       status;
      bit          [1:0] read_resp;
      bit          [1:0] write_resp;
      int                first_record;

      conn = new_conn(pass == 1);
      env.paused = 1'b1;
      queue.clear();
      exchange(conn, 3);
      first_record = log.record_times.size();
      env.early_records = 1'b1;
      env.reset(3 + pass);
      env.paused = 1'b0;
      fork
        env.csr.read_plan(`SRE_TCPM_REG_ID, 0, 0, id_value, read_resp);
        env.csr.write_plan(`SRE_TCPM_REG_CTRL, 1 << `SRE_TCPM_CTRL_ENABLE_BIT, 0, 0, 0, write_resp);
      join
      if (env.csr.last_ar != 0 || env.csr.last_aw != 0 || env.csr.last_w != 0)
        env.error($sformatf(
                  "first accesses taken in cycles %0d (AR), %0d (AW), %0d (W)",
                  env.csr.last_ar,
                  env.csr.last_aw,
                  env.csr.last_w
                  ));
      if (read_resp != AXIL_OKAY || id_value != `SRE_TCPM_ID_VALUE)
        env.error($sformatf("ID in cycle 0 reads 0x%08h with response %0d", id_value, read_resp));
      if (write_resp != AXIL_OKAY) env.error($sformatf("CTRL write answered %0d", write_resp));
      expect_register("CTRL after the write in cycle 0", `SRE_TCPM_REG_CTRL, 1);

      // STATUS.ready in the cycle before the end of initialization, or in it
      wait_cycle(env.init_cycles - 2 + pass);
      env.csr.read_plan(`SRE_TCPM_REG_STATUS, 0, 0, status, read_resp);
      if (status != (pass << `SRE_TCPM_STAT_READY_BIT | 1 << `SRE_TCPM_STAT_ENABLED_BIT))
        env.error($sformatf("STATUS read in cycle %0d reads 0x%08h", env.csr.last_ar + 1, status));

      send_all();
      env.early_records = 1'b0;
      if (log.record_times.size() <= first_record ||
          log.record_times[first_record] != env.init_cycles)
        env.error($sformatf(
                  "first record taken in cycle %0d, expected %0d",
                  log.record_times.size() > first_record ? log.record_times[first_record] : -1,
                  env.init_cycles
                  ));
      env.check_counters();
    end
    env.finish("first_cycle", 18, 10);
  endtask

  // ---------------------------------------------------------------------------
  // registers
  // ---------------------------------------------------------------------------
  task registers();
    int unsigned unmapped[] = '{12'h01C, 12'h020, 12'h0FC, 12'h158, 12'h15C, 12'h800, 12'hFFC};
    int unsigned misaligned[] = '{12'h001, 12'h002, 12'h003, 12'h009, 12'h011, 12'h016, 12'h101};
    int unsigned read_only[] = '{
        `SRE_TCPM_REG_ID,
        `SRE_TCPM_REG_VERSION,
        `SRE_TCPM_REG_STATUS,
        `SRE_TCPM_REG_GEOMETRY,
        `SRE_TCPM_REG_CNT_BASE,
        `SRE_TCPM_REG_CNT_BASE + 4,
        `SRE_TCPM_REG_CNT_BASE + 8 * 10,
        `SRE_TCPM_REG_CNT_BASE + 8 * 10 + 4
    };
    int unsigned idle;
    int unsigned sample;
    int unsigned value;
    int unsigned old_value;
    bit [1:0] write_resp;
    bit [1:0] read_resp;
    longint unsigned counts[2];

    bring_up();

    // identification and reset values
    expect_register("ID", `SRE_TCPM_REG_ID, `SRE_TCPM_ID_VALUE);
    expect_register("VERSION", `SRE_TCPM_REG_VERSION, `SRE_TCPM_VERSION_VALUE);
    expect_register("GEOMETRY", `SRE_TCPM_REG_GEOMETRY, env.geometry_value());
    expect_register("IDLE_TIMEOUT", `SRE_TCPM_REG_IDLE_TIMEOUT, `SRE_TCPM_IDLE_RESET);
    expect_register("SAMPLE_TIMEOUT", `SRE_TCPM_REG_SAMPLE_TIMEOUT, `SRE_TCPM_SAMPLE_RESET);
    expect_register("CTRL", `SRE_TCPM_REG_CTRL, 1);
    expect_register("STATUS", `SRE_TCPM_REG_STATUS, 3);

    // read and write registers, every bit
    foreach (idle_values[i]) begin
      env.write_ok(`SRE_TCPM_REG_IDLE_TIMEOUT, idle_values[i]);
      env.write_ok(`SRE_TCPM_REG_SAMPLE_TIMEOUT, ~idle_values[i]);
      expect_register("IDLE_TIMEOUT", `SRE_TCPM_REG_IDLE_TIMEOUT, idle_values[i]);
      expect_register("SAMPLE_TIMEOUT", `SRE_TCPM_REG_SAMPLE_TIMEOUT, ~idle_values[i]);
    end
    env.write_ok(`SRE_TCPM_REG_CTRL, 32'hFFFF_FFFE);
    expect_register("CTRL with reserved bits written", `SRE_TCPM_REG_CTRL, 0);
    expect_register("STATUS disabled", `SRE_TCPM_REG_STATUS, 1);
    env.write_ok(`SRE_TCPM_REG_CTRL, 32'hFFFF_FFFF);
    expect_register("CTRL with reserved bits written", `SRE_TCPM_REG_CTRL, 1);
    expect_register("STATUS enabled", `SRE_TCPM_REG_STATUS, 3);

    // errors change nothing
    foreach (unmapped[i]) begin
      expect_response("unmapped", 1'b0, unmapped[i], AXIL_SLVERR);
      expect_response("unmapped", 1'b1, unmapped[i], AXIL_SLVERR);
    end
    foreach (misaligned[i]) begin
      expect_response("misaligned", 1'b0, misaligned[i], AXIL_SLVERR);
      env.write_reg(misaligned[i], 0, write_resp);
      if (write_resp != AXIL_SLVERR)
        env.error($sformatf("misaligned write to 0x%03h answered %0d", misaligned[i], write_resp));
    end
    foreach (read_only[i]) begin
      env.read_ok(read_only[i], old_value);
      expect_response("read-only", 1'b1, read_only[i], AXIL_SLVERR);
      expect_register("read-only after a write", read_only[i], old_value);
    end
    expect_register("CTRL after misaligned writes", `SRE_TCPM_REG_CTRL, 1);
    expect_register("IDLE_TIMEOUT after misaligned writes", `SRE_TCPM_REG_IDLE_TIMEOUT,
                    idle_values[idle_values.size()-1]);
    expect_register("ID after the errors", `SRE_TCPM_REG_ID, `SRE_TCPM_ID_VALUE);
    expect_register("GEOMETRY after the errors", `SRE_TCPM_REG_GEOMETRY, env.geometry_value());

    // A read and a write of IDLE_TIMEOUT carried out in one cycle: the write
    // handshakes fall one cycle before the read address, and the read
    // returns the old value.
    idle = rng.next32();
    env.write_ok(`SRE_TCPM_REG_IDLE_TIMEOUT, idle);
    sample = rng.next32();
    fork
      env.csr.write_plan(`SRE_TCPM_REG_IDLE_TIMEOUT, sample, 0, 0, 0, write_resp);
      env.csr.read_plan(`SRE_TCPM_REG_IDLE_TIMEOUT, 1, 0, value, read_resp);
    join
    if (env.csr.last_ar != env.csr.last_aw + 1 || env.csr.last_ar != env.csr.last_w + 1)
      env.error($sformatf(
                "read address in cycle %0d, write in cycles %0d and %0d",
                env.csr.last_ar,
                env.csr.last_aw,
                env.csr.last_w
                ));
    if (value != idle)
      env.error(
          $sformatf(
          "read in the cycle of the write returns 0x%08h, expected the old 0x%08h", value, idle));
    expect_register("IDLE_TIMEOUT after the write", `SRE_TCPM_REG_IDLE_TIMEOUT, sample);

    // traffic under small timeouts, then the counters
    env.write_ok(`SRE_TCPM_REG_IDLE_TIMEOUT, 2);
    env.write_ok(`SRE_TCPM_REG_SAMPLE_TIMEOUT, 1);
    for (int c = 0; c < 6; c++) exchange(new_conn(c % 2 == 0), 5);
    send_all();
    env.check_counters();

    // high words read zero, before and after the low-word reads
    env.read_ok(`SRE_TCPM_REG_CNT_BASE + 4, value);
    if (value != 0) env.error($sformatf("records high word reads 0x%08h before a low read", value));
    counts[0] = sre_tcpm_model_counter(`SRE_TCPM_CNT_RECORDS);
    counts[1] = sre_tcpm_model_counter(`SRE_TCPM_CNT_TCP);
    env.read_ok(`SRE_TCPM_REG_CNT_BASE, value);
    if (value != counts[0])
      env.error($sformatf("records low word reads %0d, model %0d", value, counts[0]));
    env.read_ok(`SRE_TCPM_REG_CNT_BASE + 8, value);
    if (value != counts[1])
      env.error($sformatf("tcp_records low word reads %0d, model %0d", value, counts[1]));
    exchange(new_conn(1'b1), 2);
    send_all();
    env.read_ok(`SRE_TCPM_REG_CNT_BASE + 4, value);
    if (value != 0) env.error($sformatf("records high word reads 0x%08h", value));
    env.read_ok(`SRE_TCPM_REG_CNT_BASE + 12, value);
    if (value != 0) env.error($sformatf("tcp_records high word reads 0x%08h", value));
    env.finish("registers", 85, 46);
  endtask

  // ---------------------------------------------------------------------------
  // timeout_rewrite
  // ---------------------------------------------------------------------------
  // Random traffic with long pauses while both timeouts are rewritten with
  // small and large values and the block is disabled and enabled again.
  task timeout_rewrite();
    sre_tcpm_tb_mix_source mix;
    int unsigned addresses[2] = '{`SRE_TCPM_REG_IDLE_TIMEOUT, `SRE_TCPM_REG_SAMPLE_TIMEOUT};

    mix                = new(rng.next64(), 16, 40, 40000);
    mix.pause_permille = 2;
    mix.pause_max      = 3000;
    mix.idle_percent   = 10;
    env.bring_up();
    fork
      run_mix(mix, 1'b1);
      while (!mix.done()) begin
        int          which;
        int unsigned value;
        int unsigned pick;
        env.run_cycles(rng.range(50, 1500));
        pick  = rng.below(100);
        which = rng.below(2);
        if (pick < 10) begin
          env.enable(1'b0);
          env.run_cycles(rng.range(20, 600));
          env.enable(1'b1);
        end else if (pick < 15) begin
          env.enable(1'b1);
        end else begin
          pick = rng.below(100);
          if (pick < 15) value = 0;
          else if (pick < 70) value = rng.range(1, 6);
          else if (pick < 90) value = rng.range(7, 40);
          else value = which == 0 ? `SRE_TCPM_IDLE_RESET : `SRE_TCPM_SAMPLE_RESET;
          env.write_ok(addresses[which], value);
          if (rng.chance(30)) expect_register("timeout read back", addresses[which], value);
        end
      end
    join
    env.finish("timeout_rewrite", 35000, 1000);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  static function bit knows(string name);
    return name inside {"evt_fifo_full", "reset_traffic", "reset_alone", "reset_one_cycle",
                        "first_cycle", "registers", "timeout_rewrite"};
  endfunction

  virtual task run(string name);
    case (name)
      "evt_fifo_full":   evt_fifo_full();
      "reset_traffic":   reset_traffic();
      "reset_alone":     reset_alone();
      "reset_one_cycle": reset_one_cycle();
      "first_cycle":     first_cycle();
      "registers":       registers();
      "timeout_rewrite": timeout_rewrite();
      default:           $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
