// =============================================================================
// sre_tb_tests_axil.svh : top-level tests of the AXI4-Lite slave, cover probe
// =============================================================================

// =============================================================================
// Cover probe
// =============================================================================
// The environment of the running test and one strobe per cover point that
// only the reference model can tell, read by the cover module.
sre_tb_env cover_env;

localparam int COVER_SAME_KEY_1 = 0;
localparam int COVER_SAME_KEY_2 = 1;
localparam int COVER_SAME_KEY_3 = 2;
localparam int COVER_SAME_KEY_4 = 3;
localparam int COVER_SAME_KEY_5 = 4;
localparam int COVER_EVICTED_KEY_BACK = 5;
localparam int COVER_ONE_BUCKET = 6;
localparam int COVER_QUERY_EVICTED = 7;
localparam int COVER_SWAP_TO_BYTES = 8;
localparam int COVER_VPLUS_SAT_PACKETS = 9;
localparam int COVER_VPLUS_SAT_BYTES = 10;
localparam int COVER_LIGHT_SAT_PACKETS = 11;
localparam int COVER_LIGHT_SAT_BYTES = 12;
localparam int COVER_STROBES = 13;

bit [COVER_STROBES-1:0] cover_strobe;

// Events are found at the falling edge, once the scoreboard has given the
// rising edge's operations to the model, and raised for the next rising
// edge. Record-by-record events need the eager scoreboard, which feeds every
// operation at its handshake.
class sre_tb_cover_probe;
  localparam int HISTORY = 8;
  localparam int RUN_LENGTH = 8;
  localparam int SWAP_GAP = 4;
  localparam int KEPT_RECORDS = 200000;

  typedef struct {
    bit         valid;
    longint     cycle;
    bit [127:0] key;
  } seen_t;

  typedef struct {
    bit [127:0] key;
    bit         valid;
  } bucket_t;

  sre_tb_env                              env;
  virtual sre_tb_stream_if #(384)         rec_vif;
  virtual sre_tb_stream_if #(144)         qry_vif;

  seen_t                                  history         [HISTORY];
  longint unsigned                        evictions_last;
  longint unsigned                        vplus_last;
  longint unsigned                        light_last;
  int                                     epoch_last;
  longint unsigned                        fed_last;
  bit                                     run_open;
  longint                                 run_cycle;
  int unsigned                            run_count;
  int unsigned                            run_set         [      4];
  bit                                     victim_open;
  longint                                 victim_cycle;
  bit                             [127:0] victim_key;
  bit                                     snapshot_valid;
  bit                             [383:0] snapshot_record;
  int unsigned                            snapshot_epoch;
  int unsigned                            snapshot_set    [      4];
  bucket_t                                snapshot_bucket [      4];
  longint                                 record_cycles   [      $];
  longint                                 record_base;
  bit                                     swap_check_open;
  longint                                 swap_boundary;
  longint                                 swap_last_old;

  function new(sre_tb_env env);
    this.env = env;
    rec_vif  = env.records.vif;
    qry_vif  = env.queries.vif;
    probe_reset();
  endfunction

  function int unsigned heavy_index(bit [127:0] key, int table_number);
    int unsigned index;
    index = 0;
    for (int j = 0; j < int'(env.heavy_bits); j++) begin
      int c;
      c = int'(env.heavy_column(table_number)) + j;
      if (^(key & {env.sb.active.matrix[4*c+3], env.sb.active.matrix[4*c+2],
                   env.sb.active.matrix[4*c+1], env.sb.active.matrix[4*c]}))
        index |= 1 << j;
    end
    return index;
  endfunction

  function bucket_t bucket_read(int unsigned epoch, int table_number, int unsigned index);
    bit          [511:0] beat;
    bit          [255:0] word;
    bucket_t             bucket;
    int unsigned         entry;
    entry = env.heavy_tables * index + 32'(table_number);
    sre_model_epoch_beat(epoch, entry / 2, beat);
    word         = beat[256*(entry%2)+:256];
    bucket.key   = word[127:0];
    bucket.valid = word[201];
    return bucket;
  endfunction

  function int history_slot(longint cycle);
    return int'(cycle % longint'(HISTORY));
  endfunction

  function void forget_records();
    foreach (history[i]) history[i].valid = 1'b0;
    run_open       = 1'b0;
    victim_open    = 1'b0;
    snapshot_valid = 1'b0;
  endfunction

  // records accepted since reset, for the swap boundary
  function longint record_cycle(longint number);
    if (number < record_base || number >= record_base + longint'(record_cycles.size())) return -1;
    return record_cycles[number-record_base];
  endfunction

  function void probe_reset();
    forget_records();
    record_cycles.delete();
    record_base     = 0;
    swap_check_open = 1'b0;
    epoch_last      = -1;
  endfunction

  // the eager scoreboard has given this edge's record to the model
  function void probe_record(bit [383:0] rec, longint now, longint unsigned evictions);
    int                  key_mode;
    bit          [127:0] key;
    int unsigned         set      [4];
    bit                  same_set;

    key_mode = env.sb.stats[env.sb.epoch].key_mode;
    if (!record_counted(rec, key_mode)) begin
      run_open = 1'b0;
      return;
    end
    key = record_key(rec, key_mode);
    for (int t = 0; t < int'(env.heavy_tables); t++) set[t] = heavy_index(key, t);

    // the nearest earlier record of this key, by cycles
    for (int d = 1; d <= 5; d++) begin
      seen_t seen;
      seen = history[history_slot(now-longint'(d))];
      if (seen.valid && seen.cycle == now - longint'(d) && seen.key == key) begin
        cover_strobe[COVER_SAME_KEY_1+d-1] = 1'b1;
        break;
      end
    end
    history[history_slot(now)].valid = 1'b1;
    history[history_slot(now)].cycle = now;
    history[history_slot(now)].key   = key;

    // the record right after its key's eviction
    if (victim_open && victim_cycle == now - 1 && victim_key == key)
      cover_strobe[COVER_EVICTED_KEY_BACK] = 1'b1;

    // records back to back on one bucket set at lambda 2
    same_set = run_open && run_cycle == now - 1;
    for (int t = 0; t < int'(env.heavy_tables); t++) if (set[t] != run_set[t]) same_set = 1'b0;
    if (same_set) run_count++;
    else run_count = 1;
    run_open  = env.sb.active.lambda_log2 == 1;
    run_cycle = now;
    run_set   = set;
    if (run_open && run_count >= RUN_LENGTH) cover_strobe[COVER_ONE_BUCKET] = 1'b1;

    // the key this record evicted, from the buckets read before it
    if (evictions == evictions_last + 1 && snapshot_valid && snapshot_record == rec &&
        snapshot_epoch == env.sb.epoch) begin
      for (int t = 0; t < int'(env.heavy_tables); t++) begin
        bucket_t now_bucket;
        now_bucket = bucket_read(env.sb.epoch, t, snapshot_set[t]);
        if (snapshot_bucket[t].valid && snapshot_bucket[t].key != key && now_bucket.key == key) begin
          victim_open  = 1'b1;
          victim_cycle = now;
          victim_key   = snapshot_bucket[t].key;
        end
      end
    end
  endfunction

  // buckets of the record on offer, read before its edge
  function void probe_snapshot();
    int         key_mode;
    bit [127:0] key;
    snapshot_valid = 1'b0;
    if (rec_vif.tvalid !== 1'b1 || !env.sb.stats.exists(env.sb.epoch)) return;
    if (sre_model_epoch() != env.sb.epoch) return;
    key_mode = env.sb.stats[env.sb.epoch].key_mode;
    if (!record_counted(rec_vif.tdata, key_mode)) return;
    key = record_key(rec_vif.tdata, key_mode);
    for (int t = 0; t < int'(env.heavy_tables); t++) begin
      snapshot_set[t]    = heavy_index(key, t);
      snapshot_bucket[t] = bucket_read(env.sb.epoch, t, snapshot_set[t]);
    end
    snapshot_record = rec_vif.tdata;
    snapshot_epoch  = env.sb.epoch;
    snapshot_valid  = 1'b1;
  endfunction

  // a closed epoch's last record and the next one, around a change to bytes
  function void probe_boundary(int closed);
    longint boundary;
    if (!env.sb.stats.exists(closed) || !env.sb.stats.exists(closed + 1)) return;
    if (env.sb.stats[closed].count_mode != 0 || env.sb.stats[closed+1].count_mode != 1) return;
    boundary = 0;
    foreach (env.sb.stats[e]) if (int'(e) <= closed) boundary += longint'(env.sb.stats[e].records);
    if (boundary == 0 || record_cycle(boundary - 1) < 0) return;
    swap_check_open = 1'b1;
    swap_boundary   = boundary;
    swap_last_old   = record_cycle(boundary - 1);
  endfunction

  task run();
    forever begin
      bit              [383:0] rec;
      bit              [143:0] qry;
      bit                      rec_edge;
      bit                      qry_edge;
      bit                      in_reset;
      longint                  now;
      longint unsigned         evictions;
      longint unsigned         vplus;
      longint unsigned         light;
      int                      mode_last;

      @(posedge env.ctl.clk);
      now      = env.ctl.cycle;
      in_reset = env.ctl.rst_n !== 1'b1;
      rec_edge = rec_vif.tvalid === 1'b1 && rec_vif.tready === 1'b1 && !in_reset;
      qry_edge = qry_vif.tvalid === 1'b1 && qry_vif.tready === 1'b1 && !in_reset;
      rec      = rec_vif.tdata;
      qry      = qry_vif.tdata;
      if (rec_edge) record_cycles.push_back(now);
      if (record_cycles.size() > KEPT_RECORDS) begin
        void'(record_cycles.pop_front());
        record_base++;
      end

      @(negedge env.ctl.clk);
      cover_strobe = '0;
      if (in_reset) begin
        probe_reset();
        continue;
      end

      // model counters, given to the count mode of the epoch they grew in
      evictions = sre_model_counter(CNT_EVICTIONS);
      vplus = sre_model_counter(CNT_VPLUS_SAT);
      light = sre_model_counter(CNT_LIGHT_SAT);
      mode_last = epoch_last >= 0 && env.sb.stats.exists(epoch_last) ?
          env.sb.stats[epoch_last].count_mode : -1;
      if (mode_last == 0 && vplus > vplus_last) cover_strobe[COVER_VPLUS_SAT_PACKETS] = 1'b1;
      if (mode_last == 1 && vplus > vplus_last) cover_strobe[COVER_VPLUS_SAT_BYTES] = 1'b1;
      if (mode_last == 0 && light > light_last) cover_strobe[COVER_LIGHT_SAT_PACKETS] = 1'b1;
      if (mode_last == 1 && light > light_last) cover_strobe[COVER_LIGHT_SAT_BYTES] = 1'b1;

      // epoch boundaries placed since the last edge
      if (epoch_last >= 0 && int'(env.sb.epoch) > epoch_last) begin
        forget_records();
        for (int e = epoch_last; e < int'(env.sb.epoch); e++) probe_boundary(e);
      end
      if (swap_check_open && record_cycle(swap_boundary) >= 0) begin
        if (record_cycle(swap_boundary) - swap_last_old <= longint'(SWAP_GAP))
          cover_strobe[COVER_SWAP_TO_BYTES] = 1'b1;
        swap_check_open = 1'b0;
      end

      // the eager scoreboard fed exactly this edge's record
      if (!env.sb.lazy && int'(env.sb.epoch) == epoch_last && env.sb.stats.exists(
              env.sb.epoch
          )) begin
        if (rec_edge && env.sb.stats[env.sb.epoch].records == fed_last + 1)
          probe_record(rec, now, evictions);
        if (qry_edge && victim_open && (victim_cycle == now || victim_cycle == now - 1) &&
            qry[127:0] == victim_key)
          cover_strobe[COVER_QUERY_EVICTED] = 1'b1;
        probe_snapshot();
      end

      epoch_last     = int'(env.sb.epoch);
      fed_last       = env.sb.stats.exists(env.sb.epoch) ? env.sb.stats[env.sb.epoch].records : 0;
      evictions_last = evictions;
      vplus_last     = vplus;
      light_last     = light;
    end
  endtask
endclass

// runs the probe once a test group has named the environment
task automatic cover_probe_run();
  sre_tb_cover_probe probe;
  while (cover_env == null) #1;
  probe = new(cover_env);
  probe.run();
endtask

// =============================================================================
// Tests
// =============================================================================
class sre_tb_tests_axil extends sre_tb_tests;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam int unsigned ID_VALUE = 32'h5352_4553;
  localparam int unsigned VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned SHADOW_SLACK = 4;

  sre_tb_axil_monitor monitor;

  // registers this group writes, as software last wrote them
  int unsigned irq_enable_value;
  int unsigned consumer_value;

  // checks a test must reach before it may pass
  local int unsigned reached[string];
  local string required[$];
  local bit glitch_started;

  // accesses driven outside the planned tasks
  longint raw_writes;
  longint raw_reads;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
    cover_env = env;
  endfunction

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  function void need(string name);
    required.push_back(name);
  endfunction

  function void reach(string name);
    if (reached.exists(name)) reached[name]++;
    else reached[name] = 1;
  endfunction

  // The monitor and the in-cycle input toggling run from the start, so the
  // first cycle after every reset is checked too.
  task begin_test(bit glitch);
    monitor = new(env.csr.vif, env.ctl, env.sb);
    monitor.matrix_words = env.matrix_words;
    monitor.start();
    if (!glitch_started) begin
      glitch_started = 1'b1;
      fork
        env.csr.glitch_run();
      join_none
    end
    env.csr.glitch_on = glitch;
  endtask

  // values known after bring_up
  function void known_reset();
    irq_enable_value = irq_export_done | irq_data_error | irq_comp_error;
    consumer_value   = env.producer;
  endfunction

  task end_test(int unsigned min_exports, longint min_responses, string name);
    foreach (required[i])
      if (!reached.exists(required[i])) env.fail($sformatf("check '%s' never ran", required[i]));
    env.csr.glitch_on = 1'b0;
    $display("[%0d] %s: monitor saw %s", env.ctl.cycle, name, monitor.summary());
    $display("[%0d] %s: inputs toggled inside %0d cycles, %0d with an output moving",
             env.ctl.cycle, name, env.csr.glitch_cycles, env.csr.glitch_faults);
    if (env.csr.glitch_cycles == 0) env.fail("inputs were never toggled inside a cycle");
    if (monitor.writes != env.csr.writes + raw_writes)
      env.fail(
          $sformatf(
          "%0d write responses taken for %0d writes", monitor.writes, env.csr.writes + raw_writes));
    if (monitor.reads != env.csr.reads + raw_reads)
      env.fail($sformatf(
               "%0d read responses taken for %0d reads", monitor.reads, env.csr.reads + raw_reads));
    env.finish(min_exports, min_responses, name);
  endtask

  // ---------------------------------------------------------------------------
  // Register knowledge
  // ---------------------------------------------------------------------------
  function bit is_matrix(int unsigned address);
    return address >= reg_matrix_base && address < reg_matrix_base + 4 * env.matrix_words;
  endfunction

  function int unsigned mode_value(int key_mode, int count_mode, int lambda_log2);
    return field_put(key_mode, mode_key) | field_put(count_mode, mode_count) |
        field_put(lambda_log2, mode_lambda);
  endfunction

  // CFG_MODE as it reads after a write of value
  function int unsigned mode_stored(int unsigned value);
    int lambda_log2;
    lambda_log2 = int'(field_get(value, mode_lambda));
    if (lambda_log2 < 1) lambda_log2 = 1;
    if (lambda_log2 > 5) lambda_log2 = 5;
    return mode_value(field_get(value, mode_key), field_get(value, mode_count), lambda_log2);
  endfunction

  // addresses the register map leaves out
  function int unsigned unmapped(int n);
    case (n % 4)
      0: return 32'h034;
      1: return 32'h06C;
      2: return 32'h0F8;
      default: return 32'hFFC;
    endcase
  endfunction

  function bit is_unmapped(int unsigned address);
    for (int i = 0; i < 4; i++) if (address == unmapped(i)) return 1'b1;
    return 1'b0;
  endfunction

  // value a read must return, from the mirrors of what software wrote
  function bit expected_read(int unsigned address, output int unsigned value,
                             output bit [1:0] resp);
    resp  = OKAY;
    value = 0;
    if (is_unmapped(address) || address[1:0] != 2'b00) begin
      resp = SLVERR;
      return 1'b1;
    end
    if (address == reg_id) value = ID_VALUE;
    else if (address == reg_version) value = VERSION_VALUE;
    else if (address == reg_geometry) value = env.geometry_value();
    else if (address == reg_cfg_mode)
      value = mode_value(
          env.sb.shadow.key_mode, env.sb.shadow.count_mode, env.sb.shadow.lambda_log2
      );
    else if (address == reg_cfg_epoch_len) value = env.sb.shadow.epoch_length;
    else if (is_matrix(address)) value = env.sb.shadow.matrix[(address-reg_matrix_base)/4];
    else if (address == reg_irq_enable) value = irq_enable_value;
    else if (address == reg_consumer) value = consumer_value;
    else if (address == reg_slot_base_lo) value = env.slot_base[31:0] & 32'hFFFF_F000;
    else if (address == reg_epoch) value = env.sb.epoch;
    else if (address == reg_act_mode)
      value = mode_value(
          env.sb.active.key_mode, env.sb.active.count_mode, env.sb.active.lambda_log2
      );
    else return 1'b0;
    return 1'b1;
  endfunction

  // response a write must get while export is enabled and no export runs
  function bit [1:0] expected_write_resp(int unsigned address, int unsigned data);
    if (address[1:0] != 2'b00) return SLVERR;
    if (is_unmapped(address)) return SLVERR;
    if (address == reg_cfg_mode || address == reg_cfg_epoch_len || is_matrix(
            address
        ) || address == reg_irq_enable)
      return OKAY;
    if (address == reg_consumer) return data < env.ring_count ? OKAY : SLVERR;
    return SLVERR;
  endfunction

  // mirrors of the environment after a write the driver passed on
  function void note_write(int unsigned address, int unsigned data, bit [1:0] resp);
    if (resp != OKAY) return;
    if (address == reg_cfg_mode) begin
      env.shadow_key_mode    = int'(field_get(data, mode_key));
      env.shadow_count_mode  = int'(field_get(data, mode_count));
      env.shadow_lambda_log2 = int'(field_get(mode_stored(data), mode_lambda));
      env.armed              = 1'b0;
    end else if (address == reg_cfg_epoch_len) begin
      env.armed = 1'b0;
    end else if (is_matrix(address)) begin
      env.shadow_matrix[(address-reg_matrix_base)/4] = data;
      env.armed = 1'b0;
    end else if (address == reg_irq_enable) begin
      irq_enable_value = data & 32'hF;
    end else if (address == reg_consumer) begin
      consumer_value = data & 32'hFFFF;
    end
  endfunction

  // a register this group may rewrite while export is idle, with a new value
  function void pick_target(int kind, output int unsigned address, output int unsigned data);
    case (kind % 9)
      0: begin
        address = reg_cfg_epoch_len;
        data    = rng.next32() | 32'h1;
      end
      1: begin
        address = reg_irq_enable;
        data    = irq_enable_value ^ (32'h1 << rng.below(4)) ^ (rng.next32() & 32'hFFFF_FFF0);
      end
      2: begin
        address = reg_consumer;
        data    = (consumer_value + 1 + rng.below(env.ring_count - 1)) % env.ring_count;
      end
      3: begin
        address = reg_matrix_base + 4 * rng.below(env.matrix_words);
        data    = rng.next32();
      end
      4: begin
        address = reg_cfg_mode;
        data    = rng.next32() & 32'h7F;
      end
      5: begin
        address = reg_slot_base_lo;
        data    = rng.next32();
      end
      6: begin
        address = unmapped(rng.below(4));
        data    = rng.next32();
      end
      7: begin
        address = rng.chance(50) ? reg_id : reg_epoch;
        data    = rng.next32();
      end
      default: begin
        address = reg_cfg_epoch_len + 32'(rng.range(1, 3));
        data    = rng.next32();
      end
    endcase
  endfunction

  // readable register with a known value
  function int unsigned pick_readable();
    case (rng.below(
        8
    ))
      0: return reg_id;
      1: return reg_version;
      2: return reg_geometry;
      3: return reg_cfg_mode;
      4: return reg_cfg_epoch_len;
      5: return reg_irq_enable;
      6: return reg_matrix_base + 4 * rng.below(env.matrix_words);
      default: return rng.chance(75) ? unmapped(rng.below(4)) : reg_cfg_epoch_len + 2;
    endcase
  endfunction

  task read_check(int unsigned address, sre_tb_axil_timing_t timing, string when);
    int unsigned value;
    bit [1:0] resp;
    if (!expected_read(address, value, resp)) return;
    if (timing.resp != resp)
      env.fail($sformatf(
               "%s: read of 0x%03h answered %0d, expected %0d", when, address, timing.resp, resp));
    else if (resp == OKAY && timing.data != value)
      env.fail($sformatf(
               "%s: 0x%03h reads 0x%08h, expected 0x%08h", when, address, timing.data, value));
  endtask

  task read_back(int unsigned address, string when);
    sre_tb_axil_timing_t timing;
    env.csr.read_plan(address, axil_plan(), timing);
    read_check(address, timing, when);
  endtask

  // cycle in which both halves of a write were held
  function longint write_taken(sre_tb_axil_timing_t timing);
    return timing.aw > timing.w ? timing.aw : timing.w;
  endfunction

  // Handshakes fall in the cycles the plan offers them, and the response
  // comes two cycles after both halves are held, three after the later
  // handshake.
  task write_check(int unsigned address, int unsigned data, sre_tb_axil_plan_t plan,
                   sre_tb_axil_timing_t timing, longint aw_offer, longint w_offer, string when);
    bit [1:0] want;
    want = expected_write_resp(address, data);
    if (timing.aw != aw_offer || timing.w != w_offer)
      env.fail($sformatf(
               "%s: write to 0x%03h offered address in cycle %0d and data in %0d, taken in %0d and %0d",
               when,
               address,
               aw_offer,
               w_offer,
               timing.aw,
               timing.w
               ));
    if (timing.response_valid != write_taken(timing) + 3)
      env.fail($sformatf(
               "%s: write to 0x%03h held from cycle %0d answered in cycle %0d",
               when,
               address,
               write_taken(
                   timing
               ),
               timing.response_valid
               ));
    if (timing.response != timing.response_valid + longint'(plan.hold))
      env.fail($sformatf(
               "%s: write response taken %0d cycles after it rose, bready held %0d",
               when,
               timing.response - timing.response_valid,
               plan.hold
               ));
    if (timing.resp != want)
      env.fail($sformatf(
               "%s: write 0x%08h to 0x%03h answered %0d, expected %0d",
               when,
               data,
               address,
               timing.resp,
               want
               ));
    note_write(address, data, timing.resp);
  endtask

  // first cycles a planned write offers its address and its data, for a
  // plan started right after the edge of cycle start
  function void offers(sre_tb_axil_plan_t plan, longint start, output longint aw_offer,
                       output longint w_offer);
    aw_offer = start + 1 + longint'(plan.delay) +
        (plan.order == AXIL_W_FIRST ? longint'(plan.gap) : 0);
    w_offer = start + 1 + longint'(plan.delay) +
        (plan.order == AXIL_AW_FIRST ? longint'(plan.gap) : 0);
  endfunction

  // restore what the environment relies on
  task restore_registers();
    sre_tb_axil_timing_t timing;
    int unsigned         want;
    want = irq_export_done | irq_data_error | irq_comp_error;
    if (irq_enable_value != want) begin
      env.csr.write_plan(reg_irq_enable, want, axil_plan(), timing);
      note_write(reg_irq_enable, want, timing.resp);
    end
    if (consumer_value != env.producer) begin
      env.csr.write_plan(reg_consumer, env.producer, axil_plan(), timing);
      note_write(reg_consumer, env.producer, timing.resp);
    end
    if (env.sb.shadow.epoch_length != 0) begin
      env.csr.write_plan(reg_cfg_epoch_len, 0, axil_plan(), timing);
      note_write(reg_cfg_epoch_len, 0, timing.resp);
    end
  endtask

  task background_traffic(int unsigned records, int unsigned queries);
    bit [383:0] recs[$];
    bit [143:0] qrys[$];
    make_records(recs, records, LENGTHS_TYPICAL);
    make_queries(qrys, queries, env.active_key_mode);
    foreach (recs[i]) env.records.queue.push_back(recs[i]);
    foreach (qrys[i]) env.queries.queue.push_back(qrys[i]);
  endtask

  task start_up();
    set_rates(60, 30, 70);
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    env.wait_exports();
    known_reset();
    make_pool(400, 80, 15);
    background_traffic(4000, 120);
  endtask

  // traffic drains, the registers return, and a swap exports the epoch
  task close_epoch();
    env.wait_quiet(40000);
    restore_registers();
    env.command_swap();
  endtask

  // ---------------------------------------------------------------------------
  // axil_write_order
  // ---------------------------------------------------------------------------
  // Writes with the address first, the data first or both together, the
  // second channel offered 1 to 20 cycles after the first. Every channel is
  // taken in the first cycle it is offered, and the response rises three
  // cycles after the later handshake. During the 20-cycle gaps a read is run
  // and must complete before the write's second channel is offered, as a
  // half-held write never blocks a read. Each write is read back.
  task axil_write_order();
    int unsigned gaps[6] = '{1, 2, 3, 5, 8, 20};
    sre_tb_axil_order_t orders[3] = '{AXIL_AW_FIRST, AXIL_W_FIRST, AXIL_TOGETHER};

    need("address first");
    need("data first");
    need("together");
    need("read inside a write");
    begin_test(1'b1);
    start_up();

    foreach (orders[o]) begin
      for (int g = 0; g < (orders[o] == AXIL_TOGETHER ? 2 : 6); g++) begin
        for (int kind = 0; kind < 9; kind++) begin
          sre_tb_axil_plan_t   plan;
          sre_tb_axil_timing_t timing;
          sre_tb_axil_timing_t beside;
          int unsigned         address;
          int unsigned         data;
          int unsigned         beside_address;
          longint              start;
          longint              aw_offer;
          longint              w_offer;
          string               when;

          pick_target(kind, address, data);
          plan = axil_plan(
              orders[o],
              orders[o] == AXIL_TOGETHER ? 0 : gaps[g],
              rng.below(
                  3
              ),
              orders[o] == AXIL_TOGETHER ? g * 3 : rng.below(
                  2)
          );
          beside_address = pick_readable();
          when = $sformatf(
              "%s gap %0d",
              orders[o] == AXIL_AW_FIRST ? "address first" :
                           orders[o] == AXIL_W_FIRST ? "data first" : "together",
              plan.gap
          );
          @(posedge env.ctl.clk);
          start = env.ctl.cycle;
          offers(plan, start, aw_offer, w_offer);
          if (plan.gap >= 20) begin
            fork
              env.csr.write_plan(address, data, plan, timing);
              begin
                env.wait_cycles(plan.delay + 2);
                env.csr.read_plan(beside_address, axil_plan(), beside);
              end
            join
            read_check(beside_address, beside, {when, ", read inside the write"});
            if (beside.ar != start + 3 + longint'(plan.delay))
              env.fail($sformatf(
                       "%s: read offered in cycle %0d with a write half held, taken in %0d",
                       when,
                       start + 3 + longint'(plan.delay),
                       beside.ar
                       ));
            if (beside.response >= (aw_offer > w_offer ? aw_offer : w_offer))
              env.fail($sformatf(
                       "%s: read answered in cycle %0d, after the write's second channel in %0d",
                       when,
                       beside.response,
                       aw_offer > w_offer ? aw_offer : w_offer
                       ));
            else reach("read inside a write");
          end else begin
            env.csr.write_plan(address, data, plan, timing);
          end
          write_check(address, data, plan, timing, aw_offer, w_offer, when);
          read_back(address, {when, ", read back"});
          if (orders[o] == AXIL_AW_FIRST && timing.aw < timing.w) reach("address first");
          if (orders[o] == AXIL_W_FIRST && timing.w < timing.aw) reach("data first");
          if (orders[o] == AXIL_TOGETHER && timing.w == timing.aw) reach("together");
        end
      end
    end

    close_epoch();
    end_test(2, 100, "axil_write_order");
  endtask

  // ---------------------------------------------------------------------------
  // axil_back_to_back
  // ---------------------------------------------------------------------------
  // Runs of writes and of reads, each offered in the cycle after the previous
  // response handshake, where its ready must be high again. A write run and a
  // read run then go on together, and finally every write is followed at
  // once by a read of the same register, which must see the new value.
  task write_run(int unsigned count, bit mixed_orders, ref longint overlap_start,
                 ref longint overlap_end, input string when);
    sre_tb_axil_timing_t timing;
    longint              start;
    longint              previous;
    previous = -1;
    @(posedge env.ctl.clk);
    start = env.ctl.cycle;
    for (int i = 0; i < count; i++) begin
      sre_tb_axil_plan_t plan;
      int unsigned       address;
      int unsigned       data;
      longint            aw_offer;
      longint            w_offer;
      if (mixed_orders) pick_target(rng.below(9), address, data);
      else begin
        address = rng.chance(50) ? reg_matrix_base + 4 * rng.below(env.matrix_words) :
            reg_cfg_epoch_len;
        data = rng.next32();
      end
      plan = axil_plan(sre_tb_axil_order_t'(rng.below(3)), rng.below(3), 0, 0);
      if (plan.order == AXIL_TOGETHER) plan.gap = 0;
      offers(plan, previous < 0 ? start : previous, aw_offer, w_offer);
      env.csr.write_plan(address, data, plan, timing);
      write_check(address, data, plan, timing, aw_offer, w_offer, when);
      if (i == 0) overlap_start = timing.offer;
      previous = timing.response;
    end
    overlap_end = previous;
  endtask

  task read_run(int unsigned count, bit fixed_only, ref longint overlap_start,
                ref longint overlap_end, input string when);
    sre_tb_axil_timing_t timing;
    longint              previous;
    longint              start;
    previous = -1;
    @(posedge env.ctl.clk);
    start = env.ctl.cycle;
    for (int i = 0; i < count; i++) begin
      int unsigned address;
      if (fixed_only)
        address = rng.chance(50) ? reg_id : rng.chance(50) ? reg_version : reg_geometry;
      else address = pick_readable();
      env.csr.read_plan(address, axil_plan(), timing);
      read_check(address, timing, when);
      if (timing.ar != (previous < 0 ? start : previous) + 1)
        env.fail($sformatf(
                 "%s: read offered in cycle %0d taken in %0d",
                 when,
                 (previous < 0 ? start : previous) + 1,
                 timing.ar
                 ));
      if (i == 0) overlap_start = timing.offer;
      previous = timing.response;
    end
    overlap_end = previous;
  endtask

  task axil_back_to_back();
    longint write_start;
    longint write_end;
    longint read_start;
    longint read_end;

    need("write run");
    need("read run");
    need("runs together");
    need("read after write");
    begin_test(1'b1);
    start_up();

    write_run(40, 1'b1, write_start, write_end, "write run");
    reach("write run");
    read_run(40, 1'b0, read_start, read_end, "read run");
    reach("read run");

    // both channels at once, on registers the other does not touch
    for (int round = 0; round < 4; round++) begin
      fork
        write_run(30, 1'b0, write_start, write_end, "write run beside reads");
        read_run(30, 1'b1, read_start, read_end, "read run beside writes");
      join
      if (write_start < read_end && read_start < write_end) reach("runs together");
    end

    // a read right behind each write
    for (int i = 0; i < 40; i++) begin
      sre_tb_axil_timing_t timing;
      sre_tb_axil_timing_t readback;
      sre_tb_axil_plan_t   plan;
      int unsigned         address;
      int unsigned         data;
      longint              start;
      longint              aw_offer;
      longint              w_offer;
      pick_target(i % 5, address, data);
      plan = axil_plan(sre_tb_axil_order_t'(rng.below(3)), 1 + rng.below(2), rng.below(2), 0);
      if (plan.order == AXIL_TOGETHER) plan.gap = 0;
      @(posedge env.ctl.clk);
      start = env.ctl.cycle;
      offers(plan, start, aw_offer, w_offer);
      env.csr.write_plan(address, data, plan, timing);
      write_check(address, data, plan, timing, aw_offer, w_offer, "read after write");
      env.csr.read_plan(address, axil_plan(), readback);
      read_check(address, readback, "read right after the write response");
      if (readback.ar == timing.response + 1) reach("read after write");
      else
        env.fail($sformatf(
                 "read offered in cycle %0d after a write response taken in %0d, taken in %0d",
                 timing.response + 1,
                 timing.response,
                 readback.ar
                 ));
    end

    close_epoch();
    end_test(2, 100, "axil_back_to_back");
  endtask

  // ---------------------------------------------------------------------------
  // axil_resp_hold
  // ---------------------------------------------------------------------------
  // A response is left valid with its ready low for 1 to 64 cycles while the
  // next access of the same kind is already offered. The response and its
  // payload must stay, the held channel's readies stay low, the next access
  // is taken exactly one cycle after the response handshake, and each access
  // gets exactly one response.
  task held_writes(int unsigned first_address, int unsigned first_data, int unsigned second_address,
                   int unsigned second_data, int unsigned hold, string when);
    virtual sre_tb_axil_if       vif;
    longint                      now;
    longint                      first_taken;
    longint                      b_rise;
    longint                      b_taken;
    longint                      aw_second;
    longint                      w_second;
    longint                      b_second;
    bit                    [1:0] first_resp;
    bit                    [1:0] second_resp;
    int unsigned                 waited;

    vif = env.csr.vif;
    env.csr.claim(1'b1, 1'b0);
    first_taken = -1;
    b_rise      = -1;
    b_taken     = -1;
    aw_second   = -1;
    w_second    = -1;
    b_second    = -1;
    waited      = 0;

    vif.awaddr  <= 12'(first_address);
    vif.wdata   <= first_data;
    vif.wstrb   <= 4'hF;
    vif.awvalid <= 1'b1;
    vif.wvalid  <= 1'b1;
    vif.bready  <= 1'b0;
    while (b_second < 0) begin
      @(posedge vif.clk);
      now = env.ctl.cycle;
      if (first_taken < 0) begin
        if (vif.awvalid && vif.awready && vif.wvalid && vif.wready) begin
          first_taken = now;
          // the next write is offered while the first waits for its response
          vif.awaddr <= 12'(second_address);
          vif.wdata  <= second_data;
        end else env.fail($sformatf("%s: idle slave did not take a write at once", when));
      end else if (b_taken < 0) begin
        if (vif.awvalid && vif.awready || vif.wvalid && vif.wready)
          env.fail($sformatf("%s: next write taken in cycle %0d with a response held", when, now));
        if (vif.bvalid) begin
          if (b_rise < 0) b_rise = now;
          if (vif.bready) begin
            b_taken    = now;
            first_resp = vif.bresp;
            vif.bready <= 1'b0;
          end else if (now - b_rise + 1 >= longint'(hold)) vif.bready <= 1'b1;
        end
      end else begin
        if (vif.awvalid && vif.awready) begin
          aw_second = now;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_second = now;
          vif.wvalid <= 1'b0;
        end
        if (aw_second >= 0 && w_second >= 0) vif.bready <= 1'b1;
        if (vif.bvalid && vif.bready) begin
          b_second    = now;
          second_resp = vif.bresp;
          vif.bready <= 1'b0;
        end
      end
      if (++waited > 400) $fatal(1, "%s: held write pair did not finish", when);
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    env.csr.free(1'b1, 1'b0);
    raw_writes += 2;

    if (b_rise != first_taken + 3)
      env.fail($sformatf("%s: write taken in cycle %0d answered in %0d", when, first_taken, b_rise
               ));
    if (b_taken != b_rise + longint'(hold))
      env.fail($sformatf("%s: response held %0d cycles, %0d planned", when, b_taken - b_rise, hold
               ));
    if (aw_second != b_taken + 1 || w_second != b_taken + 1)
      env.fail($sformatf(
               "%s: next write taken in cycles %0d and %0d, response handshake in %0d",
               when,
               aw_second,
               w_second,
               b_taken
               ));
    if (first_resp != expected_write_resp(
            first_address, first_data
        ) || second_resp != expected_write_resp(
            second_address, second_data
        ))
      env.fail($sformatf("%s: held writes answered %0d and %0d", when, first_resp, second_resp));
    if (first_resp == OKAY) env.sb.csr_write(first_address, first_data);
    note_write(first_address, first_data, first_resp);
    if (second_resp == OKAY) env.sb.csr_write(second_address, second_data);
    note_write(second_address, second_data, second_resp);
  endtask

  task held_reads(int unsigned first_address, int unsigned second_address, int unsigned hold,
                  string when);
    virtual sre_tb_axil_if vif;
    sre_tb_axil_timing_t   first;
    sre_tb_axil_timing_t   second;
    longint                now;
    int unsigned           waited;

    vif = env.csr.vif;
    env.csr.claim(1'b0, 1'b1);
    first.ar = -1;
    first.response_valid = -1;
    first.response = -1;
    second.ar = -1;
    second.response = -1;
    waited = 0;

    vif.araddr  <= 12'(first_address);
    vif.arvalid <= 1'b1;
    vif.rready  <= 1'b0;
    while (second.response < 0) begin
      @(posedge vif.clk);
      now = env.ctl.cycle;
      if (first.ar < 0) begin
        if (vif.arvalid && vif.arready) begin
          first.ar = now;
          vif.araddr <= 12'(second_address);
        end else env.fail($sformatf("%s: idle slave did not take a read at once", when));
      end else if (first.response < 0) begin
        if (vif.arvalid && vif.arready)
          env.fail($sformatf("%s: next read taken in cycle %0d with a response held", when, now));
        if (vif.rvalid) begin
          if (first.response_valid < 0) first.response_valid = now;
          if (vif.rready) begin
            first.response = now;
            first.resp     = vif.rresp;
            first.data     = vif.rdata;
            vif.rready <= 1'b0;
          end else if (now - first.response_valid + 1 >= longint'(hold)) vif.rready <= 1'b1;
        end
      end else begin
        if (vif.arvalid && vif.arready) begin
          second.ar = now;
          vif.arvalid <= 1'b0;
          vif.rready  <= 1'b1;
        end
        if (vif.rvalid && vif.rready) begin
          second.response = now;
          second.resp     = vif.rresp;
          second.data     = vif.rdata;
          vif.rready <= 1'b0;
        end
      end
      if (++waited > 400) $fatal(1, "%s: held read pair did not finish", when);
    end
    vif.arvalid <= 1'b0;
    env.csr.free(1'b0, 1'b1);
    raw_reads += 2;

    if (first.response - first.response_valid != longint'(hold))
      env.fail($sformatf(
               "%s: read response held %0d cycles, %0d planned",
               when,
               first.response - first.response_valid,
               hold
               ));
    if (second.ar != first.response + 1)
      env.fail($sformatf(
               "%s: next read taken in cycle %0d, response handshake in %0d",
               when,
               second.ar,
               first.response
               ));
    read_check(first_address, first, {when, ", first read"});
    read_check(second_address, second, {when, ", second read"});
  endtask

  task axil_resp_hold();
    int unsigned holds[7] = '{1, 2, 3, 5, 9, 16, 64};

    need("write response held");
    need("read response held");
    need("both held");
    begin_test(1'b1);
    start_up();

    foreach (holds[h]) begin
      for (int round = 0; round < 3; round++) begin
        int unsigned first_address;
        int unsigned first_data;
        int unsigned second_address;
        int unsigned second_data;
        string       when;
        pick_target(rng.below(9), first_address, first_data);
        pick_target(rng.below(9), second_address, second_data);
        if (second_address == reg_consumer && first_address == reg_consumer)
          second_address = reg_cfg_epoch_len;
        when = $sformatf("hold %0d round %0d", holds[h], round);
        @(posedge env.ctl.clk);
        case (round)
          0: begin
            held_writes(first_address, first_data, second_address, second_data, holds[h], when);
            reach("write response held");
          end
          1: begin
            held_reads(pick_readable(), pick_readable(), holds[h], when);
            reach("read response held");
          end
          default: begin
            int unsigned read_first;
            int unsigned read_second;
            // reads of registers the writes leave alone
            read_first  = rng.chance(50) ? reg_id : reg_version;
            read_second = rng.chance(50) ? reg_geometry : reg_act_mode;
            fork
              held_writes(first_address, first_data, second_address, second_data, holds[h], when);
              held_reads(read_first, read_second, holds[h] + rng.below(3), when);
            join
            reach("both held");
          end
        endcase
        read_back(first_address, {when, ", read back"});
        read_back(second_address, {when, ", read back"});
      end
    end

    // planned accesses with random holds as well
    for (int i = 0; i < 30; i++) begin
      sre_tb_axil_timing_t timing;
      sre_tb_axil_plan_t   plan;
      int unsigned         address;
      int unsigned         data;
      longint              start;
      longint              aw_offer;
      longint              w_offer;
      pick_target(rng.below(9), address, data);
      plan = axil_plan(sre_tb_axil_order_t'(rng.below(3)), rng.below(4), rng.range(1, 40),
                       rng.below(3));
      if (plan.order == AXIL_TOGETHER) plan.gap = 0;
      @(posedge env.ctl.clk);
      start = env.ctl.cycle;
      offers(plan, start, aw_offer, w_offer);
      env.csr.write_plan(address, data, plan, timing);
      write_check(address, data, plan, timing, aw_offer, w_offer, "planned hold");
      address = pick_readable();
      env.csr.read_plan(address, axil_plan(AXIL_TOGETHER, 0, rng.range(1, 40)), timing);
      read_check(address, timing, "planned read hold");
    end

    close_epoch();
    end_test(2, 100, "axil_resp_hold");
  endtask

  // ---------------------------------------------------------------------------
  // axil_read_write_race
  // ---------------------------------------------------------------------------
  // A read and a write of one register with the read's address handshake from
  // two cycles before to three cycles after the write's later handshake. The
  // read is carried out one cycle after its handshake and the write two
  // cycles after its later one, so a read taken one cycle after the write
  // meets it in one cycle. Ordered read first, it returns the old value, and
  // a read taken later returns the new one.
  task axil_read_write_race();
    int                 kinds    [5] = '{0, 1, 2, 3, 4};
    sre_tb_axil_order_t orders   [3] = '{AXIL_TOGETHER, AXIL_AW_FIRST, AXIL_W_FIRST};
    int unsigned        old_seen;
    int unsigned        new_seen;

    need("read first in one cycle");
    need("old value before");
    need("new value after");
    begin_test(1'b1);
    start_up();
    old_seen = 0;
    new_seen = 0;

    foreach (kinds[k]) begin
      foreach (orders[o]) begin
        for (int lead = -2; lead <= 3; lead++) begin
          sre_tb_axil_plan_t         write_plan;
          sre_tb_axil_plan_t         read_plan;
          sre_tb_axil_timing_t       write_timing;
          sre_tb_axil_timing_t       read_timing;
          int unsigned               address;
          int unsigned               data;
          int unsigned               old_value;
          int unsigned               new_value;
          int unsigned               gap;
          bit                  [1:0] resp;
          longint                    start;
          longint                    aw_offer;
          longint                    w_offer;
          longint                    last;
          string                     when;

          pick_target(kinds[k], address, data);
          void'(expected_read(address, old_value, resp));
          gap = orders[o] == AXIL_TOGETHER ? 0 : orders[o] == AXIL_AW_FIRST ? 2 : 3;
          write_plan = axil_plan(orders[o], gap, rng.below(2), 2);
          read_plan = axil_plan(AXIL_TOGETHER, 0, rng.below(2), 32'(2 + int'(gap) + lead));
          when = $sformatf(
              "register 0x%03h, %0s, read %0d cycles from the write",
              address,
              orders[o] == AXIL_TOGETHER ? "together" :
                           orders[o] == AXIL_AW_FIRST ? "address first" : "data first",
              lead
          );

          @(posedge env.ctl.clk);
          start = env.ctl.cycle;
          offers(write_plan, start, aw_offer, w_offer);
          fork
            env.csr.write_plan(address, data, write_plan, write_timing);
            env.csr.read_plan(address, read_plan, read_timing);
          join
          write_check(address, data, write_plan, write_timing, aw_offer, w_offer, when);
          void'(expected_read(address, new_value, resp));
          last = write_taken(write_timing);
          if (read_timing.ar != last + longint'(lead)) begin
            env.fail($sformatf(
                     "%s: read taken in cycle %0d, write held from %0d", when, read_timing.ar, last
                     ));
            continue;
          end
          if (read_timing.resp != OKAY)
            env.fail($sformatf("%s: read answered %0d", when, read_timing.resp));
          else if (read_timing.data != (lead <= 1 ? old_value : new_value))
            env.fail($sformatf(
                     "%s: read returned 0x%08h, expected the %0s value 0x%08h (other 0x%08h)",
                     when,
                     read_timing.data,
                     lead <= 1 ? "old" : "new",
                     lead <= 1 ? old_value : new_value,
                     lead <= 1 ? new_value : old_value
                     ));
          else begin
            if (lead == 1) reach("read first in one cycle");
            if (lead < 1) reach("old value before");
            if (lead > 1) reach("new value after");
            if (lead <= 1) old_seen++;
            else new_seen++;
          end
        end
      end
    end
    $display("[%0d] axil_read_write_race: %0d reads returned the old value and %0d the new one",
             env.ctl.cycle, old_seen, new_seen);

    close_epoch();
    end_test(2, 100, "axil_read_write_race");
  endtask

  // ---------------------------------------------------------------------------
  // axil_first_cycle
  // ---------------------------------------------------------------------------
  // Accesses offered in the first cycle with rst_n high are taken in the
  // second, as every ready is low in the first. Some rounds reset the block
  // with a write half taken or a response held, and one resets it in
  // mid-traffic during an export burst. The monitor checks the readies of
  // the first cycle after every reset.
  task reset_environment();
    env.csr.reset_abort();
    env.records.queue.delete();
    env.queries.queue.delete();
    env.sb.reset_model(0, 0);
    sre_truth_reset();
    env.sb.records_accepted  = 0;
    env.sb.queries_accepted  = 0;
    env.sb.responses_seen    = 0;
    env.sb.responses_checked = 0;
    env.sb.responses_found   = 0;
    env.sb.responses_flagged = 0;
    env.sb.record_ready_low  = 0;
    env.sb.record_cycles     = 0;
    env.exported_expected    = 0;
    env.dropped_expected     = 0;
    env.deferred_expected    = 0;
    env.pending_exports.delete();
    env.export_checking = 1'b0;
    env.mem.drop_contents();
    irq_enable_value = 0;
    consumer_value   = 0;
  endtask

  // rst_n low for a few cycles, then released at an edge
  task pulse_reset();
    env.ctl.rst_n <= 1'b0;
    env.wait_cycles(3 + rng.below(6));
    reset_environment();
    @(posedge env.ctl.clk);
  endtask

  // Leaves the slave in the middle of an access for the next reset: a write
  // with one channel taken, a write whose response is held, or a read whose
  // response is held.
  task leave_open(int kind);
    virtual sre_tb_axil_if vif;
    int unsigned           waited;
    vif = env.csr.vif;
    waited = 0;
    case (kind)
      0: begin
        vif.awaddr  <= 12'(reg_cfg_epoch_len);
        vif.awvalid <= 1'b1;
        do begin
          @(posedge vif.clk);
          if (++waited > 50) $fatal(1, "write address not taken before a reset");
        end while (!vif.awready);
        vif.awvalid <= 1'b0;
      end
      1: begin
        vif.awaddr  <= 12'(reg_irq_enable);
        vif.wdata   <= 32'h5;
        vif.wstrb   <= 4'hF;
        vif.awvalid <= 1'b1;
        vif.wvalid  <= 1'b1;
        vif.bready  <= 1'b0;
        do begin
          @(posedge vif.clk);
          if (vif.awready) vif.awvalid <= 1'b0;
          if (vif.wready) vif.wvalid <= 1'b0;
          if (++waited > 50) $fatal(1, "write response not seen before a reset");
        end while (!vif.bvalid);
      end
      default: begin
        vif.araddr  <= 12'(reg_id);
        vif.arvalid <= 1'b1;
        vif.rready  <= 1'b0;
        do begin
          @(posedge vif.clk);
          if (vif.arready) vif.arvalid <= 1'b0;
          if (++waited > 50) $fatal(1, "read response not seen before a reset");
        end while (!vif.rvalid);
      end
    endcase
  endtask

  // accesses of one round, offered from the first cycle after reset
  task first_accesses(int round, longint first);
    sre_tb_axil_timing_t write_timing;
    sre_tb_axil_timing_t read_timing;
    sre_tb_axil_plan_t   write_plan;
    sre_tb_axil_plan_t   read_plan;
    int unsigned         address;
    int unsigned         data;
    bit                  with_write;
    bit                  with_read;
    longint              aw_offer;
    longint              w_offer;
    longint              ar_offer;
    string               when;

    with_write = round % 4 != 0;
    with_read  = round % 4 != 1;
    address    = round % 2 == 0 ? reg_cfg_epoch_len : reg_irq_enable;
    data       = round % 2 == 0 ? rng.next32() : 32'(rng.below(16));
    case (round % 3)
      0: write_plan = axil_plan(AXIL_TOGETHER, 0, round % 5);
      1: write_plan = axil_plan(AXIL_AW_FIRST, 1 + round % 3, 0);
      default: write_plan = axil_plan(AXIL_W_FIRST, 1 + round % 2, round % 3);
    endcase
    read_plan = axil_plan(AXIL_TOGETHER, 0, round % 4, round % 3 == 1 ? 1 : 0);
    when = $sformatf("round %0d after reset", round);

    fork
      if (with_write) env.csr.write_plan(address, data, write_plan, write_timing);
      if (with_read) env.csr.read_plan(reg_id, read_plan, read_timing);
    join

    // an offer in the first cycle is taken in the second
    if (with_write) begin
      offers(write_plan, first - 1, aw_offer, w_offer);
      if (aw_offer == first) aw_offer = first + 1;
      if (w_offer == first) w_offer = first + 1;
      if (write_timing.offer != first)
        env.fail($sformatf(
                 "%s: write first offered in cycle %0d, the first cycle is %0d",
                 when,
                 write_timing.offer,
                 first
                 ));
      write_check(address, data, write_plan, write_timing, aw_offer, w_offer, when);
      read_back(address, {when, ", read back"});
      if (write_timing.aw == first + 1 || write_timing.w == first + 1)
        reach("write in the second cycle");
    end
    if (with_read) begin
      ar_offer = first + longint'(read_plan.delay);
      if (ar_offer == first) ar_offer = first + 1;
      if (read_timing.ar != ar_offer)
        env.fail($sformatf(
                 "%s: read offered from cycle %0d taken in %0d",
                 when,
                 first + longint'(read_plan.delay),
                 read_timing.ar
                 ));
      read_check(reg_id, read_timing, when);
      if (read_timing.ar == first + 1) reach("read in the second cycle");
    end
  endtask

  task axil_first_cycle();
    virtual sre_tb_axi_if axi;
    longint               first;
    longint               beats;
    int unsigned          waited;
    int unsigned          epoch_now;

    need("write in the second cycle");
    need("read in the second cycle");
    need("reset with an access open");
    need("reset in mid-traffic");
    set_rates(100, 70, 70);
    begin_test(1'b1);

    // resets on an idle block, some with an access left open
    for (int round = 0; round < 12; round++) begin
      if (round >= 6) begin
        leave_open(round % 3);
        reach("reset with an access open");
      end
      pulse_reset();
      env.ctl.rst_n <= 1'b1;
      first = env.ctl.cycle + 1;
      first_accesses(round, first);
      env.wait_cycles(rng.below(40));
    end

    // a reset in mid-traffic, during an export burst
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    env.wait_exports();
    known_reset();
    make_pool(400, 80, 15);
    background_traffic(2000, 60);
    env.wait_quiet(20000);
    env.csr.write_ok(reg_ctrl, env.ctrl_enables() | ctrl_swap);
    do env.csr.read_ok(reg_epoch, epoch_now); while (epoch_now == env.sb.epoch);
    env.sb.swap(env.active_key_mode, env.active_count_mode);
    background_traffic(30000, 400);
    axi = env.mem.vif;
    beats = env.mem.beats;
    waited = 0;
    forever begin
      @(posedge env.ctl.clk);
      if (env.mem.beats >= beats + 300 && axi.wvalid && axi.wready && !axi.wlast &&
          env.sb.outstanding_queries() != 0)
        break;
      if (++waited > 40000) $fatal(1, "no export burst with a query open to reset into");
    end
    if (env.records.queue.size() == 0) env.fail("record traffic ended before the reset");
    pulse_reset();
    env.ctl.rst_n <= 1'b1;
    first = env.ctl.cycle + 1;
    first_accesses(2, first);
    reach("reset in mid-traffic");

    // a clean epoch after it all
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    env.wait_exports();
    known_reset();
    background_traffic(3000, 100);
    close_epoch();
    end_test(2, 50, "axil_first_cycle");
  endtask

  // ---------------------------------------------------------------------------
  // axil_commit_holdoff
  // ---------------------------------------------------------------------------
  // Timer commits every EPOCH_LENGTH cycles with traffic running. Before each
  // commit one register write races it: a shadow write (CFG_MODE, a matrix
  // word, CFG_EPOCH_LEN) against an armed set, or the arm bit against a set
  // left unarmed. Its later handshake is aimed at a cycle from RACE_FIRST to
  // RACE_LAST relative to the predicted rise of irq for the commit, which is
  // exactly one epoch length after the previous rise. The generation at the
  // commit says on which side the write landed, the scoreboard feeds the
  // model on that side, and the active configuration, every response and
  // every export must then agree with it. Per kind of write, the side must
  // change once as the offset grows, and the raced value must read back.
  localparam int unsigned EPOCH_LENGTH = 9000;
  localparam int RACE_FIRST = -9;
  localparam int RACE_LAST = 2;

  bit feeding;

  task start_feeding();
    feeding = 1'b1;
    fork
      while (feeding) begin
        if (env.records.queue.size() < 2000) background_traffic(3000, 0);
        if (env.queries.queue.size() < 100) begin
          bit [143:0] qrys[$];
          make_queries(qrys, 200, env.sb.active.key_mode);
          foreach (qrys[i]) env.queries.queue.push_back(qrys[i]);
        end
        env.wait_cycles(200);
      end
    join_none
  endtask

  task stop_feeding();
    feeding = 1'b0;
    env.wait_cycles(400);
    while (env.records.queue.size() > 1) void'(env.records.queue.pop_back());
    while (env.queries.queue.size() > 1) void'(env.queries.queue.pop_back());
  endtask

  task shadow_write(int unsigned address, int unsigned data);
    env.csr.write_ok(address, data);
    env.armed = 1'b0;
  endtask

  task axil_commit_holdoff();
    int kinds = 4;
    int offsets = RACE_LAST - RACE_FIRST + 1;
    int side[4][RACE_LAST-RACE_FIRST+1];
    int unsigned held[4];
    longint rise;
    longint previous_rise;
    sre_tb_axil_order_t orders[3] = '{AXIL_TOGETHER, AXIL_AW_FIRST, AXIL_W_FIRST};

    need("landed before");
    need("landed after");
    set_rates(70, 40, 80);
    begin_test(1'b0);
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent  = 100;
    env.mem.b_delay_max      = 30;
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    env.wait_exports();
    known_reset();
    make_pool(2000, 60, 35);
    env.start_lazy();
    start_feeding();
    foreach (held[k]) held[k] = 0;
    foreach (side[k, o]) side[k][o] = -1;

    // the timer starts at a command commit
    shadow_write(reg_cfg_epoch_len, EPOCH_LENGTH);
    env.arm_write();
    env.request_swap();
    env.wait_epoch(env.sb.epoch + 1, 20000);
    previous_rise = env.sb.irq_rise_cycle;

    for (int round = 0; round < kinds * offsets; round++) begin
      int                  kind;
      int                  offset;
      int unsigned         address;
      int unsigned         value;
      int unsigned         readback;
      int unsigned         target_epoch;
      longint              target;
      longint              predicted;
      sre_tb_axil_plan_t   plan;
      sre_tb_axil_timing_t timing;
      sre_tb_placement_t   placed;
      bit                  landed_before;
      string               when;

      kind = round % kinds;
      offset = RACE_FIRST + (round / kinds + 3 * kind) % offsets;
      predicted = previous_rise + longint'(EPOCH_LENGTH);

      // next shadow set, armed unless the arm bit is the racing write
      env.wait_cycles(rng.range(300, 1500));
      if (rng.chance(50))
        for (int i = 0; i < 6; i++)
        shadow_write(reg_matrix_base + 4 * rng.below(env.matrix_words), rng.next32());
      shadow_write(reg_cfg_mode, mode_value(rng.below(4), rng.below(2), rng.range(1, 5)));
      shadow_write(reg_cfg_epoch_len, EPOCH_LENGTH);
      if (kind != 3) env.arm_write();
      case (kind)
        0: begin
          address = reg_cfg_mode;
          value   = mode_value(rng.below(4), rng.below(2), rng.range(1, 5));
        end
        1: begin
          address = reg_matrix_base + 4 * rng.below(env.matrix_words);
          value   = rng.next32();
        end
        2: begin
          address = reg_cfg_epoch_len;
          value   = EPOCH_LENGTH;
        end
        default: begin
          address = reg_ctrl;
          value   = env.ctrl_enables() | ctrl_arm;
        end
      endcase
      plan = axil_plan(orders[round%3], round % 3 == 0 ? 0 : 1 + round % 3, 0, 0);
      target = predicted + longint'(offset);
      when = $sformatf(
          "round %0d: %0s taken %0d cycles from the predicted irq rise",
          round,
          kind == 0 ? "CFG_MODE" : kind == 1 ? "a matrix word" :
                       kind == 2 ? "CFG_EPOCH_LEN" : "the arm bit",
          offset
      );
      if (env.ctl.cycle + 200 > target) begin
        env.fail($sformatf("%s: set-up ran past the commit", when));
        break;
      end

      // the bus is left to the racing write around the commit
      while (env.ctl.cycle + 80 < target) @(posedge env.ctl.clk);
      env.hold_service  = 1'b1;
      env.csr.glitch_on = 1'b1;
      while (env.ctl.cycle + 1 + longint'(plan.gap) < target) @(posedge env.ctl.clk);
      target_epoch = env.sb.epoch + 1;
      env.csr.write_plan(address, value, plan, timing);
      env.csr.glitch_on = 1'b0;
      env.wait_cycles(8);
      env.hold_service = 1'b0;
      if (kind == 3) env.armed = 1'b1;
      else env.armed = 1'b0;
      if (timing.resp != OKAY) env.fail($sformatf("%s: answered %0d", when, timing.resp));
      if (write_taken(timing) != target)
        env.fail($sformatf("%s: taken in cycle %0d, aimed at %0d", when, write_taken(timing), target
                 ));
      if (timing.response_valid > write_taken(timing) + 3) held[kind]++;

      env.wait_epoch(target_epoch, 4 * EPOCH_LENGTH);
      placed = env.placements[env.placements.size()-1];
      rise   = env.sb.irq_rise_cycle;
      if (rise != predicted)
        env.fail($sformatf(
                 "%s: irq rose in cycle %0d, one epoch length after %0d is %0d",
                 when,
                 rise,
                 previous_rise,
                 predicted
                 ));
      previous_rise = rise;
      landed_before = kind == 3 ? placed.armed : !placed.armed;
      if (!placed.explained)
        env.fail($sformatf("%s: no order of the writes explains the commit", when));
      side[kind][offset-RACE_FIRST] = landed_before ? 0 : 1;
      reach(landed_before ? "landed before" : "landed after");
      $display("[%0d] axil_commit_holdoff %s, answered %0d cycles after it, landed %0s the load",
               env.ctl.cycle, when, timing.response_valid - write_taken(timing),
               landed_before ? "before" : "after");

      // nothing lost
      if (kind == 3) begin
        env.csr.read_ok(reg_status, readback);
        if (((readback & status_armed) != 0) != env.sb.armed)
          env.fail($sformatf(
                   "%s: STATUS.armed %0d, expected %0d",
                   when,
                   (readback & status_armed) != 0,
                   env.sb.armed
                   ));
      end else begin
        env.csr.read_ok(address, readback);
        if (readback != (kind == 0 ? mode_stored(value) : value))
          env.fail(
              $sformatf(
              "%s: register 0x%03h reads 0x%08h, 0x%08h written", when, address, readback, value));
      end
    end

    // one cut per kind, with both sides seen
    for (int k = 0; k < kinds; k++) begin
      string line;
      int    last_before;
      int    first_after;
      last_before = RACE_FIRST - 1;
      first_after = RACE_LAST + 1;
      line = "";
      for (int o = 0; o < offsets; o++) begin
        line = {line, side[k][o] < 0 ? "-" : side[k][o] == 0 ? "B" : "A"};
        if (side[k][o] == 0) last_before = RACE_FIRST + o;
        if (side[k][o] == 1 && first_after > RACE_FIRST + o) first_after = RACE_FIRST + o;
      end
      $display("[%0d] axil_commit_holdoff kind %0d, offsets %0d to %0d: %s, %0d writes held off",
               env.ctl.cycle, k, RACE_FIRST, RACE_LAST, line, held[k]);
      if (last_before > first_after)
        env.fail($sformatf("kind %0d: a write landed before the load after one that landed after", k
                 ));
      if (last_before < RACE_FIRST || first_after > RACE_LAST)
        env.fail($sformatf("kind %0d: the offsets did not straddle the load", k));
    end

    // timer off, then the last epoch closes by command
    shadow_write(reg_cfg_epoch_len, 0);
    env.arm_write();
    while (env.sb.active.epoch_length != 0) env.wait_cycles(100);
    stop_feeding();
    $display("[%0d] axil_commit_holdoff: monitor saw %s", env.ctl.cycle, monitor.summary());
    env.finish_lazy(kinds * offsets, 1000, "axil_commit_holdoff");
  endtask

  // ---------------------------------------------------------------------------
  // axil_misaligned_shadow
  // ---------------------------------------------------------------------------
  // Timer commits as in axil_commit_holdoff, each after an armed shadow set.
  // A write to a byte address inside CFG_MODE, CFG_EPOCH_LEN or a matrix word,
  // one to three bytes past the word, races each commit at the same offsets,
  // with its response held for up to 24 cycles. It is not a shadow write, so
  // it must be answered with SLVERR three cycles after it was taken, and the
  // arm bit and the word must be left as they were. Every commit must then
  // be armed and load the set, and the scoreboard must have checked every
  // such write.
  task axil_misaligned_shadow();
    int kinds = 3;
    int offsets = RACE_LAST - RACE_FIRST + 1;
    longint rise;
    longint previous_rise;
    longint checked_before;
    sre_tb_axil_order_t orders[3] = '{AXIL_TOGETHER, AXIL_AW_FIRST, AXIL_W_FIRST};

    need("before the commit");
    need("after the commit");
    set_rates(70, 40, 80);
    begin_test(1'b0);
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent  = 100;
    env.mem.b_delay_max      = 30;
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    env.wait_exports();
    known_reset();
    make_pool(2000, 60, 35);
    env.start_lazy();
    start_feeding();
    checked_before = env.sb.misaligned_writes;

    // the timer starts at a command commit
    shadow_write(reg_cfg_epoch_len, EPOCH_LENGTH);
    env.arm_write();
    env.request_swap();
    env.wait_epoch(env.sb.epoch + 1, 20000);
    previous_rise = env.sb.irq_rise_cycle;

    for (int round = 0; round < kinds * offsets; round++) begin
      int                  kind;
      int                  offset;
      int unsigned         word;
      int unsigned         address;
      int unsigned         value;
      int unsigned         original;
      int unsigned         readback;
      int unsigned         target_epoch;
      longint              target;
      longint              predicted;
      sre_tb_axil_plan_t   plan;
      sre_tb_axil_timing_t timing;
      sre_tb_placement_t   placed;
      string               when;

      kind = round % kinds;
      offset = RACE_FIRST + (round / kinds + 4 * kind) % offsets;
      predicted = previous_rise + longint'(EPOCH_LENGTH);

      // next shadow set, armed
      env.wait_cycles(rng.range(300, 1500));
      if (rng.chance(50))
        for (int i = 0; i < 6; i++)
        shadow_write(reg_matrix_base + 4 * rng.below(env.matrix_words), rng.next32());
      shadow_write(reg_cfg_mode, mode_value(rng.below(4), rng.below(2), rng.range(1, 5)));
      shadow_write(reg_cfg_epoch_len, EPOCH_LENGTH);
      env.arm_write();
      case (kind)
        0: word = reg_cfg_mode;
        1: word = reg_matrix_base + 4 * rng.below(env.matrix_words);
        default: word = reg_cfg_epoch_len;
      endcase
      env.csr.read_ok(word, original);
      address = word + rng.range(1, 3);
      value = ~original;
      plan = axil_plan(orders[round%3], round % 3 == 0 ? 0 : 1 + round % 3, rng.below(25), 0);
      target = predicted + longint'(offset);
      when = $sformatf(
          "round %0d: write to 0x%03h taken %0d cycles from the predicted irq rise",
          round,
          address,
          offset
      );
      if (env.ctl.cycle + 200 > target) begin
        env.fail($sformatf("%s: set-up ran past the commit", when));
        break;
      end

      // the bus is left to the racing write around the commit
      while (env.ctl.cycle + 80 < target) @(posedge env.ctl.clk);
      env.hold_service  = 1'b1;
      env.csr.glitch_on = 1'b1;
      while (env.ctl.cycle + 1 + longint'(plan.gap) < target) @(posedge env.ctl.clk);
      target_epoch = env.sb.epoch + 1;
      env.csr.write_plan(address, value, plan, timing);
      env.csr.glitch_on = 1'b0;
      env.wait_cycles(8);
      env.hold_service = 1'b0;
      if (timing.resp != SLVERR) env.fail($sformatf("%s: answered %0d", when, timing.resp));
      if (write_taken(timing) != target)
        env.fail($sformatf("%s: taken in cycle %0d, aimed at %0d", when, write_taken(timing), target
                 ));
      if (timing.response_valid != write_taken(timing) + 3)
        env.fail($sformatf(
                 "%s: answered in cycle %0d, three cycles after cycle %0d expected",
                 when,
                 timing.response_valid,
                 write_taken(
                     timing
                 )
                 ));

      env.wait_epoch(target_epoch, 4 * EPOCH_LENGTH);
      placed = env.placements[env.placements.size()-1];
      rise   = env.sb.irq_rise_cycle;
      if (rise != predicted)
        env.fail($sformatf(
                 "%s: irq rose in cycle %0d, one epoch length after %0d is %0d",
                 when,
                 rise,
                 previous_rise,
                 predicted
                 ));
      previous_rise = rise;
      if (!placed.armed) env.fail($sformatf("%s: the commit was not armed", when));
      if (!placed.explained)
        env.fail($sformatf("%s: no order of the writes explains the commit", when));
      reach(write_taken(timing) + 2 < rise - 2 ? "before the commit" : "after the commit");
      env.csr.read_ok(word, readback);
      if (readback != original)
        env.fail($sformatf(
                 "%s: register 0x%03h reads 0x%08h, 0x%08h before", when, word, readback, original
                 ));
    end

    if (env.sb.misaligned_writes - checked_before != longint'(kinds * offsets))
      env.fail($sformatf(
               "the scoreboard checked %0d misaligned writes, %0d were made",
               env.sb.misaligned_writes - checked_before,
               kinds * offsets
               ));
    foreach (required[i])
      if (!reached.exists(required[i])) env.fail($sformatf("check '%s' never ran", required[i]));

    // timer off, then the last epoch closes by command
    shadow_write(reg_cfg_epoch_len, 0);
    env.arm_write();
    while (env.sb.active.epoch_length != 0) env.wait_cycles(100);
    stop_feeding();
    $display("[%0d] axil_misaligned_shadow: monitor saw %s", env.ctl.cycle, monitor.summary());
    env.finish_lazy(kinds * offsets, 1000, "axil_misaligned_shadow");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"axil_write_order", "axil_back_to_back", "axil_resp_hold",
                        "axil_read_write_race", "axil_first_cycle", "axil_commit_holdoff",
                        "axil_misaligned_shadow"};
  endfunction

  virtual task run(string name);
    case (name)
      "axil_write_order":       axil_write_order();
      "axil_back_to_back":      axil_back_to_back();
      "axil_resp_hold":         axil_resp_hold();
      "axil_read_write_race":   axil_read_write_race();
      "axil_first_cycle":       axil_first_cycle();
      "axil_commit_holdoff":    axil_commit_holdoff();
      "axil_misaligned_shadow": axil_misaligned_shadow();
      default:                  $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
