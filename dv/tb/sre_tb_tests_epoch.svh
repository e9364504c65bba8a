// =============================================================================
// sre_tb_tests_epoch.svh : top-level tests of epochs, swaps, configuration and queries
// =============================================================================

// one bucket of the query_evict predictor
typedef struct {
  bit              valid;
  bit [127:0]      key;
  longint unsigned vote_plus;
  longint unsigned vote_minus;
} sre_tb_slot_t;

class sre_tb_tests_epoch extends sre_tb_tests;

  localparam real CLOCK_HZ = 384.0e6;

  // kinds of a query placed behind a record in query_evict
  localparam int AIM_VICTIM = 1;
  localparam int AIM_INSTALLED = 2;
  localparam int AIM_MATCHED = 3;
  localparam int AIM_CHARGED = 4;

  bit feeding;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Both sources offer a beat in every cycle and the sink never stalls.
  task saturate(bit queries_on);
    set_rates(100, queries_on ? 100 : 0, 100);
    env.records.pause_permille = 0;
    env.sink.stall_permille    = 0;
  endtask

  task push_records(int unsigned count, sre_tb_lengths_t kind);
    bit [383:0] recs[$];
    make_records(recs, count, kind);
    foreach (recs[i]) env.records.queue.push_back(recs[i]);
  endtask

  // query keys of the active and of the shadow key mode, so that queries
  // around a mode change find keys of either epoch
  task push_queries(int unsigned count);
    bit [143:0] qrys[$];
    make_queries(qrys, count, env.sb.active.key_mode);
    foreach (qrys[i]) begin
      if (rng.chance(40)) begin
        bit [127:0] key;
        key = record_key(make_record(rng.skewed(pool.size()), LENGTHS_TYPICAL),
                         env.sb.shadow.key_mode);
        qrys[i] = env.make_query(key);
      end
      env.queries.queue.push_back(qrys[i]);
    end
  endtask

  // keeps both sources busy in the background until feeding is cleared
  task start_feeding(int unsigned record_floor, int unsigned query_floor);
    feeding = 1'b1;
    fork
      while (feeding) begin
        if (env.records.queue.size() < record_floor)
          push_records(record_floor,
                       env.sb.active.count_mode == 1 ? LENGTHS_WIDE : LENGTHS_TYPICAL);
        if (env.queries.queue.size() < query_floor) push_queries(query_floor);
        env.wait_cycles(200);
      end
    join_none
  endtask

  task stop_feeding();
    feeding = 1'b0;
    env.wait_cycles(400);
    drain_sources();
  endtask

  // drops what the sources still hold, apart from a beat on offer
  function void drain_sources();
    while (env.records.queue.size() > 1) void'(env.records.queue.pop_back());
    while (env.queries.queue.size() > 1) void'(env.queries.queue.pop_back());
  endfunction

  // rate over the window that just ended, in records per cycle and per second
  function void report_rate(string name, int unsigned need);
    real per_cycle;
    per_cycle = real'(env.sb.rate_records) / real'(env.sb.rate_cycles);
    $display(
        "[%0d] %s: %0d records in %0d cycles, %.5f records per cycle, %.1f million records per second at 384 MHz, fewest in 16 cycles %0d (need %0d), %0d queries (%.5f per cycle), %0d cycles without a record offered, %0d offered but not taken",
        env.ctl.cycle, name, env.sb.rate_records, env.sb.rate_cycles, per_cycle,
        per_cycle * CLOCK_HZ / 1.0e6, env.sb.rate_worst, need, env.sb.rate_queries,
        real'(env.sb.rate_queries) / real'(env.sb.rate_cycles), env.sb.rate_gaps, env.sb.rate_lost);
    if (env.sb.rate_cycles < 100000)
      env.fail($sformatf("rate window of %0d cycles, 100000 needed", env.sb.rate_cycles));
    if (env.sb.rate_gaps != 0)
      env.fail($sformatf("record source idle in %0d cycles of the window", env.sb.rate_gaps));
    if (env.sb.rate_records * 16 < env.sb.rate_cycles * longint'(need))
      env.fail($sformatf(
               "record rate %0d in %0d cycles is below %0d of 16",
               env.sb.rate_records,
               env.sb.rate_cycles,
               need
               ));
    if (env.sb.rate_violations != 0)
      env.fail($sformatf(
               "%0d runs of 16 cycles with fewer than %0d records", env.sb.rate_violations, need));
  endfunction

  task wait_records(longint count, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (env.sb.records_accepted < count) begin
      env.wait_cycles(1);
      if (++waited > limit) $fatal(1, "only %0d records accepted", env.sb.records_accepted);
    end
  endtask

  // ---------------------------------------------------------------------------
  // qry_saturated
  // ---------------------------------------------------------------------------
  // Both ports offer a beat in every cycle for more than 100,000 cycles. Query
  // order and every response are checked by the scoreboard, and the record
  // rate must reach 15 of 16 over the window and in every run of 16 cycles.
  task qry_saturated();
    saturate(1'b1);
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(2000, 85, 10);
    push_records(110000, LENGTHS_TYPICAL);
    push_queries(7400);

    wait_records(1, 5000);
    env.wait_cycles(32);
    env.sb.rate_start(15);
    env.wait_cycles(100016);
    env.sb.rate_stop();
    if (env.records.queue.size() == 0 || env.queries.queue.size() == 0)
      env.fail("a source ran dry inside the rate window");
    if (env.sb.rate_queries * 32 < env.sb.rate_cycles)
      env.fail(
          $sformatf(
          "query port took only %0d queries in %0d cycles", env.sb.rate_queries, env.sb.rate_cycles
          ));
    report_rate("qry_saturated", 15);

    drain_sources();
    env.command_swap();
    env.finish(2, 6000, "qry_saturated");
  endtask

  // ---------------------------------------------------------------------------
  // rec_idle_rate
  // ---------------------------------------------------------------------------
  // Query port idle and record port saturated: a record must be taken in
  // every cycle of the window. Queries afterwards check the state.
  task rec_idle_rate();
    bit [383:0] none[$];
    bit [143:0] qrys[$];

    saturate(1'b0);
    env.bring_up(env.random_matrix(), 2, 1, 3, 1'b1);
    make_pool(3000, 60, 35);
    push_records(100200, LENGTHS_WIDE);

    wait_records(1, 5000);
    env.sb.rate_start(16);
    env.wait_cycles(100016);
    env.sb.rate_stop();
    if (env.records.queue.size() == 0) env.fail("record source ran dry inside the rate window");
    if (env.sb.rate_queries != 0) env.fail("query taken in a window without queries");
    report_rate("rec_idle_rate", 16);

    env.wait_quiet(20000);
    set_rates(70, 100, 70);
    make_queries(qrys, 300, env.active_key_mode);
    env.run_traffic(none, qrys);
    env.command_swap();
    env.finish(2, 300, "rec_idle_rate");
  endtask

  // ---------------------------------------------------------------------------
  // rsp_stall
  // ---------------------------------------------------------------------------
  // m_axis_rsp_tready is held low for 10,000 cycles while both sources offer
  // a beat in every cycle. The record port may lose only one cycle per query
  // taken, and no more queries are taken than credits were free.
  task rsp_stall();
    longint outstanding;
    longint responses;

    saturate(1'b1);
    env.bring_up(env.random_matrix(), 0, 0, 2, 1'b1);
    make_pool(1500, 90, 5);
    push_records(40000, LENGTHS_TYPICAL);
    push_queries(2600);

    wait_records(1, 5000);
    env.wait_cycles(5000);
    env.sink.hold = 1'b1;
    env.wait_cycles(1);
    outstanding = env.sb.outstanding_queries();
    responses   = env.sb.responses_seen;
    env.sb.rate_start(0);
    env.wait_cycles(10000);
    env.sb.rate_stop();
    $display(
        "[%0d] rsp_stall: %0d responses due at the stall, %0d queries taken and %0d records in %0d stalled cycles, record port lost %0d cycles, %0d without a record offered",
        env.ctl.cycle, outstanding, env.sb.rate_queries, env.sb.rate_records, env.sb.rate_cycles,
        env.sb.rate_lost, env.sb.rate_gaps);
    if (env.sb.responses_seen != responses) env.fail("response taken while tready was low");
    if (env.sb.rate_gaps != 0)
      env.fail($sformatf("record source idle in %0d stalled cycles", env.sb.rate_gaps));
    if (outstanding + env.sb.rate_queries > 4)
      env.fail($sformatf(
               "%0d queries taken during the stall with %0d responses already due",
               env.sb.rate_queries,
               outstanding
               ));
    if (env.sb.rate_queries == 0 && outstanding < 4)
      env.fail("no query taken during the stall although credits were free");
    // a query taken just before the window may cost its cycle inside it
    if (env.sb.rate_lost > env.sb.rate_queries + 1)
      env.fail($sformatf(
               "record port lost %0d cycles during the stall with %0d queries taken",
               env.sb.rate_lost,
               env.sb.rate_queries
               ));
    if (env.queries.queue.size() == 0) env.fail("query source ran dry during the stall");

    env.sink.hold = 1'b0;
    env.wait_cycles(3000);
    drain_sources();
    env.command_swap();
    env.finish(2, 400, "rsp_stall");
  endtask

  // ---------------------------------------------------------------------------
  // query_evict
  // ---------------------------------------------------------------------------
  // All heavy columns are zero, so every key owns bucket 0 of all four
  // sub-tables, and a small key pool keeps installing, matching, charging and
  // evicting there. A predictor of that bucket set picks, for some records, a
  // query for the key it evicts, the key it installs or matches, or the key it
  // charges. The query is offered together with the record, so that both are
  // taken in the same cycle (record first), or in the cycle after it with the
  // record port held. The model's own response confirms every eviction aimed
  // at.
  local sre_tb_slot_t slots[4];

  local function void predictor_clear();
    foreach (slots[t]) begin
      slots[t].valid      = 1'b0;
      slots[t].key        = '0;
      slots[t].vote_plus  = 0;
      slots[t].vote_minus = 0;
    end
  endfunction

  // applies one record, returns the outcome and the key it displaced or charged
  local function int predict(bit [127:0] key, longint unsigned increment, int lambda_log2,
                             output bit [127:0] other);
    int smallest;
    other = '0;
    foreach (slots[t]) begin
      if (slots[t].valid && slots[t].key == key) begin
        slots[t].vote_plus += increment;
        return AIM_MATCHED;
      end
    end
    foreach (slots[t]) begin
      if (!slots[t].valid) begin
        slots[t].valid      = 1'b1;
        slots[t].key        = key;
        slots[t].vote_plus  = increment;
        slots[t].vote_minus = 0;
        return AIM_INSTALLED;
      end
    end
    smallest = 0;
    for (int t = 1; t < 4; t++) if (slots[t].vote_plus < slots[smallest].vote_plus) smallest = t;
    other = slots[smallest].key;
    if (slots[smallest].vote_minus + increment >= (slots[smallest].vote_plus << lambda_log2)) begin
      slots[smallest].key        = key;
      slots[smallest].vote_plus  = increment;
      slots[smallest].vote_minus = 0;
      return AIM_VICTIM;
    end
    slots[smallest].vote_minus += increment;
    return AIM_CHARGED;
  endfunction

  task query_evict();
    sre_tb_matrix_t words;
    sre_tb_lockstep lockstep;
    int             modes        [4] [2] = '{'{0, 1}, '{1, 1}, '{0, 2}, '{1, 3}};
    int             aimed        [5];
    int             same_cycle   [5];
    int             next_cycle   [5];
    int             victims_gone;
    int             reversed;

    words = env.random_matrix();
    for (int c = 0; c < int'(env.light_column(0)); c++)
      for (int w = 0; w < 4; w++) words[4*c+w] = 32'h0;
    set_rates(100, 100, 100);
    env.sink.stall_permille = 0;
    env.bring_up(words, 0, modes[0][0], modes[0][1], 1'b1);
    make_pool(24, 100, 0);
    env.records.external = 1'b1;
    env.queries.external = 1'b1;
    lockstep = new(env.records.vif, env.queries.vif, env.ctl);
    foreach (aimed[i]) begin
      aimed[i] = 0;
      same_cycle[i] = 0;
      next_cycle[i] = 0;
    end
    victims_gone = 0;
    reversed = 0;

    for (int phase = 0; phase < 4; phase++) begin
      sre_tb_step_t        steps       [$];
      bit           [15:0] tags        [$];
      int                  kinds       [$];
      int                  last_pair;
      int                  query_steps;

      predictor_clear();
      last_pair = -100;
      for (int n = 0; n < 2500; n++) begin
        sre_tb_step_t            step;
        bit              [383:0] rec;
        bit              [127:0] key;
        bit              [127:0] other;
        bit              [127:0] target;
        longint unsigned         increment;
        int                      outcome;

        rec = make_record(rng.chance(70) ? rng.below(pool.size()) : rng.skewed(pool.size()),
                          LENGTHS_TYPICAL);
        key = record_key(rec, 0);
        increment = modes[phase][0] == 1 ? longint'(record_length(rec)) : 1;
        outcome = predict(key, increment, modes[phase][1], other);

        step.has_record = 1'b1;
        step.record = rec;
        step.has_query = 1'b0;
        step.aligned = 1'b0;
        step.kind = 0;
        if (n - last_pair >= 17 && (outcome == AIM_VICTIM || rng.chance(15))) begin
          target = outcome == AIM_VICTIM || outcome == AIM_CHARGED ? other : key;
          if (outcome == AIM_VICTIM && rng.chance(30)) begin
            target  = key;
            outcome = AIM_INSTALLED;
          end
          step.query   = env.make_query(target);
          step.aligned = 1'b1;
          step.kind    = outcome;
          last_pair    = n;
          tags.push_back(step.query[143:128]);
          kinds.push_back(outcome);
          if (rng.chance(70)) begin
            step.has_query = 1'b1;
            steps.push_back(step);
          end else begin
            sre_tb_step_t behind;
            behind = step;
            step.aligned = 1'b0;
            steps.push_back(step);
            behind.has_record = 1'b0;
            behind.has_query  = 1'b1;
            steps.push_back(behind);
          end
        end else begin
          steps.push_back(step);
        end
      end

      lockstep.run(steps, 2000);
      env.wait_quiet(20000);
      env.sb.flush();

      // how each aimed query was taken, and whether the model saw the eviction
      query_steps = 0;
      foreach (steps[i]) begin
        int taken;
        if (!steps[i].has_query) continue;
        taken = lockstep.order[query_steps];
        aimed[kinds[query_steps]]++;
        if (taken == 0) same_cycle[kinds[query_steps]]++;
        else if (taken == 2) reversed++;
        else next_cycle[kinds[query_steps]]++;
        if (kinds[query_steps] == AIM_VICTIM && (taken == 0 || taken == 3) &&
            env.sb.expected_of_tag.exists(
                tags[query_steps]
            ) && env.sb.expected_of_tag[tags[query_steps]][56] == 1'b0)
          victims_gone++;
        query_steps++;
      end
      env.check_counters();
      if (phase < 3) stage(0, modes[phase+1][0], modes[phase+1][1], 1'b1);
      env.command_swap();
    end

    $display(
        "[%0d] query_evict: aimed at evicted keys %0d (same cycle %0d, next cycle %0d, %0d confirmed gone by the model), installed %0d (%0d, %0d), matched %0d (%0d, %0d), charged %0d (%0d, %0d), %0d queries taken before their record",
        env.ctl.cycle, aimed[AIM_VICTIM], same_cycle[AIM_VICTIM], next_cycle[AIM_VICTIM],
        victims_gone, aimed[AIM_INSTALLED], same_cycle[AIM_INSTALLED], next_cycle[AIM_INSTALLED],
        aimed[AIM_MATCHED], same_cycle[AIM_MATCHED], next_cycle[AIM_MATCHED], aimed[AIM_CHARGED],
        same_cycle[AIM_CHARGED], next_cycle[AIM_CHARGED], reversed);
    if (victims_gone < 40)
      env.fail($sformatf(
               "only %0d queries right behind an eviction found the key gone", victims_gone));
    for (int kind = AIM_VICTIM; kind <= AIM_CHARGED; kind++)
      if (same_cycle[kind] + next_cycle[kind] < 10)
        env.fail($sformatf(
                 "only %0d queries of kind %0d right behind their record",
                 same_cycle[kind] + next_cycle[kind],
                 kind
                 ));
    env.records.external = 1'b0;
    env.queries.external = 1'b0;
    env.finish(5, 200, "query_evict");
  endtask

  // ---------------------------------------------------------------------------
  // swap_in_flight
  // ---------------------------------------------------------------------------
  // Command swaps while both sources offer a beat in every cycle, each with a
  // new key mode and count mode (the first from IPv4 5-tuple in packets to
  // IPv6 /64 in bytes), some with new matrices. The design places every
  // boundary itself. The scoreboard finds it by the closed record total and
  // puts each query near it in the epoch that its response names.
  task swap_in_flight();
    int modes[6][3] = '{'{1, 1, 2}, '{0, 0, 4}, '{3, 1, 5}, '{2, 0, 1}, '{1, 0, 3}, '{0, 1, 3}};
    int unsigned boundary_queries;

    saturate(1'b1);
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(3000, 50, 45);
    env.start_lazy();
    start_feeding(6000, 400);

    foreach (modes[i]) begin
      int unsigned target;
      env.wait_cycles(2000);
      if (i % 2 == 0) env.write_matrix(env.random_matrix());
      env.write_mode(modes[i][0], modes[i][1], modes[i][2]);
      env.arm_write();
      while (env.export_checking) env.wait_cycles(1);
      env.wait_cycles(rng.range(200, 1200));
      if (env.records.queue.size() == 0) env.fail("record source ran dry before a swap");
      target = env.sb.epoch + 1;
      env.request_swap();
      env.wait_epoch(target, 20000);
      if (env.sb.active.key_mode != modes[i][0] || env.sb.active.count_mode != modes[i][1])
        env.fail($sformatf("epoch %0d did not take the armed modes", env.sb.epoch));
    end

    // swaps timed against the query stream, so that a query is taken within
    // a few cycles of the commit
    for (int i = 0; i < 10; i++) begin
      int unsigned target;
      env.wait_cycles(1500);
      env.write_mode(i % 2 == 0 ? 1 : 0, i % 4 < 2 ? 1 : 0, 3);
      env.arm_write();
      while (env.export_checking) env.wait_cycles(1);
      target = env.sb.epoch + 1;
      timed_swap(i - 8);
      env.wait_epoch(target, 20000);
      $display(
          "[%0d] swap_in_flight: swap offered %0d cycles from the next query, %0d queries between the epochs' records, %0d of them answered in the new epoch",
          env.ctl.cycle, i - 8,
          env.placements[env.placements.size()-1].queries_kept + env.placements[env.placements.size()-1].queries_moved,
          env.placements[env.placements.size()-1].queries_moved);
    end
    env.wait_cycles(3000);

    // short exports at a reduced size leave fewer queries, so traffic runs on
    while (env.sb.responses_seen < 5000) env.wait_cycles(100);
    stop_feeding();

    boundary_queries = 0;
    foreach (env.placements[i])
      boundary_queries += env.placements[i].queries_moved + env.placements[i].queries_kept;
    $display(
        "[%0d] swap_in_flight: %0d commits placed, %0d queries between the last and first record of two epochs, %0d of them answered in the new epoch",
        env.ctl.cycle, env.commits_placed, boundary_queries, env.queries_moved);
    if (env.commits_placed < 16) env.fail("fewer than 16 commits placed");
    if (boundary_queries == 0) env.fail("no query fell between the records of two epochs");
    env.finish_lazy(17, 5000, "swap_in_flight");
  endtask

  // Waits for a query handshake and writes the swap command so that its own
  // handshake falls offset cycles from the next query the limiter allows.
  task timed_swap(int offset);
    virtual sre_tb_axil_if          vif;
    virtual sre_tb_stream_if #(144) qry_vif;
    longint                         query_cycle;
    longint                         swap_cycle;
    int unsigned                    waited;

    vif = env.csr.vif;
    qry_vif = env.queries.vif;
    env.hold_service = 1'b1;
    env.wait_cycles(8);
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (qry_vif.tvalid && qry_vif.tready) break;
      if (++waited > 2000) $fatal(1, "no query taken before a timed swap");
    end
    query_cycle = env.ctl.cycle;
    while (env.ctl.cycle + 1 < query_cycle + 16 + longint'(offset)) @(posedge vif.clk);
    bus_single(reg_ctrl, env.ctrl_enables() | ctrl_swap, swap_cycle);
    env.hold_service = 1'b0;
  endtask

  // one register write driven on the bus directly, the caller holding the bus
  task bus_single(int unsigned address, int unsigned value, output longint cycle);
    virtual sre_tb_axil_if vif;
    int unsigned           waited;
    bit                    aw_done;
    bit                    w_done;

    vif = env.csr.vif;
    vif.awaddr  <= 12'(address);
    vif.wdata   <= value;
    vif.wstrb   <= 4'hF;
    vif.awvalid <= 1'b1;
    vif.wvalid  <= 1'b1;
    vif.bready  <= 1'b1;
    aw_done = 1'b0;
    w_done  = 1'b0;
    waited  = 0;
    while (!(aw_done && w_done)) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
      end
      if (++waited > 200) $fatal(1, "write to 0x%03h not taken", address);
    end
    cycle  = env.ctl.cycle;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.bvalid && vif.bready) begin
        if (vif.bresp != 2'b00)
          env.fail($sformatf("write to 0x%03h answered %0d", address, vif.bresp));
        break;
      end
      if (++waited > 200) $fatal(1, "write to 0x%03h not answered", address);
    end
    vif.bready <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // cfg_rewrite
  // ---------------------------------------------------------------------------
  // Timer swaps every 20,000 cycles while software rewrites all matrix
  // words and the mode, arming some sets and not others, with traffic and
  // queries running. Exports never defer at that length. Each commit's
  // generation decides, by the model, which side of it the writes fell on.
  // While fewer than three armed or three unarmed commits have been placed,
  // a round arms or leaves its set unarmed as the shortfall needs and waits
  // for the next commit.
  task cfg_rewrite();
    longint rewrite_start[$];
    longint rewrite_end  [$];
    int     during;

    random_rates();
    env.sink.stall_permille = 1;
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(2500, 55, 40);
    env.start_lazy();
    start_feeding(3000, 200);

    csr_shadow_write(reg_cfg_epoch_len, 20000);
    env.arm_write();
    env.request_swap();
    env.wait_epoch(env.sb.epoch + 1, 20000);

    while (env.commits_placed < 11 || env.armed_commits < 3 || env.unarmed_commits < 3) begin
      sre_tb_matrix_t words;
      bit             slow;
      bit             arm;
      bit             settle;
      int unsigned    mode;
      int unsigned    target;
      longint         start;
      words  = env.random_matrix();
      slow   = rng.chance(50);
      arm    = rng.chance(60);
      settle = arm && rng.chance(50);
      if (env.armed_commits < 3) {arm, settle} = 2'b11;
      else if (env.unarmed_commits < 3) {arm, settle} = 2'b01;

      start = env.ctl.cycle;
      rewrite_start.push_back(start);
      for (int i = 0; i < int'(env.matrix_words); i++) begin
        csr_shadow_write(reg_matrix_base + 4 * i, words[i]);
        if (slow) env.wait_cycles(rng.below(40));

        // The first rewrite holds at its middle word until a timer commit
        // has been placed after its start, so that one commit always meets
        // a half-written set.
        if (rewrite_start.size() == 1 && i == int'(env.matrix_words) / 2)
          wait_commit_after(start, 30000);
      end
      mode = field_put(rng.below(4), mode_key) | field_put(rng.below(2), mode_count) |
          field_put(rng.chance(10) ? rng.below(8) : rng.range(1, 5), mode_lambda);
      csr_shadow_write(reg_cfg_mode, mode);
      csr_shadow_write(reg_cfg_epoch_len, 20000);
      rewrite_end.push_back(env.ctl.cycle);

      if (arm) env.arm_write();
      target = env.sb.epoch + 1;
      if (settle) env.wait_epoch(target, 60000);
      env.wait_cycles(rng.below(12000));
      random_rates();
      env.sink.stall_permille = 1;
    end

    // timer off, then the last epoch closes by command
    csr_shadow_write(reg_cfg_epoch_len, 0);
    env.arm_write();
    while (env.sb.active.epoch_length != 0) env.wait_cycles(100);
    stop_feeding();

    during = 0;
    foreach (env.commit_cycles[c])
      foreach (rewrite_start[r])
        if (env.commit_cycles[c] > rewrite_start[r] && env.commit_cycles[c] < rewrite_end[r] + 20)
          during++;
    for (int c = 1; c < env.commit_cycles.size(); c++) begin
      longint gap;
      gap = env.commit_cycles[c] - env.commit_cycles[c-1];
      if (gap < 19000 || gap > 21500) begin
        env.fail($sformatf("timer commits %0d cycles apart with an epoch length of 20000", gap));
      end
    end
    $display(
        "[%0d] cfg_rewrite: %0d commits (%0d armed, %0d not armed), %0d during a rewrite, %0d rewrites",
        env.ctl.cycle, env.commits_placed, env.armed_commits, env.unarmed_commits, during,
        rewrite_start.size());
    if (env.armed_commits < 3 || env.unarmed_commits < 3)
      env.fail("too few armed or unarmed commits");
    if (during < 1) env.fail("no commit fell inside a rewrite");
    env.finish_lazy(10, 1000, "cfg_rewrite");
  endtask

  task wait_commit_after(longint cycle, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (env.commit_cycles.size() == 0 ||
           env.commit_cycles[env.commit_cycles.size()-1] <= cycle) begin
      env.wait_cycles(10);
      waited += 10;
      if (waited > limit)
        $fatal(1, "no commit placed within %0d cycles of cycle %0d", limit, cycle);
    end
  endtask

  // shadow write with the mirror of the environment kept in step
  task csr_shadow_write(int unsigned address, int unsigned data);
    env.csr.write_ok(address, data);
    env.armed = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // cfg_commit_race
  // ---------------------------------------------------------------------------
  // A command swap is written and, 0 to 4 cycles after its handshake, a write
  // to CFG_MODE, to a matrix word or of the arm bit is offered on the bus
  // behind it. The generation at the commit says on which side the write
  // landed. The model, fed the write on that side, must then agree with the
  // active mode, every response and every export, and the register must read
  // back the written value.
  task cfg_commit_race();
    int early[3];
    int late [3];

    set_rates(100, 60, 90);
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(2000, 60, 35);
    env.start_lazy();
    start_feeding(3000, 200);

    foreach (early[i]) begin
      early[i] = 0;
      late[i]  = 0;
    end

    for (int round = 0; round < 21; round++) begin
      int                kind;
      int                offset;
      int unsigned       address;
      int unsigned       value;
      int unsigned       readback;
      int unsigned       target;
      int unsigned       swap_value;
      longint            swap_cycle;
      longint            raced_cycle;
      longint            irq_cycle;
      bit                landed_before;
      sre_tb_placement_t placed;

      kind   = round % 3;
      offset = round / 3 - 2;

      // next shadow set, armed unless the arm bit is the write that races
      env.wait_cycles(rng.range(500, 2000));
      if (rng.chance(50)) begin
        for (int i = 0; i < 8; i++)
        csr_shadow_write(reg_matrix_base + 4 * rng.below(env.matrix_words), rng.next32());
      end
      csr_shadow_write(reg_cfg_mode, field_put(rng.below(4), mode_key) | field_put(
                       rng.below(2), mode_count) | field_put(rng.range(1, 5), mode_lambda));
      if (kind != 2) env.arm_write();

      case (kind)
        0: begin
          address = reg_cfg_mode;
          value = field_put(rng.below(4), mode_key) | field_put(rng.below(2), mode_count) |
              field_put(rng.range(1, 5), mode_lambda);
        end
        1: begin
          address = reg_matrix_base + 4 * rng.below(env.matrix_words);
          value   = rng.next32();
        end
        default: begin
          address = reg_ctrl;
          value   = env.ctrl_enables() | ctrl_arm;
        end
      endcase

      while (env.export_checking) env.wait_cycles(1);
      env.wait_cycles(50);
      target = env.sb.epoch + 1;
      swap_value = env.ctrl_enables() | ctrl_swap;
      if (offset >= 0)
        bus_pair(reg_ctrl, swap_value, address, value, offset, swap_cycle, raced_cycle, irq_cycle);
      else
        bus_pair(address, value, reg_ctrl, swap_value, -offset - 1, raced_cycle, swap_cycle,
                 irq_cycle);
      env.wait_epoch(target, 20000);
      placed = env.placements[env.placements.size()-1];

      landed_before = raced_cycle <= placed.last_before_cycle;
      if (landed_before) early[kind]++;
      else late[kind]++;
      $display(
          "[%0d] cfg_commit_race: round %0d, %0s taken %0d cycles after the swap (offered %0d), irq %0d cycles after the swap, landed %0s the load",
          env.ctl.cycle, round,
          kind == 0 ? "CFG_MODE" : kind == 1 ? "a matrix word" : "the arm bit",
          raced_cycle - swap_cycle, offset, irq_cycle < 0 ? -1 : irq_cycle - swap_cycle,
          landed_before ? "before" : "after");
      if (irq_cycle >= 0 && raced_cycle >= irq_cycle && landed_before)
        env.fail(
            $sformatf(
            "round %0d: a write taken after irq showed the commit landed before the load", round));
      if (offset < 0 && !landed_before)
        env.fail($sformatf(
                 "round %0d: a write taken before the swap command landed after the load", round));
      if (placed.ambiguous_writes < 2)
        env.fail($sformatf(
                 "round %0d: %0d writes near the commit, the swap and the raced one expected",
                 round,
                 placed.ambiguous_writes
                 ));

      // nothing lost
      if (kind == 2) begin
        env.csr.read_ok(reg_status, readback);
        if (((readback & status_armed) != 0) != env.sb.armed)
          env.fail($sformatf(
                   "STATUS.armed %0d after the race, expected %0d",
                   (readback & status_armed) != 0,
                   env.sb.armed
                   ));
      end else begin
        env.csr.read_ok(address, readback);
        if (kind == 0 ? field_get(
                readback, mode_key
            ) != field_get(
                value, mode_key
            ) || field_get(
                readback, mode_count
            ) != field_get(
                value, mode_count
            ) || field_get(
                readback, mode_lambda
            ) != field_get(
                value, mode_lambda
            ) : readback != value)
          env.fail($sformatf(
                   "register 0x%03h reads 0x%08h after the race, 0x%08h written",
                   address,
                   readback,
                   value
                   ));
      end
    end

    // the last raced values go into one more armed epoch
    env.wait_cycles(1000);
    env.arm_write();
    while (env.export_checking) env.wait_cycles(1);
    env.request_swap();
    env.wait_epoch(env.sb.epoch + 1, 20000);
    env.wait_cycles(3000);
    stop_feeding();

    $display(
        "[%0d] cfg_commit_race: landed before/after the load: CFG_MODE %0d/%0d, matrix %0d/%0d, arm %0d/%0d",
        env.ctl.cycle, early[0], late[0], early[1], late[1], early[2], late[2]);
    env.finish_lazy(22, 800, "cfg_commit_race");
  endtask

  // Two register writes driven on the bus directly, the second offered gap
  // cycles after the handshake of the first without waiting for its response,
  // so that the spacing is exact. Returns the handshake cycles (as the monitor
  // counts them) and the cycle in which irq rose, or -1. The background task
  // is held, and nothing else may use the bus meanwhile.
  task bus_pair(int unsigned first_address, int unsigned first_value, int unsigned second_address,
                int unsigned second_value, int gap, output longint first_cycle,
                output longint second_cycle, output longint irq_cycle);
    virtual sre_tb_axil_if vif;
    int unsigned           waited;
    int unsigned           responses;
    bit                    aw_done;
    bit                    w_done;
    bit                    irq_before;

    vif = env.csr.vif;
    env.hold_service = 1'b1;
    env.wait_cycles(8);
    irq_before = env.ctl.irq;
    irq_cycle  = -1;
    responses  = 0;
    vif.wstrb  <= 4'hF;
    vif.bready <= 1'b1;
    for (int n = 0; n < 2; n++) begin
      if (n == 1)
        for (int i = 0; i < gap; i++) begin
          @(posedge vif.clk);
          bus_watch(vif, responses, irq_before, irq_cycle);
        end
      vif.awaddr  <= 12'(n == 0 ? first_address : second_address);
      vif.wdata   <= n == 0 ? first_value : second_value;
      vif.awvalid <= 1'b1;
      vif.wvalid  <= 1'b1;
      aw_done = 1'b0;
      w_done  = 1'b0;
      waited  = 0;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        bus_watch(vif, responses, irq_before, irq_cycle);
        if (vif.awvalid && vif.awready) begin
          aw_done = 1'b1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1'b1;
          vif.wvalid <= 1'b0;
        end
        if (++waited > 200) $fatal(1, "write %0d of a pair not taken", n);
      end
      if (n == 0) first_cycle = env.ctl.cycle;
      else second_cycle = env.ctl.cycle;
    end
    waited = 0;
    while (responses < 2 || (irq_cycle < 0 && waited < 100)) begin
      @(posedge vif.clk);
      bus_watch(vif, responses, irq_before, irq_cycle);
      if (responses >= 2) vif.bready <= 1'b0;
      if (++waited > 300) $fatal(1, "write pair not answered");
    end
    vif.bready <= 1'b0;
    if (first_address == reg_ctrl && (first_value & ctrl_arm) != 0 ||
        second_address == reg_ctrl && (second_value & ctrl_arm) != 0)
      env.armed = 1'b1;
    else env.armed = 1'b0;
    env.wait_cycles(2);
    env.hold_service = 1'b0;
  endtask

  local function void bus_watch(virtual sre_tb_axil_if vif, ref int unsigned responses,
                                input bit irq_before, ref longint irq_cycle);
    if (vif.bvalid && vif.bready) begin
      if (vif.bresp != 2'b00) env.fail($sformatf("write of a pair answered %0d", vif.bresp));
      responses++;
    end
    if (!irq_before && env.ctl.irq && irq_cycle < 0) irq_cycle = env.ctl.cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // export_disabled
  // ---------------------------------------------------------------------------
  // Timer swaps every 20,000 cycles with export disabled and queries running.
  // Every closed epoch is dropped, so its boundary comes from the registers
  // latched at the commit, read at the epoch-closed interrupt. The dropped
  // counter is read after each, and no beat may reach memory. Export is then
  // enabled again and the next epochs are exported and checked bit for bit.
  task export_disabled();
    longint      bursts_before;
    int unsigned exports_before;
    longint      drops;

    random_rates();
    env.sink.stall_permille = 1;
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(2000, 60, 35);
    env.start_lazy();
    env.check_dropped_counter = 1'b1;
    start_feeding(3000, 200);

    env.write_enables(1'b0, 1'b1);
    env.write_mode(2, 0, 2);
    csr_shadow_write(reg_cfg_epoch_len, 20000);
    env.arm_write();
    env.wait_cycles(1000);
    bursts_before = env.mem.bursts;
    env.request_swap();
    env.wait_epoch(env.sb.epoch + 1, 20000);

    // five timer epochs dropped, with a mode change on the way
    while (env.dropped_expected < 5) begin
      env.wait_cycles(500);
      if (env.dropped_expected == 3 && env.sb.shadow.count_mode == 0) begin
        env.write_mode(0, 1, 3);
        env.arm_write();
      end
    end
    drops = env.dropped_expected;
    if (env.mem.bursts != bursts_before)
      env.fail($sformatf("%0d bursts written with export disabled", env.mem.bursts - bursts_before
               ));

    // export on in the middle of an epoch
    env.wait_cycles(5000);
    exports_before = env.exports_checked;
    env.write_enables(1'b1, 1'b1);
    env.wait_epoch(env.sb.epoch + 1, 30000);
    env.wait_exports();
    if (env.exports_checked != exports_before + 1)
      env.fail("the first epoch closed after export was enabled again was not exported");
    if (env.dropped_expected != drops) env.fail("an epoch dropped after export was enabled");

    // timer off, then the last epoch closes by command
    csr_shadow_write(reg_cfg_epoch_len, 0);
    env.arm_write();
    while (env.sb.active.epoch_length != 0) env.wait_cycles(100);
    stop_feeding();
    $display("[%0d] export_disabled: %0d epochs dropped, %0d exported and checked", env.ctl.cycle,
             env.dropped_expected, env.exports_checked);
    env.finish_lazy(4, 1000, "export_disabled");
  endtask


  // ---------------------------------------------------------------------------
  // epoch_length
  // ---------------------------------------------------------------------------
  // Timer epochs of several lengths with records and queries running and every
  // epoch exported, into a memory that takes a beat in every cycle and answers
  // each burst within 100 cycles. Only the epoch-closed cause drives irq, and
  // the background task clears it a few cycles after each commit, so every
  // rise of irq trails its commit by the same number of cycles. An epoch whose
  // swap does not wait lasts exactly its length from commit to commit, and the
  // minimum epoch length of the export section never waits. A shorter epoch
  // waits for the export of the one before, is counted once as deferred, and
  // commits no later than an epoch of the minimum length would have.
  localparam int unsigned MIN_EPOCH_LENGTH = 8600;

  local bit     rise_watch;
  local longint rises      [$];

  local task watch_rises();
    bit high;
    high = env.ctl.irq === 1'b1;
    while (rise_watch) begin
      @(posedge env.ctl.clk);
      if (env.ctl.irq === 1'b1 && !high) rises.push_back(env.ctl.cycle);
      high = env.ctl.irq === 1'b1;
    end
  endtask

  task wait_commits(int unsigned count, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (env.commits_placed < count) begin
      env.wait_cycles(1);
      if (++waited > limit)
        $fatal(1, "only %0d commits placed, waiting for %0d", env.commits_placed, count);
    end
  endtask

  task epoch_length();
    int unsigned lengths[7] = '{8600, 12345, 9001, 4000, 2, 1, 8600};
    int unsigned repeats[7] = '{3, 2, 2, 3, 2, 2, 2};
    int unsigned first;
    int unsigned exact;
    int unsigned deferring;
    int unsigned target;

    env.require_default_size("epoch_length");
    set_rates(30, 15, 90);
    env.sink.stall_permille = 0;
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(1500, 80, 15);
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent  = 100;
    env.mem.b_delay_min      = 0;
    env.mem.b_delay_max      = 99;
    env.start_lazy();
    env.csr.write_ok(reg_irq_enable, irq_epoch_closed);
    start_feeding(2000, 60);

    first = env.commit_lengths.size();
    rises.delete();
    rise_watch = 1'b1;
    fork
      watch_rises();
    join_none

    // each length is armed during the last epoch of the one before
    foreach (lengths[i]) begin
      csr_shadow_write(reg_cfg_epoch_len, lengths[i]);
      env.arm_write();
      if (i == 0) env.request_swap();
      target = env.commits_placed + 1;
      wait_commits(target, 40000);
      if (env.sb.active.epoch_length != lengths[i])
        env.fail($sformatf(
                 "epoch %0d opened with length %0d, %0d was armed",
                 env.sb.epoch,
                 env.sb.active.epoch_length,
                 lengths[i]
                 ));
      wait_commits(target + repeats[i] - 1, 40000 * repeats[i]);
    end
    csr_shadow_write(reg_cfg_epoch_len, 0);
    env.arm_write();
    wait_commits(env.commits_placed + 1, 40000);
    if (env.sb.active.epoch_length != 0) env.fail("timer still on after length 0 was armed");
    env.wait_cycles(100);
    rise_watch = 1'b0;
    env.wait_cycles(2);

    // commit to commit, as seen at irq
    if (rises.size() != env.commit_lengths.size() - first)
      env.fail($sformatf(
               "%0d rises of irq for %0d commits", rises.size(), env.commit_lengths.size() - first
               ));
    exact = 0;
    deferring = 0;
    for (int k = 0; k + 1 < rises.size() && first + k + 1 < env.commit_lengths.size(); k++) begin
      int unsigned length;
      longint      lasted;
      length = env.commit_lengths[first+k];
      lasted = rises[k+1] - rises[k];
      $display("[%0d] epoch_length: epoch of length %0d lasted %0d cycles from commit to commit",
               env.ctl.cycle, length, lasted);
      if (length >= MIN_EPOCH_LENGTH) begin
        exact++;
        if (lasted != longint'(length))
          env.fail($sformatf(
                   "epoch of length %0d lasted %0d cycles from commit to commit", length, lasted));
      end else if (length != 0) begin
        deferring++;
        if (lasted <= longint'(length) || lasted > longint'(MIN_EPOCH_LENGTH))
          env.fail($sformatf(
                   "deferred epoch of length %0d lasted %0d cycles, expected more than its length and at most %0d",
                   length,
                   lasted,
                   MIN_EPOCH_LENGTH
                   ));
      end else begin
        env.fail("epoch without timer closed while the lengths were measured");
      end
    end
    env.deferred_expected += longint'(deferring);
    $display("[%0d] epoch_length: %0d epochs measured exactly, %0d deferred", env.ctl.cycle, exact,
             deferring);
    if (exact < 9 || deferring < 7) env.fail("too few epochs measured");

    env.csr.write_ok(reg_irq_enable,
                     irq_epoch_closed | irq_export_done | irq_data_error | irq_comp_error);
    stop_feeding();
    env.finish_lazy(16, 300, "epoch_length");
  endtask

  // ---------------------------------------------------------------------------
  // Swap commands placed on timer requests
  // ---------------------------------------------------------------------------
  // Every event is placed from the register access timing alone. A swap
  // command taken in cycle h is carried out in h + 2, so with the other bank
  // free it commits in h + 4. A read of CLOSED_EPOCH due in a commit cycle c
  // or in the 16 cycles after it answers in c + 18, so reads issued back to
  // back give the exact cycle of every commit.
  localparam int unsigned LONG_EPOCH = 9000;
  localparam int unsigned SHORT_EPOCH = 4000;
  localparam int unsigned QUIET_WINDOW = 12000;
  localparam longint CLOSED_ANSWER = 18;
  localparam longint CLOSED_DRAIN = 16;

  local bit     completion_watch;
  local longint completion_issued  [$];
  local longint completion_answered[$];

  // Follows every AXI4 write and notes the address and response cycles of
  // each completion record. Responses come back in address order.
  local task watch_completions();
    virtual sre_tb_axi_if vif;
    longint               addresses;
    longint               responses;
    longint               waiting_number[$];
    longint               waiting_cycle [$];

    vif       = env.mem.vif;
    addresses = 0;
    responses = 0;
    while (completion_watch) begin
      @(posedge env.ctl.clk);
      if (vif.bvalid && vif.bready) begin
        if (waiting_number.size() > 0 && waiting_number[0] == responses) begin
          void'(waiting_number.pop_front());
          completion_issued.push_back(waiting_cycle.pop_front());
          completion_answered.push_back(env.ctl.cycle);
        end
        responses++;
      end
      if (vif.awvalid && vif.awready) begin
        if (vif.awaddr >= env.comp_base && vif.awaddr < env.comp_base + 64 * env.ring_count) begin
          waiting_number.push_back(addresses);
          waiting_cycle.push_back(env.ctl.cycle);
        end
        addresses++;
      end
    end
  endtask

  // response cycle of the first completion record addressed after a cycle
  local function longint completion_after(longint cycle);
    foreach (completion_issued[i]) if (completion_issued[i] > cycle) return completion_answered[i];
    return -1;
  endfunction

  // Holds the background service and waits until the register bus has been
  // idle long enough that no access of it is still under way.
  task take_bus();
    virtual sre_tb_axil_if vif;
    int unsigned           idle;

    vif = env.csr.vif;
    env.hold_service = 1'b1;
    idle = 0;
    while (idle < 100) begin
      @(posedge env.ctl.clk);
      if (vif.awvalid || vif.wvalid || vif.arvalid || vif.bvalid || vif.rvalid) idle = 0;
      else idle++;
    end
  endtask

  // returns in the cycle before the given one, so that an access offered now
  // is taken in it
  task wait_before(longint cycle);
    while (env.ctl.cycle + 1 < cycle) @(posedge env.ctl.clk);
  endtask

  // swap command with address and data taken together in a given cycle
  task command_at(longint handshake, string label);
    sre_tb_axil_timing_t timing;

    wait_before(handshake);
    env.csr.write_plan(reg_ctrl, env.ctrl_enables() | ctrl_swap, axil_plan(), timing);
    if (timing.aw != handshake || timing.w != handshake)
      env.fail($sformatf(
               "%s: swap command taken in cycles %0d (address) and %0d (data), aimed at %0d",
               label,
               timing.aw,
               timing.w,
               handshake
               ));
    if (timing.response_valid != handshake + 3)
      env.fail($sformatf(
               "%s: swap command taken in cycle %0d answered in cycle %0d",
               label,
               handshake,
               timing.response_valid
               ));
    if (timing.resp != 2'b00)
      env.fail($sformatf("%s: swap command answered %0d", label, timing.resp));
  endtask

  // Reads CLOSED_EPOCH back to back until one read is held by a commit later
  // than the given cycle. Returns that commit's cycle, or -1 after limit
  // cycles, and checks the closed epoch number that the read returns.
  task watch_commit(longint after, int unsigned limit, int unsigned closed, string label,
                    output longint commit);
    sre_tb_axil_timing_t timing;
    longint              deadline;
    longint              held;

    deadline = env.ctl.cycle + longint'(limit);
    commit   = -1;
    while (commit < 0 && env.ctl.cycle < deadline) begin
      env.csr.read_plan(reg_closed_epoch, axil_plan(), timing);
      if (timing.resp != 2'b00)
        env.fail($sformatf("%s: CLOSED_EPOCH answered %0d", label, timing.resp));
      if (timing.response_valid == timing.ar + 2) continue;
      held = timing.response_valid - CLOSED_ANSWER;
      if (timing.ar + 1 < held || timing.ar + 1 > held + CLOSED_DRAIN)
        env.fail($sformatf(
                 "%s: CLOSED_EPOCH taken in cycle %0d answered in cycle %0d",
                 label,
                 timing.ar,
                 timing.response_valid
                 ));
      if (held <= after) continue;
      commit = held;
      if (timing.data != closed)
        env.fail($sformatf(
                 "%s: CLOSED_EPOCH %0d after the commit in cycle %0d, expected %0d",
                 label,
                 timing.data,
                 commit,
                 closed
                 ));
    end
    if (commit < 0)
      env.fail($sformatf("%s: no commit after cycle %0d within %0d cycles", label, after, limit));
  endtask

  task expect_status(bit pending, bit busy, string label);
    int unsigned value;
    env.csr.read_ok(reg_status, value);
    if (((value & status_pending) != 0) != pending)
      env.fail($sformatf(
               "%s: STATUS.pending %0d, expected %0d", label, (value & status_pending) != 0, pending
               ));
    if (((value & status_busy) != 0) != busy)
      env.fail($sformatf(
               "%s: STATUS.busy %0d, expected %0d", label, (value & status_busy) != 0, busy));
  endtask

  task expect_deferred(string label);
    longint unsigned value;
    env.read_counter(CNT_DEFERRED, value);
    if (value != (64'(env.deferred_expected) & MASK48))
      env.fail($sformatf(
               "%s: DEFERRED_SWAPS reads %0d, expected %0d", label, value, env.deferred_expected));
  endtask

  task expect_epoch(int unsigned number, string label);
    int unsigned value;
    env.csr.read_ok(reg_epoch, value);
    if (value != number)
      env.fail($sformatf("%s: EPOCH reads %0d, expected %0d", label, value, number));
  endtask

  // Arms an epoch length, waits until the other bank is free and swaps by
  // command. The commit must fall four cycles after the handshake.
  task open_timed_epoch(int unsigned length, string label, output longint commit);
    longint      handshake;
    int unsigned closed;

    csr_shadow_write(reg_cfg_epoch_len, length);
    env.arm_write();
    env.wait_exports();
    env.wait_cycles(200);
    closed = env.sb.epoch;
    take_bus();
    handshake = env.ctl.cycle + 20;
    fork
      command_at(handshake, label);
      begin
        wait_before(handshake - 8);
        watch_commit(handshake, 400, closed, label, commit);
      end
    join
    env.hold_service = 1'b0;
    if (commit != handshake + 4)
      env.fail($sformatf(
               "%s: swap command taken in cycle %0d committed in cycle %0d, expected %0d",
               label,
               handshake,
               commit,
               handshake + 4
               ));
    env.wait_epoch(closed + 1, 20000);
    if (env.sb.active.epoch_length != length)
      env.fail($sformatf(
               "%s: epoch %0d opened with length %0d, %0d was armed",
               label,
               env.sb.epoch,
               env.sb.active.epoch_length,
               length
               ));
  endtask

  // A second request kept back would commit once the bank of the last commit
  // is free. Nothing may commit in a window that holds the end of that export.
  task expect_no_further_swap(longint last_commit, string label);
    int unsigned placed;
    int unsigned number;
    longint      answered;

    placed = env.commits_placed;
    number = env.sb.epoch;
    env.wait_cycles(QUIET_WINDOW);
    answered = completion_after(last_commit);
    if (answered < 0)
      env.fail($sformatf(
               "%s: the export of the epoch closed in cycle %0d did not end within %0d cycles",
               label,
               last_commit,
               QUIET_WINDOW
               ));
    if (env.commits_placed != placed)
      env.fail($sformatf(
               "%s: %0d more commits within %0d cycles after the last expected one",
               label,
               env.commits_placed - placed,
               QUIET_WINDOW
               ));
    expect_epoch(number, label);
    expect_status(1'b0, 1'b0, label);
    expect_deferred(label);
  endtask

  local task timed_setup(string name);
    env.require_default_size(name);
    set_rates(30, 15, 90);
    env.sink.stall_permille = 0;
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(1500, 80, 15);
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent  = 100;
    env.mem.b_delay_min      = 0;
    env.mem.b_delay_max      = 99;
    env.start_lazy();
    start_feeding(2000, 60);
    completion_issued.delete();
    completion_answered.delete();
    completion_watch = 1'b1;
    fork
      watch_completions();
    join_none
  endtask

  local task timed_finish(int unsigned min_exports, string name);
    stop_feeding();
    env.finish_lazy(min_exports, 300, name);
    completion_watch = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // swap_timer_same_cycle
  // ---------------------------------------------------------------------------
  // A swap command carried out in the cycle of a timer request counts as one
  // request. With the other bank still exporting, the request waits, is
  // counted once and commits once after the export. A long timer epoch
  // opened by command first confirms that the timer commits exactly one
  // length after its start, and a short one then requests while the export
  // runs. With the bank free, the pair commits two cycles later, uncounted.
  task swap_timer_same_cycle();
    longint      start;
    longint      timer_commit;
    longint      request;
    longint      seen;
    longint      answered;
    int unsigned number;
    string       label;

    timed_setup("swap_timer_same_cycle");

    // other bank exporting
    label = "swap_timer_same_cycle, bank busy";
    open_timed_epoch(LONG_EPOCH, label, start);
    number = env.sb.epoch;
    env.wait_cycles(1000);
    csr_shadow_write(reg_cfg_epoch_len, SHORT_EPOCH);
    env.arm_write();
    timer_commit = start + longint'(LONG_EPOCH);
    wait_before(timer_commit - 400);
    take_bus();
    wait_before(timer_commit - 40);
    watch_commit(timer_commit - 40, 400, number, label, seen);
    env.hold_service = 1'b0;
    if (seen != timer_commit)
      env.fail($sformatf(
               "%s: timer commit in cycle %0d, one length of %0d after cycle %0d is %0d",
               label,
               seen,
               LONG_EPOCH,
               start,
               timer_commit
               ));
    env.wait_epoch(number + 1, 20000);
    number = env.sb.epoch;
    if (env.sb.active.epoch_length != SHORT_EPOCH)
      env.fail($sformatf(
               "%s: epoch %0d opened with length %0d", label, number, env.sb.active.epoch_length));

    env.wait_cycles(500);
    csr_shadow_write(reg_cfg_epoch_len, 0);
    env.arm_write();
    expect_deferred(label);
    request = timer_commit + longint'(SHORT_EPOCH) - 2;
    wait_before(request - 400);
    take_bus();
    command_at(request - 2, label);
    env.wait_cycles(8);
    env.deferred_expected++;
    expect_status(1'b1, 1'b1, label);
    expect_deferred(label);
    watch_commit(request, 20000, number, label, seen);
    env.hold_service = 1'b0;
    answered = completion_after(timer_commit);
    $display(
        "[%0d] %s: timer commit in cycle %0d, timer request and command in cycle %0d, completion response of the old bank in cycle %0d, commit in cycle %0d",
        env.ctl.cycle, label, timer_commit, request, answered, seen);
    if (answered < 0 || answered <= request)
      env.fail($sformatf(
               "%s: the old bank's completion record was answered in cycle %0d, not after the request in cycle %0d",
               label,
               answered,
               request
               ));
    if (seen >= 0 && seen <= answered)
      env.fail($sformatf(
               "%s: waiting swap committed in cycle %0d, before the completion response in cycle %0d",
               label,
               seen,
               answered
               ));
    env.wait_epoch(number + 1, 20000);
    expect_no_further_swap(seen, label);

    // other bank free
    label = "swap_timer_same_cycle, bank free";
    open_timed_epoch(LONG_EPOCH, label, start);
    number = env.sb.epoch;
    env.wait_cycles(1000);
    csr_shadow_write(reg_cfg_epoch_len, 0);
    env.arm_write();
    expect_deferred(label);
    request = start + longint'(LONG_EPOCH) - 2;
    wait_before(request - 400);
    take_bus();
    fork
      command_at(request - 2, label);
      begin
        wait_before(request - 40);
        watch_commit(request - 40, 400, number, label, seen);
      end
    join
    expect_status(1'b0, 1'b1, label);
    expect_deferred(label);
    env.hold_service = 1'b0;
    answered = completion_after(start);
    $display(
        "[%0d] %s: timer request and command in cycle %0d, completion response of the old bank in cycle %0d, commit in cycle %0d",
        env.ctl.cycle, label, request, answered, seen);
    if (answered < 0 || answered >= request)
      env.fail($sformatf(
               "%s: the old bank's completion record was answered in cycle %0d, not before the request in cycle %0d",
               label,
               answered,
               request
               ));
    if (seen != request + 2)
      env.fail($sformatf(
               "%s: request in cycle %0d committed in cycle %0d, expected %0d",
               label,
               request,
               seen,
               request + 2
               ));
    env.wait_epoch(number + 1, 20000);
    expect_no_further_swap(seen, label);

    timed_finish(5, "swap_timer_same_cycle");
  endtask

  // ---------------------------------------------------------------------------
  // swap_commit_cycle
  // ---------------------------------------------------------------------------
  // A timer request finds the other bank free and commits two cycles later.
  // A swap command carried out in the cycle after the request is absorbed.
  // One carried out in the commit cycle belongs to the new epoch, whose old
  // bank is then exporting, so it waits, is counted once and commits once
  // after that export.
  task swap_commit_cycle();
    longint      start;
    longint      request;
    longint      timer_commit;
    longint      seen;
    longint      last;
    longint      answered;
    int unsigned number;
    string       label;

    timed_setup("swap_commit_cycle");

    for (int offset = 1; offset <= 2; offset++) begin
      label = offset == 1 ? "swap_commit_cycle, command in the cycle after the timer request" :
          "swap_commit_cycle, command in the commit cycle";
      open_timed_epoch(LONG_EPOCH, label, start);
      number = env.sb.epoch;
      env.wait_cycles(1000);
      csr_shadow_write(reg_cfg_epoch_len, 0);
      env.arm_write();
      expect_deferred(label);
      request      = start + longint'(LONG_EPOCH) - 2;
      timer_commit = request + 2;
      wait_before(request - 400);
      take_bus();
      fork
        command_at(request + longint'(offset) - 2, label);
        begin
          wait_before(request - 40);
          watch_commit(request - 40, 400, number, label, seen);
        end
      join
      if (seen != timer_commit)
        env.fail($sformatf(
                 "%s: timer commit in cycle %0d, one length of %0d after cycle %0d is %0d",
                 label,
                 seen,
                 LONG_EPOCH,
                 start,
                 timer_commit
                 ));
      $display(
          "[%0d] %s: timer request in cycle %0d, command carried out in cycle %0d, timer commit in cycle %0d",
          env.ctl.cycle, label, request, request + longint'(offset), seen);
      if (offset == 2) env.deferred_expected++;
      expect_status(offset == 2, 1'b1, label);
      expect_deferred(label);
      env.hold_service = 1'b0;
      env.wait_epoch(number + 1, 20000);
      last = timer_commit;

      // a command in the commit cycle waits for the export of the epoch just closed
      if (offset == 2) begin
        take_bus();
        expect_epoch(number + 1, label);
        expect_status(1'b1, 1'b1, label);
        watch_commit(timer_commit, 20000, number + 1, label, seen);
        env.hold_service = 1'b0;
        answered = completion_after(timer_commit);
        $display(
            "[%0d] %s: completion response of the old bank in cycle %0d, commit of the waiting swap in cycle %0d",
            env.ctl.cycle, label, answered, seen);
        if (answered < 0 || seen <= answered)
          env.fail($sformatf(
                   "%s: waiting swap committed in cycle %0d, the old bank's completion record answered in cycle %0d",
                   label,
                   seen,
                   answered
                   ));
        env.wait_epoch(number + 2, 20000);
        last = seen;
      end
      expect_no_further_swap(last, label);
    end

    timed_finish(5, "swap_commit_cycle");
  endtask

  // ---------------------------------------------------------------------------
  // commit_read
  // ---------------------------------------------------------------------------
  // An armed commit increments the generation and clears the arm bit in one
  // cycle, so a read of STATUS or CTRL carried out in the commit cycle shows
  // the new generation with the arm bit clear. From the first epoch after
  // initialization, armed command swaps taken in cycle h commit in h + 4, and
  // one read per swap is carried out one cycle before, in or one cycle after
  // the commit. The last of them opens an epoch with the timer on. At its
  // first timer commit an arm write is carried out in the commit cycle too.
  // The bit must read back set afterwards and arm the next timer commit,
  // which then increments the generation again. Expected values come from
  // the model. irq rises two cycles after each commit and confirms its cycle.
  // Every epoch but the last is dropped, and each swap waits until the
  // dropped bank must be free, so none is deferred.
  localparam int unsigned COMMIT_READ_LENGTH = 12000;
  localparam longint COMMIT_READ_MARGIN = 200;
  localparam longint IRQ_RISE = 2;

  // The bank closed at a commit is handed over 16 cycles later and, dropped,
  // is free within C / 8 + 32 cycles of the hand-over. STATUS.busy clears
  // one cycle earlier.
  local task wait_free(longint commit);
    wait_before(commit + 16 + longint'(env.light_words) + 32 + COMMIT_READ_MARGIN);
  endtask

  // STATUS of an epoch with no swap waiting and the export unit idle
  local function int unsigned status_from_model();
    return status_ready | ((sre_model_epoch() & 1) != 0 ? status_bank : 0) |
        (sre_model_armed() != 0 ? status_armed : 0) |
        field_put(sre_model_generation(), status_generation);
  endfunction

  local function int unsigned ctrl_from_model();
    return env.ctrl_enables() | (sre_model_armed() != 0 ? ctrl_arm : 0);
  endfunction

  local function int unsigned from_model(int unsigned address);
    return address == reg_status ? status_from_model() : ctrl_from_model();
  endfunction

  local function string register_name(int unsigned address);
    return address == reg_status ? "STATUS" : "CTRL";
  endfunction

  local function string describe(int unsigned address, int unsigned value);
    if (address == reg_status)
      return $sformatf(
          "generation %0d, bank %0d, armed %0d",
          field_get(
              value, status_generation
          ),
          field_get(
              value, status_bank
          ),
          field_get(
              value, status_armed
          )
      );
    return $sformatf("arm %0d", field_get(value, ctrl_arm));
  endfunction

  // The model and the mirror of the environment take a commit that closed an
  // epoch with export disabled.
  local function void take_commit();
    int unsigned closed;
    closed = env.sb.epoch;
    if (env.armed) begin
      env.active_key_mode    = env.shadow_key_mode;
      env.active_count_mode  = env.shadow_count_mode;
      env.active_lambda_log2 = env.shadow_lambda_log2;
      env.generation++;
      env.armed                  = 1'b0;
      env.epoch_matrix[closed+1] = env.shadow_matrix;
    end else begin
      env.epoch_matrix[closed+1] = env.epoch_matrix[closed];
    end
    env.sb.swap(env.active_key_mode, env.active_count_mode);
    env.dropped_expected++;
    sre_model_epoch_free(closed);
  endfunction

  // register read aimed so that it is carried out in a given cycle
  local task read_in(int unsigned address, longint carried, string label,
                     output int unsigned value);
    sre_tb_axil_timing_t timing;

    wait_before(carried - 1);
    env.csr.read_plan(address, axil_plan(), timing);
    value = timing.data;
    if (timing.ar != carried - 1)
      env.fail($sformatf(
               "%s: %s read taken in cycle %0d, aimed at %0d",
               label,
               register_name(
                   address
               ),
               timing.ar,
               carried - 1
               ));
    if (timing.response_valid != timing.ar + 2)
      env.fail($sformatf(
               "%s: %s read taken in cycle %0d answered in cycle %0d",
               label,
               register_name(
                   address
               ),
               timing.ar,
               timing.response_valid
               ));
    if (timing.resp != 2'b00)
      env.fail($sformatf("%s: %s read answered %0d", label, register_name(address), timing.resp));
  endtask

  // Arm write aimed so that it is carried out in a given cycle. It is not
  // passed to the model, which must take the commit of that cycle first.
  local task arm_in(longint carried, string label);
    sre_tb_axil_timing_t timing;

    wait_before(carried - 2);
    env.csr.write_plan(reg_ctrl, env.ctrl_enables() | ctrl_arm, axil_plan(
                       AXIL_TOGETHER, 0, 0, 0, 1'b0), timing);
    if (timing.aw != carried - 2 || timing.w != carried - 2)
      env.fail($sformatf(
               "%s: arm write taken in cycles %0d (address) and %0d (data), aimed at %0d",
               label,
               timing.aw,
               timing.w,
               carried - 2
               ));
    if (timing.response_valid != carried + 1)
      env.fail($sformatf(
               "%s: arm write taken in cycle %0d answered in cycle %0d",
               label,
               carried - 2,
               timing.response_valid
               ));
    if (timing.resp != 2'b00) env.fail($sformatf("%s: arm write answered %0d", label, timing.resp));
  endtask

  local function void compare(int unsigned address, int unsigned value, int unsigned want,
                              string label);
    if (value != want)
      env.fail($sformatf(
               "%s: %s reads 0x%08h (%s), expected 0x%08h (%s)",
               label,
               register_name(
                   address
               ),
               value,
               describe(
                   address, value
               ),
               want,
               describe(
                   address, want
               )
               ));
  endfunction

  local function void expect_register(int unsigned address, int unsigned value, string label);
    compare(address, value, from_model(address), label);
  endfunction

  // STATUS and CTRL of a settled epoch
  local task expect_settled(string label);
    int unsigned value;
    env.csr.read_ok(reg_status, value);
    expect_register(reg_status, value, label);
    env.csr.read_ok(reg_ctrl, value);
    expect_register(reg_ctrl, value, label);
  endtask

  // Only the epoch-closed cause is enabled, and it is cleared after each
  // commit, so irq rises two cycles after the next one.
  local task expect_commit(longint commit, string label);
    env.wait_cycles(8);
    if (env.sb.irq_rise_cycle != commit + IRQ_RISE)
      env.fail($sformatf(
               "%s: irq rose last in cycle %0d, the commit is due in cycle %0d",
               label,
               env.sb.irq_rise_cycle,
               commit
               ));
    env.csr.write_ok(reg_irq_status, irq_epoch_closed);
    env.wait_cycles(4);
    if (env.ctl.irq) env.fail($sformatf("%s: irq still high after clearing epoch_closed", label));
  endtask

  local function void compare_at_commit(int unsigned address, int unsigned value, int unsigned want,
                                        longint carried, longint commit, string label);
    compare(address, value, want, $sformatf(
            "%s (read carried out in cycle %0d, commit in cycle %0d)", label, carried, commit));
  endfunction

  // Armed command swap from a settled epoch, with one read carried out
  // offset cycles from the commit. A read ahead of the commit shows the
  // state before it, any other the state after it.
  local task command_round(int unsigned address, int offset, int key_mode, int unsigned length,
                           string label, output longint commit);
    longint      handshake;
    longint      carried;
    int unsigned seen;
    int unsigned old_value;

    if (length != env.sb.shadow.epoch_length) csr_shadow_write(reg_cfg_epoch_len, length);
    env.write_mode(key_mode, 0, 3);
    env.arm_write();
    expect_settled({label, ", armed"});

    take_bus();
    handshake = env.ctl.cycle + 20;
    commit    = handshake + 4;
    carried   = commit + longint'(offset);
    old_value = from_model(address);
    fork
      command_at(handshake, label);
      read_in(address, carried, label, seen);
    join
    take_commit();
    compare_at_commit(address, seen, offset < 0 ? old_value : from_model(address), carried, commit,
                      label);
    expect_commit(commit, label);
    env.hold_service = 1'b0;
  endtask

  task commit_read();
    longint      commit;
    int unsigned seen;
    string       label;

    env.require_default_size("commit_read");
    set_rates(70, 60, 70);
    env.reset_and_init();
    env.wait_ready();
    env.csr.write_ok(reg_irq_enable, irq_epoch_closed);
    expect_settled("commit_read, after initialization");

    // command swaps
    label = "commit_read, STATUS in the command commit cycle";
    command_round(reg_status, 0, 1, 0, label, commit);
    wait_free(commit);
    expect_settled({label, ", settled"});

    label = "commit_read, CTRL in the command commit cycle";
    env.write_matrix(env.random_matrix());
    command_round(reg_ctrl, 0, 2, 0, label, commit);
    wait_free(commit);
    expect_settled({label, ", settled"});

    label = "commit_read, STATUS in the cycle before the command commit";
    command_round(reg_status, -1, 3, 0, label, commit);
    wait_free(commit);
    expect_settled({label, ", settled"});

    label = "commit_read, STATUS in the cycle after the command commit";
    command_round(reg_status, 1, 0, COMMIT_READ_LENGTH, label, commit);
    wait_free(commit);
    expect_settled({label, ", settled"});

    // timer commit with an arm write carried out in it
    label = "commit_read, STATUS in the timer commit cycle with an arm write";
    env.write_mode(2, 0, 4);
    env.arm_write();
    expect_settled({label, ", armed"});
    commit += longint'(COMMIT_READ_LENGTH);
    wait_before(commit - 400);
    take_bus();
    fork
      arm_in(commit, label);
      read_in(reg_status, commit, label, seen);
    join
    take_commit();
    compare_at_commit(reg_status, seen, from_model(reg_status), commit, commit, label);
    env.sb.csr_write(reg_ctrl, env.ctrl_enables() | ctrl_arm);
    env.armed = 1'b1;
    expect_commit(commit, label);
    env.hold_service = 1'b0;
    wait_free(commit);
    expect_settled("commit_read, after an arm write carried out in the timer commit cycle");

    // the next timer commit takes that arm bit
    label = "commit_read, CTRL in a timer commit armed in the previous commit cycle";
    commit += longint'(COMMIT_READ_LENGTH);
    wait_before(commit - 400);
    take_bus();
    read_in(reg_ctrl, commit, label, seen);
    take_commit();
    compare_at_commit(reg_ctrl, seen, from_model(reg_ctrl), commit, commit, label);
    expect_commit(commit, label);
    env.hold_service = 1'b0;
    wait_free(commit);
    expect_settled({label, ", settled"});

    // timer commit that turns the timer off
    label = "commit_read, STATUS in the timer commit cycle";
    csr_shadow_write(reg_cfg_epoch_len, 0);
    env.arm_write();
    expect_settled({label, ", armed"});
    commit += longint'(COMMIT_READ_LENGTH);
    wait_before(commit - 400);
    take_bus();
    read_in(reg_status, commit, label, seen);
    take_commit();
    compare_at_commit(reg_status, seen, from_model(reg_status), commit, commit, label);
    expect_commit(commit, label);
    env.hold_service = 1'b0;
    wait_free(commit);
    expect_settled({label, ", settled"});
    $display("[%0d] commit_read: %0d commits, generation %0d", env.ctl.cycle, env.sb.epoch,
             sre_model_generation());

    // one epoch of traffic, exported, checks the model against the design
    env.csr.write_ok(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error);
    env.write_ring();
    env.write_enables(1'b1, 1'b1);
    make_pool(300, 80, 15);
    epoch(2000, 40, LENGTHS_TYPICAL);
    env.command_swap();
    env.finish(1, 40, "commit_read");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"qry_saturated", "rec_idle_rate", "rsp_stall", "query_evict",
                        "swap_in_flight", "cfg_rewrite", "cfg_commit_race", "export_disabled",
                        "epoch_length", "swap_timer_same_cycle", "swap_commit_cycle",
                        "commit_read"};
  endfunction

  virtual task run(string name);
    case (name)
      "qry_saturated":         qry_saturated();
      "rec_idle_rate":         rec_idle_rate();
      "rsp_stall":             rsp_stall();
      "query_evict":           query_evict();
      "swap_in_flight":        swap_in_flight();
      "cfg_rewrite":           cfg_rewrite();
      "cfg_commit_race":       cfg_commit_race();
      "export_disabled":       export_disabled();
      "epoch_length":          epoch_length();
      "swap_timer_same_cycle": swap_timer_same_cycle();
      "swap_commit_cycle":     swap_commit_cycle();
      "commit_read":           commit_read();
      default:                 $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
