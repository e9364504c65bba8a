// =============================================================================
// sre_tcpm_tb_traffic.svh : TCP host-pair traffic generator
// =============================================================================

typedef class sre_tcpm_traffic_conn;

// reserved record bits that carry the serial number of an offered record
localparam int TRAFFIC_SERIAL_LSB = 352;

// -----------------------------------------------------------------------------
// Record facts
// -----------------------------------------------------------------------------
// What the generator knows of one record it offered. Segments are numbered
// from 0 per connection and side, and -1 stands for none. acked names the
// segment of the other side whose end equals the acknowledgment number.
typedef struct {
  int unsigned serial;
  bit          tcp;
  int          connection;
  bit          side;
  int          segment;
  int          copy;
  bit          first_offered;
  int          acked;
  int unsigned round_trip;
} sre_tcpm_traffic_fact_t;

// -----------------------------------------------------------------------------
// Segment, packet and scheduled action
// -----------------------------------------------------------------------------
class sre_tcpm_traffic_segment;
  int            number;
  bit     [31:0] seq;
  bit     [31:0] seg_end;
  bit     [15:0] payload;
  bit            syn;
  bit            fin;
  int            copies;
  bit            first_offered;
  longint        sent_at;
endclass

class sre_tcpm_traffic_packet;
  sre_tcpm_traffic_conn           conn;
  bit                             side;
  bit                      [ 7:0] flags;
  bit                      [31:0] seq;
  bit                      [31:0] ack;
  sre_tcpm_traffic_segment        segment;
  int                             copy;
  int                             acked;
  bit                             lost_after;
endclass

class sre_tcpm_traffic_action;
  int                     kind;
  sre_tcpm_traffic_conn   conn;
  bit                     side;
  sre_tcpm_traffic_packet packet;
  int                     generation;
endclass

// -----------------------------------------------------------------------------
// Connection
// -----------------------------------------------------------------------------
// Side 0 is the client (endpoint a of the tuple) and side 1 the server. The
// sending fields of a side follow its own data, the receiving fields the
// data of the other side. latency is the one-way delay between a side and
// the monitor, so data of side s is acknowledged at the monitor no earlier
// than twice the latency of the other side after it passed.
class sre_tcpm_traffic_conn;
  int                             id;
  sre_tcpm_tb_conn_t              tuple;
  bit                             reused;
  int unsigned                    latency     [2];
  int unsigned                    window;
  bit                             delayed_ack;
  int                             abort_after;
  int unsigned                    records;
  bit                             aborting;
  bit                             dead;
  bit                             done;

  // sending
  bit                      [31:0] snd_una     [2];
  bit                      [31:0] snd_nxt     [2];
  int unsigned                    app_bytes   [2];
  bit                             syn_sent    [2];
  bit                             syn_acked   [2];
  bit                             fin_sent    [2];
  bit                             fin_acked   [2];
  sre_tcpm_traffic_segment        flight      [2]          [$];
  int                             segments    [2];
  int                             by_end[bit       [32:0]];
  int                             dupacks     [2];
  bit                             rtt_valid   [2];
  longint                         srtt        [2];
  longint                         rttvar      [2];
  longint                         rto         [2];
  bit                             timer_on    [2];
  int                             timer       [2];

  // receiving
  bit                             rcv_open    [2];
  bit                      [31:0] rcv_nxt     [2];
  bit                      [32:0] parked[bit       [32:0]];
  int                             unacked     [2];
  int                             delack      [2];
  bit                             ack_due     [2];
  bit                             peer_fin    [2];
  longint                         last_due    [2];
endclass

