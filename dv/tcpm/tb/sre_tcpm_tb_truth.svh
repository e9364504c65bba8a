// =============================================================================
// sre_tcpm_tb_truth.svh : ground truth of samples and retransmissions
// =============================================================================

// what a record must raise, as a retransmission
localparam int TRUTH_NEVER = 0;
localparam int TRUTH_MAY = 1;
localparam int TRUTH_MUST = 2;

localparam int TRUTH_PRINTED_ERRORS = 20;

// -----------------------------------------------------------------------------
// Connection entry as the traffic leaves it
// -----------------------------------------------------------------------------
// One hold lasts from the record that installs or restarts a connection to
// the record that frees it. inherited marks a hold that a later connection
// on the same tuple joined without a SYN the monitor saw.
class sre_tcpm_truth_hold;
  bit            valid;
  int            epoch;
  int            id;
  int            connection;
  bit            inherited;
  bit            data_seen  [2];
  bit     [31:0] high_end   [2];
  bit            karn_active[2];
  bit     [31:0] karn       [2];
  bit            cleared    [2];
  longint        last;

  // time of the last out-of-order data record of each direction, -1 for none
  longint        reordered  [2];
endclass

// first copy of a segment inside one hold
class sre_tcpm_truth_segment;
  int     hold;
  longint first;
  bit     timed;
  bit     pickup;
  bit     displaced;
  bit     acknowledged;
endclass

typedef struct {
  bit [31:0] tag;
  bit [31:0] seg_end;
  longint    stamp;
  int        epoch;
  longint    segment;
} sre_tcpm_truth_slot_t;

// What one accepted record must and may raise. checked is set where the
// ground truth applies, named where its acknowledgment equals the end of a
// segment that the monitor timed in the same hold.
typedef struct {
  longint      stamp;
  bit          tcp;
  bit [3:0]    version;
  bit [127:0]  src;
  bit [127:0]  dst;
  bit [15:0]   sport;
  bit [15:0]   dport;
  bit          dir;
  bit [31:0]   seq;
  bit [15:0]   payload;
  bit [31:0]   ack;
  int          retransmit;
  bit          sample_due;
  bit          blocked;
  bit          checked;
  bit          named;
  longint      rtt;
  bit          ambiguous;
  bit          after_clear;
  bit          pickup;
  int unsigned round_trip;
} sre_tcpm_truth_record_t;

