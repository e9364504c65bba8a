// =============================================================================
// sre_tcpm_tb_scoreboard.svh : model feed, event prediction and port checks
// =============================================================================

typedef class sre_tcpm_tb_env;

// event of the model, from its record to its place on m_axis_evt
typedef struct {
  bit [511:0] evt;
  longint     accept;
  bit         empty_at_offer;
  bit         flowing_at_offer;
} sre_tcpm_tb_expected_t;

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
// Every rising edge is taken in port order: a register write whose BVALID
// rises in the cycle goes to the model first, then the record accepted in the
// cycle, then the event offered to the FIFO in the cycle (the model event of
// the record accepted eight cycles earlier) and last the event handshake.
// The fill level of the FIFO is rebuilt from the writes and handshakes of
// earlier cycles, so an offer at full is a predicted drop and every other
// model event must leave on m_axis_evt, in order and bit for bit.
class sre_tcpm_tb_scoreboard;
  localparam longint OFFER_DELAY = 8;
  localparam longint EVENT_LATENCY = `SRE_TCPM_EVT_LATENCY;
  localparam longint COUNTER_SETTLE = 16;

  virtual sre_tcpm_tb_ctl_if         ctl;
  virtual sre_tcpm_tb_rec_if         rec_vif;
  virtual sre_tcpm_tb_evt_if         evt_vif;
  virtual sre_tcpm_tb_axil_if        axil_vif;
  sre_tcpm_tb_env                    env;
  sre_tcpm_listener                  listeners             [       $];

  int unsigned                       evt_depth;
  longint                            init_cycles;

  // ---------------------------------------------------------------------------
  // Counts since the last reset, as the counters of the block see them
  // ---------------------------------------------------------------------------
  longint                            records;
  longint                            tcp_records;
  longint                            events_offered;
  longint                            events_dropped;
  longint                            events_seen;
  longint                            csr_writes;
  longint                            last_record                       = -1000;

  // ---------------------------------------------------------------------------
  // Counts over the whole test
  // ---------------------------------------------------------------------------
  longint                            total_records;
  longint                            total_events;
  longint                            total_samples;
  longint                            total_retransmissions;
  longint                            total_drops;
  longint                            latency_checks;
  longint                            ready_low_cycles;
  longint                            ready_checked_cycles;
  longint                            stalled_records;
  int unsigned                       resets;
  int unsigned                       max_fill;

  // ---------------------------------------------------------------------------
  // Event pipeline
  // ---------------------------------------------------------------------------
  sre_tcpm_tb_expected_t             pending               [       $];
  sre_tcpm_tb_expected_t             expected              [       $];
  int unsigned                       fill;
  // The sink has been ready in every cycle since the FIFO was last empty, so
  // every event offered meanwhile must leave exactly on time.
  bit                                flowing;
  longint                            flow_checks;

  // enable bit as the written CTRL values give it, for the cover points only
  bit                                enabled;

  cover_strobes_t                    strobes;

  local bit                          in_reset;
  local bit                          aw_held;
  local bit                          w_held;
  local bit                          b_seen;
  local bit                   [11:0] write_address;
  local bit                   [31:0] write_data;
  local longint                      model_counts          [COUNTERS];

  function new(virtual sre_tcpm_tb_ctl_if ctl, virtual sre_tcpm_tb_rec_if rec_vif,
               virtual sre_tcpm_tb_evt_if evt_vif, virtual sre_tcpm_tb_axil_if axil_vif,
               sre_tcpm_tb_env env, int unsigned evt_depth, longint init_cycles);
    this.ctl         = ctl;
    this.rec_vif     = rec_vif;
    this.evt_vif     = evt_vif;
    this.axil_vif    = axil_vif;
    this.env         = env;
    this.evt_depth   = evt_depth;
    this.init_cycles = init_cycles;
    in_reset         = 1'b1;
    clear();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  local function void clear();
    pending.delete();
    expected.delete();
    fill           = 0;
    flowing        = 1'b0;
    records        = 0;
    tcp_records    = 0;
    events_offered = 0;
    events_dropped = 0;
    events_seen    = 0;
    csr_writes     = 0;
    last_record    = -1000;
    enabled        = 1'b0;
    aw_held        = 1'b0;
    w_held         = 1'b0;
    b_seen         = 1'b0;
    foreach (model_counts[n]) model_counts[n] = 0;
  endfunction

  local function void enter_reset();
    if (records > 0 && ctl.cycle - last_record < COUNTER_SETTLE || pending.size() != 0 ||
        expected.size() != 0)
      strobes[COVER_RESET_TRAFFIC] = 1'b1;
    sre_tcpm_model_reset();
    clear();
    resets++;
  endfunction

  function bit quiet();
    return pending.size() == 0 && expected.size() == 0 && !in_reset &&
        ctl.cycle - last_record >= COUNTER_SETTLE;
  endfunction

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  // A write applies from the cycle in which BVALID rises for it, whatever
  // its response, so the model sees it before any record of that cycle.
  local function void observe_writes(longint now);
    if (axil_vif.bvalid === 1'b1 && aw_held && w_held && !b_seen) begin
      b_seen = 1'b1;
      sre_tcpm_model_csr_write(32'(write_address), write_data, now);
      csr_writes++;
      if (write_address == `SRE_TCPM_REG_CTRL) enabled = write_data[`SRE_TCPM_CTRL_ENABLE_BIT];
      if (now - last_record <= 2) strobes[COVER_WRITE_TRAFFIC] = 1'b1;
    end
    if (axil_vif.bvalid === 1'b1 && axil_vif.bready === 1'b1) begin
      aw_held = 1'b0;
      w_held  = 1'b0;
      b_seen  = 1'b0;
    end
    if (axil_vif.awvalid === 1'b1 && axil_vif.awready === 1'b1) begin
      aw_held       = 1'b1;
      write_address = axil_vif.awaddr;
    end
    if (axil_vif.wvalid === 1'b1 && axil_vif.wready === 1'b1) begin
      w_held     = 1'b1;
      write_data = axil_vif.wdata;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  local function void observe_record(longint now);
    bit     [511:0] evt;
    bit     [383:0] tdata;
    bit     [ 95:0] tuser;
    int             has_event;
    longint         counts    [COUNTERS];

    if (now >= init_cycles) begin
      ready_checked_cycles++;
      if (rec_vif.tready !== 1'b1) ready_low_cycles++;
    end
    if (!(rec_vif.tvalid === 1'b1 && rec_vif.tready === 1'b1)) return;

    tdata     = rec_vif.tdata;
    tuser     = rec_vif.tuser;
    has_event = sre_tcpm_model_record(tdata, tuser, now, evt);
    records++;
    total_records++;
    if (is_tcp_record(tdata)) tcp_records++;
    if (has_event != 0) pending.push_back('{evt: evt, accept: now, empty_at_offer: 1'b0, flowing_at_offer: 1'b0});
    if (now == init_cycles) strobes[COVER_RECORD_AT_INIT] = 1'b1;
    if (evt_vif.tvalid === 1'b1 && evt_vif.tready !== 1'b1) stalled_records++;
    last_record = now;
    foreach (listeners[i]) listeners[i].accepted(now, tdata, tuser);

    // outcome of the record from the growth of the model counters
    foreach (counts[n]) counts[n] = sre_tcpm_model_counter(n);
    if (counts[`SRE_TCPM_CNT_REPLACEMENTS] > model_counts[`SRE_TCPM_CNT_REPLACEMENTS]) begin
      if (counts[`SRE_TCPM_CNT_INSTALLS] > model_counts[`SRE_TCPM_CNT_INSTALLS])
        strobes[COVER_REPLACE] = 1'b1;
      else strobes[COVER_RESTART] = 1'b1;
    end
    if (counts[`SRE_TCPM_CNT_UNTRACKED] > model_counts[`SRE_TCPM_CNT_UNTRACKED])
      strobes[COVER_UNTRACKED] = 1'b1;
    if (counts[`SRE_TCPM_CNT_DUP_ACKS] > model_counts[`SRE_TCPM_CNT_DUP_ACKS])
      strobes[COVER_DUP_ACK] = 1'b1;
    if (counts[`SRE_TCPM_CNT_COLLISIONS] > model_counts[`SRE_TCPM_CNT_COLLISIONS])
      strobes[COVER_COLLISION] = 1'b1;
    if (is_tcp_record(tdata) && !enabled) strobes[COVER_DISABLED_TCP] = 1'b1;
    model_counts = counts;
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // The fill level of cycle now counts the writes and handshakes of earlier
  // cycles only.
  local function void observe_events(longint now);
    bit written;
    bit taken;

    written = 1'b0;
    taken   = 1'b0;
    flowing = (flowing || fill == 0) && evt_vif.tready === 1'b1;

    // offer of the record accepted eight cycles ago
    if (pending.size() != 0 && pending[0].accept + OFFER_DELAY < now)
      env.error($sformatf("model event of cycle %0d was never offered", pending[0].accept));
    if (pending.size() != 0 && pending[0].accept + OFFER_DELAY <= now) begin
      sre_tcpm_tb_expected_t offer;
      offer = pending.pop_front();
      events_offered++;
      if (fill >= evt_depth) begin
        sre_tcpm_model_event_dropped();
        events_dropped++;
        total_drops++;
        strobes[COVER_DROP] = 1'b1;
      end else begin
        offer.empty_at_offer   = fill == 0;
        offer.flowing_at_offer = flowing;
        expected.push_back(offer);
        written = 1'b1;
      end
    end
    if (fill == evt_depth) strobes[COVER_FIFO_FULL] = 1'b1;

    // an event on the port with nothing to send
    if (evt_vif.tvalid === 1'b1 && expected.size() == 0)
      env.error($sformatf("m_axis_evt valid with no event expected: %s", evt_text(evt_vif.tdata)));

    // fixed latency from an empty FIFO
    if (expected.size() != 0 && expected[0].empty_at_offer &&
        now == expected[0].accept + EVENT_LATENCY && evt_vif.tready === 1'b1) begin
      if (evt_vif.tvalid !== 1'b1)
        env.error($sformatf(
                  "event of the record of cycle %0d not on m_axis_evt in cycle %0d with the FIFO empty at its offer",
                  expected[0].accept,
                  now
                  ));
      else begin
        latency_checks++;
        strobes[COVER_LATENCY] = 1'b1;
      end
    end

    // one event per cycle while the sink stays ready
    if (expected.size() != 0 && expected[0].flowing_at_offer && flowing &&
        now == expected[0].accept + EVENT_LATENCY) begin
      if (evt_vif.tvalid !== 1'b1)
        env.error($sformatf(
                  "event of the record of cycle %0d late in cycle %0d with the sink ready since its FIFO was empty",
                  expected[0].accept,
                  now
                  ));
      else flow_checks++;
    end

    // handshake
    if (evt_vif.tvalid === 1'b1 && evt_vif.tready === 1'b1 && expected.size() != 0) begin
      sre_tcpm_tb_expected_t         head;
      bit                    [511:0] seen;
      head  = expected.pop_front();
      seen  = evt_vif.tdata;
      taken = 1'b1;
      events_seen++;
      total_events++;
      if (evt_sample(seen)) total_samples++;
      if (evt_retransmit(seen)) total_retransmissions++;
      if (seen !== head.evt)
        env.error($sformatf(
                  "event %0d of the record of cycle %0d differs from the model\n  seen     %s\n  expected %s\n  seen     %0128h\n  expected %0128h",
                  events_seen,
                  head.accept,
                  evt_text(
                      seen
                  ),
                  evt_text(
                      head.evt
                  ),
                  seen,
                  head.evt
                  ));
      if (now < head.accept + EVENT_LATENCY)
        env.error($sformatf(
                  "event of the record of cycle %0d left in cycle %0d, before the latency of %0d",
                  head.accept,
                  now,
                  EVENT_LATENCY
                  ));
      foreach (listeners[i]) listeners[i].event_out(seen);
    end

    fill = fill + (written ? 1 : 0) - (taken ? 1 : 0);
    if (fill > max_fill) max_fill = fill;
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  task run();
    forever begin
      longint now;
      @(posedge ctl.clk);
      if (ctl.rst_n !== 1'b1) begin
        if (!in_reset) enter_reset();
        in_reset = 1'b1;
        continue;
      end
      in_reset = 1'b0;
      now      = ctl.cycle;
      observe_writes(now);
      observe_record(now);
      observe_events(now);
    end
  endtask

  // strobes found at a rising edge are held for the next one
  task strobe_run();
    forever begin
      @(negedge ctl.clk);
      cover_strobe = strobes;
      strobes      = '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function void final_check();
    if (pending.size() != 0 || expected.size() != 0)
      env.error($sformatf(
                "%0d events not offered and %0d not seen on m_axis_evt at the end",
                pending.size(),
                expected.size()
                ));
    if (ready_low_cycles != 0)
      env.error($sformatf(
                "s_axis_rec_tready low in %0d cycles after initialization", ready_low_cycles));
  endfunction

  function string summary();
    return $sformatf(
        "%0d records, %0d events (%0d samples, %0d retransmissions), %0d dropped, %0d latency checks, %0d on time behind a ready sink, %0d records under a stalled event port, FIFO fill up to %0d, %0d resets, tready low in %0d of %0d cycles after initialization",
        total_records,
        total_events,
        total_samples,
        total_retransmissions,
        total_drops,
        latency_checks,
        flow_checks,
        stalled_records,
        max_fill,
        resets,
        ready_low_cycles,
        ready_checked_cycles
    );
  endfunction
endclass
