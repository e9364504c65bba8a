// =============================================================================
// sre_tb_tests_matrix.svh : top-level tests of the matrix registers
// =============================================================================

// one write of matrix_commit_race, offset as due cycle minus commit cycle
typedef struct {
  int kind;
  int offset;
} sre_tb_matrix_race_t;

// one matrix write of matrix_traffic, index past the last word when unmapped
typedef struct {
  int unsigned index;
  bit [31:0]   value;
  longint      due;
  longint      carried;
  longint      offer;
  longint      response;
  bit [1:0]    resp;
} sre_tb_matrix_write_t;

// one matrix read of matrix_traffic, carried out in the cycle after AR
typedef struct {
  int unsigned index;
  longint      ar;
  longint      response_valid;
  bit [1:0]    resp;
  bit [31:0]   data;
} sre_tb_matrix_read_t;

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

  // matrix_traffic
  localparam int unsigned TIMER_EPOCHS = 4;
  localparam int unsigned WAITING_EPOCHS = 3;
  localparam int unsigned COMMAND_EPOCHS = 4;
  localparam int unsigned RECENT_WORDS = 12;
  localparam int unsigned UNMAPPED_WORDS = 768;
  localparam int unsigned DENSE_CYCLES = 1200;
  localparam int ARM_NONE = 0;
  localparam int ARM_RACING = 1;
  localparam int ARM_QUIET = 2;

  sre_tb_axil_monitor   monitor;
  bit                   feeding;

  // software of matrix_traffic
  bit                   software_on;
  bit                   writer_hold;
  bit                   writer_idle;
  bit                   reader_hold;
  bit                   reader_idle;
  bit                   writing;
  int unsigned          writing_index;
  int unsigned          recent_words                   [$];
  int unsigned          words_this_epoch[int unsigned];
  int unsigned          epoch_of_words;
  sre_tb_matrix_t       traffic_base;

  // The bank of an export frees about 8,300 cycles after the commit that
  // closed its epoch. From a little before, matrix writes come densely and
  // the reader polls CLOSED_EPOCH, whose read is held by the commit.
  longint               dense_start                         = -1;
  sre_tb_matrix_write_t traffic_writes                 [$];
  sre_tb_matrix_read_t  traffic_reads                  [$];
  sre_tb_matrix_read_t  closed_reads                   [$];
  bit                   wait_expected[int unsigned];

  // checks made, by name
  int unsigned          checks[string];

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
  // matrix_traffic
  // ---------------------------------------------------------------------------
  // Two software threads run beside the record and query traffic. The writer
  // puts random values into random matrix words, often into a word it wrote
  // a moment before, and now and then past the last word. The reader takes
  // random words, often the one being written. Every access is logged with
  // its cycles and checked at the end against the register rules.
  task start_software();
    software_on    = 1'b1;
    writer_hold    = 1'b0;
    reader_hold    = 1'b0;
    epoch_of_words = env.commits_placed;
    fork
      software_writer();
      software_reader();
    join_none
  endtask

  function sre_tb_axil_plan_t random_plan();
    sre_tb_axil_order_t orders[3] = '{AXIL_TOGETHER, AXIL_AW_FIRST, AXIL_W_FIRST};
    return axil_plan(
        orders[rng.below(
            3
        )],
        rng.chance(
            50
        ) ? 0 : rng.range(
            1, 4
        ),
        rng.chance(
            70
        ) ? 0 : rng.range(
            1, 3
        ),
        rng.chance(
            60
        ) ? 0 : rng.range(
            1, 3)
    );
  endfunction

  function int unsigned unmapped_word();
    return env.matrix_words + rng.below(UNMAPPED_WORDS - env.matrix_words);
  endfunction

  task software_writer();
    while (software_on) begin
      int unsigned        index;
      int unsigned        delay;
      bit          [31:0] value;
      bit                 dense;
      if (writer_hold) begin
        writer_idle = 1'b1;
        @(posedge env.ctl.clk);
        continue;
      end
      writer_idle = 1'b0;
      dense = in_dense_window();

      // Dense writes keep two idle cycles between them, so that the other
      // users of the bus still find both channels free.
      if (dense) delay = 2;
      else delay = rng.chance(40) ? 0 : rng.range(1, 80);
      repeat (delay) if (!writer_hold) @(posedge env.ctl.clk);
      if (writer_hold || !software_on) continue;
      if (rng.chance(3)) index = unmapped_word();
      else if (recent_words.size() > 0 && rng.chance(30))
        index = recent_words[rng.below(recent_words.size())];
      else index = rng.below(env.matrix_words);
      value = index < env.matrix_words && rng.chance(10) ? ~env.shadow_matrix[index] : rng.next32();
      if (dense) traffic_write(index, value, axil_plan(AXIL_TOGETHER, 0, rng.range(2, 4)));
      else traffic_write(index, value, random_plan());
    end
    writer_idle = 1'b1;
  endtask

  function bit in_dense_window();
    return dense_start >= 0 && env.ctl.cycle >= dense_start &&
        env.ctl.cycle < dense_start + longint'(DENSE_CYCLES);
  endfunction

  task software_reader();
    while (software_on) begin
      sre_tb_axil_timing_t timing;
      int unsigned         index;
      int unsigned         delay;
      if (reader_hold) begin
        reader_idle = 1'b1;
        @(posedge env.ctl.clk);
        continue;
      end
      reader_idle = 1'b0;
      if (in_dense_window()) begin
        env.wait_cycles(2);
        env.csr.read_plan(reg_closed_epoch, axil_plan(), timing);
        log_read(0, timing, closed_reads);
        continue;
      end
      delay = rng.chance(40) ? 0 : rng.range(1, 60);
      repeat (delay) if (!reader_hold) @(posedge env.ctl.clk);
      if (reader_hold || !software_on) continue;
      if (rng.chance(4)) index = unmapped_word();
      else if (recent_words.size() > 0 && rng.chance(35))
        index = writing ? writing_index : recent_words[recent_words.size()-1];
      else index = rng.below(env.matrix_words);
      env.csr.read_plan(matrix_address(index), random_plan(), timing);
      log_read(index, timing, traffic_reads);
    end
    reader_idle = 1'b1;
  endtask

  task pause_writer();
    writer_hold = 1'b1;
    while (!writer_idle) @(posedge env.ctl.clk);
  endtask

  task pause_reader();
    reader_hold = 1'b1;
    while (!reader_idle) @(posedge env.ctl.clk);
  endtask

  task traffic_write(int unsigned index, bit [31:0] value, sre_tb_axil_plan_t plan);
    sre_tb_axil_timing_t timing;
    writing_index = index;
    writing       = 1'b1;
    env.csr.write_plan(matrix_address(index), value, plan, timing);
    writing = 1'b0;
    log_write(index, value, timing);
  endtask

  // Writes are logged in the order of their responses, which is the order
  // in which they were carried out, as the slave holds one at a time.
  function void log_write(int unsigned index, bit [31:0] value, sre_tb_axil_timing_t timing);
    sre_tb_matrix_write_t entry;
    entry.index    = index;
    entry.value    = value;
    entry.due      = write_taken(timing) + 2;
    entry.carried  = timing.response_valid - 1;
    entry.offer    = timing.offer;
    entry.response = timing.response;
    entry.resp     = timing.resp;
    traffic_writes.push_back(entry);
    if (index >= env.matrix_words || timing.resp != OKAY) return;

    env.shadow_matrix[index] = value;
    env.armed = 1'b0;
    if (epoch_of_words != env.commits_placed) begin
      words_this_epoch.delete();
      epoch_of_words = env.commits_placed;
    end
    if (words_this_epoch.exists(index)) count("word written twice in an epoch");
    words_this_epoch[index] = 1;
    recent_words.push_back(index);
    if (recent_words.size() > RECENT_WORDS) void'(recent_words.pop_front());
  endfunction

  function void log_read(int unsigned index, sre_tb_axil_timing_t timing,
                         ref sre_tb_matrix_read_t reads[$]);
    sre_tb_matrix_read_t entry;
    entry.index          = index;
    entry.ar             = timing.ar;
    entry.response_valid = timing.response_valid;
    entry.resp           = timing.resp;
    entry.data           = timing.data;
    reads.push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // matrix_traffic epochs
  // ---------------------------------------------------------------------------
  task random_mode();
    env.write_mode(int'(rng.range(1, 3)), int'(rng.below(2)), int'(rng.range(1, 5)));
  endtask

  // The bank is free within 32 cycles of the completion response, which
  // comes before the export check ends.
  task wait_bank_free();
    env.wait_exports();
    env.wait_cycles(100);
  endtask

  function longint opening_cycle();
    return env.commit_cycles[env.commit_cycles.size()-1];
  endfunction

  function void shuffle_plans(ref int plans[$]);
    for (int i = plans.size() - 1; i > 0; i--) begin
      int j;
      int held;
      j        = int'(rng.below(i + 1));
      held     = plans[i];
      plans[i] = plans[j];
      plans[j] = held;
    end
  endfunction

  task arm_by_plan(int plan);
    if (plan == ARM_QUIET) pause_writer();
    if (plan != ARM_NONE) env.arm_write();
    if (plan != ARM_NONE) count(plan == ARM_QUIET ? "quiet arm" : "racing arm");
  endtask

  // The last epoch of a phase arms the next epoch length with the writer
  // held, so that the commit takes it.
  task arm_length(int unsigned length);
    pause_writer();
    shadow_write(reg_cfg_epoch_len, length);
    random_mode();
    env.arm_write();
    count("quiet arm");
  endtask

  task epoch_placed(int unsigned placed_before);
    wait_placed(placed_before + 1, 40000);
    dense_start = -1;
    writer_hold = 1'b0;
  endtask

  // A swap command with a matrix write offered right behind its response,
  // so that the write is on the bus in the commit cycle of a swap that
  // finds the bank free
  task swap_with_write_behind();
    sre_tb_axil_timing_t timing;
    env.csr.write_plan(reg_ctrl, env.ctrl_enables() | ctrl_swap, axil_plan(), timing);
    traffic_write(rng.below(env.matrix_words), rng.next32(), axil_plan());
  endtask

  task wait_cycle(longint cycle);
    while (env.ctl.cycle < cycle) @(posedge env.ctl.clk);
  endtask

  // A matrix word due offset cycles from a predicted commit, with reads of
  // it taken in its carry-out cycle and three cycles later. The serving of
  // interrupts stops meanwhile so that the bus is free at the aimed cycles.
  task aimed_round(longint commit, int offset, string when);
    sre_tb_axil_timing_t        timing;
    sre_tb_axil_timing_t        first;
    sre_tb_axil_timing_t        second;
    int unsigned                index;
    longint                     due;
    longint                     carried;
    bit                  [31:0] value;

    due     = commit + longint'(offset);
    carried = offset == -1 || offset == 0 ? commit + 1 : due;
    index   = rng.below(env.matrix_words);
    value   = ~env.shadow_matrix[index];
    pause_writer();
    pause_reader();
    while (env.export_checking && env.ctl.cycle + 150 < commit) @(posedge env.ctl.clk);
    if (env.export_checking)
      env.fail($sformatf(
               "%s: export of the closed epoch still unchecked in cycle %0d", when, env.ctl.cycle));
    env.hold_service = 1'b1;
    env.wait_cycles(40);
    fork
      aimed_write(matrix_address(index), value, axil_plan(), due - 2, timing, when);
      begin
        aimed_read(matrix_address(index), carried - 1, first, when);
        aimed_read(matrix_address(index), carried + 3, second, when);
      end
    join
    log_write(index, value, timing);
    log_read(index, first, traffic_reads);
    log_read(index, second, traffic_reads);
    env.wait_cycles(8);
    env.hold_service = 1'b0;
    reader_hold = 1'b0;
    count("aimed round");
  endtask

  // Timer epochs that never wait. Each commit is predicted from the one
  // before and one matrix word is aimed at it, due in the cycle before it,
  // in the commit cycle and at one other offset. The last epoch arms the
  // length of the next phase.
  task timer_epochs(int unsigned length, int unsigned next_length);
    int offsets[$];
    int plans  [$];
    int others [4] = '{-3, -2, 1, 2};

    offsets = '{-1, 0, others[rng.below(4)]};
    plans   = '{ARM_QUIET, ARM_RACING, ARM_NONE};
    shuffle_plans(offsets);
    shuffle_plans(plans);
    for (int k = 0; k < int'(TIMER_EPOCHS); k++) begin
      sre_tb_placement_t previous;
      sre_tb_placement_t placed;
      int unsigned       placed_before;
      longint            predicted;
      bit                last;
      string             when;

      last     = k == int'(TIMER_EPOCHS) - 1;
      previous = env.placements[env.placements.size()-1];
      if (!previous.commit_exact) begin
        env.fail($sformatf("commit opening epoch %0d has no known cycle", env.sb.epoch));
        return;
      end
      predicted = previous.commit_cycle + longint'(length);
      when = $sformatf("timer commit closing epoch %0d", env.sb.epoch);
      wait_expected[env.sb.epoch] = 1'b0;
      placed_before = env.commits_placed;

      wait_cycle(predicted - longint'(rng.range(400, 6000)));
      if (last) arm_length(next_length);
      else arm_by_plan(plans[k]);
      wait_cycle(predicted - 300);
      if (!last) aimed_round(predicted, offsets[k], when);

      wait_placed(placed_before + 1, 2 * length);
      placed = env.placements[env.placements.size()-1];
      if (!placed.commit_exact || placed.commit_cycle != predicted)
        env.fail($sformatf(
                 "%s: commit placed in cycle %0d, one epoch length after cycle %0d is %0d",
                 when,
                 placed.commit_cycle,
                 previous.commit_cycle,
                 predicted
                 ));
      writer_hold = 1'b0;
    end
  endtask

  // Timer epochs shorter than an export, so every swap waits for the bank
  // and commits as soon as it is free. Swap commands come at random, ahead
  // of the timer request or absorbed behind it.
  task waiting_epochs(int unsigned next_length);
    int plans[$];
    plans = '{ARM_RACING, ARM_NONE};
    shuffle_plans(plans);
    for (int k = 0; k < int'(WAITING_EPOCHS); k++) begin
      int unsigned placed_before;
      longint      opened;
      longint      arm_at;
      longint      command_at;
      bit          last;

      last                        = k == int'(WAITING_EPOCHS) - 1;
      opened                      = opening_cycle();
      arm_at                      = opened + longint'(rng.range(300, 6000));
      command_at                  = rng.chance(60) ? opened + longint'(rng.range(100, 6500)) : -1;
      wait_expected[env.sb.epoch] = 1'b1;
      placed_before               = env.commits_placed;
      dense_start                 = opened + 7800;
      fork
        begin
          wait_cycle(arm_at);
          if (last) arm_length(next_length);
          else arm_by_plan(plans[k]);
        end
        if (command_at >= 0) begin
          wait_cycle(command_at);
          env.request_swap();
          count("command in a waiting epoch");
        end
      join
      epoch_placed(placed_before);
    end
  endtask

  // Command swaps with the timer off. An early command waits for the
  // export of the bank, and one of them has a second command absorbed
  // behind it. A late command finds the bank free and has a matrix write
  // right behind it.
  task command_epochs();
    int kinds[$];
    int late_plans[$];
    int late_count;
    kinds      = '{0, 1, 2, 2};
    late_plans = '{ARM_QUIET, ARM_RACING};
    late_count = 0;
    shuffle_plans(kinds);
    shuffle_plans(late_plans);
    for (int k = 0; k < int'(COMMAND_EPOCHS); k++) begin
      int unsigned placed_before;
      longint      opened;
      longint      arm_at;
      longint      command_at;
      bit          early;

      early                       = kinds[k] < 2;
      opened                      = opening_cycle();
      wait_expected[env.sb.epoch] = early;
      placed_before               = env.commits_placed;
      if (early) begin
        arm_at      = opened + longint'(rng.range(200, 4000));
        command_at  = opened + longint'(rng.range(100, 5000));
        dense_start = opened + 7800;
        fork
          begin
            wait_cycle(arm_at);
            arm_by_plan(rng.chance(50) ? ARM_RACING : ARM_NONE);
          end
          begin
            wait_cycle(command_at);
            env.request_swap();
            if (kinds[k] == 1) begin
              env.wait_cycles(rng.range(50, 1500));
              env.request_swap();
              count("command absorbed");
            end
          end
        join
      end else begin
        int plan;
        plan = late_plans[late_count++];
        wait_bank_free();
        env.wait_cycles(rng.range(0, 1500));
        arm_by_plan(plan);
        env.wait_cycles(plan == ARM_QUIET ? rng.range(0, 40) : rng.range(0, 300));
        swap_with_write_behind();
      end
      epoch_placed(placed_before);
    end
  endtask

  // ---------------------------------------------------------------------------
  // matrix_traffic checks
  // ---------------------------------------------------------------------------
  // The scoreboard knows whether a swap waited only when it knows the
  // request cycle. Otherwise the plan of the epoch tells, and a swap of no
  // plan may have waited.
  function bit swap_waited(sre_tb_placement_t placed);
    if (placed.request_cycle >= 0) return placed.waited;
    if (wait_expected.exists(placed.closed_epoch)) return wait_expected[placed.closed_epoch];
    return 1'b1;
  endfunction

  // A shadow write due in the cycle before a commit or in the commit cycle
  // is carried out in the cycle after it, on either side for a swap that
  // waited, and every other write in its due cycle.
  function void check_write_cycle(sre_tb_matrix_write_t entry);
    bit in_window;
    bit unknown;
    in_window = 1'b0;
    unknown   = 1'b0;
    foreach (env.placements[p]) begin
      longint commit;
      if (!env.placements[p].commit_exact) begin
        unknown = 1'b1;
        continue;
      end
      commit = env.placements[p].commit_cycle;
      if (entry.due != commit - 1 && entry.due != commit) continue;
      in_window = 1'b1;
      if (entry.carried == commit + 1) count("held write");
      else if (!(swap_waited(env.placements[p]) && entry.carried == entry.due))
        env.fail($sformatf(
                 "%s due in cycle %0d, %0d from the commit in cycle %0d, carried out in cycle %0d, expected %0d",
                 word_name(
                     entry.index
                 ),
                 entry.due,
                 entry.due - commit,
                 commit,
                 entry.carried,
                 commit + 1
                 ));
    end
    if (in_window || entry.carried == entry.due) return;
    if (unknown && entry.carried - entry.due <= 2)
      count("held write near a commit of unknown cycle");
    else
      env.fail($sformatf(
               "%s due in cycle %0d carried out in cycle %0d with no commit in cycle %0d or %0d",
               word_name(
                   entry.index
               ),
               entry.due,
               entry.carried,
               entry.due,
               entry.due + 1
               ));
  endfunction

  // Every write against its response, and every read against the base set
  // and the writes carried out before its own cycle.
  function void check_accesses();
    longint             cycles   [int unsigned][$];
    bit          [31:0] values   [int unsigned][$];
    longint             previous;
    int unsigned        wrong;

    previous = -1;
    foreach (traffic_writes[i]) begin
      sre_tb_matrix_write_t entry;
      entry = traffic_writes[i];
      if (entry.index >= env.matrix_words) begin
        count("write past the last word");
        if (entry.resp != SLVERR || entry.carried != entry.due)
          env.fail($sformatf(
                   "write to 0x%03h past the last matrix word answered with response %0d in cycle %0d, SLVERR expected in cycle %0d",
                   matrix_address(
                       entry.index
                   ),
                   entry.resp,
                   entry.carried + 1,
                   entry.due + 1
                   ));
        continue;
      end
      count("matrix write");
      if (entry.resp != OKAY)
        env.fail($sformatf("write of %s answered %0d", word_name(entry.index), entry.resp));
      if (entry.carried <= previous)
        env.fail($sformatf(
                 "write of %s answered in cycle %0d, the write before it in cycle %0d",
                 word_name(
                     entry.index
                 ),
                 entry.carried + 1,
                 previous + 1
                 ));
      previous = entry.carried;
      check_write_cycle(entry);
      cycles[entry.index].push_back(entry.carried);
      values[entry.index].push_back(entry.value);
    end

    wrong = 0;
    foreach (traffic_reads[i]) begin
      sre_tb_matrix_read_t        entry;
      bit                  [31:0] expected;
      longint                     carried;
      entry   = traffic_reads[i];
      carried = entry.ar + 1;
      if (entry.index >= env.matrix_words) begin
        count("read past the last word");
        if (entry.resp != SLVERR || entry.response_valid != entry.ar + 2)
          env.fail($sformatf(
                   "read of 0x%03h past the last matrix word answered with response %0d in cycle %0d, SLVERR expected in cycle %0d",
                   matrix_address(
                       entry.index
                   ),
                   entry.resp,
                   entry.response_valid,
                   entry.ar + 2
                   ));
        continue;
      end
      count("matrix read");

      expected = traffic_base[entry.index];
      if (cycles.exists(entry.index)) begin
        longint        word_cycles[$];
        bit     [31:0] word_values[$];
        word_cycles = cycles[entry.index];
        word_values = values[entry.index];
        foreach (word_cycles[k]) begin
          if (word_cycles[k] < carried) expected = word_values[k];
          if (word_cycles[k] == carried) count("read in the cycle of a write to its word");
          if (word_cycles[k] == carried - 1) count("read right after a write to its word");
        end
      end
      foreach (env.placements[p]) begin
        sre_tb_placement_t placed;
        placed = env.placements[p];
        if (!placed.commit_exact) continue;
        if (carried >= placed.commit_cycle - 1 && carried <= placed.commit_cycle + 1)
          count("read around a commit");
        if (placed.waited && placed.request_cycle >= 0 && carried > placed.request_cycle &&
            carried < placed.commit_cycle)
          count("read while a swap waits");
      end

      if (entry.resp == OKAY && entry.response_valid == entry.ar + 3 && entry.data == expected)
        continue;
      wrong++;
      if (wrong <= 4)
        env.fail($sformatf(
                 "read of %s carried out in cycle %0d returned 0x%08h with response %0d in cycle %0d, expected 0x%08h with OKAY in cycle %0d",
                 word_name(
                     entry.index
                 ),
                 carried,
                 entry.data,
                 entry.resp,
                 entry.response_valid,
                 expected,
                 entry.ar + 3
                 ));
    end
    if (wrong > 0)
      env.fail($sformatf("%0d of %0d matrix reads wrong", wrong, traffic_reads.size()));
  endfunction

  // The set each epoch hashes with, as placed by the scoreboard, against the
  // writes carried out two or more cycles before an armed commit. A write in
  // the cycle before a waiting swap or in its commit cycle may land on
  // either side.
  function void check_epoch_sets();
    sre_tb_matrix_t shadow;
    int unsigned    next;
    shadow = traffic_base;
    next   = 0;
    foreach (env.placements[p]) begin
      sre_tb_placement_t placed;
      sre_tb_matrix_t    loaded;
      int unsigned       wrong;
      longint            commit;
      placed = env.placements[p];
      if (!placed.commit_exact) continue;
      commit = placed.commit_cycle;
      while (next < traffic_writes.size() && traffic_writes[next].carried <= commit - 2) begin
        if (traffic_writes[next].index < env.matrix_words && traffic_writes[next].resp == OKAY)
          shadow[traffic_writes[next].index] = traffic_writes[next].value;
        next++;
      end
      if (!env.epoch_matrix.exists(
              placed.closed_epoch + 1
          ) || !env.epoch_matrix.exists(
              placed.closed_epoch
          )) begin
        env.fail($sformatf("no matrix set recorded for epoch %0d", placed.closed_epoch + 1));
        continue;
      end
      loaded = env.epoch_matrix[placed.closed_epoch+1];
      wrong  = 0;
      for (int i = 0; i < int'(env.matrix_words); i++) begin
        bit either;
        if (loaded[i] == (placed.armed ? shadow[i] : env.epoch_matrix[placed.closed_epoch][i]))
          continue;
        either = 1'b0;
        for (int k = int'(next); k < traffic_writes.size(); k++) begin
          if (traffic_writes[k].carried > commit) break;
          if (traffic_writes[k].index == i && traffic_writes[k].value == loaded[i])
            either = placed.armed && swap_waited(placed);
        end
        if (!either) wrong++;
      end
      if (wrong != 0)
        env.fail($sformatf(
                 "epoch %0d, opened %0s in cycle %0d, hashes with %0d words other than the %0s",
                 placed.closed_epoch + 1,
                 placed.armed ? "armed" : "unarmed",
                 commit,
                 wrong,
                 placed.armed ? "shadow words written before the load" : "set of the epoch before"
                 ));
      count("epoch set");
    end
  endfunction

  // A CLOSED_EPOCH read carried out in a commit cycle or in the 16 cycles
  // after it is carried out in the 17th and returns the epoch that commit
  // closed. Reads next to a commit of unknown cycle are left out.
  function void check_closed_reads();
    foreach (closed_reads[i]) begin
      sre_tb_matrix_read_t entry;
      longint              carried;
      longint              answer;
      int                  latest;
      entry   = closed_reads[i];
      carried = entry.ar + 1;
      latest  = -1;
      foreach (env.placements[p])
      if (env.placements[p].commit_exact && env.placements[p].commit_cycle <= carried) latest = p;
      if (latest < 0 || latest + 1 < env.placements.size() && !env.placements[latest+1].commit_exact)
        continue;
      if (carried <= env.placements[latest].commit_cycle + 16) begin
        answer = env.placements[latest].commit_cycle + 18;
        count("CLOSED_EPOCH read held by a commit");
      end else begin
        answer = entry.ar + 2;
      end
      count("CLOSED_EPOCH read");
      if (entry.resp != OKAY || entry.response_valid != answer ||
          entry.data != env.placements[latest].closed_epoch)
        env.fail($sformatf(
                 "CLOSED_EPOCH read taken in cycle %0d returned %0d with response %0d in cycle %0d, expected epoch %0d in cycle %0d",
                 entry.ar,
                 entry.data,
                 entry.resp,
                 entry.response_valid,
                 env.placements[latest].closed_epoch,
                 answer
                 ));
    end
  endfunction

  // Swaps that had to wait, as planned, against the commit cycles seen, and
  // the matrix writes on the bus at each commit
  function void check_commits();
    foreach (env.placements[p]) begin
      sre_tb_placement_t placed;
      longint            last_answer;
      longint            next_offer;
      bit                in_flight;
      placed = env.placements[p];
      if (!wait_expected.exists(placed.closed_epoch)) continue;
      if (wait_expected[placed.closed_epoch]) begin
        env.deferred_expected++;
        count("waiting swap");
      end
      if (!placed.commit_exact) continue;

      // matrix writes on the bus at the commit
      last_answer = -1;
      next_offer  = -1;
      in_flight   = 1'b0;
      foreach (traffic_writes[i]) begin
        if (traffic_writes[i].offer <= placed.commit_cycle &&
            traffic_writes[i].response >= placed.commit_cycle)
          in_flight = 1'b1;
        if (traffic_writes[i].response < placed.commit_cycle)
          last_answer = traffic_writes[i].response;
        else if (next_offer < 0 && traffic_writes[i].offer > placed.commit_cycle)
          next_offer = traffic_writes[i].offer;
      end
      $display(
          "[%0d] matrix_traffic: commit closing epoch %0d in cycle %0d, %0s, %0s, matrix write %0s",
          env.ctl.cycle, placed.closed_epoch, placed.commit_cycle,
          wait_expected[placed.closed_epoch] ? "waiting" : "not waiting",
          placed.armed ? "armed" : "not armed", in_flight ? "in flight" : $sformatf
          ("answered %0d cycles before and offered %0d after", placed.commit_cycle - last_answer,
           next_offer - placed.commit_cycle));
      if (in_flight) count("commit with a write in flight");
      if (in_flight && wait_expected[placed.closed_epoch])
        count("waiting swap with a write in flight");

      if (placed.request_cycle < 0) continue;
      if (placed.waited != wait_expected[placed.closed_epoch])
        env.fail($sformatf(
                 "commit closing epoch %0d in cycle %0d %0s, expected %0s",
                 placed.closed_epoch,
                 placed.commit_cycle,
                 placed.waited ? "waited" : "did not wait",
                 wait_expected[placed.closed_epoch] ? "to wait" : "no wait"
                 ));
    end
  endfunction

  task matrix_traffic();
    int unsigned timer_length;
    int unsigned short_length;
    int unsigned placed_before;

    set_rates(95, 60, 80);
    start_monitor();
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent  = 100;
    env.mem.b_delay_max      = 60;
    env.bring_up(env.random_matrix(), int'(rng.range(1, 3)), int'(rng.below(2)), int'(rng.range(1, 5
                 )), 1'b1);
    env.wait_exports();
    make_wide_pool(4 * WIDE_FLOWS);
    traffic_base = env.shadow_matrix;
    env.start_lazy();
    start_feeding();
    start_software();

    // the timer starts at a command commit
    timer_length = rng.range(9000, 10000);
    short_length = rng.range(3000, 6000);
    wait_bank_free();
    arm_length(timer_length);
    wait_expected[env.sb.epoch] = 1'b0;
    placed_before = env.commits_placed;
    env.request_swap();
    wait_placed(placed_before + 1, 20000);
    if (env.sb.active.epoch_length != timer_length)
      env.fail($sformatf(
               "epoch %0d opened with length %0d, %0d was armed",
               env.sb.epoch,
               env.sb.active.epoch_length,
               timer_length
               ));
    writer_hold = 1'b0;

    timer_epochs(timer_length, short_length);
    if (env.sb.active.epoch_length != short_length)
      env.fail($sformatf(
               "epoch %0d opened with length %0d, %0d was armed",
               env.sb.epoch,
               env.sb.active.epoch_length,
               short_length
               ));
    waiting_epochs(0);
    if (env.sb.active.epoch_length != 0)
      env.fail($sformatf("epoch %0d opened with the timer on, length 0 was armed", env.sb.epoch));
    command_epochs();

    // software and traffic stop, then the checks of the logged accesses
    pause_writer();
    pause_reader();
    software_on = 1'b0;
    stop_feeding();
    wait_bank_free();
    check_accesses();
    check_epoch_sets();
    check_closed_reads();
    check_commits();
    $display(
        "[%0d] matrix_traffic: %0d commits (%0d armed, %0d not armed), epoch lengths %0d and %0d, %0d matrix writes, %0d reads",
        env.ctl.cycle, env.commits_placed, env.armed_commits, env.unarmed_commits, timer_length,
        short_length, traffic_writes.size(), traffic_reads.size());

    check_monitor("matrix_traffic");
    require("matrix_traffic", "matrix write", 800);
    require("matrix_traffic", "matrix read", 600);
    require("matrix_traffic", "word written twice in an epoch", 50);
    require("matrix_traffic", "write past the last word", 10);
    require("matrix_traffic", "read past the last word", 10);
    require("matrix_traffic", "aimed round", TIMER_EPOCHS - 1);
    require("matrix_traffic", "held write", 2);
    require("matrix_traffic", "read in the cycle of a write to its word", TIMER_EPOCHS - 1);
    require("matrix_traffic", "read right after a write to its word", 10);
    require("matrix_traffic", "read around a commit", 2);
    require("matrix_traffic", "read while a swap waits", 20);
    require("matrix_traffic", "quiet arm", 3);
    require("matrix_traffic", "racing arm", 3);
    require("matrix_traffic", "command absorbed", 1);
    require("matrix_traffic", "epoch set", 8);
    require("matrix_traffic", "waiting swap", WAITING_EPOCHS + 2);
    require("matrix_traffic", "commit with a write in flight", 4);
    require("matrix_traffic", "waiting swap with a write in flight", 1);
    require("matrix_traffic", "CLOSED_EPOCH read", 50);
    require("matrix_traffic", "CLOSED_EPOCH read held by a commit", 2);
    if (env.commits_placed < 1 + TIMER_EPOCHS + WAITING_EPOCHS + COMMAND_EPOCHS)
      env.fail($sformatf(
               "%0d commits placed, test needs %0d",
               env.commits_placed,
               1 + TIMER_EPOCHS + WAITING_EPOCHS + COMMAND_EPOCHS
               ));
    if (env.armed_commits < 4 || env.unarmed_commits < 2)
      env.fail($sformatf(
               "%0d armed and %0d unarmed commits, test needs 4 and 2",
               env.armed_commits,
               env.unarmed_commits
               ));
    env.finish_lazy(1 + TIMER_EPOCHS + WAITING_EPOCHS + COMMAND_EPOCHS, 2000, "matrix_traffic");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"matrix_all_words", "matrix_commit_race", "matrix_traffic"};
  endfunction

  virtual task run(string name);
    case (name)
      "matrix_all_words":   matrix_all_words();
      "matrix_commit_race": matrix_commit_race();
      "matrix_traffic":     matrix_traffic();
      default:              $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
