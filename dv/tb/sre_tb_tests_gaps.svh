// =============================================================================
// sre_tb_tests_gaps.svh : top-level tests of response credits and zero lengths
// =============================================================================

class sre_tb_tests_gaps extends sre_tb_tests;

  localparam int CREDITS = 4;

  // handshakes seen at the query and response ports
  longint        query_cycles    [$];
  bit     [15:0] query_tags      [$];
  longint        response_cycles [$];
  bit     [15:0] response_tags   [$];
  bit            monitor_started;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Port monitor
  // ---------------------------------------------------------------------------
  task port_loop();
    forever begin
      @(posedge env.ctl.clk);
      if (!env.ctl.rst_n) continue;
      if (env.queries.vif.tvalid && env.queries.vif.tready) begin
        query_cycles.push_back(env.ctl.cycle);
        query_tags.push_back(env.queries.vif.tdata[143:128]);
      end
      if (env.sink.vif.tvalid && env.sink.vif.tready) begin
        response_cycles.push_back(env.ctl.cycle);
        response_tags.push_back(env.sink.vif.tdata[15:0]);
      end
    end
  endtask

  task port_monitor();
    if (monitor_started) return;
    monitor_started = 1'b1;
    response_monitor();
    fork
      port_loop();
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Response sink control
  // ---------------------------------------------------------------------------
  // The sink samples its hold flag at the rising edge, so the flag is changed
  // at the falling edge to avoid a race with it.
  task sink_hold(bit hold);
    @(negedge env.ctl.clk);
    env.sink.hold = hold;
  endtask

  // Lets exactly one response go: tready is high for one cycle, in which
  // tvalid must already be high.
  task release_one(string when);
    int unsigned waited;
    int          taken_before;
    waited = 0;
    while (env.sink.vif.tvalid !== 1'b1) begin
      @(negedge env.ctl.clk);
      if (++waited > 2000) begin
        env.fail($sformatf("%s: no response offered for %0d cycles", when, waited));
        return;
      end
    end
    taken_before = response_cycles.size();
    @(negedge env.ctl.clk);
    env.sink.hold = 1'b0;
    @(negedge env.ctl.clk);
    env.sink.hold = 1'b1;
    @(negedge env.ctl.clk);
    @(negedge env.ctl.clk);
    if (response_cycles.size() != taken_before + 1)
      env.fail($sformatf(
               "%s: %0d responses taken in one cycle of tready",
               when,
               response_cycles.size() - taken_before
               ));
  endtask

  // queries on offer in every cycle until taken, for keys of the pool and some
  // unseen keys
  function void offer_queries(int unsigned count);
    bit [143:0] qrys[$];
    make_queries(qrys, count, env.active_key_mode);
    foreach (qrys[i]) env.queries.queue.push_back(qrys[i]);
  endfunction

  // waits until the query port has taken count queries in all, or the limit
  task wait_queries(int count, int unsigned limit, output int unsigned waited);
    waited = 0;
    while (query_cycles.size() < count && waited < limit) begin
      @(negedge env.ctl.clk);
      waited++;
    end
  endtask

  // the query port takes nothing for cycles while a query is on offer
  task expect_refused(int unsigned cycles, string when);
    int          taken;
    int unsigned offered;
    taken   = query_cycles.size();
    offered = 0;
    repeat (cycles) begin
      @(negedge env.ctl.clk);
      if (env.queries.vif.tvalid === 1'b1) offered++;
    end
    if (query_cycles.size() != taken)
      env.fail($sformatf(
               "%s: %0d queries taken with every credit held", when, query_cycles.size() - taken));
    if (offered != cycles)
      env.fail($sformatf("%s: query offered in only %0d of %0d cycles", when, offered, cycles));
  endtask

  // ===========================================================================
  // rsp_four_credits
  // ===========================================================================
  // With m_axis_rsp_tready held low and a query on offer in every cycle, the
  // query port must take exactly four queries and then refuse the fifth for
  // a long stall. Each single response handshake must then let exactly one
  // more query in, and only after it. Records keep flowing throughout, and
  // the responses must leave in query order with the model's values.
  localparam int CREDIT_ROUNDS = 3;
  localparam int CREDIT_RELEASES = 4;

  task credit_round(int round, int unsigned stall);
    int          base_queries;
    int          base_responses;
    longint      response_cycle;
    longint      query_cycle;
    int unsigned waited;
    string       when;

    base_queries   = query_cycles.size();
    base_responses = response_cycles.size();
    if (base_queries != base_responses)
      $fatal(1, "round %0d starts with %0d responses due", round, base_queries - base_responses);

    sink_hold(1'b1);
    push_records_background(4000);
    offer_queries(CREDITS + CREDIT_RELEASES + 1);

    // every credit taken while no response can leave
    when = $sformatf("round %0d, m_axis_rsp stalled", round);
    wait_queries(base_queries + CREDITS, 2000, waited);
    if (query_cycles.size() != base_queries + CREDITS) begin
      env.fail($sformatf(
               "%s: %0d queries taken in %0d cycles, %0d credits free",
               when,
               query_cycles.size() - base_queries,
               waited,
               CREDITS
               ));
      sink_hold(1'b0);
      env.wait_quiet(20000);
      return;
    end
    if (response_cycles.size() != base_responses)
      env.fail($sformatf("%s: response taken with tready low", when));
    $display("[%0d] rsp_four_credits round %0d: %0d queries held after %0d cycles", env.ctl.cycle,
             round, CREDITS, waited);
    reach("four credits held");

    // the fifth query waits for a credit
    expect_refused(stall, when);

    // one response, one credit, one more query
    for (int release_number = 0; release_number < CREDIT_RELEASES; release_number++) begin
      when = $sformatf("round %0d, response %0d released alone", round, release_number);
      release_one(when);
      wait_queries(base_queries + CREDITS + release_number + 1, 64, waited);
      if (query_cycles.size() != base_queries + CREDITS + release_number + 1) begin
        env.fail($sformatf(
                 "%s: no query taken within %0d cycles of the credit returned", when, waited));
        break;
      end
      response_cycle = response_cycles[base_responses+release_number];
      query_cycle    = query_cycles[base_queries+CREDITS+release_number];
      if (query_cycle <= response_cycle)
        env.fail($sformatf(
                 "%s: query taken in cycle %0d, credit returned in cycle %0d",
                 when,
                 query_cycle,
                 response_cycle
                 ));
      $display("[%0d] rsp_four_credits %s: response in cycle %0d, next query taken in cycle %0d",
               env.ctl.cycle, when, response_cycle, query_cycle);
      expect_refused(200 + rng.below(200), when);
      reach("credit returned by one response");
    end

    // the rest drains in order
    sink_hold(1'b0);
    env.wait_quiet(20000);
    if (response_cycles.size() != query_cycles.size())
      env.fail($sformatf(
               "round %0d: %0d responses for %0d queries",
               round,
               response_cycles.size(),
               query_cycles.size()
               ));
  endtask

  // records from the pool on offer in the background
  function void push_records_background(int unsigned count);
    bit [383:0] recs[$];
    make_records(recs, count, env.active_count_mode == 1 ? LENGTHS_WIDE : LENGTHS_TYPICAL);
    foreach (recs[i]) env.records.queue.push_back(recs[i]);
  endfunction

  function void check_tag_order(string name);
    int unsigned count;
    count = query_tags.size() < response_tags.size() ? query_tags.size() : response_tags.size();
    for (int i = 0; i < int'(count); i++)
    if (query_tags[i] != response_tags[i]) begin
      env.fail($sformatf(
               "%s: response %0d carries tag %04h, query %0d had tag %04h",
               name,
               i,
               response_tags[i],
               i,
               query_tags[i]
               ));
      break;
    end
  endfunction

  task rsp_four_credits();
    bit [383:0] recs            [$];
    bit [143:0] none            [$];
    int         queries_offered;

    need("four credits held");
    need("credit returned by one response");
    begin_reach();
    set_rates(60, 100, 100);
    env.sink.stall_permille = 0;
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    port_monitor();
    make_pool(300, 85, 10);
    make_records(recs, 3000, LENGTHS_TYPICAL);
    env.run_traffic(recs, none);

    for (int round = 0; round < CREDIT_ROUNDS; round++) begin
      credit_round(round, 1000 + rng.below(2000));
      if (round == 0) begin
        stage(2, 1, 2, 1'b1);
        env.command_swap();
      end
    end
    check_tag_order("rsp_four_credits");
    env.command_swap();
    env.wait_exports();

    // the export ran with a random BID on its write responses
    $display("[%0d] rsp_four_credits: %0d of %0d write responses carried a nonzero BID",
             env.ctl.cycle, env.mem.responses_with_id, env.mem.bursts);
    if (env.mem.responses_with_id == 0) env.fail("every write response carried BID 0");
    end_reach("rsp_four_credits");
    queries_offered = CREDIT_ROUNDS * (CREDITS + CREDIT_RELEASES + 1);
    env.finish(2, longint'(queries_offered), "rsp_four_credits");
  endtask

  // ===========================================================================
  // bytes_zero_length_evict
  // ===========================================================================
  // Heavy columns are zero, so every key owns bucket 0 of all four
  // sub-tables. In byte mode at λ = 32 a record of length zero installs its
  // key with vote+ zero, and the next charge of that bucket evicts it at once
  // and moves zero units, so the light part and the rounding tally stay
  // untouched. In the first two epochs a zero-length key is installed and
  // matched by a second zero-length record, three keys fill the other
  // buckets, a zero-length record of a new key evicts the first key, and a
  // record of a fourth key evicts that one. The first epoch spaces the
  // records apart and the second sends them back to back. In the third epoch
  // the zero-length key takes the last empty bucket and the next record
  // evicts it, and a zero-length record then charges a bucket without
  // evicting. The first key finally comes back with 1 to 63 bytes and leaves
  // one unit in each row. The responses are checked against the values below,
  // and the scoreboard compares them and each exported epoch with the model.
  localparam int ZERO_ROUNDS = 3;

  int unsigned zero_ids[$];

  function bit [383:0] pool_record(int unsigned id, int unsigned length);
    sre_tb_flow_t flow;
    flow = pool[id];
    flow.src[127:32] = {rng.next32(), rng.next64()};
    flow.dst[127:32] = {rng.next32(), rng.next64()};
    return record_pack(flow, 16'(length), {4'(rng.next32()), rng.next64()});
  endfunction

  function bit [127:0] pool_key(int unsigned id);
    return record_key(record_pack(pool[id], 16'd0, '0), 0);
  endfunction

  // one query per key after all records, and the responses by tag
  task ask(int unsigned ids[$], output bit [127:0] answers[$]);
    bit [383:0] none[$];
    bit [143:0] qrys[$];
    foreach (ids[i]) qrys.push_back(env.make_query(pool_key(ids[i])));
    env.run_traffic(none, qrys);
    answers.delete();
    foreach (qrys[i]) begin
      if (tagged_responses.exists(qrys[i][143:128]) == 0) begin
        env.fail($sformatf("no response seen for tag %04h", qrys[i][143:128]));
        answers.push_back('0);
      end else begin
        answers.push_back(tagged_responses[qrys[i][143:128]]);
      end
    end
  endtask

  function void expect_answer(string what, bit [127:0] response, bit found, bit flag,
                              int unsigned estimate);
    expect_response(what, response, found, flag, longint'(estimate));
    if (response[58] !== 1'b1) env.fail($sformatf("%s: response not in byte mode", what));
  endfunction

  task send(bit [383:0] recs[$], bit spaced);
    bit [383:0] one [$];
    bit [143:0] none[$];
    if (!spaced) begin
      env.run_traffic(recs, none);
      return;
    end
    foreach (recs[i]) begin
      one.delete();
      one.push_back(recs[i]);
      env.run_traffic(one, none);
    end
  endtask

  task zero_round(int round);
    int unsigned             zero_first;
    int unsigned             zero_second;
    int unsigned             fill             [3];
    int unsigned             last;
    int unsigned             lengths          [3];
    int unsigned             last_length;
    int unsigned             back_length;
    int unsigned             asked            [$];
    int unsigned             want_evictions;
    bit              [383:0] recs             [$];
    bit              [127:0] answers          [$];
    bit              [511:0] comp;
    longint unsigned         evictions_before;
    longint unsigned         evictions;
    bit                      spaced;
    string                   when;

    // six keys of the round
    zero_first  = zero_ids.pop_front();
    zero_second = zero_ids.pop_front();
    foreach (fill[i]) fill[i] = zero_ids.pop_front();
    last = zero_ids.pop_front();
    foreach (lengths[i]) lengths[i] = rng.range(40, 1500);
    last_length = 64 * rng.range(1, 20) + rng.range(1, 63);
    back_length = rng.range(1, 63);
    spaced = round == 0;
    when = $sformatf("epoch %0d (%0s)", env.sb.epoch, spaced ? "records spaced" : "back to back");

    env.sb.flush();
    evictions_before = sre_model_counter(CNT_EVICTIONS);
    if (round < 2) begin
      recs.push_back(pool_record(zero_first, 0));
      recs.push_back(pool_record(zero_first, 0));
      foreach (fill[i]) recs.push_back(pool_record(fill[i], lengths[i]));
      recs.push_back(pool_record(zero_second, 0));
      recs.push_back(pool_record(last, last_length));
      want_evictions = 2;
    end else begin
      foreach (fill[i]) recs.push_back(pool_record(fill[i], lengths[i]));
      recs.push_back(pool_record(zero_first, 0));
      recs.push_back(pool_record(last, last_length));
      recs.push_back(pool_record(zero_second, 0));
      want_evictions = 1;
    end
    send(recs, spaced);

    // evictions in the model, with nothing moved to the light part
    env.sb.flush();
    evictions = sre_model_counter(CNT_EVICTIONS) - evictions_before;
    sre_model_epoch_completion(env.sb.epoch, 1, comp);
    if (evictions != longint'(want_evictions))
      env.fail(
          $sformatf(
          "%s: model shows %0d evictions, the stimulus makes %0d", when, evictions, want_evictions
          ));
    if (comp[495:448] != '0 || comp[367:320] != '0 || comp[431:384] != '0)
      env.fail($sformatf(
               "%s: model tallies rounding %0d lost %0d %0d after zero-unit updates",
               when,
               comp[495:448],
               comp[367:320],
               comp[431:384]
               ));

    // both zero-length keys absent, the light part empty
    asked = '{zero_first, zero_second, fill[0], fill[1], fill[2], last};
    ask(asked, answers);
    expect_answer({when, ", first zero-length key"}, answers[0], 1'b0, 1'b0, 0);
    expect_answer({when, ", second zero-length key"}, answers[1], 1'b0, 1'b0, 0);
    for (int i = 0; i < 3; i++)
      expect_answer($sformatf("%s, key %0d", when, i), answers[2+i], 1'b1, 1'b0, lengths[i]);
    expect_answer({when, ", key installed by the last eviction"}, answers[5], 1'b1, 1'b1,
                  last_length);

    // the first key comes back, is charged and leaves one unit in each row
    recs.delete();
    recs.push_back(pool_record(zero_first, back_length));
    send(recs, spaced);
    asked = '{zero_first};
    ask(asked, answers);
    expect_answer({when, ", first key charged once"}, answers[0], 1'b0, 1'b0, 64);
    reach($sformatf("zero-length round %0d", round));
  endtask

  task bytes_zero_length_evict();
    sre_tb_matrix_t         words;
    bit             [127:0] seen_keys[bit [127:0]];

    for (int round = 0; round < ZERO_ROUNDS; round++)
      need($sformatf("zero-length round %0d", round));
    begin_reach();
    set_rates(100, 100, 100);
    env.sink.stall_permille = 0;
    words = env.random_matrix();
    for (int c = 0; c < int'(env.light_column(0)); c++)
      for (int w = 0; w < 4; w++) words[4*c+w] = '0;
    env.bring_up(words, 0, 1, 5, 1'b1);
    port_monitor();

    // distinct IPv4 keys, six per round
    make_pool(8 * ZERO_ROUNDS, 100, 0);
    foreach (pool[i]) begin
      bit [127:0] key;
      key = pool_key(i);
      if (seen_keys.exists(key) == 0) begin
        seen_keys[key] = key;
        zero_ids.push_back(i);
      end
    end
    if (zero_ids.size() < 6 * ZERO_ROUNDS) $fatal(1, "key pool holds repeated keys");

    for (int round = 0; round < ZERO_ROUNDS; round++) begin
      zero_round(round);
      env.command_swap();
    end
    end_reach("bytes_zero_length_evict");
    env.finish(ZERO_ROUNDS, 21, "bytes_zero_length_evict");
  endtask

  // ---------------------------------------------------------------------------
  // Reach bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned reached[string];

  function void need(string name);
    reached[name] = 0;
  endfunction

  function void reach(string name);
    if (reached.exists(name)) reached[name]++;
  endfunction

  function void begin_reach();
    foreach (reached[name]) reached[name] = 0;
  endfunction

  function void end_reach(string test);
    foreach (reached[name])
    if (reached[name] == 0) env.fail($sformatf("%s never reached: %s", test, name));
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"rsp_four_credits", "bytes_zero_length_evict"};
  endfunction

  virtual task run(string name);
    case (name)
      "rsp_four_credits":        rsp_four_credits();
      "bytes_zero_length_evict": bytes_zero_length_evict();
      default:                   $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
