// =============================================================================
// sre_tcpm_tb_env.svh : TCP monitor testbench environment
// =============================================================================

class sre_tcpm_tb_env;
  localparam int CNT_RECORDS = `SRE_TCPM_CNT_RECORDS;
  localparam int CNT_TCP = `SRE_TCPM_CNT_TCP;
  localparam int CNT_DROPPED = `SRE_TCPM_CNT_DROPPED;

  virtual sre_tcpm_tb_ctl_if  ctl;
  virtual sre_tcpm_tb_rec_if  rec_vif;
  virtual sre_tcpm_tb_evt_if  evt_vif;
  virtual sre_tcpm_tb_axil_if axil_vif;
  sre_tcpm_tb_rng             rng;
  sre_tcpm_tb_axil            csr;
  sre_tcpm_tb_scoreboard      sb;
  sre_tcpm_source             source;

  string                      test_name;
  int                         errors;
  int                         max_errors         = 10;

  // ---------------------------------------------------------------------------
  // Sizes of the design
  // ---------------------------------------------------------------------------
  int unsigned                conn_entries;
  int unsigned                track_slots;
  int unsigned                evt_depth;
  longint                     init_cycles;

  // ---------------------------------------------------------------------------
  // Port drivers
  // ---------------------------------------------------------------------------
  int unsigned                evt_ready_percent  = 100;
  int unsigned                evt_stall_permille = 0;
  int unsigned                evt_stall_max      = 200;

  // records are offered while tready is still low when set
  bit                         early_records      = 1'b0;

  bit                         paused;
  bit                         holding;
  local bit                   resetting;
  local bit                   sink_open;
  local int unsigned          sink_stall;

  function new(virtual sre_tcpm_tb_ctl_if ctl, virtual sre_tcpm_tb_rec_if rec_vif,
               virtual sre_tcpm_tb_evt_if evt_vif, virtual sre_tcpm_tb_axil_if axil_vif,
               longint unsigned seed, int unsigned conn_entries, int unsigned track_slots,
               int unsigned evt_depth);
    this.ctl          = ctl;
    this.rec_vif      = rec_vif;
    this.evt_vif      = evt_vif;
    this.axil_vif     = axil_vif;
    this.conn_entries = conn_entries;
    this.track_slots  = track_slots;
    this.evt_depth    = evt_depth;
    init_cycles       = conn_entries > track_slots ? conn_entries : track_slots;
    rng               = new(seed);
    csr               = new(axil_vif, ctl, seed + 1);
    sb                = new(ctl, rec_vif, evt_vif, axil_vif, this, evt_depth, init_cycles);
    sre_tcpm_model_init(int'(conn_entries), int'(track_slots));
  endfunction

  task start();
    csr.idle_bus();
    rec_vif.tvalid <= 1'b0;
    rec_vif.tdata  <= '0;
    rec_vif.tuser  <= '0;
    evt_vif.tready <= 1'b0;
    fork
      drive_records();
      drive_events();
      sb.run();
      sb.strobe_run();
    join_none
  endtask

  function void error(string msg);
    errors++;
    $display("ERROR [%0d] %s", ctl.cycle, msg);
    if (errors >= max_errors) $fatal(1, "too many errors");
  endfunction

  function void set_source(sre_tcpm_source src);
    source = src;
  endfunction

  function void add_listener(sre_tcpm_listener l);
    sb.listeners.push_back(l);
  endfunction

  function void set_evt_ready_percent(int percent);
    evt_ready_percent = percent < 0 ? 0 : percent > 100 ? 100 : percent;
  endfunction

  function bit default_size();
    return conn_entries == `SRE_TCPM_CONN_ENTRIES && track_slots == `SRE_TCPM_TRACK_SLOTS &&
        evt_depth == `SRE_TCPM_EVT_DEPTH;
  endfunction

  function int unsigned log2(int unsigned value);
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  function int unsigned geometry_value();
    return log2(conn_entries) << `SRE_TCPM_GEO_CONN_LSB |
        log2(track_slots) << `SRE_TCPM_GEO_SLOTS_LSB | log2(evt_depth) << `SRE_TCPM_GEO_EVT_LSB;
  endfunction

  task run_cycles(int cycles);
    repeat (cycles) @(posedge ctl.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Record driver
  // ---------------------------------------------------------------------------
  // The source is asked for a record whenever the port took the last one and
  // tready is high, so a record offered after an edge is accepted in the
  // cycle that follows it. Data lines carry noise while tvalid is low.
  local task drive_records();
    forever begin
      bit [383:0] tdata;
      bit [ 95:0] tuser;
      @(posedge ctl.clk);
      if (ctl.rst_n !== 1'b1 || resetting) begin
        holding = 1'b0;
        rec_vif.tvalid <= 1'b0;
        continue;
      end
      if (holding && rec_vif.tready === 1'b1) holding = 1'b0;
      if (holding) continue;
      if (source != null && !paused && (rec_vif.tready === 1'b1 || early_records) && source.next(
              ctl.cycle + 1, tdata, tuser
          )) begin
        rec_vif.tvalid <= 1'b1;
        rec_vif.tdata  <= tdata;
        rec_vif.tuser  <= tuser;
        holding = 1'b1;
      end else begin
        rec_vif.tvalid <= 1'b0;
        if (rng.chance(20)) begin
          rec_vif.tdata <= {rng.next128(), rng.next128(), rng.next128()};
          rec_vif.tuser <= {rng.next32(), rng.next64()};
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Event sink
  // ---------------------------------------------------------------------------
  // tready is high with evt_ready_percent per cycle, and now and then held
  // low for up to evt_stall_max cycles. A drain holds it high.
  local task drive_events();
    forever begin
      @(posedge ctl.clk);
      if (sink_open) begin
        evt_vif.tready <= 1'b1;
      end else if (sink_stall > 0) begin
        sink_stall--;
        evt_vif.tready <= 1'b0;
      end else if (evt_stall_permille > 0 && rng.below(1000) < evt_stall_permille) begin
        sink_stall = rng.range(1, evt_stall_max);
        evt_vif.tready <= 1'b0;
      end else begin
        evt_vif.tready <= rng.below(100) < evt_ready_percent;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and start-up
  // ---------------------------------------------------------------------------
  // rst_n is low for the given number of cycles from the next edge. The
  // record and register masters drop their valids with it.
  task reset(int cycles);
    resetting = 1'b1;
    ctl.rst_n      <= 1'b0;
    rec_vif.tvalid <= 1'b0;
    holding = 1'b0;
    csr.reset_abort();
    repeat (cycles < 1 ? 1 : cycles) @(posedge ctl.clk);
    ctl.rst_n <= 1'b1;
    resetting = 1'b0;
    csr.reset_release();
  endtask

  // STATUS.ready, then tready
  task wait_ready();
    int unsigned       value;
    bit          [1:0] resp;
    longint            start;
    start = ctl.ticks;
    forever begin
      read_reg(`SRE_TCPM_REG_STATUS, value, resp);
      if (resp == AXIL_OKAY && value[`SRE_TCPM_STAT_READY_BIT]) break;
      if (ctl.ticks - start > init_cycles + 2000)
        $fatal(1, "STATUS.ready not set %0d cycles after reset", ctl.ticks - start);
      run_cycles(20);
    end
    if (rec_vif.tready !== 1'b1) error("s_axis_rec_tready low with STATUS.ready set");
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task write_reg(int unsigned addr, int unsigned data, output bit [1:0] resp);
    csr.write(addr, data, resp);
  endtask

  task read_reg(int unsigned addr, output int unsigned data, output bit [1:0] resp);
    csr.read(addr, data, resp);
  endtask

  task write_ok(int unsigned addr, int unsigned data);
    bit [1:0] resp;
    write_reg(addr, data, resp);
    if (resp != AXIL_OKAY)
      error($sformatf("write of 0x%08h to 0x%03h answered %0d", data, addr, resp));
  endtask

  task read_ok(int unsigned addr, output int unsigned data);
    bit [1:0] resp;
    read_reg(addr, data, resp);
    if (resp != AXIL_OKAY) error($sformatf("read of 0x%03h answered %0d", addr, resp));
  endtask

  task enable(bit on);
    write_ok(`SRE_TCPM_REG_CTRL, on ? 1 << `SRE_TCPM_CTRL_ENABLE_BIT : 0);
  endtask

  // 48-bit counter, low word first
  task read_counter(int n, output longint unsigned value);
    int unsigned low;
    int unsigned high;
    read_ok(`SRE_TCPM_REG_CNT_BASE + 8 * n, low);
    read_ok(`SRE_TCPM_REG_CNT_BASE + 8 * n + 4, high);
    if (high[31:16] != 0)
      error($sformatf("counter %0d high word reads 0x%08h, bits 31:16 set", n, high));
    value = {16'h0, high[15:0], low};
  endtask

  // reset, initialization and enable
  task bring_up(int reset_cycles = 4);
    reset(reset_cycles);
    wait_ready();
    enable(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Drain and counters
  // ---------------------------------------------------------------------------
  // Holds the source back and m_axis_evt_tready high until every record has
  // reached the counters and every event has left.
  local task settle();
    longint start;
    start = ctl.ticks;
    sink_open = 1'b1;
    while (holding || !sb.quiet()) begin
      @(posedge ctl.clk);
      if (ctl.ticks - start > 20 * longint'(evt_depth) + 1000)
        $fatal(
            1,
            "no drain %0d cycles after the last record: %0d events held",
            ctl.ticks - start,
            sb.expected.size()
        );
    end
    sink_open = 1'b0;
  endtask

  task drain();
    bit was_paused;
    was_paused = paused;
    paused = 1'b1;
    settle();
    paused = was_paused;
  endtask

  // records, TCP records and drops as the scoreboard counted them, and the
  // model's value for every other counter
  local function longint unsigned own_count(int n, longint unsigned model);
    case (n)
      CNT_RECORDS: return longint'(sb.records) & MASK48;
      CNT_TCP:     return longint'(sb.tcp_records) & MASK48;
      CNT_DROPPED: return longint'(sb.events_dropped) & MASK48;
      default:     return model;
    endcase
  endfunction

  // Every counter against the model, and the record, TCP record and drop
  // counts against the scoreboard's own.
  task check_counters();
    bit was_paused;
    longint unsigned value;
    longint unsigned expected;
    string line;
    string names[COUNTERS] = '{
        "records",
        "tcp_records",
        "held",
        "installs",
        "replacements",
        "untracked",
        "samples",
        "retransmissions",
        "dup_acks",
        "collisions",
        "dropped_events"
    };

    was_paused = paused;
    paused = 1'b1;
    settle();
    for (int n = 0; n < `SRE_TCPM_COUNTERS; n++) begin
      read_counter(n, value);
      expected = longint'(sre_tcpm_model_counter(n)) & MASK48;
      if (value != expected)
        error($sformatf("counter %s reads %0d, model %0d", names[n], value, expected));
      expected = own_count(n, expected);
      if (value != expected)
        error($sformatf("counter %s reads %0d, scoreboard %0d", names[n], value, expected));
      line = {line, $sformatf(" %0d %s", value, names[n])};
    end
    $display("[%0d] counters:%s", ctl.cycle, line);
    paused = was_paused;
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // Passes only with no error, no listener error and at least the stated
  // records and events seen over the whole test.
  task finish(string name, longint min_records, longint min_events);
    int listener_errors;
    check_counters();
    sb.final_check();
    listener_errors = 0;
    foreach (sb.listeners[i]) listener_errors += sb.listeners[i].finish();
    if (sre_tcpm_model_errors() != 0)
      error($sformatf("the reference model reports %0d misuses", sre_tcpm_model_errors()));
    if (listener_errors != 0) begin
      errors += listener_errors;
      $display("ERROR [%0d] %0d errors in the end-of-test checks", ctl.cycle, listener_errors);
    end
    if (sb.total_records < min_records)
      error($sformatf("%0d records accepted, test needs %0d", sb.total_records, min_records));
    if (sb.total_events < min_events)
      error($sformatf("%0d events seen, test needs %0d", sb.total_events, min_events));
    $display("[%0d] %s: %s", ctl.cycle, name, sb.summary());
    if (errors != 0) $fatal(1, "%s FAILED with %0d errors", name, errors);
    $display("PASS %s", test_name != "" ? test_name : name);
  endtask
endclass
