// =============================================================================
// sre_tb_tests_matrix.svh : top-level tests of the matrix registers
// =============================================================================

// one write of matrix_commit_race, offset as due cycle minus commit cycle
typedef struct {
  int kind;
  int offset;
} sre_tb_matrix_race_t;

class sre_tb_tests_matrix extends sre_tb_tests;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // matrix_all_words
  localparam int unsigned PAST_WORDS = 16;
  localparam int unsigned SPREAD_WORDS = 48;
  localparam int unsigned TWICE_WORDS = 8;
  localparam int unsigned WIDE_FLOWS = 8000;

  // matrix_commit_race
  localparam int unsigned EPOCH_LENGTH = 9000;
  localparam int RACE_FIRST = -4;
  localparam int RACE_LAST = 22;
  localparam int RACE_ALONE = 0;
  localparam int RACE_BEHIND_ARM = 1;

  sre_tb_axil_monitor monitor;
  bit                 feeding;

  // checks made, by name
  int unsigned        checks[string];

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  function void count(string name);
    if (checks.exists(name)) checks[name]++;
    else checks[name] = 1;
  endfunction

  function void require(string test, string name, int unsigned minimum);
    int unsigned made;
    made = checks.exists(name) ? checks[name] : 0;
    $display("[%0d] %s: %0d checks of %s (%0d needed)", env.ctl.cycle, test, made, name, minimum);
    if (made < minimum)
      env.fail($sformatf("%s: %0d checks of %s, test needs %0d", test, made, name, minimum));
  endfunction

  task start_monitor();
    monitor = new(env.csr.vif, env.ctl, env.sb);
    monitor.matrix_words = env.matrix_words;
    monitor.start();
  endtask

  task check_monitor(string test);
    env.wait_cycles(4);
    $display("[%0d] %s: monitor saw %s", env.ctl.cycle, test, monitor.summary());
    if (monitor.writes != env.csr.writes)
      env.fail($sformatf("%0d write responses taken for %0d writes", monitor.writes, env.csr.writes
               ));
    if (monitor.reads != env.csr.reads)
      env.fail($sformatf("%0d read responses taken for %0d reads", monitor.reads, env.csr.reads));
  endtask

  // ---------------------------------------------------------------------------
  // Matrix words
  // ---------------------------------------------------------------------------
  function int unsigned matrix_address(int unsigned index);
    return reg_matrix_base + 4 * index;
  endfunction

  function string word_name(int unsigned index);
    return $sformatf(
        "matrix word %0d (column %0d word %0d, 0x%03h)",
        index,
        index / 4,
        index % 4,
        matrix_address(
            index
        )
    );
  endfunction

  // A bijection of the word index, so the words of one set all differ and
  // every byte depends on the index.
  function bit [31:0] word_value(int unsigned index, bit [31:0] multiplier, bit [31:0] offset);
    bit [31:0] x;
    x = 32'(index) * (multiplier | 32'h1) + offset;
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function void shuffle_indices(ref int unsigned order[$], input int unsigned size);
    order.delete();
    for (int i = 0; i < int'(size); i++) order.push_back(i);
    for (int i = int'(size) - 1; i > 0; i--) begin
      int          j;
      int unsigned held;
      j        = int'(rng.below(i + 1));
      held     = order[i];
      order[i] = order[j];
      order[j] = held;
    end
  endfunction

  function int unsigned mode_value(int key_mode, int count_mode, int lambda_log2);
    return field_put(key_mode, mode_key) | field_put(count_mode, mode_count) |
        field_put(lambda_log2, mode_lambda);
  endfunction

  function longint write_taken(sre_tb_axil_timing_t timing);
    return timing.aw > timing.w ? timing.aw : timing.w;
  endfunction

  task matrix_write(int unsigned index, bit [31:0] value);
    env.csr.write_ok(matrix_address(index), value);
    env.shadow_matrix[index] = value;
    env.armed = 1'b0;
  endtask

  task shadow_write(int unsigned address, int unsigned value);
    env.csr.write_ok(address, value);
    if (address >= reg_matrix_base && address < matrix_address(env.matrix_words))
      env.shadow_matrix[(address-reg_matrix_base)/4] = value;
    env.armed = 1'b0;
  endtask

  // the word of the mirror that holds value, or -1
  function int holder(bit [31:0] value);
    for (int i = 0; i < int'(env.matrix_words); i++) if (env.shadow_matrix[i] == value) return i;
    return -1;
  endfunction

  // Every word against the mirror, in a seeded order. A value that belongs
  // to another word is named, as it points at a decode fault.
  task read_all(string when);
    int unsigned order [$];
    int unsigned wrong;
    shuffle_indices(order, env.matrix_words);
    wrong = 0;
    foreach (order[k]) begin
      int unsigned index;
      int unsigned value;
      int          other;
      string       hint;
      index = order[k];
      env.csr.read_ok(matrix_address(index), value);
      count("word read back");
      if (value == env.shadow_matrix[index]) continue;
      wrong++;
      if (wrong > 4) continue;
      other = holder(value);
      hint  = other >= 0 ? {", the value of ", word_name(other)} : "";
      env.fail($sformatf(
               "%s: %s reads 0x%08h, expected 0x%08h (bits 0x%08h differ)%s",
               when,
               word_name(
                   index
               ),
               value,
               env.shadow_matrix[index],
               value ^ env.shadow_matrix[index],
               hint
               ));
    end
    if (wrong > 0)
      env.fail($sformatf("%s: %0d of %0d matrix words differ", when, wrong, env.matrix_words));
  endtask

  function void check_distinct();
    int unsigned seen[bit [31:0]];
    for (int i = 0; i < int'(env.matrix_words); i++) begin
      if (seen.exists(env.shadow_matrix[i]))
        $fatal(
            1,
            "stimulus error: %s repeats the value of word %0d",
            word_name(
                i
            ),
            seen[env.shadow_matrix[i]]
        );
      seen[env.shadow_matrix[i]] = i;
    end
  endfunction

  task check_armed(bit expected, string when);
    int unsigned value;
    env.csr.read_ok(reg_status, value);
    count("arm bit");
    if (((value & status_armed) != 0) != expected)
      env.fail($sformatf(
               "%s: STATUS.armed %0d, expected %0d", when, (value & status_armed) != 0, expected));
  endtask

  // ---------------------------------------------------------------------------
  // matrix_all_words
  // ---------------------------------------------------------------------------
  // IPv6 flows with random addresses, so that every key bit of key mode 1
  // varies and every row of every column takes part in the hash.
  function void make_wide_pool(int unsigned flows);
    pool.delete();
    for (int i = 0; i < int'(flows); i++) begin
      sre_tb_flow_t flow;
      flow.src     = rng.next128();
      flow.dst     = rng.next128();
      flow.sport   = 16'(rng.next32());
      flow.dport   = 16'(rng.next32());
      flow.proto   = 8'd17;
      flow.version = 4'd6;
      pool.push_back(flow);
    end
  endfunction

  // Each flow once, so that the sub-tables fill up to the last one, with
  // repeats of popular flows mixed in. Only queued, the caller drains.
  task queue_wide_traffic(int unsigned repeats, int unsigned query_count);
    bit          [383:0] recs [$];
    bit          [143:0] qrys [$];
    int unsigned         order[$];
    shuffle_indices(order, pool.size());
    foreach (order[i]) recs.push_back(make_record(order[i], LENGTHS_TYPICAL));
    for (int i = 0; i < int'(repeats); i++)
      recs.insert(rng.below(recs.size() + 1), make_record(rng.skewed(pool.size()), LENGTHS_TYPICAL
                  ));
    make_queries(qrys, query_count, env.active_key_mode);
    foreach (recs[i]) env.records.queue.push_back(recs[i]);
    foreach (qrys[i]) env.queries.queue.push_back(qrys[i]);
  endtask

  task drain_wide_traffic();
    env.wait_quiet(40000 + 8 * WIDE_FLOWS + 400 * 300);
  endtask

  // the valid buckets of the last export must reach into the last sub-table
  task check_fill(string when);
    env.wait_exports();
    count("fill");
    if (env.valid_buckets <= (env.heavy_tables - 1) * env.heavy_depth)
      env.fail($sformatf(
               "%s: %0d valid buckets exported, more than %0d needed to reach sub-table %0d",
               when,
               env.valid_buckets,
               (env.heavy_tables - 1) * env.heavy_depth,
               env.heavy_tables - 1
               ));
  endtask

  // Each word of a spread is written with every bit flipped while a read of
  // it is taken 0 to 3 cycles after the write's later handshake. A read
  // taken one cycle after is carried out in the write's cycle and returns
  // the old value. The word is then written again and read by the next
  // access after the write response.
  task read_after_write();
    int unsigned order[$];
    int unsigned words[$];
    int          leads[4] = '{0, 1, 2, 3};

    shuffle_indices(order, env.matrix_words);
    words.push_back(0);
    words.push_back(env.matrix_words - 1);
    foreach (order[k])
      if (words.size() < SPREAD_WORDS && order[k] != 0 && order[k] != env.matrix_words - 1)
        words.push_back(order[k]);

    foreach (words[k]) begin
      sre_tb_axil_timing_t        write_timing;
      sre_tb_axil_timing_t        read_timing;
      int unsigned                index;
      int unsigned                address;
      int                         lead;
      bit                  [31:0] old_value;
      bit                  [31:0] value;
      bit                  [31:0] mask;
      bit                  [31:0] expected;
      longint                     taken;

      index     = words[k];
      address   = matrix_address(index);
      lead      = leads[k%4];
      old_value = env.shadow_matrix[index];
      value     = ~old_value;

      // read racing the write
      @(posedge env.ctl.clk);
      fork
        env.csr.write_plan(address, value, axil_plan(), write_timing);
        env.csr.read_plan(address, axil_plan(AXIL_TOGETHER, 0, 0, 32'(lead)), read_timing);
      join
      env.shadow_matrix[index] = value;
      taken = write_taken(write_timing);
      if (write_timing.resp != OKAY)
        env.fail($sformatf("write of %s answered %0d", word_name(index), write_timing.resp));
      if (write_timing.response_valid != taken + 3)
        env.fail($sformatf(
                 "write of %s taken in cycle %0d answered in cycle %0d",
                 word_name(
                     index
                 ),
                 taken,
                 write_timing.response_valid
                 ));
      expected = lead <= 1 ? old_value : value;
      if (read_timing.ar != taken + longint'(lead))
        env.fail($sformatf(
                 "read of %s taken in cycle %0d, aimed at %0d",
                 word_name(
                     index
                 ),
                 read_timing.ar,
                 taken + longint'(lead)
                 ));
      else if (read_timing.resp != OKAY || read_timing.data != expected)
        env.fail($sformatf(
                 "read of %s taken %0d cycles after the write answered %0d with 0x%08h, expected the %0s value 0x%08h",
                 word_name(
                     index
                 ),
                 lead,
                 read_timing.resp,
                 read_timing.data,
                 lead <= 1 ? "old" : "new",
                 expected
                 ));
      count("read after write");

      // next access right behind the write response
      mask = rng.next32();
      if (mask == 32'h0 || mask == 32'hFFFF_FFFF) mask = 32'h0F0F_F0F0;
      value = value ^ mask;
      env.csr.write_plan(address, value, axil_plan(), write_timing);
      env.csr.read_plan(address, axil_plan(), read_timing);
      env.shadow_matrix[index] = value;
      if (read_timing.ar != write_timing.response + 1)
        env.fail($sformatf(
                 "read of %s taken in cycle %0d, write answered in cycle %0d",
                 word_name(
                     index
                 ),
                 read_timing.ar,
                 write_timing.response
                 ));
      else if (read_timing.resp != OKAY || read_timing.data != value)
        env.fail($sformatf(
                 "read of %s right after its write answered %0d with 0x%08h, 0x%08h written",
                 word_name(
                     index
                 ),
                 read_timing.resp,
                 read_timing.data,
                 value
                 ));
      count("read after write");
    end
  endtask

  // one whole set in a seeded order
  task write_set(sre_tb_matrix_t words);
    int unsigned order[$];
    shuffle_indices(order, env.matrix_words);
    foreach (order[k]) matrix_write(order[k], words[order[k]]);
  endtask

  // a few words written twice, the second value from another permutation
  task write_twice(bit [31:0] multiplier, bit [31:0] offset);
    int unsigned order[$];
    shuffle_indices(order, env.matrix_words);
    for (int k = 0; k < int'(TWICE_WORDS); k++) begin
      int unsigned index;
      index = order[k];
      matrix_write(index, ~env.shadow_matrix[index]);
      matrix_write(index, word_value(index, multiplier, offset));
      count("word written twice");
    end
  endtask

  // The addresses past the last word are not mapped. Reads and writes get
  // SLVERR, and a write must leave every matrix word and the arm bit alone.
  task past_the_end();
    for (int k = 0; k < int'(PAST_WORDS); k++) begin
      int unsigned       address;
      int unsigned       value;
      bit          [1:0] resp;
      address = matrix_address(env.matrix_words + k);
      env.csr.read(address, value, resp);
      count("past the end");
      if (resp != SLVERR)
        env.fail($sformatf(
                 "read of 0x%03h, %0d words past the last matrix word, answered %0d",
                 address,
                 k + 1,
                 resp
                 ));
      env.csr.write(address, rng.next32(), resp);
      count("past the end");
      if (resp != SLVERR)
        env.fail($sformatf(
                 "write to 0x%03h, %0d words past the last matrix word, answered %0d",
                 address,
                 k + 1,
                 resp
                 ));
    end
  endtask

  task matrix_all_words();
    sre_tb_matrix_t words;
    bit    [  31:0] multiplier;
    bit    [  31:0] offset;

    set_rates(90, 70, 80);
    start_monitor();
    env.reset_and_init();

    // reset value
    read_all("after reset");

    // reads around and right behind writes
    read_after_write();

    // first set
    multiplier = rng.next32();
    offset     = rng.next32();
    foreach (words[i]) words[i] = '0;
    for (int i = 0; i < int'(env.matrix_words); i++) words[i] = word_value(i, multiplier, offset);
    write_set(words);
    write_twice(rng.next32(), rng.next32());
    check_distinct();
    read_all("first set written");

    // rest of the configuration, armed last
    env.write_ring();
    env.csr.write_ok(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error);
    env.csr.write_ok(reg_cfg_epoch_len, 0);
    env.write_mode(1, 0, 1);
    env.write_enables(1'b1, 1'b1);
    env.arm();

    // unmapped words past the last one
    past_the_end();
    check_armed(1'b1, "after the writes past the last matrix word");
    read_all("after the writes past the last matrix word");

    // epoch 1 hashes with the first set
    env.wait_ready();
    env.command_swap();
    read_all("after the armed commit");

    // Epoch 1 traffic while the second set, the complement of the first,
    // goes into the shadow words. The active set must not follow.
    make_wide_pool(WIDE_FLOWS);
    queue_wide_traffic(WIDE_FLOWS / 4, 300);
    foreach (words[i]) words[i] = ~env.shadow_matrix[i];
    write_set(words);
    check_distinct();
    read_all("second set written during traffic");
    drain_wide_traffic();
    check_armed(1'b0, "after the second set");

    // epoch 2 keeps the first set
    env.command_swap();
    read_all("after the unarmed commit");
    check_fill("epoch 1");
    queue_wide_traffic(WIDE_FLOWS / 4, 150);
    drain_wide_traffic();

    // epoch 3 hashes with the second set
    env.arm();
    env.command_swap();
    read_all("after the second armed commit");
    make_wide_pool(WIDE_FLOWS);
    queue_wide_traffic(WIDE_FLOWS / 4, 300);
    drain_wide_traffic();
    env.command_swap();
    read_all("after the last commit");
    check_fill("epoch 3");

    check_monitor("matrix_all_words");
    require("matrix_all_words", "word read back", 8 * env.matrix_words);
    require("matrix_all_words", "read after write", 2 * SPREAD_WORDS);
    require("matrix_all_words", "word written twice", TWICE_WORDS);
    require("matrix_all_words", "past the end", 2 * PAST_WORDS);
    require("matrix_all_words", "arm bit", 2);
    require("matrix_all_words", "fill", 2);
    env.finish(4, 700, "matrix_all_words");
  endtask

  // ---------------------------------------------------------------------------
  // matrix_commit_race
  // ---------------------------------------------------------------------------
  // Uniform draws from a wide pool bring several thousand keys into every
  // epoch, so that every sub-table holds keys and a column of any index
  // moves buckets in the export.
  task start_feeding();
    feeding = 1'b1;
    fork
      while (feeding) begin
        if (env.records.queue.size() < 2000)
          for (int i = 0; i < 3000; i++)
          env.records.queue.push_back(make_record(rng.below(pool.size()), LENGTHS_TYPICAL));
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

  // A write whose later handshake falls in cycle target. Must be called
  // right after a clock edge.
  task aimed_write(int unsigned address, int unsigned value, sre_tb_axil_plan_t plan,
                   longint target, output sre_tb_axil_timing_t timing, input string when);
    if (env.ctl.cycle + 1 + longint'(plan.gap) > target)
      env.fail($sformatf(
               "%s: write to 0x%03h cannot be taken in cycle %0d, now %0d",
               when,
               address,
               target,
               env.ctl.cycle
               ));
    while (env.ctl.cycle + 1 + longint'(plan.gap) < target) @(posedge env.ctl.clk);
    env.csr.write_plan(address, value, plan, timing);
    if (write_taken(timing) != target)
      env.fail($sformatf(
               "%s: write to 0x%03h taken in cycle %0d, aimed at %0d",
               when,
               address,
               write_taken(
                   timing
               ),
               target
               ));
  endtask

  task aimed_read(int unsigned address, longint target, output sre_tb_axil_timing_t timing,
                  input string when);
    if (env.ctl.cycle + 1 > target)
      env.fail($sformatf(
               "%s: read of 0x%03h cannot be taken in cycle %0d, now %0d",
               when,
               address,
               target,
               env.ctl.cycle
               ));
    while (env.ctl.cycle + 1 < target) @(posedge env.ctl.clk);
    env.csr.read_plan(address, axil_plan(), timing);
    if (timing.ar != target)
      env.fail(
          $sformatf(
          "%s: read of 0x%03h taken in cycle %0d, aimed at %0d", when, address, timing.ar, target));
  endtask

  task wait_placed(int unsigned placed, longint limit);
    longint waited;
    waited = 0;
    while (env.commits_placed < placed) begin
      @(posedge env.ctl.clk);
      if (++waited > limit) $fatal(1, "commit %0d not placed after %0d cycles", placed, limit);
    end
  endtask

  // Timer commits every EPOCH_LENGTH cycles with traffic running, each after
  // an armed shadow set. One matrix word races each commit, with every bit
  // flipped and its due cycle (two cycles after its later handshake) from
  // RACE_FIRST to RACE_LAST cycles from the commit cycle, which is two cycles
  // before the rise of irq. A write due two or more cycles before the commit
  // lands before the load and clears the arm bit, so the commit keeps the
  // active set. One due in the cycle before the commit or in the commit cycle
  // is held and carried out in the cycle after it. A read of the word in the
  // cycle it is carried out in returns the old value, and one four cycles
  // later the new value. In the second kind an arm write is carried out in
  // the commit cycle, stays set after the commit, and the raced word, due 4
  // or more cycles later, clears it.
  task matrix_commit_race();
    sre_tb_matrix_race_t rounds[$];
    sre_tb_matrix_t expected_active;
    sre_tb_axil_order_t orders[3] = '{AXIL_TOGETHER, AXIL_AW_FIRST, AXIL_W_FIRST};
    int sides[RACE_LAST-RACE_FIRST+1];
    int unsigned expected_generation;
    int unsigned active_mode;
    int unsigned status;
    longint previous_rise;
    string line;

    set_rates(95, 40, 80);
    start_monitor();
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent  = 100;
    env.mem.b_delay_max      = 30;
    env.bring_up(env.random_matrix(), 1, 0, 3, 1'b1);
    env.wait_exports();
    make_wide_pool(4 * WIDE_FLOWS);
    env.start_lazy();
    start_feeding();

    for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
      sre_tb_matrix_race_t race;
      race.kind   = RACE_ALONE;
      race.offset = offset;
      rounds.push_back(race);
      if (offset >= 4 && offset % 2 == 0) begin
        race.kind = RACE_BEHIND_ARM;
        rounds.push_back(race);
      end
    end
    for (int i = rounds.size() - 1; i > 0; i--) begin
      sre_tb_matrix_race_t held;
      int                  j;
      j         = int'(rng.below(i + 1));
      held      = rounds[i];
      rounds[i] = rounds[j];
      rounds[j] = held;
    end
    foreach (sides[o]) sides[o] = -1;

    // the timer starts at a command commit
    shadow_write(reg_cfg_epoch_len, EPOCH_LENGTH);
    env.arm_write();
    expected_active     = env.shadow_matrix;
    expected_generation = (env.sb.generation + 1) & 32'hFFFF;
    active_mode         = mode_value(1, 0, 3);
    env.request_swap();
    wait_placed(env.commits_placed + 1, 20000);
    previous_rise = env.sb.irq_rise_cycle;
    env.csr.read_ok(reg_status, status);
    if (field_get(status, status_generation) != expected_generation)
      env.fail($sformatf(
               "STATUS generation %0d after the first armed commit, expected %0d",
               field_get(
                   status, status_generation
               ),
               expected_generation
               ));

    foreach (rounds[r]) begin
      sre_tb_matrix_race_t        race;
      sre_tb_matrix_t             loaded;
      sre_tb_axil_plan_t          plan;
      sre_tb_axil_timing_t        timing;
      sre_tb_axil_timing_t        arm_timing;
      sre_tb_axil_timing_t        first;
      sre_tb_axil_timing_t        second;
      sre_tb_placement_t          placed;
      int unsigned                index;
      int unsigned                address;
      int unsigned                set_mode;
      int unsigned                readback;
      int unsigned                placed_before;
      int unsigned                wrong;
      int                         key_mode;
      int                         count_mode;
      int                         lambda_log2;
      int                         gap;
      bit                  [31:0] old_value;
      bit                  [31:0] value;
      bit                         before_load;
      longint                     predicted;
      longint                     rise;
      longint                     commit;
      longint                     due;
      longint                     handshake;
      longint                     carried;
      longint                     earliest;
      string                      when;

      race        = rounds[r];
      predicted   = previous_rise + longint'(EPOCH_LENGTH);
      commit      = predicted - 2;
      due         = commit + longint'(race.offset);
      handshake   = due - 2;
      carried     = race.offset == -1 || race.offset == 0 ? commit + 1 : due;
      before_load = race.offset <= -2;

      // next shadow set, armed
      env.wait_cycles(rng.range(300, 1500));
      for (int i = 0; i < 8; i++)
      shadow_write(matrix_address(rng.below(env.matrix_words)), rng.next32());
      key_mode    = int'(rng.range(1, 3));
      count_mode  = int'(rng.below(2));
      lambda_log2 = int'(rng.range(1, 5));
      set_mode    = mode_value(key_mode, count_mode, lambda_log2);
      env.write_mode(key_mode, count_mode, lambda_log2);
      shadow_write(reg_cfg_epoch_len, EPOCH_LENGTH);
      env.arm_write();
      loaded    = env.shadow_matrix;

      // raced word, every bit flipped
      index     = rng.below(env.matrix_words);
      address   = matrix_address(index);
      old_value = env.shadow_matrix[index];
      value     = ~old_value;
      gap       = r % 3 == 0 ? 0 : 1 + r % 3;
      if (race.kind == RACE_BEHIND_ARM && gap > race.offset - 4) gap = 0;
      plan = axil_plan(orders[r%3], 32'(gap), 0, 0);
      when = $sformatf(
          "round %0d: %s %s %0d cycles from the commit",
          r,
          word_name(
              index
          ),
          race.kind == RACE_BEHIND_ARM ? "behind an arm write, due" : "due",
          race.offset
      );
      earliest = race.kind == RACE_BEHIND_ARM ? commit - 2 :
          handshake - longint'(gap) < carried - 1 ? handshake - longint'(gap) : carried - 1;
      if (env.ctl.cycle + 200 > earliest) begin
        env.fail($sformatf("%s: set-up ran past the commit", when));
        break;
      end

      // the bus is left to the race around the commit
      while (env.ctl.cycle + 80 < earliest) @(posedge env.ctl.clk);
      env.hold_service = 1'b1;
      placed_before = env.commits_placed;
      if (race.kind == RACE_ALONE)
        fork
          aimed_write(address, value, plan, handshake, timing, when);
          begin
            aimed_read(address, carried - 1, first, when);
            aimed_read(address, carried + 3, second, when);
          end
        join
      else
        fork
          begin
            aimed_write(reg_ctrl, env.ctrl_enables() | ctrl_arm, axil_plan(), commit - 2,
                        arm_timing, when);
            aimed_write(address, value, plan, handshake, timing, when);
          end
          begin
            aimed_read(reg_status, due - 3, first, when);
            aimed_read(reg_status, due + 1, second, when);
          end
        join
      env.wait_cycles(8);
      env.hold_service = 1'b0;
      env.shadow_matrix[index] = value;
      env.armed = 1'b0;

      // carry-out cycle of the raced word
      if (timing.resp != OKAY) env.fail($sformatf("%s: answered %0d", when, timing.resp));
      if (timing.response_valid != carried + 1)
        env.fail($sformatf(
                 "%s: taken in cycle %0d and answered in cycle %0d, expected %0d for a write carried out in cycle %0d",
                 when,
                 write_taken(
                     timing
                 ),
                 timing.response_valid,
                 carried + 1,
                 carried
                 ));
      if (carried != due) count("held write");
      if (race.kind == RACE_ALONE) begin
        if (first.resp != OKAY || first.data != old_value)
          env.fail($sformatf(
                   "%s: read taken in cycle %0d answered %0d with 0x%08h, the old value 0x%08h expected",
                   when,
                   first.ar,
                   first.resp,
                   first.data,
                   old_value
                   ));
        if (second.resp != OKAY || second.data != value)
          env.fail($sformatf(
                   "%s: read taken in cycle %0d answered %0d with 0x%08h, the new value 0x%08h expected",
                   when,
                   second.ar,
                   second.resp,
                   second.data,
                   value
                   ));
        count("read around the write");
        count("read around the write");
      end else begin
        if (arm_timing.resp != OKAY)
          env.fail($sformatf("%s: arm write answered %0d", when, arm_timing.resp));
        if ((first.data & status_armed) == 0)
          env.fail(
              $sformatf(
              "%s: arm bit written in the commit cycle reads clear in cycle %0d", when, first.ar + 1
              ));
        if ((second.data & status_armed) != 0)
          env.fail($sformatf(
                   "%s: arm bit still set in cycle %0d, after the matrix write", when, second.ar + 1
                   ));
        count("arm cleared after the commit");
      end

      // the commit, and the set it loaded
      wait_placed(placed_before + 1, 4 * EPOCH_LENGTH);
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
      if (!placed.explained)
        env.fail($sformatf("%s: no order of the writes explains the commit", when));
      if (placed.armed != !before_load)
        env.fail($sformatf(
                 "%s: the scoreboard placed %0s commit, expected %0s",
                 when,
                 placed.armed ? "an armed" : "an unarmed",
                 before_load ? "an unarmed" : "an armed"
                 ));
      if (!before_load) begin
        expected_active     = loaded;
        expected_generation = (expected_generation + 1) & 32'hFFFF;
        active_mode         = set_mode;
      end
      wrong = 0;
      for (int i = 0; i < int'(env.matrix_words); i++)
      if (env.sb.active.matrix[i] != expected_active[i]) wrong++;
      if (wrong != 0)
        env.fail($sformatf(
                 "%s: epoch %0d hashes with %0d matrix words other than the %0s set",
                 when,
                 env.sb.epoch,
                 wrong,
                 before_load ? "previous" : "armed"
                 ));
      count("epoch matrices");

      // registers after the commit
      env.csr.read_ok(reg_status, status);
      if (field_get(status, status_generation) != expected_generation)
        env.fail($sformatf(
                 "%s: STATUS generation %0d, expected %0d",
                 when,
                 field_get(
                     status, status_generation
                 ),
                 expected_generation
                 ));
      if ((status & status_armed) != 0) env.fail($sformatf("%s: STATUS.armed still set", when));
      env.csr.read_ok(reg_act_mode, readback);
      if (readback != active_mode)
        env.fail($sformatf("%s: ACT_MODE 0x%08h, expected 0x%08h", when, readback, active_mode));
      env.csr.read_ok(address, readback);
      if (readback != value)
        env.fail($sformatf(
                 "%s: reads 0x%08h after the commit, 0x%08h written", when, readback, value));
      count("round");
      count(before_load ? "landed before" : "landed after");
      if (race.kind == RACE_ALONE) sides[race.offset-RACE_FIRST] = before_load ? 0 : 1;
      $display(
          "[%0d] matrix_commit_race %s: answered %0d cycles after its handshake, %0s the load, generation %0d",
          env.ctl.cycle, when, timing.response_valid - write_taken(timing),
          before_load ? "before" : "after", expected_generation);
    end

    // sides of the lone word by offset
    line = "";
    foreach (sides[o]) line = {line, sides[o] < 0 ? "-" : sides[o] == 0 ? "B" : "A"};
    $display("[%0d] matrix_commit_race: due %0d to %0d cycles from the commit: %s", env.ctl.cycle,
             RACE_FIRST, RACE_LAST, line);

    // timer off, then the last epoch closes by command
    shadow_write(reg_cfg_epoch_len, 0);
    env.arm_write();
    while (env.sb.active.epoch_length != 0) env.wait_cycles(100);
    stop_feeding();

    check_monitor("matrix_commit_race");
    require("matrix_commit_race", "round", rounds.size());
    require("matrix_commit_race", "landed before", -2 - RACE_FIRST + 1);
    require("matrix_commit_race", "landed after", rounds.size() - (-2 - RACE_FIRST + 1));
    require("matrix_commit_race", "held write", 2);
    require("matrix_commit_race", "read around the write", 2 * (RACE_LAST - RACE_FIRST + 1));
    require("matrix_commit_race", "arm cleared after the commit", (RACE_LAST - 4) / 2 + 1);
    require("matrix_commit_race", "epoch matrices", rounds.size());
    env.finish_lazy(rounds.size(), 3000, "matrix_commit_race");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"matrix_all_words", "matrix_commit_race"};
  endfunction

  virtual task run(string name);
    case (name)
      "matrix_all_words":   matrix_all_words();
      "matrix_commit_race": matrix_commit_race();
      default:              $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
