// =============================================================================
// sre_tcpm_tb_tests.svh : directed sources, event log and random tests
// =============================================================================

// =============================================================================
// Directed record queue
// =============================================================================
// Each record waits for its gap of idle cycles, so a record with gap g is
// accepted g + 1 cycles after the one before it. The handshake time of every
// record handed out is kept in order.
class sre_tcpm_tb_queue_source extends sre_tcpm_source;
  typedef struct {
    int unsigned gap;
    bit [383:0]  tdata;
    bit [95:0]   tuser;
  } item_t;

  item_t             items  [$];
  longint            times  [$];
  local int unsigned waited;

  function bit next(longint now, output bit [383:0] tdata, output bit [95:0] tuser);
    item_t item;
    tdata = '0;
    tuser = '0;
    if (items.size() == 0) return 1'b0;
    if (waited < items[0].gap) begin
      waited++;
      return 1'b0;
    end
    item   = items.pop_front();
    waited = 0;
    tdata  = item.tdata;
    tuser  = item.tuser;
    times.push_back(now);
    return 1'b1;
  endfunction

  // index of the next record pushed, for its time in times
  function int next_index();
    return times.size() + items.size();
  endfunction

  function void clear();
    items.delete();
    times.delete();
    waited = 0;
  endfunction
endclass

// =============================================================================
// Event log
// =============================================================================
// Keeps every record time and event that passed the ports, for the directed
// checks of the tests. It checks nothing itself.
class sre_tcpm_tb_event_log extends sre_tcpm_listener;
  bit     [511:0] events      [$];
  longint         record_times[$];

  function void accepted(longint now, bit [383:0] tdata, bit [95:0] tuser);
    record_times.push_back(now);
  endfunction

  function void event_out(bit [511:0] evt);
    events.push_back(evt);
  endfunction

  function int finish();
    return 0;
  endfunction

  function void clear();
    events.delete();
    record_times.delete();
  endfunction
endclass