// -----------------------------------------------------------------------------
// Generator
// -----------------------------------------------------------------------------
// A discrete-event world of host pairs on a clock of one tick per offered
// cycle. Each packet a host sends reaches the monitor after the latency of
// its side, waits in arrival order for a free record cycle, and reaches the
// other host after the latency of that side. Packets of one direction never
// overtake each other, so every out-of-order record the monitor sees comes
// from loss. A loss before the monitor drops a packet unseen, a loss after
// it drops the packet once offered.
class sre_tcpm_traffic extends sre_tcpm_source;
  localparam int ACT_ARRIVE = 0;
  localparam int ACT_DELIVER = 1;
  localparam int ACT_RETRY = 2;
  localparam int ACT_DELACK = 3;
  localparam int ACT_OPEN = 4;
  localparam int ACT_RELEASE = 5;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int unsigned                  connections                   = 8;
  int unsigned                  conn_entries                  = `SRE_TCPM_CONN_ENTRIES;
  int unsigned                  v6_percent                    = 50;
  int unsigned                  same_host_percent             = 0;
  int unsigned                  other_percent                 = 0;
  bit                           noise                         = 1'b1;
  int unsigned                  latency_min                   = 8;
  int unsigned                  latency_max                   = 64;
  int unsigned                  jitter                        = 0;
  int unsigned                  spike_permille                = 0;
  int unsigned                  spike_min                     = 100;
  int unsigned                  spike_max                     = 400;
  int unsigned                  window_min                    = 4;
  int unsigned                  window_max                    = 16;
  int unsigned                  payload_min                   = 1;
  int unsigned                  payload_max                   = 1460;
  int unsigned                  client_bytes_min              = 1000;
  int unsigned                  client_bytes_max              = 40000;
  int unsigned                  server_bytes_min              = 0;
  int unsigned                  server_bytes_max              = 40000;
  int unsigned                  delayed_ack_percent           = 100;
  int unsigned                  delack_timeout                = 300;
  int unsigned                  loss_before_permille          = 0;
  int unsigned                  loss_after_permille           = 0;
  int unsigned                  wrap_percent                  = 0;
  int unsigned                  wrap_span                     = 65536;
  int unsigned                  rst_percent                   = 0;
  int unsigned                  rst_records_max               = 200;
  int unsigned                  reuse_percent                 = 0;
  int unsigned                  swap_percent                  = 30;
  int unsigned                  fin_piggyback_percent         = 50;
  int unsigned                  rto_percent                   = 100;
  int unsigned                  rto_min                       = 200;
  int unsigned                  rto_max                       = 20000;
  int unsigned                  open_spread                   = 200;
  int unsigned                  open_gap_max                  = 200;
  bit                           fast_retransmit               = 1'b1;

  // ---------------------------------------------------------------------------
  // Facts for the ground truth, in offer order
  // ---------------------------------------------------------------------------
  sre_tcpm_traffic_fact_t       facts                [$];

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  longint                       clock;
  longint                       offered;
  longint                       offered_other;
  longint                       unseen;
  longint                       idle_cycles;
  longint                       new_segments;
  longint                       pure_acks;
  longint                       resent;
  longint                       timeouts;
  longint                       fast_resent;
  longint                       lost_before;
  longint                       lost_after;
  longint                       spikes;
  int                           opened;
  int                           reopened;
  int                           closed_fin;
  int                           closed_rst;
  int                           live;
  int                           wrapping;
  int unsigned                  max_waiting;

  // ---------------------------------------------------------------------------
  // World
  // ---------------------------------------------------------------------------
  local sre_tcpm_tb_rng         rng;
  local sre_tcpm_traffic_action agenda[longint]          [$];
  local sre_tcpm_traffic_packet waiting              [$];
  local sre_tcpm_tb_conn_t      closed               [$];
  local sre_tcpm_tb_conn_t      hosts                [$];
  local bit                     taken[int];
  local sre_tcpm_tb_conn_t      recent;
  local bit                     started;
  local int unsigned            serial;
  local int                     conn_count;

  function new(longint unsigned seed);
    rng = new(seed ^ 64'h7472_6166_6669_6300);
  endfunction

  // ---------------------------------------------------------------------------
  // Serial arithmetic modulo 2^32
  // ---------------------------------------------------------------------------
  static function bit precedes(bit [31:0] a, bit [31:0] b);
    bit [31:0] difference;
    difference = a - b;
    return difference[31];
  endfunction

  static function bit follows(bit [31:0] a, bit [31:0] b);
    return precedes(b, a);
  endfunction

  // ---------------------------------------------------------------------------
  // Source interface
  // ---------------------------------------------------------------------------
  virtual function bit next(longint now, output bit [383:0] tdata, output bit [95:0] tuser);
    return step(1'b1, tdata, tuser);
  endfunction

  // The world runs on while the monitor is blind, and what is sent in
  // these cycles reaches its host without being offered.
  function void skip(int cycles);
    bit [383:0] tdata;
    bit [ 95:0] tuser;
    repeat (cycles) void'(step(1'b0, tdata, tuser));
  endfunction

  // Facts of the record with this serial. Facts of records offered before it
  // and never accepted are dropped, and their number is returned in skipped.
  function bit take(int unsigned number, output sre_tcpm_traffic_fact_t fact, output int skipped);
    skipped = 0;
    while (facts.size() != 0 && facts[0].serial != number) begin
      void'(facts.pop_front());
      skipped++;
    end
    if (facts.size() == 0) return 1'b0;
    fact = facts.pop_front();
    return 1'b1;
  endfunction

  static function int unsigned serial_of(bit [383:0] tdata);
    return tdata[TRAFFIC_SERIAL_LSB+:32];
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  local function bit step(bit seen, output bit [383:0] tdata, output bit [95:0] tuser);
    tdata = '0;
    tuser = '0;
    clock++;
    if (!started) begin
      started = 1'b1;
      repeat (connections)
      schedule(ACT_OPEN, clock + longint'(rng.range(1, open_spread)), null, 0, null, 0);
    end

    if (agenda.exists(clock)) begin
      while (agenda[clock].size() != 0) perform(agenda[clock].pop_front());
      agenda.delete(clock);
    end
    if (waiting.size() > max_waiting) max_waiting = waiting.size();

    if (other_percent != 0 && rng.below(100) < other_percent) begin
      other_record(seen, tdata, tuser);
      return 1'b1;
    end

    while (waiting.size() != 0) begin
      sre_tcpm_traffic_packet packet;
      packet = waiting.pop_front();
      if (packet.conn.dead) continue;
      emit(packet, seen, tdata, tuser);
      return 1'b1;
    end
    idle_cycles++;
    return 1'b0;
  endfunction

  local function void schedule(int kind, longint at, sre_tcpm_traffic_conn conn, bit side,
                               sre_tcpm_traffic_packet packet, int generation);
    sre_tcpm_traffic_action action;
    action            = new;
    action.kind       = kind;
    action.conn       = conn;
    action.side       = side;
    action.packet     = packet;
    action.generation = generation;
    agenda[at].push_back(action);
  endfunction

  local function void perform(sre_tcpm_traffic_action action);
    case (action.kind)
      ACT_ARRIVE:  if (!action.conn.dead) waiting.push_back(action.packet);
      ACT_DELIVER: receive(action.conn, action.packet);
      ACT_RETRY:   retry(action.conn, action.side, action.generation);
      ACT_DELACK:  delayed(action.conn, action.side, action.generation);
      ACT_OPEN:    open();
      ACT_RELEASE: closed.push_back(action.conn.tuple);
      default:     $fatal(1, "traffic action %0d unknown", action.kind);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Tuples
  // ---------------------------------------------------------------------------
  // Every tuple of a test takes a connection index of its own, so the
  // monitor holds every connection from its first record.
  local function sre_tcpm_tb_conn_t fresh_tuple();
    sre_tcpm_tb_conn_t        tuple;
    bit                [15:0] services[6] = '{16'd80, 16'd443, 16'd22, 16'd25, 16'd8080, 16'd5201};
    if (taken.size() >= int'(conn_entries) / 2)
      $fatal(1, "more tuples than half of the %0d connection indices", conn_entries);
    forever begin
      int index;
      if (hosts.size() != 0 && rng.chance(40)) begin
        tuple = hosts[rng.below(hosts.size())];
      end else begin
        tuple.v6     = rng.chance(v6_percent);
        tuple.a_addr = tuple.v6 ? rng.next128() : {96'h0, rng.next32()};
        tuple.b_addr = tuple.v6 ? rng.next128() : {96'h0, rng.next32()};
        if (rng.chance(same_host_percent)) tuple.b_addr = tuple.a_addr;
      end
      tuple.a_port = 16'(rng.range(1024, 65535));
      tuple.b_port = rng.chance(60) ? services[rng.below(6)] : 16'(rng.range(1, 65535));
      if (tuple.a_addr == tuple.b_addr && tuple.a_port == tuple.b_port) continue;
      index = int'(conn_tag(tuple) & (conn_entries - 1));
      if (taken.exists(index)) continue;
      taken[index] = 1'b1;
      hosts.push_back(tuple);
      return tuple;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Connection life
  // ---------------------------------------------------------------------------
  local function void open();
    sre_tcpm_traffic_conn conn;
    conn    = new;
    conn.id = ++conn_count;
    if (closed.size() != 0 && rng.chance(reuse_percent)) begin
      int pick;
      pick        = rng.below(closed.size());
      conn.tuple  = closed[pick];
      conn.reused = 1'b1;
      if (rng.chance(swap_percent)) begin
        conn.tuple.a_addr = closed[pick].b_addr;
        conn.tuple.b_addr = closed[pick].a_addr;
        conn.tuple.a_port = closed[pick].b_port;
        conn.tuple.b_port = closed[pick].a_port;
      end
      closed.delete(pick);
      reopened++;
    end else begin
      conn.tuple = fresh_tuple();
    end
    recent = conn.tuple;

    for (int s = 0; s < 2; s++) begin
      bit [31:0] isn;
      conn.latency[s] = rng.range(latency_min, latency_max);
      if (rng.chance(wrap_percent)) begin
        isn = 32'h0 - rng.range(1, wrap_span);
        wrapping++;
      end else begin
        isn = rng.next32();
      end
      conn.snd_una[s]  = isn;
      conn.snd_nxt[s]  = isn;
      conn.last_due[s] = clock;
    end
    conn.app_bytes[0] = rng.range(client_bytes_min, client_bytes_max);
    conn.app_bytes[1] = rng.range(server_bytes_min, server_bytes_max);
    conn.window       = rng.range(window_min, window_max);
    conn.delayed_ack  = rng.chance(delayed_ack_percent);
    conn.abort_after  = rng.chance(rst_percent) ? int'(rng.range(2, rst_records_max)) : -1;
    for (int s = 0; s < 2; s++) begin
      conn.rto[s] = scaled_rto(8 * (longint'(conn.latency[0]) + longint'(conn.latency[1])) + 400);
    end
    opened++;
    live++;
    transmit(conn, 1'b0);
  endfunction

  // quiet time before a closed tuple may return, longer than any delay
  local function longint quiet_time();
    return 2 * (longint'(latency_max) + longint'(jitter) + longint'(spike_max)) + 64;
  endfunction

  local function void close(sre_tcpm_traffic_conn conn, bit reset);
    if (reset) conn.aborting = 1'b1;
    else conn.done = 1'b1;
    if (reset) closed_rst++;
    else closed_fin++;
    live--;
    schedule(ACT_RELEASE, clock + quiet_time(), conn, 0, null, 0);
    schedule(ACT_OPEN, clock + longint'(rng.range(1, open_gap_max)), null, 0, null, 0);
  endfunction

  local function bit wants_fin(sre_tcpm_traffic_conn conn, bit s);
    return conn.app_bytes[s] == 0 && (s == 1'b0 || conn.peer_fin[s]);
  endfunction

  // ---------------------------------------------------------------------------
  // Sending
  // ---------------------------------------------------------------------------
  local function void transmit(sre_tcpm_traffic_conn conn, bit s);
    if (conn.aborting || conn.done) return;

    // opening
    if (!conn.syn_sent[s]) begin
      if (s == 1'b1 && !conn.rcv_open[s]) return;
      send_new(conn, s, 0, 1'b1, 1'b0);
    end

    // data and FIN inside the window
    while (conn.syn_acked[s] && !conn.fin_sent[s] && conn.flight[s].size() < conn.window) begin
      if (conn.app_bytes[s] != 0) begin
        int unsigned payload;
        bit          fin;
        payload = rng.range(payload_min, payload_max);
        if (payload > conn.app_bytes[s]) payload = conn.app_bytes[s];
        conn.app_bytes[s] -= payload;
        fin = wants_fin(conn, s) && rng.chance(fin_piggyback_percent);
        send_new(conn, s, payload, 1'b0, fin);
      end else if (wants_fin(conn, s)) begin
        send_new(conn, s, 0, 1'b0, 1'b1);
      end else begin
        break;
      end
    end

    if (conn.ack_due[s] && conn.rcv_open[s]) send_ack(conn, s);
  endfunction

  local function void send_new(sre_tcpm_traffic_conn conn, bit s, int unsigned payload, bit syn,
                               bit fin);
    sre_tcpm_traffic_segment segment;
    segment                           = new;
    segment.number                    = conn.segments[s]++;
    segment.seq                       = conn.snd_nxt[s];
    segment.payload                   = 16'(payload);
    segment.syn                       = syn;
    segment.fin                       = fin;
    segment.seg_end                   = segment.seq + 32'(payload) + 32'(syn) + 32'(fin);
    conn.snd_nxt[s]                   = segment.seg_end;
    conn.by_end[{s, segment.seg_end}] = segment.number;
    conn.flight[s].push_back(segment);
    if (syn) conn.syn_sent[s] = 1'b1;
    if (fin) conn.fin_sent[s] = 1'b1;
    new_segments++;
    send_copy(conn, s, segment);
  endfunction

  local function void send_copy(sre_tcpm_traffic_conn conn, bit s,
                                sre_tcpm_traffic_segment segment);
    sre_tcpm_traffic_packet packet;
    segment.copies++;
    segment.sent_at = clock;
    packet          = new;
    packet.conn     = conn;
    packet.side     = s;
    packet.segment  = segment;
    packet.copy     = segment.copies;
    packet.seq      = segment.seq;
    packet.flags    = (segment.syn ? TCP_SYN : 8'h00) | (segment.fin ? TCP_FIN : 8'h00);
    if (segment.payload != 0 && rng.chance(30)) packet.flags |= TCP_PSH;
    add_ack(conn, s, packet);
    if (!conn.timer_on[s]) start_timer(conn, s);
    dispatch(conn, s, packet);
  endfunction

  local function void send_ack(sre_tcpm_traffic_conn conn, bit s);
    sre_tcpm_traffic_packet packet;
    packet      = new;
    packet.conn = conn;
    packet.side = s;
    packet.seq  = conn.snd_nxt[s];
    pure_acks++;
    add_ack(conn, s, packet);
    dispatch(conn, s, packet);
  endfunction

  // Every packet after the first SYN carries the receiving point of its side,
  // which settles any acknowledgment owed.
  local function void add_ack(sre_tcpm_traffic_conn conn, bit s, sre_tcpm_traffic_packet packet);
    packet.acked = -1;
    if (!conn.rcv_open[s]) begin
      packet.ack = rng.next32();
      return;
    end
    packet.flags |= TCP_ACK;
    packet.ack = conn.rcv_nxt[s];
    if (conn.by_end.exists({!s, packet.ack})) packet.acked = conn.by_end[{!s, packet.ack}];
    conn.ack_due[s] = 1'b0;
    conn.unacked[s] = 0;
    conn.delack[s]++;
  endfunction

  // A reused tuple keeps its SYN in front of the monitor, because a monitor
  // that misses it carries the closed connection's state into the new one.
  local function void dispatch(sre_tcpm_traffic_conn conn, bit s, sre_tcpm_traffic_packet packet);
    longint due;
    bit     lossy;
    due = clock + longint'(conn.latency[s]);
    if (jitter != 0) due += longint'(rng.below(jitter + 1));
    if (spike_permille != 0 && rng.below(1000) < spike_permille) begin
      due += longint'(rng.range(spike_min, spike_max));
      spikes++;
    end
    if (due < conn.last_due[s]) due = conn.last_due[s];
    conn.last_due[s] = due;

    lossy = !(conn.reused && packet.flags[`SRE_TCPM_FLAG_SYN] && !packet.flags[`SRE_TCPM_FLAG_ACK]);
    if (lossy && loss_before_permille != 0 && rng.below(1000) < loss_before_permille) begin
      lost_before++;
      return;
    end
    packet.lost_after = loss_after_permille != 0 && rng.below(1000) < loss_after_permille;
    schedule(ACT_ARRIVE, due, conn, s, packet, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Timers
  // ---------------------------------------------------------------------------
  local function longint scaled_rto(longint base);
    longint value;
    value = base * longint'(rto_percent) / 100;
    if (value < longint'(rto_min)) value = longint'(rto_min);
    if (value > longint'(rto_max)) value = longint'(rto_max);
    return value;
  endfunction

  local function void start_timer(sre_tcpm_traffic_conn conn, bit s);
    conn.timer[s]++;
    conn.timer_on[s] = 1'b1;
    schedule(ACT_RETRY, clock + conn.rto[s], conn, s, null, conn.timer[s]);
  endfunction

  // smoothed round trip of one sender, from segments sent once only
  local function void measure(sre_tcpm_traffic_conn conn, bit s, longint sample);
    if (!conn.rtt_valid[s]) begin
      conn.srtt[s]      = sample;
      conn.rttvar[s]    = sample / 2;
      conn.rtt_valid[s] = 1'b1;
    end else begin
      longint deviation;
      deviation      = conn.srtt[s] > sample ? conn.srtt[s] - sample : sample - conn.srtt[s];
      conn.rttvar[s] = (3 * conn.rttvar[s] + deviation) / 4;
      conn.srtt[s]   = (7 * conn.srtt[s] + sample) / 8;
    end
    conn.rto[s] = scaled_rto(conn.srtt[s] + 4 * conn.rttvar[s]);
  endfunction

  local function void retry(sre_tcpm_traffic_conn conn, bit s, int generation);
    if (generation != conn.timer[s] || !conn.timer_on[s]) return;
    if (conn.aborting || conn.done || conn.dead) return;
    if (conn.flight[s].size() == 0) begin
      conn.timer_on[s] = 1'b0;
      return;
    end
    conn.rto[s] = conn.rto[s] * 2 > longint'(rto_max) ? longint'(rto_max) : conn.rto[s] * 2;
    timeouts++;
    resend(conn, s);
    start_timer(conn, s);
  endfunction

  local function void resend(sre_tcpm_traffic_conn conn, bit s);
    resent++;
    send_copy(conn, s, conn.flight[s][0]);
  endfunction

  local function void delayed(sre_tcpm_traffic_conn conn, bit s, int generation);
    if (generation != conn.delack[s] || conn.unacked[s] == 0) return;
    if (conn.aborting || conn.done || conn.dead) return;
    conn.ack_due[s] = 1'b1;
    transmit(conn, s);
  endfunction

  // ---------------------------------------------------------------------------
  // Receiving
  // ---------------------------------------------------------------------------
  local function void receive(sre_tcpm_traffic_conn conn, sre_tcpm_traffic_packet packet);
    bit r;
    if (conn.dead || conn.aborting || conn.done) return;
    r = !packet.side;
    if (packet.flags[`SRE_TCPM_FLAG_ACK]) take_ack(conn, r, packet);
    if (packet.segment != null) take_data(conn, r, packet);

    if (conn.abort_after >= 0 && conn.records >= conn.abort_after) begin
      abort(conn, r);
      return;
    end
    transmit(conn, r);
    if (conn.fin_acked[0] && conn.fin_acked[1] && conn.peer_fin[0] && conn.peer_fin[1])
      close(conn, 1'b0);
  endfunction

  local function void take_ack(sre_tcpm_traffic_conn conn, bit s, sre_tcpm_traffic_packet packet);
    bit [31:0] ack;
    ack = packet.ack;
    if (!conn.syn_sent[s]) return;
    if (follows(ack, conn.snd_una[s]) && !follows(ack, conn.snd_nxt[s])) begin
      while (conn.flight[s].size() != 0 && !follows(
          conn.flight[s][0].seg_end, ack
      )) begin
        sre_tcpm_traffic_segment segment;
        segment = conn.flight[s].pop_front();
        if (segment.seg_end == ack && segment.copies == 1)
          measure(conn, s, clock - segment.sent_at);
        if (segment.syn) conn.syn_acked[s] = 1'b1;
        if (segment.fin) conn.fin_acked[s] = 1'b1;
      end
      conn.snd_una[s] = ack;
      conn.dupacks[s] = 0;
      if (conn.flight[s].size() == 0) conn.timer_on[s] = 1'b0;
      else start_timer(conn, s);
    end else if (ack == conn.snd_una[s] && packet.segment == null &&
                 conn.flight[s].size() != 0) begin
      conn.dupacks[s]++;
      if (fast_retransmit && conn.dupacks[s] == 3) begin
        fast_resent++;
        resend(conn, s);
      end
    end
  endfunction

  // In-order data is acknowledged on every second segment, at once when it
  // fills a hole or carries FIN, and otherwise by the delayed-ack timer.
  // Out-of-order and old data is acknowledged at once.
  local function void take_data(sre_tcpm_traffic_conn conn, bit r, sre_tcpm_traffic_packet packet);
    sre_tcpm_traffic_segment segment;
    segment = packet.segment;

    if (segment.syn) begin
      if (!conn.rcv_open[r]) begin
        conn.rcv_open[r] = 1'b1;
        conn.rcv_nxt[r]  = segment.seg_end;
        conn.ack_due[r]  = 1'b1;
      end else if (r == 1'b1 && conn.syn_sent[r] && !conn.syn_acked[r]) begin
        resend(conn, r);
      end else begin
        conn.ack_due[r] = 1'b1;
      end
      return;
    end
    if (!conn.rcv_open[r]) return;

    if (segment.seq == conn.rcv_nxt[r]) begin
      bit fin;
      bit filled;
      fin             = segment.fin;
      filled          = 1'b0;
      conn.rcv_nxt[r] = segment.seg_end;
      while (conn.parked.exists(
          {r, conn.rcv_nxt[r]}
      )) begin
        bit [32:0] held;
        held = conn.parked[{r, conn.rcv_nxt[r]}];
        conn.parked.delete({r, conn.rcv_nxt[r]});
        conn.rcv_nxt[r] = held[31:0];
        fin |= held[32];
        filled = 1'b1;
      end
      if (fin) conn.peer_fin[r] = 1'b1;
      conn.unacked[r]++;
      if (fin || filled || !conn.delayed_ack || conn.unacked[r] >= 2) begin
        conn.ack_due[r] = 1'b1;
      end else begin
        conn.delack[r]++;
        schedule(ACT_DELACK, clock + longint'(delack_timeout), conn, r, null, conn.delack[r]);
      end
    end else if (follows(segment.seq, conn.rcv_nxt[r])) begin
      conn.parked[{r, segment.seq}] = {segment.fin, segment.seg_end};
      conn.ack_due[r] = 1'b1;
    end else begin
      conn.ack_due[r] = 1'b1;
    end
  endfunction

  local function void abort(sre_tcpm_traffic_conn conn, bit s);
    sre_tcpm_traffic_packet packet;
    packet       = new;
    packet.conn  = conn;
    packet.side  = s;
    packet.seq   = conn.snd_nxt[s];
    packet.acked = -1;
    if (conn.rcv_open[s] && rng.chance(50)) begin
      packet.flags = TCP_RST | TCP_ACK;
      packet.ack   = conn.rcv_nxt[s];
    end else begin
      packet.flags = TCP_RST;
      packet.ack   = rng.next32();
    end
    conn.abort_after = -1;
    dispatch(conn, s, packet);
    close(conn, 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  local function void emit(sre_tcpm_traffic_packet packet, bit seen, output bit [383:0] tdata,
                           output bit [95:0] tuser);
    sre_tcpm_traffic_conn           conn;
    sre_tcpm_traffic_fact_t         fact;
    bit                     [127:0] src;
    bit                     [127:0] dst;
    bit                     [ 15:0] sport;
    bit                     [ 15:0] dport;
    bit                     [ 15:0] payload;
    bit                     [  7:0] flags;

    conn = packet.conn;
    conn.records++;
    if (packet.flags[`SRE_TCPM_FLAG_RST]) conn.dead = 1'b1;
    if (packet.segment != null && packet.copy == 1 && seen) packet.segment.first_offered = 1'b1;

    src = packet.side ? conn.tuple.b_addr : conn.tuple.a_addr;
    dst = packet.side ? conn.tuple.a_addr : conn.tuple.b_addr;
    sport = packet.side ? conn.tuple.b_port : conn.tuple.a_port;
    dport = packet.side ? conn.tuple.a_port : conn.tuple.b_port;
    payload = packet.segment != null ? packet.segment.payload : 16'h0;
    flags = packet.flags;
    if (noise && rng.chance(5)) flags |= 8'(rng.below(8)) << `SRE_TCPM_FLAG_URG;
    tdata = tcpm_record(conn.tuple.v6 ? 4'd6 : 4'd4, src, dst, sport, dport, `SRE_TCPM_PROTO_TCP,
                        noise_bits());
    tuser = tcpm_user(packet.seq, packet.ack, payload, flags, noise ? 8'(rng.next32()) : 8'h0);

    if (seen) begin
      serial++;
      tdata[TRAFFIC_SERIAL_LSB+:32] = serial;
      fact.serial                   = serial;
      fact.tcp                      = 1'b1;
      fact.connection               = conn.id;
      fact.side                     = packet.side;
      fact.segment                  = packet.segment != null ? packet.segment.number : -1;
      fact.copy                     = packet.copy;
      fact.first_offered            = packet.segment != null && packet.segment.first_offered;
      fact.acked                    = packet.acked;
      fact.round_trip               = 2 * conn.latency[packet.side];
      facts.push_back(fact);
      offered++;
    end else begin
      unseen++;
    end

    if (packet.lost_after) lost_after++;
    else if (!packet.flags[`SRE_TCPM_FLAG_RST])
      schedule(ACT_DELIVER, clock + longint'(conn.latency[!packet.side]), conn, 0, packet, 0);
  endfunction

  local function bit [383:0] noise_bits();
    if (!noise) return '0;
    return {rng.next128(), rng.next128(), rng.next128()};
  endfunction

  // Other protocols, other IP versions with protocol 6, and UDP on the
  // addresses and ports of a TCP connection. None of them is a TCP record.
  local function void other_record(bit seen, output bit [383:0] tdata, output bit [95:0] tuser);
    sre_tcpm_traffic_fact_t         fact;
    bit                     [  3:0] version;
    bit                     [  7:0] proto;
    bit                     [127:0] src;
    bit                     [127:0] dst;
    bit                     [ 15:0] sport;
    bit                     [ 15:0] dport;
    int unsigned                    kind;

    kind  = rng.below(5);
    src   = rng.next128();
    dst   = rng.next128();
    sport = 16'(rng.next32());
    dport = 16'(rng.next32());
    case (kind)
      0: begin
        version = 4'd4;
        proto   = 8'd17;
      end
      1: begin
        version = 4'd6;
        proto   = rng.chance(50) ? 8'd17 : 8'd58;
      end
      2: begin
        version = 4'd4;
        proto   = rng.chance(50) ? 8'd1 : 8'd47;
      end
      3: begin
        do version = 4'(rng.below(16)); while (version == 4'd4 || version == 4'd6);
        proto = `SRE_TCPM_PROTO_TCP;
      end
      default: begin
        version = recent.v6 ? 4'd6 : 4'd4;
        proto   = 8'd17;
        src     = recent.a_addr;
        dst     = recent.b_addr;
        sport   = recent.a_port;
        dport   = recent.b_port;
      end
    endcase
    tdata = tcpm_record(version, src, dst, sport, dport, proto, noise_bits());
    tuser = {rng.next32(), rng.next64()};
    if (seen) begin
      serial++;
      tdata[TRAFFIC_SERIAL_LSB+:32] = serial;
      fact                          = '{default: 0};
      fact.serial                   = serial;
      fact.tcp                      = 1'b0;
      fact.connection               = -1;
      fact.segment                  = -1;
      fact.acked                    = -1;
      facts.push_back(fact);
      offered++;
      offered_other++;
    end else begin
      unseen++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report(string name);
    $display("[traffic] %s", name);
    $display("[traffic] records      %0d offered, %0d not TCP, %0d unseen, %0d idle cycles",
             offered, offered_other, unseen, idle_cycles);
    $display("[traffic] connections  %0d, %0d on a reused tuple, %0d open at the end", opened,
             reopened, live);
    $display("[traffic] closes       %0d by FIN, %0d by RST", closed_fin, closed_rst);
    $display("[traffic] wrap         %0d directions started below 2^32", wrapping);
    $display("[traffic] segments     %0d, %0d pure acks, up to %0d records waiting", new_segments,
             pure_acks, max_waiting);
    $display("[traffic] resent       %0d, %0d on timeout, %0d fast", resent, timeouts, fast_resent);
    $display("[traffic] lost         %0d before the monitor, %0d after, %0d delay spikes",
             lost_before, lost_after, spikes);
  endfunction
endclass
