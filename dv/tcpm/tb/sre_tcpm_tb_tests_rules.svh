// =============================================================================
// sre_tcpm_tb_tests_rules.svh : directed tests of the record rules
// =============================================================================

class sre_tcpm_tb_tests_rules extends sre_tcpm_tb_tests;

  function new(sre_tcpm_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // a pure acknowledgment from one of the filler connections, which changes
  // nothing but the entry it falls on
  local function void send_filler(sre_tcpm_tb_conn_t fillers[$], int unsigned gap);
    sre_tcpm_tb_conn_t conn;
    conn = fillers[rng.below(fillers.size())];
    void'(send(conn, rng.chance(50), 32'h1000, 32'h2000, 16'd0, TCP_ACK, gap));
  endfunction

  // ---------------------------------------------------------------------------
  // ack_distance
  // ---------------------------------------------------------------------------
  // A data segment and its acknowledgment d cycles apart, for d from 1 to 6,
  // with idle cycles, records of other connections or records that are not
  // TCP between them, and a duplicate of the acknowledgment at distance 1 to
  // 6 after it. The first acknowledgment yields a sample of d cycles and the
  // duplicate none.
  task ack_distance();
    typedef struct {
      sre_tcpm_tb_conn_t conn;
      bit [31:0]         acked;
      int                data_index;
      int                ack_index;
      int unsigned       distance;
    } pair_t;
    pair_t             pairs  [$];
    sre_tcpm_tb_conn_t fillers[$];

    bring_up();
    for (int i = 0; i < 4; i++) begin
      fillers.push_back(new_conn(rng.chance(50)));
      open_conn(fillers[i], 32'h0FFF, 32'h1FFF);
    end
    for (int variant = 0; variant < 3; variant++) begin
      for (int unsigned distance = 1; distance <= 6; distance++) begin
        pair_t              pair;
        bit          [31:0] isn_a;
        bit          [31:0] isn_b;
        bit          [15:0] payload;
        int unsigned        duplicate;

        pair.conn     = new_conn(rng.chance(50));
        pair.distance = distance;
        isn_a         = rng.next32();
        isn_b         = rng.next32();
        payload       = 16'(rng.range(1, 1460));
        pair.acked    = isn_a + 1 + 32'(payload);
        open_conn(pair.conn, isn_a, isn_b, rng.below(3));
        pair.data_index =
            send(pair.conn, 1'b0, isn_a + 1, isn_b + 1, payload, TCP_ACK | TCP_PSH, 6);

        // what lies between the segment and its acknowledgment
        for (int unsigned k = 1; k < distance; k++) begin
          if (variant == 1) send_filler(fillers, 0);
          else if (variant == 2) send_other(0);
        end
        pair.ack_index = send(pair.conn, 1'b1, isn_b + 1, pair.acked, 16'd0, TCP_ACK,
                              variant == 0 ? distance - 1 : 0);

        // duplicate acknowledgment
        duplicate = rng.range(1, 6);
        for (int unsigned k = 1; k < duplicate; k++) begin
          if (variant == 1) send_filler(fillers, 0);
          else if (variant == 2) send_other(0);
        end
        void'(send(
            pair.conn, 1'b1, isn_b + 1, pair.acked, 16'd0, TCP_ACK, variant == 0 ? duplicate - 1 : 0
        ));
        pairs.push_back(pair);
      end
    end
    send_all();

    foreach (pairs[i]) begin
      longint rtt;
      rtt = time_of(pairs[i].ack_index) - time_of(pairs[i].data_index);
      if (rtt != longint'(pairs[i].distance))
        env.error($sformatf(
                  "acknowledgment %0d sent %0d cycles after its segment, meant %0d",
                  i,
                  rtt,
                  pairs[i].distance
                  ));
      expect_sample($sformatf("pair %0d at distance %0d", i, pairs[i].distance), pairs[i].conn,
                    1'b1, pairs[i].acked, rtt);
    end
    env.finish("ack_distance", 120, 62);
  endtask

  // ---------------------------------------------------------------------------
  // retx_ack
  // ---------------------------------------------------------------------------
  // A segment, its retransmission 1 to 3 cycles later, and the acknowledgment
  // 1 to 4 cycles after that. The retransmission is reported once and the
  // acknowledgment yields no sample. A new segment after it is timed again.
  task retx_ack();
    typedef struct {
      sre_tcpm_tb_conn_t conn;
      bit [31:0]         seq;
      bit [31:0]         acked;
      bit [31:0]         next_acked;
      int                next_index;
      int                next_ack_index;
    } case_t;
    case_t cases[$];

    bring_up();
    for (int unsigned retx_gap = 1; retx_gap <= 3; retx_gap++) begin
      for (int unsigned ack_gap = 1; ack_gap <= 4; ack_gap++) begin
        case_t        item;
        bit    [31:0] isn_a;
        bit    [31:0] isn_b;
        bit    [15:0] payload;
        bit    [15:0] next_payload;

        item.conn       = new_conn(rng.chance(50));
        isn_a           = rng.next32();
        isn_b           = rng.next32();
        payload         = 16'(rng.range(1, 1460));
        next_payload    = 16'(rng.range(1, 1460));
        item.seq        = isn_a + 1;
        item.acked      = item.seq + 32'(payload);
        item.next_acked = item.acked + 32'(next_payload);
        open_conn(item.conn, isn_a, isn_b);
        void'(send(item.conn, 1'b0, item.seq, isn_b + 1, payload, TCP_ACK | TCP_PSH, 4));
        void'(send(item.conn, 1'b0, item.seq, isn_b + 1, payload, TCP_ACK | TCP_PSH, retx_gap - 1));
        void'(send(item.conn, 1'b1, isn_b + 1, item.acked, 16'd0, TCP_ACK, ack_gap - 1));
        item.next_index = send(item.conn, 1'b0, item.acked, isn_b + 1, next_payload, TCP_ACK, 3);
        item.next_ack_index =
            send(item.conn, 1'b1, isn_b + 1, item.next_acked, 16'd0, TCP_ACK, rng.below(4));
        cases.push_back(item);
      end
    end
    send_all();

    foreach (cases[i]) begin
      string what;
      what = $sformatf("retransmission case %0d", i);
      expect_retransmissions(what, cases[i].conn, 1'b0, cases[i].seq, 1);
      expect_sample(what, cases[i].conn, 1'b1, cases[i].acked, -1);
      expect_sample(what, cases[i].conn, 1'b1, cases[i].next_acked, time_of(cases[i].next_ack_index
                    ) - time_of(cases[i].next_index));
    end
    env.finish("retx_ack", 96, 48);
  endtask

  // ---------------------------------------------------------------------------
  // retx_with_ack
  // ---------------------------------------------------------------------------
  // The client retransmits seq 1000 (500 bytes) on a record that also
  // acknowledges the server's timed segment ending at 7300. One event carries
  // both results.
  task retx_with_ack();
    typedef struct {
      sre_tcpm_tb_conn_t conn;
      int                server_index;
      int                retx_index;
    } case_t;
    case_t cases[$];

    bring_up();
    for (int i = 0; i < 8; i++) begin
      case_t item;
      item.conn = new_conn(i % 2 == 1);
      open_conn(item.conn, 32'd999, 32'd6499);
      void'(send(item.conn, 1'b0, 32'd1000, 32'd6500, 16'd500, TCP_ACK | TCP_PSH, 3));
      item.server_index =
          send(item.conn, 1'b1, 32'd6500, 32'd1000, 16'd800, TCP_ACK | TCP_PSH, rng.below(3));
      item.retx_index = send(item.conn, 1'b0, 32'd1000, 32'd7300, 16'd500, TCP_ACK | TCP_PSH,
                             i < 2 ? 0 : rng.below(6));
      cases.push_back(item);
    end
    send_all();

    foreach (cases[i]) begin
      int found;
      found = 0;
      foreach (log.events[e]) begin
        bit [511:0] evt;
        evt = log.events[e];
        if (from_endpoint(evt, cases[i].conn, 1'b0) && evt_retransmit(evt)) begin
          found++;
          if (!evt_sample(
                  evt
              ) || evt_seq(
                  evt
              ) != 32'd1000 || evt[`SRE_TCPM_EVT_LEN_LSB+:16] != 16'd500 || evt_acked(
                  evt
              ) != 32'd7300 || evt_rtt(
                  evt
              ) != time_of(
                  cases[i].retx_index
              ) - time_of(
                  cases[i].server_index
              ))
            env.error($sformatf("case %0d: event %s", i, evt_text(evt)));
        end
      end
      if (found != 1)
        env.error($sformatf("case %0d: %0d retransmission events, expected one", i, found));
    end
    env.finish("retx_with_ack", 48, 24);
  endtask

  // ---------------------------------------------------------------------------
  // fin_reuse
  // ---------------------------------------------------------------------------
  // A connection closed with FIN both ways is opened again on the same tuple
  // with a lower and then a higher ISN, and its segments are timed afresh.
  // Last a SYN is sent twice, which is a retransmission whose acknowledgment
  // yields no sample.
  task fin_reuse();
    sre_tcpm_tb_conn_t        conn;
    bit                [31:0] isn_b;
    bit                [31:0] starts         [2] = '{32'h8000_1000, 32'hA000_0000};
    bit                [31:0] syn_seq;
    int                       data_index     [2];
    int                       ack_index      [2];
    int                       synack_index;
    int                       last_ack_index;

    bring_up();
    conn  = new_conn(1'b0);
    isn_b = rng.next32();

    // first life, up to a highest end of 0x9000_0000
    open_conn(conn, 32'h8FFF_EFFF, isn_b);
    for (int k = 0; k < 4; k++) begin
      void'(send(conn, 1'b0, 32'h8FFF_F000 + 32'(1024 * k), isn_b + 1, 16'd1024, TCP_ACK, 2));
      void'(send(conn, 1'b1, isn_b + 1, 32'h8FFF_F000 + 32'(1024 * (k + 1)), 16'd0, TCP_ACK, 1));
    end
    close_conn(conn, 32'h9000_0000, isn_b + 1);

    // lower and higher ISN
    foreach (starts[life]) begin
      isn_b = rng.next32();
      open_conn(conn, starts[life], isn_b, 2);
      data_index[life] = send(conn, 1'b0, starts[life] + 1, isn_b + 1, 16'd500, TCP_ACK, 3);
      ack_index[life] =
          send(conn, 1'b1, isn_b + 1, starts[life] + 501, 16'd0, TCP_ACK, rng.below(4));
      close_conn(conn, starts[life] + 501, isn_b + 1);
    end

    // repeated SYN
    syn_seq = rng.next32();
    isn_b   = rng.next32();
    void'(send(conn, 1'b0, syn_seq, 32'h0, 16'd0, TCP_SYN, 3));
    void'(send(conn, 1'b0, syn_seq, 32'h0, 16'd0, TCP_SYN, 2));
    synack_index   = send(conn, 1'b1, isn_b, syn_seq + 1, 16'd0, TCP_SYN | TCP_ACK, 1);
    last_ack_index = send(conn, 1'b0, syn_seq + 1, isn_b + 1, 16'd0, TCP_ACK, 1);
    send_all();

    foreach (starts[life]) begin
      string what;
      what = $sformatf("life %0d from ISN %08h", life + 2, starts[life]);
      expect_retransmissions(what, conn, 1'b0, starts[life], 0);
      expect_retransmissions(what, conn, 1'b0, starts[life] + 1, 0);
      expect_sample(what, conn, 1'b1, starts[life] + 501, time_of(ack_index[life]) - time_of(
                    data_index[life]));
    end
    expect_retransmissions("repeated SYN", conn, 1'b0, syn_seq, 1);
    expect_sample("repeated SYN", conn, 1'b1, syn_seq + 1, -1);
    expect_sample("repeated SYN", conn, 1'b0, isn_b + 1, time_of(last_ack_index) - time_of(
                  synack_index));
    env.finish("fin_reuse", 37, 20);
  endtask

  // ---------------------------------------------------------------------------
  // reenable
  // ---------------------------------------------------------------------------
  // While the block is disabled the connection moves 0xC000_0000 bytes. After
  // the enable the next segment is 2^31 or more past the stored highest end,
  // and must be timed, not reported. A second write of the enable bit while
  // it is set keeps the entry, so a retransmission after it is reported.
  task reenable();
    sre_tcpm_tb_conn_t        conn;
    bit                [31:0] isn_a;
    bit                [31:0] isn_b;
    bit                [31:0] seq;
    int                       events_before;
    int                       data_index;
    int                       ack_index;

    bring_up();
    conn  = new_conn(1'b1);
    isn_a = rng.next32();
    isn_b = rng.next32();
    seq   = isn_a + 1;
    open_conn(conn, isn_a, isn_b);
    void'(send(conn, 1'b0, seq, isn_b + 1, 16'd1000, TCP_ACK, 2));
    void'(send(conn, 1'b1, isn_b + 1, seq + 1000, 16'd0, TCP_ACK, 2));
    seq += 1000;
    send_all();

    // disabled
    env.enable(1'b0);
    events_before = count_events(conn);
    for (int k = 0; k < 6; k++) begin
      void'(send(conn, 1'b0, seq, isn_b + 1, 16'd1000, TCP_ACK, 1));
      void'(send(conn, 1'b0, seq, isn_b + 1, 16'd1000, TCP_ACK, 1));
      void'(send(conn, 1'b1, isn_b + 1, seq + 1000, 16'd0, TCP_ACK, 1));
      seq += 32'h2000_0000;
    end
    send_all();
    if (count_events(conn) != events_before)
      env.error($sformatf("%0d events while disabled", count_events(conn) - events_before));

    // enabled again
    env.enable(1'b1);
    events_before = log.events.size();
    data_index = send(conn, 1'b0, seq, isn_b + 1, 16'd800, TCP_ACK, 2);
    ack_index = send(conn, 1'b1, isn_b + 1, seq + 800, 16'd0, TCP_ACK, 4);
    send_all();
    for (int i = events_before; i < log.events.size(); i++)
      if (evt_retransmit(log.events[i]))
        env.error($sformatf("retransmission reported after the enable: %s", evt_text(log.events[i])
                  ));
    expect_sample("after the enable", conn, 1'b1, seq + 800, time_of(ack_index) - time_of(data_index
                  ));

    // the enable bit written again while set
    env.enable(1'b1);
    void'(send(conn, 1'b0, seq, isn_b + 1, 16'd800, TCP_ACK, 2));
    send_all();
    expect_retransmissions("enable written twice", conn, 1'b0, seq, 1);
    env.finish("reenable", 26, 5);
  endtask

  // ---------------------------------------------------------------------------
  // reset_recovery
  // ---------------------------------------------------------------------------
  // A reset arrives during loss recovery, with a retransmission in flight.
  // The first record of the connection after it is another retransmission,
  // which the block cannot tell from a new segment. Checked by the model.
  task reset_recovery();
    sre_tcpm_tb_conn_t        conn;
    bit                [31:0] isn_a;
    bit                [31:0] isn_b;
    bit                [31:0] seq;
    longint                   start;

    bring_up();
    for (int round = 0; round < 3; round++) begin
      conn  = new_conn(round == 1);
      isn_a = rng.next32();
      isn_b = rng.next32();
      seq   = isn_a + 1;
      open_conn(conn, isn_a, isn_b);
      for (int k = 0; k < 4; k++)
      void'(send(conn, 1'b0, seq + 32'(500 * k), isn_b + 1, 16'd500, TCP_ACK));
      void'(send(conn, 1'b1, isn_b + 1, seq + 500, 16'd0, TCP_ACK, 2));
      void'(send(conn, 1'b1, isn_b + 1, seq + 500, 16'd0, TCP_ACK));
      void'(send(conn, 1'b1, isn_b + 1, seq + 500, 16'd0, TCP_ACK));
      void'(send(conn, 1'b0, seq + 500, isn_b + 1, 16'd500, TCP_ACK));

      // reset as soon as the retransmission is taken
      start = env.ctl.ticks;
      while (queue.items.size() != 0 || env.holding) begin
        @(posedge env.ctl.clk);
        if (env.ctl.ticks - start > 10000) $fatal(1, "records not accepted");
      end
      env.run_cycles(round + 1);
      env.reset(2 + round);
      env.wait_ready();
      env.enable(1'b1);

      // recovery goes on
      void'(send(conn, 1'b0, seq + 1000, isn_b + 1, 16'd500, TCP_ACK));
      void'(send(conn, 1'b1, isn_b + 1, seq + 1500, 16'd0, TCP_ACK, round));
      void'(send(conn, 1'b0, seq + 2000, isn_b + 1, 16'd500, TCP_ACK));
      void'(send(conn, 1'b1, isn_b + 1, seq + 2500, 16'd0, TCP_ACK, 2));
      send_all();
      env.check_counters();
    end
    env.finish("reset_recovery", 45, 12);
  endtask

  // ---------------------------------------------------------------------------
  // entry_replace
  // ---------------------------------------------------------------------------
  // Two connections on one entry with an idle timeout of 512 cycles. The
  // second is untracked while the first is live, up to an age of exactly
  // 512, and takes the entry at 513. The first takes it back after FIN both
  // ways, loses it to RST, and the second installs into the cleared entry.
  task entry_replace();
    sre_tcpm_tb_conn_t        first;
    sre_tcpm_tb_conn_t        second;
    bit                [31:0] isn         [6];
    int                       last_index;
    int                       take_index;
    int                       synack_index[3];
    int                       syn_index   [3];

    bring_up();
    env.write_ok(`SRE_TCPM_REG_IDLE_TIMEOUT, 1);
    first  = new_conn(1'b0);
    second = entry_partner(first);
    foreach (isn[i]) isn[i] = rng.next32();

    // the first connection holds the entry
    open_conn(first, isn[0], isn[1]);
    last_index = queue.next_index() - 1;
    void'(send(second, 1'b0, isn[2], 32'h0, 16'd0, TCP_SYN));
    void'(send(second, 1'b0, isn[2], 32'h0, 16'd0, TCP_SYN, 510));
    take_index = send(second, 1'b0, isn[2], 32'h0, 16'd0, TCP_SYN);
    syn_index[0] = take_index;
    synack_index[0] = send(second, 1'b1, isn[3], isn[2] + 1, 16'd0, TCP_SYN | TCP_ACK, 2);
    void'(send(second, 1'b0, isn[2] + 1, isn[3] + 1, 16'd0, TCP_ACK, 1));

    // FIN both ways, then the first connection comes back
    close_conn(second, isn[2] + 1, isn[3] + 1);
    syn_index[1] = send(first, 1'b0, isn[4], 32'h0, 16'd0, TCP_SYN, 3);
    synack_index[1] = send(first, 1'b1, isn[5], isn[4] + 1, 16'd0, TCP_SYN | TCP_ACK, 1);
    void'(send(first, 1'b0, isn[4] + 1, isn[5] + 1, 16'd0, TCP_ACK));

    // RST frees the entry, and an RST of the other connection is untracked
    void'(send(first, 1'b0, isn[4] + 1, 32'h0, 16'd0, TCP_RST, 2));
    syn_index[2] = send(second, 1'b0, isn[0], 32'h0, 16'd0, TCP_SYN, 1);
    synack_index[2] = send(second, 1'b1, isn[1], isn[0] + 1, 16'd0, TCP_SYN | TCP_ACK, 3);
    void'(send(first, 1'b1, isn[5] + 1, 32'h0, 16'd0, TCP_RST, 1));
    void'(send(second, 1'b0, isn[0] + 1, isn[1] + 1, 16'd0, TCP_ACK, 1));
    send_all();

    if (time_of(take_index) - time_of(last_index) != 513)
      env.error($sformatf(
                "second connection sent %0d cycles after the first, meant 513",
                time_of(
                    take_index
                ) - time_of(
                    last_index
                )
                ));
    expect_retransmissions("untracked SYN", second, 1'b0, isn[2], 0);
    expect_sample("second connection after the idle timeout", second, 1'b1, isn[2] + 1, time_of(
                  synack_index[0]) - time_of(syn_index[0]));
    expect_sample("first connection after FIN both ways", first, 1'b1, isn[4] + 1, time_of(
                  synack_index[1]) - time_of(syn_index[1]));
    expect_sample("second connection after RST", second, 1'b1, isn[0] + 1, time_of(synack_index[2]
                  ) - time_of(syn_index[2]));
    env.finish("entry_replace", 20, 10);
  endtask

  // ---------------------------------------------------------------------------
  // collision_ageout
  // ---------------------------------------------------------------------------
  // With a sample timeout of 512 cycles: a segment displaced by a later one
  // of its own connection on the same slot, one displaced by another
  // connection, and two acknowledgments at ages 511 and 512.
  task collision_ageout();
    sre_tcpm_tb_conn_t        conn;
    sre_tcpm_tb_conn_t        other;
    bit                [31:0] isn_b;
    bit                [31:0] ends       [6];
    bit                [31:0] other_end;
    bit                       other_side;
    bit                [15:0] payload;
    int                       index      [6];
    int                       ack_index  [6];

    bring_up();
    env.write_ok(`SRE_TCPM_REG_SAMPLE_TIMEOUT, 1);
    conn    = new_conn(1'b0);
    isn_b   = rng.next32();
    ends[0] = rng.next32();
    open_conn(conn, ends[0] - 1, isn_b);

    // a later segment of the same connection on the same slot
    payload  = 16'(rng.range(1, 1460));
    ends[1]  = ends[0] + 32'(payload);
    index[1] = send(conn, 1'b0, ends[0], isn_b + 1, payload, TCP_ACK, 2);
    payload  = 16'd0;
    for (int unsigned length = 1; length < 65536 && payload == 0; length++)
      if (slot_index(conn, ends[1] + length) == slot_index(conn, ends[1])) payload = 16'(length);
    if (payload == 0) $fatal(1, "no segment found on slot %0d", slot_index(conn, ends[1]));
    ends[2] = ends[1] + 32'(payload);
    index[2] = send(conn, 1'b0, ends[1], isn_b + 1, payload, TCP_ACK);
    ack_index[1] = send(conn, 1'b1, isn_b + 1, ends[1], 16'd0, TCP_ACK, 2);
    ack_index[2] = send(conn, 1'b1, isn_b + 1, ends[2], 16'd0, TCP_ACK, 1);

    // another connection on the same slot of the same bank
    ends[3] = ends[2] + 32'(rng.range(1, 1460));
    index[3] = send(conn, 1'b0, ends[2], isn_b + 1, 16'(ends[3] - ends[2]), TCP_ACK, 2);
    for (int tries = 0; tries < 1_000_000; tries++) begin
      other      = random_conn(rng.chance(50));
      other_side = conn_direction(other, 1'b0) != conn_direction(conn, 1'b0);
      other_end  = rng.next32();
      if (conn_index(
              other
          ) != conn_index(
              conn
          ) && slot_index(
              other, other_end
          ) == slot_index(
              conn, ends[3]
          ))
        break;
    end
    if (slot_index(other, other_end) != slot_index(conn, ends[3]))
      $fatal(1, "no connection found on slot %0d", slot_index(conn, ends[3]));
    void'(send(other, other_side, other_end - 100, 32'h0, 16'd100, 8'h00, 1));
    ack_index[3] = send(conn, 1'b1, isn_b + 1, ends[3], 16'd0, TCP_ACK, 1);

    // acknowledgments at ages 511 and 512
    ends[4] = ends[3] + 32'd200;
    index[4] = send(conn, 1'b0, ends[3], isn_b + 1, 16'd200, TCP_ACK, 2);
    ack_index[4] = send(conn, 1'b1, isn_b + 1, ends[4], 16'd0, TCP_ACK, 510);
    ends[5] = ends[4] + 32'd300;
    index[5] = send(conn, 1'b0, ends[4], isn_b + 1, 16'd300, TCP_ACK, 2);
    ack_index[5] = send(conn, 1'b1, isn_b + 1, ends[5], 16'd0, TCP_ACK, 511);
    send_all();

    if (time_of(
            ack_index[4]
        ) - time_of(
            index[4]
        ) != 511 || time_of(
            ack_index[5]
        ) - time_of(
            index[5]
        ) != 512)
      env.error("acknowledgments not sent at ages 511 and 512");
    expect_sample("displaced by its own connection", conn, 1'b1, ends[1], -1);
    expect_sample("displacing segment", conn, 1'b1, ends[2], time_of(ack_index[2]) - time_of(
                  index[2]));
    expect_sample("displaced by another connection", conn, 1'b1, ends[3], -1);
    expect_sample("age 511", conn, 1'b1, ends[4], 511);
    expect_sample("age 512", conn, 1'b1, ends[5], -1);
    env.finish("collision_ageout", 14, 4);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  static function bit knows(string name);
    return name inside {"ack_distance", "retx_ack", "retx_with_ack", "fin_reuse", "reenable",
                        "reset_recovery", "entry_replace", "collision_ageout"};
  endfunction

  virtual task run(string name);
    case (name)
      "ack_distance":     ack_distance();
      "retx_ack":         retx_ack();
      "retx_with_ack":    retx_with_ack();
      "fin_reuse":        fin_reuse();
      "reenable":         reenable();
      "reset_recovery":   reset_recovery();
      "entry_replace":    entry_replace();
      "collision_ageout": collision_ageout();
      default:            $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
