// =============================================================================
// sre_tb_tests.svh : top-level tests
// =============================================================================

typedef enum int {
  LENGTHS_TYPICAL,
  LENGTHS_WIDE
} sre_tb_lengths_t;

class sre_tb_tests;
  sre_tb_env    env;
  sre_tb_rng    rng;
  sre_tb_flow_t pool[$];

  function new(sre_tb_env env, longint unsigned seed);
    this.env = env;
    rng = new(seed ^ 64'h7E57);
  endfunction

  // ---------------------------------------------------------------------------
  // Responses by tag
  // ---------------------------------------------------------------------------
  // every response by tag, for the checks that do not need the model
  bit         response_monitor_started;
  bit [127:0] tagged_responses[bit      [15:0]];

  task response_loop();
    forever begin
      @(posedge env.ctl.clk);
      if (env.sink.vif.tvalid && env.sink.vif.tready)
        tagged_responses[env.sink.vif.tdata[15:0]] = env.sink.vif.tdata;
    end
  endtask

  task response_monitor();
    if (response_monitor_started) return;
    response_monitor_started = 1'b1;
    fork
      response_loop();
    join_none
  endtask

  task wait_response(bit [15:0] tag);
    int unsigned waited;
    waited = 0;
    forever begin
      if (tagged_responses.exists(tag) != 0) break;
      @(posedge env.ctl.clk);
      if (++waited > 1000) $fatal(1, "no response seen for tag %04h", tag);
    end
  endtask

  // estimate, found and flag of a response against independent expectations
  function void expect_response(string what, bit [127:0] response, bit found, bit flag,
                                longint unsigned estimate);
    if (response[56] !== found || response[57] !== flag || response[55:16] !== 40'(estimate))
      env.fail($sformatf(
               "%s: response found %0d flag %0d estimate %0d, expected found %0d flag %0d estimate %0d",
               what,
               response[56],
               response[57],
               response[55:16],
               found,
               flag,
               estimate
               ));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Flows draw their addresses from a smaller pool, so that source and
  // destination modes and the /64 prefix mode see keys shared by many flows.
  function void make_pool(int unsigned flows, int unsigned v4_percent, int unsigned v6_percent);
    bit [127:0] addresses[$];
    int unsigned address_count;
    pool.delete();
    address_count = flows / 3 + 2;
    for (int i = 0; i < address_count; i++) addresses.push_back(rng.next128());
    for (int i = 0; i < flows; i++) begin
      sre_tb_flow_t flow;
      int unsigned  pick;
      flow.src = addresses[rng.skewed(address_count)];
      flow.dst = addresses[rng.below(address_count)];
      if (rng.chance(30)) flow.src[63:0] = rng.next64();
      flow.sport = 16'(rng.next32());
      flow.dport = rng.chance(50) ? 16'(rng.range(1, 1024)) : 16'(rng.next32());
      flow.proto = rng.chance(80) ? (rng.chance(50) ? 8'd6 : 8'd17) : 8'(rng.next32());
      pick = rng.below(100);
      if (pick < v4_percent) flow.version = 4'd4;
      else if (pick < v4_percent + v6_percent) flow.version = 4'd6;
      else begin
        flow.version = 4'(rng.next32());
        if (flow.version == 4'd4 || flow.version == 4'd6) flow.version = 4'd0;
      end
      pool.push_back(flow);
    end
  endfunction

  function bit [15:0] draw_length(sre_tb_lengths_t kind);
    int unsigned pick;
    pick = rng.below(100);
    if (kind == LENGTHS_WIDE) begin
      if (pick < 3) return 16'd0;
      if (pick < 6) return 16'hFFFF;
      if (pick < 12) return 16'(rng.range(1, 39));
      if (pick < 20) return 16'(rng.range(1501, 65534));
      if (pick < 30) return 16'(64 * rng.range(1, 23));
    end
    if (pick < 45) return 16'(rng.range(40, 100));
    return 16'(rng.range(40, 1500));
  endfunction

  // IPv4 records carry noise in the unused upper address bits
  function bit [383:0] make_record(int unsigned index, sre_tb_lengths_t kind);
    sre_tb_flow_t flow;
    flow = pool[index];
    if (flow.version == 4'd4) begin
      flow.src[127:32] = {rng.next32(), rng.next64()};
      flow.dst[127:32] = {rng.next32(), rng.next64()};
    end
    return record_pack(flow, draw_length(kind), {4'(rng.next32()), rng.next64()});
  endfunction

  function void make_records(ref bit [383:0] recs[$], input int unsigned count,
                             sre_tb_lengths_t kind);
    recs.delete();
    for (int i = 0; i < count; i++) recs.push_back(make_record(rng.skewed(pool.size()), kind));
  endfunction

  // keys of pool flows under the active key mode, popular and rare ones, and
  // some unseen keys
  function void make_queries(ref bit [143:0] qrys[$], input int unsigned count, int key_mode);
    qrys.delete();
    for (int i = 0; i < count; i++) begin
      bit [127:0] key;
      int unsigned pick;
      pick = rng.below(100);
      if (pick < 50)
        key = record_key(make_record(rng.skewed(pool.size()), LENGTHS_TYPICAL), key_mode);
      else if (pick < 85)
        key = record_key(make_record(rng.below(pool.size()), LENGTHS_TYPICAL), key_mode);
      else key = rng.next128();
      qrys.push_back(env.make_query(key));
    end
  endfunction

  // Random matrices, where often only the low bits of each heavy index vary,
  // so that fewer buckets serve the pool and evictions become frequent.
  function sre_tb_matrix_t random_density_matrix();
    sre_tb_matrix_t words;
    int unsigned    width;
    words = env.random_matrix();
    if (rng.chance(40)) begin
      width = rng.range(3, 8);
      for (int c = 0; c < int'(env.light_column(0)); c++)
      if (c % env.heavy_bits >= width) for (int w = 0; w < 4; w++) words[4*c+w] = 32'h0;
    end
    return words;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed evictions
  // ---------------------------------------------------------------------------
  function bit same_bucket_set(bit [127:0] first, bit [127:0] second);
    sre_tb_matrix_t words;
    words = env.epoch_matrix[env.sb.epoch];
    for (int c = 0; c < int'(env.light_column(0)); c++) begin
      bit [127:0] column;
      column = {words[4*c+3], words[4*c+2], words[4*c+1], words[4*c]};
      if (^(first & column) != ^(second & column)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Draws IPv4 flows until count of them have distinct 5-tuple keys in the
  // bucket set of the first. The heavy columns must be sparse.
  function void same_set_flows(ref sre_tb_flow_t flows[$], input int unsigned count);
    bit          [127:0] keys  [$];
    int unsigned         draws;

    flows.delete();
    draws = 0;
    while (flows.size() < count) begin
      sre_tb_flow_t         flow;
      bit           [127:0] key;
      bit                   fits;
      if (++draws > 100000) $fatal(1, "no %0d keys share a bucket set", count);
      flow.src     = rng.next128();
      flow.dst     = rng.next128();
      flow.sport   = 16'(rng.next32());
      flow.dport   = 16'(rng.next32());
      flow.proto   = rng.chance(50) ? 8'd6 : 8'd17;
      flow.version = 4'd4;
      key          = record_key(record_pack(flow, 16'd0, '0), 0);
      fits         = keys.size() == 0 || same_bucket_set(keys[0], key);
      foreach (keys[i]) if (keys[i] == key) fits = 1'b0;
      if (fits) begin
        keys.push_back(key);
        flows.push_back(flow);
      end
    end
  endfunction

  // Records for an empty bank in the IPv4 5-tuple mode that evict evictions
  // times. One record of each of T keys fills a bucket set, so every bucket
  // holds the same vote+ and each charge lands on sub-table 0. Two more keys
  // then take turns sending λ records of the same length, and every turn
  // evicts the entry that the previous one installed. Each record after the
  // fill makes one light update. The length must not be zero in byte mode.
  function void eviction_records(ref bit [383:0] recs[$], input int unsigned evictions,
                                 bit [15:0] length);
    sre_tb_flow_t flows[$];
    sre_tb_flow_t flow;
    int unsigned challenger;
    int unsigned lambda;

    if (env.active_key_mode != 0) $fatal(1, "directed evictions need key mode 0");
    lambda = 1 << env.active_lambda_log2;
    same_set_flows(flows, env.heavy_tables + 2);
    recs.delete();

    // fill
    for (int t = 0; t < int'(env.heavy_tables); t++) begin
      flow = flows[t];
      recs.push_back(directed_record(flow, length));
    end

    // turns of λ charges
    for (int e = 0; e < int'(evictions); e++) begin
      challenger = env.heavy_tables + e % 2;
      flow = flows[challenger];
      for (int r = 0; r < int'(lambda); r++) recs.push_back(directed_record(flow, length));
    end
  endfunction

  // runs the directed records alone and checks their evictions on the model
  task run_evictions(int unsigned evictions, bit [15:0] length);
    bit              [383:0] recs      [$];
    bit              [143:0] no_queries[$];
    longint unsigned         start;
    longint unsigned         made;

    env.sb.flush();
    start = sre_model_counter(CNT_EVICTIONS);
    eviction_records(recs, evictions, length);
    env.run_traffic(recs, no_queries);
    env.sb.flush();
    made = sre_model_counter(CNT_EVICTIONS) - start;
    if (made != 64'(evictions))
      env.fail($sformatf("directed records made %0d evictions, expected %0d", made, evictions));
  endtask

  function bit [383:0] directed_record(sre_tb_flow_t flow, bit [15:0] length);
    flow.src[127:32] = {rng.next32(), rng.next64()};
    flow.dst[127:32] = {rng.next32(), rng.next64()};
    return record_pack(flow, length, {4'(rng.next32()), rng.next64()});
  endfunction

  task set_rates(int unsigned record_percent, int unsigned query_percent,
                 int unsigned ready_percent);
    env.records.rate_percent = record_percent;
    env.records.pause_permille = record_percent < 100 ? 2 : 0;
    env.queries.rate_percent = query_percent;
    env.sink.ready_percent = ready_percent;
  endtask

  task random_rates();
    set_rates(rng.range(40, 100), rng.range(5, 100), rng.range(20, 100));
    env.mem.aw_ready_percent = rng.range(20, 100);
    env.mem.w_ready_percent  = rng.range(40, 100);
    env.mem.b_delay_max      = rng.range(0, 80);
  endtask

  // one epoch of traffic in the active mode
  task epoch(int unsigned record_count, int unsigned query_count, sre_tb_lengths_t kind);
    bit [383:0] recs[$];
    bit [143:0] qrys[$];
    make_records(recs, record_count, kind);
    make_queries(qrys, query_count, env.active_key_mode);
    env.run_traffic(recs, qrys);
  endtask

  task stage(int key_mode, int count_mode, int lambda_log2, bit light);
    env.write_mode(key_mode, count_mode, lambda_log2);
    env.arm();
    if (light != env.light_enable) env.write_enables(1'b1, light);
  endtask

  // ---------------------------------------------------------------------------
  // smoke
  // ---------------------------------------------------------------------------
  task smoke();
    set_rates(70, 60, 70);
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(60, 80, 10);
    epoch(400, 40, LENGTHS_TYPICAL);
    env.check_counters();
    env.command_swap();
    env.finish(2, 40, "smoke");
  endtask

  // ---------------------------------------------------------------------------
  // key_modes
  // ---------------------------------------------------------------------------
  task key_modes();
    set_rates(80, 50, 60);
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(400, 55, 35);
    for (int mode = 0; mode < 4; mode++) begin
      epoch(2500, 150, LENGTHS_TYPICAL);
      env.check_counters();
      if (mode < 3) stage(mode + 1, mode % 2, 1 + rng.below(5), rng.chance(50));
      env.command_swap();
    end
    env.finish(5, 600, "key_modes");
  endtask

  // ---------------------------------------------------------------------------
  // count_modes
  // ---------------------------------------------------------------------------
  task count_modes();
    set_rates(90, 40, 70);
    env.bring_up(env.random_matrix(), 2, 0, 3, 1'b1);
    make_pool(1500, 50, 45);
    epoch(5000, 200, LENGTHS_WIDE);
    env.check_counters();
    stage(2, 1, 3, 1'b1);
    env.command_swap();
    epoch(5000, 200, LENGTHS_WIDE);
    env.check_counters();
    stage(0, 1, 2, 1'b1);
    env.command_swap();
    epoch(4000, 200, LENGTHS_WIDE);
    env.check_counters();
    stage(0, 0, 2, 1'b1);
    env.command_swap();
    env.finish(4, 600, "count_modes");
  endtask

  // ---------------------------------------------------------------------------
  // heavy_rules
  // ---------------------------------------------------------------------------
  // Heavy columns are zero apart from bit 0 of index 0 and of index T/2, so
  // every key falls into one of a few bucket sets and install, match, charge
  // and eviction all happen within a small key pool. Each epoch opens with
  // directed evictions, because the skewed draw alone often leaves the
  // entries at λ = 32 in packet mode too heavy to evict.
  task heavy_rules();
    sre_tb_matrix_t  words;
    longint unsigned evictions_before;
    longint unsigned evictions_after;
    int unsigned     needed;
    int              lambdas          [3] = '{1, 2, 5};

    set_rates(100, 100, 50);
    words = env.random_matrix();
    for (int c = 0; c < int'(env.light_column(0)); c++)
      for (int w = 0; w < 4; w++)
        words[4*c+w] = (c == 0 || c == int'(env.heavy_column(env.heavy_tables / 2))) ?
            rng.next32() : 32'h0;
    env.bring_up(words, 0, 0, lambdas[0], 1'b1);
    make_pool(24, 100, 0);

    for (int step = 0; step < 6; step++) begin
      needed = env.active_count_mode == 0 && env.active_lambda_log2 == 5 ? 4 : 1;
      env.read_counter(CNT_EVICTIONS, evictions_before);
      run_evictions(needed, 16'(rng.range(40, 1500)));
      epoch(3000, 150, step % 2 == 1 ? LENGTHS_WIDE : LENGTHS_TYPICAL);
      env.check_counters();
      env.read_counter(CNT_EVICTIONS, evictions_after);
      $display("[%0d] heavy_rules epoch %0d (count mode %0d, lambda log2 %0d): %0d evictions",
               env.ctl.cycle, env.sb.epoch, env.active_count_mode, env.active_lambda_log2,
               evictions_after - evictions_before);
      if (evictions_after - evictions_before < 64'(needed))
        env.fail($sformatf(
                 "%0d evictions in epoch %0d, test needs %0d",
                 evictions_after - evictions_before,
                 env.sb.epoch,
                 needed
                 ));
      if (step < 5) stage(0, (step + 1) % 2, lambdas[(step+1)/2], 1'b1);
      env.command_swap();
    end
    env.finish(7, 800, "heavy_rules");
  endtask

  // ---------------------------------------------------------------------------
  // install_flag
  // ---------------------------------------------------------------------------
  // Heavy indices are zero except bit 0 of sub-table 3. Keys K1 to K5 share all
  // four buckets and K6 differs in sub-table 3 only. K1 to K4 fill the shared
  // buckets, K5 twice evicts K1 at λ = 2 and takes sub-table 0 with its flag
  // set, and K6 then installs into its empty sub-table 3 bucket below that
  // flagged entry, so its flag must be set. A query for K6 follows.
  task install_flag();
    sre_tb_matrix_t         words;
    bit             [127:0] column;
    bit             [383:0] recs      [$];
    bit             [383:0] none      [$];
    bit             [143:0] qrys      [$];
    bit             [143:0] no_queries[$];
    int unsigned            shared    [$];
    int unsigned            apart     [$];

    env.require_default_size("install_flag");
    set_rates(100, 100, 80);
    words = env.random_matrix();
    for (int c = 0; c < 44; c++) for (int w = 0; w < 4; w++) if (c != 33) words[4*c+w] = 32'h0;
    column = {words[4*33+3], words[4*33+2], words[4*33+1], words[4*33]};
    env.bring_up(words, 0, 0, 1, 1'b1);

    make_pool(64, 100, 0);
    foreach (pool[i]) begin
      if (^(record_key(make_record(i, LENGTHS_TYPICAL), 0) & column)) apart.push_back(i);
      else shared.push_back(i);
    end
    if (shared.size() < 5 || apart.size() < 1) $fatal(1, "key pool does not split");

    for (int i = 0; i < 4; i++) recs.push_back(make_record(shared[i], LENGTHS_TYPICAL));
    recs.push_back(make_record(shared[4], LENGTHS_TYPICAL));
    recs.push_back(make_record(shared[4], LENGTHS_TYPICAL));
    recs.push_back(make_record(apart[0], LENGTHS_TYPICAL));
    env.run_traffic(recs, no_queries);
    for (int i = 0; i < 6; i++)
      qrys.push_back(env.make_query(
                     record_key(make_record(i < 5 ? shared[i] : apart[0], LENGTHS_TYPICAL), 0)));
    env.run_traffic(none, qrys);
    env.command_swap();
    env.finish(2, 6, "install_flag");
  endtask

  // ---------------------------------------------------------------------------
  // random_100k
  // ---------------------------------------------------------------------------
  // Eight epochs, one per key mode and count mode in random order, each with
  // at least 12,500 records, random rates, λ and light area.
  task random_100k();
    int order     [8];
    bit light;
    bit light_seen[2];

    foreach (order[i]) order[i] = i;
    for (int i = 7; i > 0; i--) begin
      int j;
      int t;
      j = rng.below(i + 1);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end

    random_rates();
    env.bring_up(random_density_matrix(), order[0] / 2, order[0] % 2, rng.range(1, 5), 1'b1);
    for (int e = 0; e < 8; e++) begin
      make_pool(rng.range(300, 40000), rng.range(30, 70), rng.range(20, 50));
      random_rates();
      epoch(rng.range(12500, 14000), rng.range(200, 1000),
            env.active_count_mode == 1 ? LENGTHS_WIDE : LENGTHS_TYPICAL);
      env.check_counters();

      // the light area goes out at least once per count mode
      light = !light_seen[env.active_count_mode] || rng.chance(50);
      light_seen[env.active_count_mode] = 1'b1;
      if (e < 7) begin
        if (rng.chance(50)) env.write_matrix(random_density_matrix());
        env.write_mode(order[e+1] / 2, order[e+1] % 2, rng.range(1, 5));
        env.arm();
      end
      if (light != env.light_enable) env.write_enables(1'b1, light);
      env.command_swap();
    end
    if (env.sb.records_accepted < 100000)
      env.fail($sformatf("only %0d records sent", env.sb.records_accepted));
    env.finish(9, 1600, "random_100k");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  // A test group extends this class and overrides both methods for its own
  // tests.
  virtual function bit has(string name);
    return name inside {"smoke", "key_modes", "count_modes", "heavy_rules", "random_100k",
                        "install_flag"};
  endfunction

  virtual task run(string name);
    case (name)
      "smoke":        smoke();
      "key_modes":    key_modes();
      "count_modes":  count_modes();
      "heavy_rules":  heavy_rules();
      "random_100k":  random_100k();
      "install_flag": install_flag();
      default:        $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