// =============================================================================
// Random mixed traffic
// =============================================================================
// Records on a pool of connections in both directions, with sequence and
// acknowledgment numbers near the ends already sent so that retransmissions,
// duplicate acknowledgments and matching acknowledgments are common. Some
// records are not TCP, flags are random, and the source can pause for long
// gaps so that entries and slots age out.
class sre_tcpm_tb_mix_source extends sre_tcpm_source;
  localparam int HISTORY = 8;

  typedef struct {
    sre_tcpm_tb_conn_t conn;
    bit [31:0]         next_seq[2];
    bit [31:0]         ends[2][HISTORY];
    bit [31:0]         starts[2][HISTORY];
    int unsigned       written[2];
  } flow_t;

  sre_tcpm_tb_rng    rng;
  flow_t             flows             [$];
  longint            limit;
  longint            sent;

  // mix of the stream, in percent of records
  int unsigned       idle_percent           = 0;
  int unsigned       other_percent          = 8;
  int unsigned       retransmit_percent     = 12;
  int unsigned       pause_permille         = 0;
  int unsigned       pause_max              = 2000;

  local int unsigned pause;

  function new(longint unsigned seed, int unsigned connections, int unsigned v6_percent,
               longint limit);
    rng        = new(seed);
    this.limit = limit;
    for (int i = 0; i < connections; i++) add_flow(rng.chance(v6_percent));
  endfunction

  function void add_flow(bit v6);
    flow_t flow;
    flow.conn.v6     = v6;
    flow.conn.a_addr = rng.next128();
    flow.conn.b_addr = rng.chance(20) ? flow.conn.a_addr : rng.next128();
    flow.conn.a_port = 16'(rng.next32());
    flow.conn.b_port = rng.chance(50) ? 16'(rng.range(1, 1024)) : 16'(rng.next32());
    for (int side = 0; side < 2; side++) begin
      flow.next_seq[side] = rng.chance(30) ? 32'hFFFF_FFFF - rng.below(20000) : rng.next32();
      flow.written[side]  = 0;
      for (int h = 0; h < HISTORY; h++) begin
        flow.ends[side][h]   = flow.next_seq[side];
        flow.starts[side][h] = flow.next_seq[side];
      end
    end
    flows.push_back(flow);
  endfunction

  function bit done();
    return sent >= limit;
  endfunction

  local function bit [7:0] draw_flags();
    int unsigned pick;
    pick = rng.below(1000);
    if (pick < 30) return TCP_SYN;
    if (pick < 60) return TCP_SYN | TCP_ACK;
    if (pick < 85) return TCP_FIN | TCP_ACK;
    if (pick < 90) return TCP_FIN;
    if (pick < 97) return TCP_RST;
    if (pick < 102) return TCP_RST | TCP_ACK;
    if (pick < 125) return 8'(rng.next32());
    if (pick < 160) return 8'h00;
    return rng.chance(50) ? TCP_ACK | TCP_PSH : TCP_ACK;
  endfunction

  local function bit [383:0] other_record();
    bit          [3:0] version;
    bit          [7:0] proto;
    int unsigned       pick;
    pick = rng.below(4);
    version = pick == 0 ? 4'd4 : pick == 1 ? 4'd6 : 4'(rng.range(0, 15));
    proto = pick < 2 ? (rng.chance(50) ? 8'd17 : 8'(rng.range(7, 255))) : 8'd6;
    if (pick >= 2 && (version == 4'd4 || version == 4'd6)) version = 4'd5;
    return tcpm_record(
        version,
        rng.next128(),
        rng.next128(),
        16'(rng.next32()),
        16'(rng.next32()),
        proto,
        {
          rng.next128(), rng.next128(), rng.next128()
        }
    );
  endfunction

  function bit next(longint now, output bit [383:0] tdata, output bit [95:0] tuser);
    int unsigned        index;
    bit                 from_b;
    int unsigned        side;
    int unsigned        other;
    bit          [ 7:0] flags;
    bit          [31:0] seq;
    bit          [31:0] ack;
    bit          [15:0] payload;
    bit          [31:0] seg_end;
    int unsigned        slot;
    flow_t              flow;

    tdata = '0;
    tuser = '0;
    if (done()) return 1'b0;
    if (pause > 0) begin
      pause--;
      return 1'b0;
    end
    if (pause_permille > 0 && rng.below(1000) < pause_permille) begin
      pause = rng.range(1, pause_max);
      return 1'b0;
    end
    if (rng.below(100) < idle_percent) return 1'b0;
    sent++;

    if (rng.below(100) < other_percent) begin
      tdata = other_record();
      tuser = {rng.next32(), rng.next64()};
      return 1'b1;
    end

    // connection and direction
    index = rng.chance(50) ? rng.below(flows.size() < 4 ? flows.size() : 4) :
        rng.below(flows.size());
    flow = flows[index];
    from_b = rng.chance(50);
    side = from_b ? 1 : 0;
    other = 1 - side;
    flags = draw_flags();

    // sequence number: new data, a segment sent before, or near the end
    slot = rng.below(HISTORY);
    if (rng.below(100) < retransmit_percent) seq = flow.starts[side][slot];
    else if (rng.chance(85)) seq = flow.next_seq[side];
    else seq = flow.next_seq[side] + 32'(rng.range(0, 6000)) - 32'd3000;
    payload = rng.chance(40) ? 16'd0 : rng.chance(10) ? 16'(rng.next32()) : 16'(rng.range(1, 1460));

    // acknowledgment: an end of the other side, its next byte or near it
    slot = rng.below(HISTORY);
    if (rng.chance(60)) ack = flow.ends[other][slot];
    else if (rng.chance(50)) ack = flow.next_seq[other];
    else ack = flow.next_seq[other] + 32'(rng.range(0, 4000)) - 32'd2000;

    // segment end in serial arithmetic
    seg_end = seq + 32'(payload) + 32'(flags[`SRE_TCPM_FLAG_SYN]) + 32'(flags[`SRE_TCPM_FLAG_FIN]);
    if (seg_end != seq) begin
      slot = flow.written[side] % HISTORY;
      flow.ends[side][slot] = seg_end;
      flow.starts[side][slot] = seq;
      flow.written[side]++;
      if ($signed(seg_end - flow.next_seq[side]) > 0) flow.next_seq[side] = seg_end;
    end
    if (rng.below(1000) < 3) flow.next_seq[side] = rng.next32();
    flows[index] = flow;

    tdata = tcpm_record(
        flow.conn.v6 ? 4'd6 : 4'd4,
        from_b ? flow.conn.b_addr : flow.conn.a_addr,
        from_b ? flow.conn.a_addr : flow.conn.b_addr,
        from_b ? flow.conn.b_port : flow.conn.a_port,
        from_b ? flow.conn.a_port : flow.conn.b_port,
        `SRE_TCPM_PROTO_TCP,
        {
          rng.next128(), rng.next128(), rng.next128()
        }
    );
    tuser = tcpm_user(seq, ack, payload, flags, 8'(rng.next32()));
    return 1'b1;
  endfunction
endclass

// =============================================================================
// Tests
// =============================================================================
class sre_tcpm_tb_tests;
  sre_tcpm_tb_env          env;
  sre_tcpm_tb_rng          rng;
  sre_tcpm_tb_queue_source queue;
  sre_tcpm_tb_event_log    log;
  bit                      used_entries[bit [31:0]];

  function new(sre_tcpm_tb_env env, longint unsigned seed);
    this.env = env;
    rng      = new(seed ^ 64'h7E57);
    queue    = new();
    log      = new();
    env.add_listener(log);
  endfunction

  // ---------------------------------------------------------------------------
  // Connections and records
  // ---------------------------------------------------------------------------
  function sre_tcpm_tb_conn_t random_conn(bit v6);
    sre_tcpm_tb_conn_t conn;
    conn.v6     = v6;
    conn.a_addr = rng.next128();
    conn.b_addr = rng.next128();
    conn.a_port = 16'(rng.range(1024, 65535));
    conn.b_port = 16'(rng.range(1, 1023));
    return conn;
  endfunction

  // A connection on an entry that no earlier connection of the test took,
  // while there are such entries, so that directed cases do not meet.
  function sre_tcpm_tb_conn_t new_conn(bit v6);
    sre_tcpm_tb_conn_t conn;
    for (int tries = 0; tries < 64; tries++) begin
      conn = random_conn(v6);
      if (!used_entries.exists(conn_index(conn))) break;
    end
    used_entries[conn_index(conn)] = 1'b1;
    return conn;
  endfunction

  function bit [31:0] conn_index(sre_tcpm_tb_conn_t conn);
    return conn_tag(conn) & (env.conn_entries - 1);
  endfunction

  function bit [`SRE_TCPM_SIG_W-1:0] conn_signature(sre_tcpm_tb_conn_t conn);
    bit [31:0] tag;
    tag = conn_tag(conn);
    return tag[`SRE_TCPM_SIG_LSB+:`SRE_TCPM_SIG_W];
  endfunction

  // a connection on the entry of conn with another signature
  function sre_tcpm_tb_conn_t entry_partner(sre_tcpm_tb_conn_t conn);
    sre_tcpm_tb_conn_t partner;
    for (int tries = 0; tries < 1_000_000; tries++) begin
      partner = random_conn(rng.chance(50));
      if (conn_index(
              partner
          ) == conn_index(
              conn
          ) && conn_signature(
              partner
          ) != conn_signature(
              conn
          ))
        return partner;
    end
    $fatal(1, "no connection found on entry %0d", conn_index(conn));
    return partner;
  endfunction

  function int unsigned slot_index(sre_tcpm_tb_conn_t conn, bit [31:0] value);
    return sre_tcpm_model_slot_hash(conn_tag(conn), value) & (env.track_slots - 1);
  endfunction

  function bit [383:0] conn_record(sre_tcpm_tb_conn_t conn, bit from_b);
    return tcpm_record(
        conn.v6 ? 4'd6 : 4'd4,
        from_b ? conn.b_addr : conn.a_addr,
        from_b ? conn.a_addr : conn.b_addr,
        from_b ? conn.b_port : conn.a_port,
        from_b ? conn.a_port : conn.b_port,
        `SRE_TCPM_PROTO_TCP,
        {
          rng.next128(), rng.next128(), rng.next128()
        }
    );
  endfunction

  // queues one TCP record after gap idle cycles and returns its index
  function int send(sre_tcpm_tb_conn_t conn, bit from_b, bit [31:0] seq, bit [31:0] ack,
                    bit [15:0] payload, bit [7:0] flags, int unsigned gap = 0);
    sre_tcpm_tb_queue_source::item_t item;
    int                              index;
    index      = queue.next_index();
    item.gap   = gap;
    item.tdata = conn_record(conn, from_b);
    item.tuser = tcpm_user(seq, ack, payload, flags, 8'(rng.next32()));
    queue.items.push_back(item);
    return index;
  endfunction

  // a record that is not TCP
  function void send_other(int unsigned gap = 0);
    sre_tcpm_tb_queue_source::item_t item;
    item.gap = gap;
    item.tdata = tcpm_record(
        rng.chance(
            50
        ) ? 4'd4 : 4'd6,
        rng.next128(),
        rng.next128(),
        16'(rng.next32()),
        16'(rng.next32()),
        8'd17,
        {
          rng.next128(), rng.next128(), rng.next128()
        }
    );
    item.tuser = {rng.next32(), rng.next64()};
    queue.items.push_back(item);
  endfunction

  // three-way handshake from a, with the given initial sequence numbers
  function void open_conn(sre_tcpm_tb_conn_t conn, bit [31:0] isn_a, bit [31:0] isn_b,
                          int unsigned gap = 0);
    void'(send(conn, 1'b0, isn_a, 32'h0, 16'd0, TCP_SYN, gap));
    void'(send(conn, 1'b1, isn_b, isn_a + 1, 16'd0, TCP_SYN | TCP_ACK, gap));
    void'(send(conn, 1'b0, isn_a + 1, isn_b + 1, 16'd0, TCP_ACK, gap));
  endfunction

  // FIN both ways, each acknowledged
  function void close_conn(sre_tcpm_tb_conn_t conn, bit [31:0] next_a, bit [31:0] next_b);
    void'(send(conn, 1'b0, next_a, next_b, 16'd0, TCP_FIN | TCP_ACK));
    void'(send(conn, 1'b1, next_b, next_a + 1, 16'd0, TCP_ACK));
    void'(send(conn, 1'b1, next_b, next_a + 1, 16'd0, TCP_FIN | TCP_ACK));
    void'(send(conn, 1'b0, next_a + 1, next_b + 1, 16'd0, TCP_ACK));
  endfunction

  function longint time_of(int index);
    if (index < 0 || index >= queue.times.size()) begin
      env.error($sformatf("record %0d was never sent", index));
      return -1;
    end
    return queue.times[index];
  endfunction

  // ---------------------------------------------------------------------------
  // Running
  // ---------------------------------------------------------------------------
  task bring_up(int reset_cycles = 4);
    env.set_source(queue);
    env.bring_up(reset_cycles);
  endtask

  // waits until every queued record is accepted and every event has left
  task send_all();
    longint start;
    start = env.ctl.ticks;
    while (queue.items.size() != 0 || env.holding) begin
      @(posedge env.ctl.clk);
      if (env.ctl.ticks - start > 100 * (queue.items.size() + 1) + 100000)
        $fatal(1, "queued records not accepted");
    end
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Directed checks against the events seen on m_axis_evt
  // ---------------------------------------------------------------------------
  // events of records sent from one endpoint of conn
  function bit from_endpoint(bit [511:0] evt, sre_tcpm_tb_conn_t conn, bit from_b);
    bit [127:0] src;
    bit [ 15:0] sport;
    bit [ 15:0] dport;
    src   = used_address(conn.v6, from_b ? conn.b_addr : conn.a_addr);
    sport = from_b ? conn.b_port : conn.a_port;
    dport = from_b ? conn.a_port : conn.b_port;
    return evt[`SRE_TCPM_EVT_SRC_LSB+:128] == src && evt[`SRE_TCPM_EVT_SPORT_LSB+:16] == sport &&
        evt[`SRE_TCPM_EVT_DPORT_LSB+:16] == dport;
  endfunction

  // exactly one sample acknowledging acked from that endpoint, of the given
  // round-trip time, or none when rtt is negative
  function void expect_sample(string what, sre_tcpm_tb_conn_t conn, bit from_b, bit [31:0] acked,
                              longint rtt);
    int     found;
    longint seen_rtt;
    found = 0;
    foreach (log.events[i])
    if (from_endpoint(
            log.events[i], conn, from_b
        ) && evt_sample(
            log.events[i]
        ) && evt_acked(
            log.events[i]
        ) == acked) begin
      found++;
      seen_rtt = evt_rtt(log.events[i]);
    end
    if (rtt < 0 && found != 0)
      env.error($sformatf("%s: %0d samples acknowledging %08h, expected none", what, found, acked));
    if (rtt >= 0 && found != 1)
      env.error($sformatf("%s: %0d samples acknowledging %08h, expected one", what, found, acked));
    if (rtt >= 0 && found == 1 && seen_rtt != rtt)
      env.error($sformatf(
                "%s: sample acknowledging %08h has round-trip time %0d, expected %0d",
                what,
                acked,
                seen_rtt,
                rtt
                ));
  endfunction

  // number of retransmission events of seq from that endpoint
  function int retransmissions(sre_tcpm_tb_conn_t conn, bit from_b, bit [31:0] seq);
    int found;
    found = 0;
    foreach (log.events[i])
    if (from_endpoint(
            log.events[i], conn, from_b
        ) && evt_retransmit(
            log.events[i]
        ) && evt_seq(
            log.events[i]
        ) == seq)
      found++;
    return found;
  endfunction

  function void expect_retransmissions(string what, sre_tcpm_tb_conn_t conn, bit from_b,
                                       bit [31:0] seq, int count);
    int found;
    found = retransmissions(conn, from_b, seq);
    if (found != count)
      env.error($sformatf(
                "%s: %0d retransmission events of seq %08h, expected %0d", what, found, seq, count
                ));
  endfunction

  function int count_events(sre_tcpm_tb_conn_t conn);
    int found;
    found = 0;
    foreach (log.events[i])
    if (from_endpoint(log.events[i], conn, 1'b0) || from_endpoint(log.events[i], conn, 1'b1))
      found++;
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  // Runs a mixed source to its end while the event sink changes its ready
  // rate and stall pattern every few thousand cycles.
  task run_mix(sre_tcpm_tb_mix_source mix, bit vary_ready);
    longint start;
    env.set_source(mix);
    start = env.ctl.ticks;
    while (!mix.done() || env.holding) begin
      if (vary_ready) begin
        env.set_evt_ready_percent(rng.chance(20) ? 100 : rng.range(20, 100));
        env.evt_stall_permille = rng.chance(50) ? rng.range(1, 5) : 0;
        env.evt_stall_max      = rng.range(10, 3 * env.evt_depth);
      end
      env.run_cycles(rng.range(500, 4000));
      if (env.ctl.ticks - start > 20 * mix.limit + 200000) $fatal(1, "mixed traffic did not end");
    end
    env.evt_stall_permille = 0;
    env.set_evt_ready_percent(100);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // smoke
  // ---------------------------------------------------------------------------
  // Eight connections open, move data both ways with every segment acked,
  // retransmit one segment each and close. Every sample and retransmission
  // is also checked against the times the testbench sent.
  task smoke();
    sre_tcpm_tb_conn_t        conns     [8];
    bit                [31:0] next_a    [8];
    bit                [31:0] next_b    [8];
    int                       data_index[8] [6];
    int                       ack_index [8] [6];
    bit                [31:0] data_end  [8] [6];

    bring_up();
    foreach (conns[c]) begin
      conns[c]  = new_conn(c % 2 == 1);
      next_a[c] = rng.next32();
      next_b[c] = rng.next32();
      open_conn(conns[c], next_a[c], next_b[c], rng.below(3));
      next_a[c] += 1;
      next_b[c] += 1;
    end
    for (int round = 0; round < 6; round++) begin
      foreach (conns[c]) begin
        bit        from_b;
        bit [15:0] payload;
        from_b  = (round + c) % 2 == 1;
        payload = 16'(rng.range(1, 1460));
        if (!from_b) begin
          data_index[c][round] =
              send(conns[c], 1'b0, next_a[c], next_b[c], payload, TCP_ACK | TCP_PSH, rng.below(2));
          next_a[c] += 32'(payload);
          data_end[c][round] = next_a[c];
        end else begin
          data_index[c][round] =
              send(conns[c], 1'b1, next_b[c], next_a[c], payload, TCP_ACK | TCP_PSH, rng.below(2));
          next_b[c] += 32'(payload);
          data_end[c][round] = next_b[c];
        end
        if (rng.chance(30)) send_other();
      end
      foreach (conns[c]) begin
        bit from_b;
        from_b = (round + c) % 2 == 1;
        ack_index[c][round] = send(
            conns[c],
            !from_b,
            from_b ? next_a[c] : next_b[c],
            data_end[c][round],
            16'd0,
            TCP_ACK,
            rng.below(
                4)
        );
      end
    end

    // one retransmission of an acked segment per connection
    foreach (conns[c]) void'(send(conns[c], 1'b0, next_a[c] - 1, next_b[c], 16'd1, TCP_ACK));
    foreach (conns[c]) close_conn(conns[c], next_a[c], next_b[c]);
    send_all();

    foreach (conns[c])
      for (int round = 0; round < 6; round++)
        expect_sample($sformatf("smoke connection %0d round %0d", c, round), conns[c],
                      (round + c) % 2 == 0, data_end[c][round], time_of(ack_index[c][round]
                      ) - time_of(data_index[c][round]));
    foreach (conns[c])
      expect_retransmissions($sformatf("smoke connection %0d", c), conns[c], 1'b0, next_a[c] - 1,
                             1);
    env.finish("smoke", 160, 88);
  endtask

  // ---------------------------------------------------------------------------
  // random_mixed
  // ---------------------------------------------------------------------------
  // Full record rate on a small pool of connections with random event
  // backpressure, checked against the model record by record.
  task random_mixed();
    sre_tcpm_tb_mix_source mix;
    mix = new(rng.next64(), env.default_size() ? 24 : 40, 40, 40000);
    env.bring_up();
    run_mix(mix, 1'b1);
    env.finish("random_mixed", 40000, env.default_size() ? 3000 : 1500);
  endtask

  // ---------------------------------------------------------------------------
  // one_connection
  // ---------------------------------------------------------------------------
  task one_connection();
    sre_tcpm_tb_mix_source mix;
    mix = new(rng.next64(), 1, 50, 15000);
    mix.other_percent = 0;
    env.bring_up();
    run_mix(mix, 1'b1);
    env.finish("one_connection", 15000, 1500);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  // A test group extends this class, names its tests in knows and runs them
  // in its own run.
  static function bit knows(string name);
    return name inside {"smoke", "random_mixed", "one_connection"};
  endfunction

  virtual task run(string name);
    case (name)
      "smoke":          smoke();
      "random_mixed":   random_mixed();
      "one_connection": one_connection();
      default:          $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