// -----------------------------------------------------------------------------
// Checker
// -----------------------------------------------------------------------------
// Follows the connections of the traffic through the accepted records and
// the facts of the generator, and checks every event against them. The
// holds and the tracker slots are rebuilt from the records, which is exact
// only while no two tuples share a connection index, so a shared index is an
// error. A record's outcome is settled when a later event passes it or at
// the end, and records still in flight at a reset are not judged.
class sre_tcpm_truth extends sre_tcpm_listener;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int unsigned conn_entries;
  int unsigned track_slots;
  longint      idle_bound   = 512 * longint'(`SRE_TCPM_IDLE_RESET);
  longint      sample_bound = 512 * longint'(`SRE_TCPM_SAMPLE_RESET);

  // minimum figures of a passing test
  longint min_samples         = 0;
  longint min_retransmissions = 0;
  longint min_acknowledged    = 0;
  longint min_collisions      = 0;
  longint min_karn_blocked    = 0;
  longint min_wrap_blocks     = 0;
  longint min_cleared_samples = 0;
  longint min_pickups         = 0;
  longint min_pickup_samples  = 0;

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  int     errors;
  longint records;
  longint events;
  longint samples_checked;
  longint retransmissions_checked;
  longint out_of_order;
  longint out_of_order_reported;
  longint acknowledged;
  longint ack_sampled;
  longint ack_karn;
  longint ack_collided;
  longint ack_aged;
  longint collisions;
  longint karn_blocked;
  longint wrap_blocks;
  longint wrap_clears;
  longint cleared_samples;
  longint pickups;
  longint pickup_samples;
  longint inherited_holds;
  longint missed_retransmissions;
  longint missed_samples;
  longint unresolved;
  longint skipped;
  longint rtt_min;
  longint rtt_max;
  longint rtt_sum;
  longint queueing_sum;
  int     resets;

  // counters of the block as the truth expects them since the last reset
  longint          predicted [`SRE_TCPM_COUNTERS];
  longint unsigned dropped;
  bit              reconciled;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  local sre_tcpm_traffic                                traffic;
  local bit                                             enabled;
  local int                                             epoch;
  local int                                             holds_made;
  local bit                                             gap_allowed;
  local sre_tcpm_truth_hold                             holds      [int];
  local bit                     [`SRE_TCPM_TUPLE_W-1:0] owners     [int];
  local bit                                             shared     [int];
  local sre_tcpm_truth_slot_t                           slots      [int];
  local sre_tcpm_truth_segment                          segments   [longint];
  local sre_tcpm_truth_record_t                         pending    [$];

  function new(sre_tcpm_traffic source, int unsigned entries, int unsigned slots);
    traffic      = source;
    conn_entries = entries;
    track_slots  = slots;
    rtt_min      = -1;
    gap_allowed  = 1'b1;
  endfunction

  local function void error(string msg);
    errors++;
    if (errors <= TRUTH_PRINTED_ERRORS) $display("ERROR [truth] %s", msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Control from the test
  // ---------------------------------------------------------------------------
  // Called after the reset has ended and before any record of the new run.
  function void monitor_reset();
    unresolved += longint'(pending.size());
    pending.delete();
    holds.delete();
    slots.delete();
    foreach (predicted[n]) predicted[n] = 0;
    enabled     = 1'b0;
    gap_allowed = 1'b1;
    reconciled  = 1'b0;
    resets++;
  endfunction

  // Called once the enable write has completed, with no record in between.
  // Entries and slots from before an enable are no longer live.
  function void set_enabled(bit on);
    if (on && !enabled) epoch++;
    enabled = on;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  local function longint segment_key(int connection, bit side, int number);
    return longint'(connection) << 33 | longint'(side) << 32 | longint'(unsigned'(number));
  endfunction

  local function int slot_key(bit bank, bit [31:0] tag, bit [31:0] value);
    int index;
    index = sre_tcpm_model_slot_hash(tag, value) & int'(track_slots - 1);
    return int'(bank) << 16 | index;
  endfunction

  local function bit slot_live(sre_tcpm_truth_slot_t slot, longint now);
    return slot.epoch == epoch && now - slot.stamp < sample_bound;
  endfunction

  local function void start_hold(sre_tcpm_truth_hold hold, int connection);
    hold.valid      = 1'b1;
    hold.epoch      = epoch;
    hold.id         = ++holds_made;
    hold.connection = connection;
    hold.inherited  = 1'b0;
    for (int x = 0; x < 2; x++) begin
      hold.data_seen[x]   = 1'b0;
      hold.high_end[x]    = 32'h0;
      hold.karn_active[x] = 1'b0;
      hold.karn[x]        = 32'h0;
      hold.cleared[x]     = 1'b0;
      hold.reordered[x]   = -1;
    end
  endfunction

  // A timed segment takes its slot, and a live slot it displaces is a
  // tracker collision.
  local function void insert(bit bank, bit [31:0] tag, bit [31:0] seg_end, longint now,
                             longint key);
    int slot;
    slot = slot_key(bank, tag, seg_end);
    if (slots.exists(slot) && slot_live(slots[slot], now)) begin
      predicted[`SRE_TCPM_CNT_COLLISIONS]++;
      collisions++;
      if (segments.exists(slots[slot].segment)) segments[slots[slot].segment].displaced = 1'b1;
    end
    slots[slot] = '{tag: tag, seg_end: seg_end, stamp: now, epoch: epoch, segment: key};
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  virtual function void accepted(longint now, bit [383:0] tdata, bit [95:0] tuser);
    sre_tcpm_traffic_fact_t                         fact;
    sre_tcpm_truth_record_t                         entry;
    sre_tcpm_tb_conn_t                              conn;
    sre_tcpm_truth_hold                             hold;
    bit                     [`SRE_TCPM_TUPLE_W-1:0] tuple;
    bit                     [                 31:0] tag;
    bit                     [                 31:0] seg_end;
    bit                     [                  7:0] flags;
    bit                                             syn;
    bit                                             fin;
    bit                                             rst;
    bit                                             has_ack;
    bit                                             data;
    bit                                             live;
    bit                                             held_before;
    bit                                             dir;
    int                                             index;
    int                                             missing;
    int unsigned                                    number;

    records++;
    predicted[`SRE_TCPM_CNT_RECORDS]++;
    entry       = '{default: 0};
    entry.stamp = now;
    number = sre_tcpm_traffic::serial_of(tdata);
    if (!traffic.take(number, fact, missing)) begin
      error($sformatf("record of cycle %0d carries serial %0d, never offered", now, number));
      fact = '{default: 0};
    end
    skipped += longint'(missing);
    if (missing != 0 && !gap_allowed)
      error($sformatf("%0d offered records before cycle %0d were never accepted", missing, now));
    gap_allowed = 1'b0;

    // not a TCP record
    if (!is_tcp_record(tdata)) begin
      if (fact.tcp) error($sformatf("TCP record of cycle %0d reads as another protocol", now));
      pending.push_back(entry);
      return;
    end
    predicted[`SRE_TCPM_CNT_TCP]++;
    if (!fact.tcp)
      error($sformatf("record of cycle %0d reads as TCP but was offered as another", now));

    // fields
    conn.v6       = tdata[REC_VERSION_LSB+:4] == 4'd6;
    conn.a_addr   = used_address(conn.v6, tdata[REC_SRC_LSB+:128]);
    conn.b_addr   = used_address(conn.v6, tdata[REC_DST_LSB+:128]);
    conn.a_port   = tdata[REC_SPORT_LSB+:16];
    conn.b_port   = tdata[REC_DPORT_LSB+:16];
    flags         = tuser[`SRE_TCPM_USER_FLAGS_LSB+:8];
    syn           = flags[`SRE_TCPM_FLAG_SYN];
    fin           = flags[`SRE_TCPM_FLAG_FIN];
    rst           = flags[`SRE_TCPM_FLAG_RST];
    has_ack       = flags[`SRE_TCPM_FLAG_ACK];
    dir           = conn_direction(conn, 1'b0);
    entry.tcp     = 1'b1;
    entry.version = tdata[REC_VERSION_LSB+:4];
    entry.src     = conn.a_addr;
    entry.dst     = conn.b_addr;
    entry.sport   = conn.a_port;
    entry.dport   = conn.b_port;
    entry.dir     = dir;
    entry.seq     = tuser[`SRE_TCPM_USER_SEQ_LSB+:32];
    entry.ack     = tuser[`SRE_TCPM_USER_ACK_LSB+:32];
    entry.payload = tuser[`SRE_TCPM_USER_LEN_LSB+:16];
    seg_end       = entry.seq + 32'(entry.payload) + 32'(syn) + 32'(fin);
    data          = entry.payload != 0 || syn || fin;

    // connection index, owned by one tuple only
    tuple         = conn_tuple(conn);
    tag           = sre_tcpm_model_conn_hash(tuple);
    index         = int'(tag & (conn_entries - 1));
    if (!owners.exists(index)) owners[index] = tuple;
    if (owners[index] != tuple && !shared.exists(index)) begin
      shared[index] = 1'b1;
      error($sformatf("two tuples share connection index %0d, the truth cannot follow", index));
    end

    if (!enabled) begin
      pending.push_back(entry);
      return;
    end

    // lookup
    if (!holds.exists(index)) holds[index] = new;
    hold = holds[index];
    live = hold.valid && hold.epoch == epoch && now - hold.last <= idle_bound;
    if (rst && live) begin
      predicted[`SRE_TCPM_CNT_HELD]++;
      hold.valid = 1'b0;
      pending.push_back(entry);
      return;
    end else if (syn && !has_ack && live &&
                 !(hold.data_seen[dir] && seg_end == hold.high_end[dir])) begin
      predicted[`SRE_TCPM_CNT_HELD]++;
      predicted[`SRE_TCPM_CNT_REPLACEMENTS]++;
      start_hold(hold, fact.connection);
      held_before = 1'b0;
    end else if (live) begin
      predicted[`SRE_TCPM_CNT_HELD]++;
      held_before = 1'b1;
      if (hold.connection != fact.connection && !hold.inherited) begin
        hold.inherited = 1'b1;
        inherited_holds++;
      end
    end else if (!rst) begin
      predicted[`SRE_TCPM_CNT_INSTALLS]++;
      if (hold.valid) predicted[`SRE_TCPM_CNT_REPLACEMENTS]++;
      start_hold(hold, fact.connection);
      held_before = 1'b0;
    end else begin
      pending.push_back(entry);
      return;
    end
    entry.checked = !hold.inherited && !shared.exists(index);
    hold.last     = now;

    // data
    if (data) begin
      longint                key;
      bit                    flagged;
      bit                    earlier;
      sre_tcpm_truth_segment segment;

      key     = segment_key(fact.connection, fact.side, fact.segment);
      flagged = hold.data_seen[dir] && sre_tcpm_traffic::precedes(entry.seq, hold.high_end[dir]);
      earlier = fact.segment >= 0 && segments.exists(key) && segments[key].hold == hold.id;
      if (flagged) begin
        predicted[`SRE_TCPM_CNT_RETRANS]++;
        hold.karn[dir]        = hold.high_end[dir];
        hold.karn_active[dir] = 1'b1;
        hold.reordered[dir]   = now;
        if (sre_tcpm_traffic::follows(seg_end, hold.high_end[dir])) hold.high_end[dir] = seg_end;
      end else begin
        hold.high_end[dir]  = seg_end;
        hold.data_seen[dir] = 1'b1;
        insert(dir, tag, seg_end, now, key);
      end

      if (earlier) begin
        entry.retransmit = TRUTH_MUST;
        if (!flagged)
          error($sformatf("record of cycle %0d repeats a segment but reads as new data", now));
      end else begin
        entry.retransmit = flagged ? TRUTH_MAY : TRUTH_NEVER;
        if (flagged && entry.checked) out_of_order++;
        if (fact.segment >= 0) begin
          segment        = new;
          segment.hold   = hold.id;
          segment.first  = now;
          segment.timed  = !flagged;
          segment.pickup = !flagged && fact.copy > 1 && fact.first_offered && entry.checked;
          segments[key]  = segment;
          if (segment.pickup) pickups++;
        end
      end
      if (!entry.checked && entry.retransmit == TRUTH_NEVER) entry.retransmit = TRUTH_MAY;
    end

    // acknowledgment
    if (has_ack) begin
      bit                   e;
      bit                   allowed;
      bit                   found;
      bit                   match;
      int                   slot;

      e       = !dir;
      allowed = held_before &&
          (!hold.karn_active[e] || sre_tcpm_traffic::follows(entry.ack, hold.karn[e]));
      slot    = slot_key(e, tag, entry.ack);
      found   = slots.exists(slot) && slots[slot].tag == tag && slots[slot].seg_end == entry.ack;
      match   = found && slot_live(slots[slot], now);
      if (match) slots.delete(slot);
      entry.sample_due  = match && allowed;
      entry.blocked     = match && held_before && !allowed;
      entry.after_clear = hold.cleared[e];
      entry.round_trip  = fact.round_trip;
      if (entry.sample_due) predicted[`SRE_TCPM_CNT_SAMPLES]++;

      // Karn marks against a plain unsigned compare
      if (entry.blocked) begin
        karn_blocked++;
        if (entry.ack > hold.karn[e]) wrap_blocks++;
      end
      if (hold.karn_active[e] && !sre_tcpm_traffic::precedes(entry.ack, hold.karn[e])) begin
        if (entry.ack < hold.karn[e]) wrap_clears++;
        hold.karn_active[e] = 1'b0;
        hold.cleared[e]     = 1'b1;
      end

      // segment that the acknowledgment names
      if (fact.acked >= 0) begin
        longint key;
        key = segment_key(fact.connection, !fact.side, fact.acked);
        if (segments.exists(key) && segments[key].hold == hold.id && segments[key].timed) begin
          sre_tcpm_truth_segment segment;
          segment         = segments[key];
          entry.named     = 1'b1;
          entry.rtt       = now - segment.first;
          entry.ambiguous = hold.reordered[e] > segment.first;
          entry.pickup    = segment.pickup;
          if (entry.checked && held_before && !segment.acknowledged) begin
            segment.acknowledged = 1'b1;
            acknowledged++;
            if (entry.sample_due) ack_sampled++;
            else if (entry.ambiguous || entry.blocked) ack_karn++;
            else if (segment.displaced) ack_collided++;
            else if (found) ack_aged++;
            else
              error($sformatf("ack of cycle %0d names end %08h, which is neither %s", now,
                              entry.ack, "sampled, Karn-blocked, displaced nor aged"));
          end
        end
      end
    end
    pending.push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  virtual function void event_out(bit [511:0] evt);
    longint time_of;
    time_of = evt_time(evt);
    while (pending.size() != 0 && pending[0].stamp != time_of)
    settle(pending.pop_front(), 1'b0, evt);
    if (pending.size() == 0) begin
      error($sformatf("event matches no accepted record: %s", evt_text(evt)));
      return;
    end
    settle(pending.pop_front(), 1'b1, evt);
  endfunction

  local function void settle(sre_tcpm_truth_record_t entry, bit has_event, bit [511:0] evt);
    bit     retransmit;
    bit     has_sample;
    longint rtt;
    longint at;
    string  text;

    if (!has_event) begin
      if (entry.retransmit == TRUTH_MUST) missed_retransmissions++;
      if (entry.sample_due) missed_samples++;
      return;
    end
    events++;
    retransmit = evt_retransmit(evt);
    has_sample = evt_sample(evt);
    rtt        = evt_rtt(evt);
    at         = entry.stamp;
    text       = evt_text(evt);

    if (!entry.tcp || evt[`SRE_TCPM_EVT_SRC_LSB+:128] != entry.src ||
        evt[`SRE_TCPM_EVT_DST_LSB+:128] != entry.dst ||
        evt[`SRE_TCPM_EVT_SPORT_LSB+:16] != entry.sport ||
        evt[`SRE_TCPM_EVT_DPORT_LSB+:16] != entry.dport ||
        evt[`SRE_TCPM_EVT_VER_LSB+:4] != entry.version || evt[`SRE_TCPM_EVT_DIR_BIT] != entry.dir)
      error($sformatf("event of the record of cycle %0d names another record: %s", at, text));

    // retransmission
    if (retransmit) begin
      if (entry.retransmit == TRUTH_NEVER)
        error($sformatf("record of cycle %0d carries new data, reported as resent: %s", at, text));
      else if (entry.retransmit == TRUTH_MUST) retransmissions_checked++;
      else if (entry.checked) out_of_order_reported++;
      if (evt_seq(evt) != entry.seq || evt[`SRE_TCPM_EVT_LEN_LSB+:16] != entry.payload)
        error($sformatf("retransmission of cycle %0d sent seq %08h length %0d: %s", at, entry.seq,
                        entry.payload, text));
    end else if (entry.retransmit == TRUTH_MUST) begin
      error($sformatf("retransmission of cycle %0d (seq %08h) not reported: %s", at, entry.seq,
                      text));
    end

    // round-trip sample
    if (has_sample) begin
      if (entry.blocked)
        error($sformatf("record of cycle %0d yields a sample under an active Karn mark: %s", at,
                        text));
      else if (!entry.sample_due)
        error($sformatf("record of cycle %0d yields a sample with no live slot for it: %s", at,
                        text));
      if (evt_acked(evt) != entry.ack)
        error($sformatf("sample of cycle %0d names another end than its ack %08h: %s", at,
                        entry.ack, text));
      if (entry.checked && !entry.named) begin
        error($sformatf("sample of cycle %0d names no segment of its connection: %s", at, text));
      end else if (entry.checked) begin
        if (rtt != entry.rtt)
          error($sformatf("sample of cycle %0d measures %0d cycles, data to ack took %0d", at, rtt,
                          entry.rtt));
        if (entry.ambiguous)
          error($sformatf("sample of cycle %0d times a segment sent before a retransmission", at));
        if (rtt < longint'(entry.round_trip))
          error($sformatf("sample of cycle %0d measures %0d cycles, below the round trip of %0d",
                          at, rtt, entry.round_trip));
        samples_checked++;
        rtt_sum += rtt;
        queueing_sum += rtt - longint'(entry.round_trip);
        if (rtt_min < 0 || rtt < rtt_min) rtt_min = rtt;
        if (rtt > rtt_max) rtt_max = rtt;
        if (entry.after_clear) cleared_samples++;
        if (entry.pickup) pickup_samples++;
      end
    end else if (entry.sample_due) begin
      error($sformatf("record of cycle %0d acknowledges timed end %08h without a sample: %s", at,
                      entry.ack, text));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Called after a drain with the counters of the block. Every count that
  // the truth can follow must match, and the untracked count is zero
  // because no two tuples share an entry.
  function void reconcile(longint unsigned counters[`SRE_TCPM_COUNTERS]);
    int checked[9] = '{
        `SRE_TCPM_CNT_RECORDS,
        `SRE_TCPM_CNT_TCP,
        `SRE_TCPM_CNT_HELD,
        `SRE_TCPM_CNT_INSTALLS,
        `SRE_TCPM_CNT_REPLACEMENTS,
        `SRE_TCPM_CNT_UNTRACKED,
        `SRE_TCPM_CNT_SAMPLES,
        `SRE_TCPM_CNT_RETRANS,
        `SRE_TCPM_CNT_COLLISIONS
    };
    string names[9] = '{
        "records",
        "tcp_records",
        "held",
        "installs",
        "replacements",
        "untracked",
        "samples",
        "retransmissions",
        "collisions"
    };
    foreach (checked[i]) begin
      if (counters[checked[i]] != longint'(predicted[checked[i]]))
        error($sformatf("counter %s reads %0d, the traffic gives %0d", names[i],
                        counters[checked[i]], predicted[checked[i]]));
    end
    dropped    = counters[`SRE_TCPM_CNT_DROPPED];
    reconciled = 1'b1;
    $display("[truth] counters     %0d held, %0d installs, %0d replacements, %0d untracked",
             predicted[`SRE_TCPM_CNT_HELD], predicted[`SRE_TCPM_CNT_INSTALLS],
             predicted[`SRE_TCPM_CNT_REPLACEMENTS], predicted[`SRE_TCPM_CNT_UNTRACKED]);
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  local function void at_least(string what, longint value, longint minimum);
    if (value < minimum)
      error($sformatf("%0d %s checked, the test needs %0d", value, what, minimum));
  endfunction

  virtual function int finish();
    bit [511:0] none;
    none = '0;
    while (pending.size() != 0) settle(pending.pop_front(), 1'b0, none);

    if (!reconciled) error("the counters were never reconciled with the traffic");
    if (missed_retransmissions + missed_samples > longint'(dropped))
      error($sformatf("%0d retransmissions and %0d samples not reported, %0d events dropped",
                      missed_retransmissions, missed_samples, dropped));
    if (ack_collided > collisions)
      error($sformatf("%0d acknowledged segments displaced, %0d collisions", ack_collided,
                      collisions));
    at_least("round-trip samples", samples_checked, min_samples);
    at_least("retransmissions", retransmissions_checked, min_retransmissions);
    at_least("individually acknowledged segments", acknowledged, min_acknowledged);
    at_least("tracker collisions", collisions, min_collisions);
    at_least("Karn-blocked acknowledgments", karn_blocked, min_karn_blocked);
    at_least("Karn marks blocking across the wrap", wrap_blocks, min_wrap_blocks);
    at_least("samples after a cleared Karn mark", cleared_samples, min_cleared_samples);
    at_least("retransmissions timed after a pickup", pickups, min_pickups);
    at_least("samples of those retransmissions", pickup_samples, min_pickup_samples);
    report();
    return errors;
  endfunction

  function void report();
    longint mean;
    longint queueing;
    mean     = samples_checked != 0 ? rtt_sum / samples_checked : 0;
    queueing = samples_checked != 0 ? queueing_sum / samples_checked : 0;
    $display("[truth] records      %0d, %0d events, %0d resets, %0d unresolved at a reset",
             records, events, resets, unresolved);
    $display("[truth] samples      %0d checked, rtt %0d to %0d, mean %0d, queueing %0d",
             samples_checked, rtt_min, rtt_max, mean, queueing);
    $display("[truth] retransmits  %0d checked, %0d out of order, %0d of them reported",
             retransmissions_checked, out_of_order, out_of_order_reported);
    $display("[truth] acknowledged %0d segments, %0d sampled, %0d Karn, %0d displaced, %0d aged",
             acknowledged, ack_sampled, ack_karn, ack_collided, ack_aged);
    $display("[truth] tracker      %0d collisions", collisions);
    $display("[truth] Karn         %0d blocked, %0d of them across the wrap, %0d clears across it",
             karn_blocked, wrap_blocks, wrap_clears);
    $display("[truth] cleared      %0d samples after a cleared mark", cleared_samples);
    $display("[truth] pickups      %0d timed retransmissions, %0d sampled, %0d inherited holds",
             pickups, pickup_samples, inherited_holds);
    $display("[truth] missing      %0d retransmissions, %0d samples, %0d events dropped",
             missed_retransmissions, missed_samples, dropped);
    $display("[truth] skipped      %0d offered records never accepted", skipped);
    $display("[truth] %0d errors", errors);
  endfunction
endclass
