// =============================================================================
// sre_tb_tests_hazard.svh : top-level tests of heavy and light hazards, saturation
// =============================================================================

class sre_tb_tests_hazard extends sre_tb_tests;

  typedef enum int {
    OUT_INSTALL,
    OUT_MATCH,
    OUT_CHARGE,
    OUT_EVICT,
    OUT_SATURATE
  } outcome_t;

  typedef struct {
    bit [127:0]      key;
    longint unsigned plus;
    longint unsigned minus;
    bit              flag;
  } shadow_bucket_t;

  localparam longint unsigned VOTE_MAX = 64'h0000_000F_FFFF_FFFF;
  localparam int unsigned MAX_LENGTH = 65535;
  localparam int SET_BITS = 6;
  localparam int OUTCOMES = 5;
  localparam int MAX_DIST = 6;
  localparam int MAX_RETURN = 5;
  localparam int QUERY_DIST = 3;

  // ---------------------------------------------------------------------------
  // Matrices and keys
  // ---------------------------------------------------------------------------
  bit [127:0] columns[76];
  int set_bits;
  bit set_partial;

  sre_tb_flow_t flows[$];
  bit [127:0] keys[$];
  int key_id[bit [127:0]];
  int unsigned members[256][$];

  // ---------------------------------------------------------------------------
  // Heavy shadow
  // ---------------------------------------------------------------------------
  // A plain copy of the heavy rules that steers the stimulus and classifies
  // each record. It never supplies an expected value: every response and
  // export is compared with the reference model.
  shadow_bucket_t shadow[int unsigned];
  int shadow_lambda_log2;
  bit [127:0] shadow_victim;
  longint unsigned shadow_victim_plus;
  longint unsigned shadow_evictions;

  // ---------------------------------------------------------------------------
  // Stream of the current epoch and coverage
  // ---------------------------------------------------------------------------
  bit [127:0] stream_key[$];
  outcome_t stream_outcome[$];
  bit [127:0] stream_victim[$];

  longint pair_epoch[MAX_DIST+1][OUTCOMES][OUTCOMES];
  longint pair_total[MAX_DIST+1][OUTCOMES][OUTCOMES];
  longint return_epoch[MAX_RETURN+1][OUTCOMES];
  longint return_total[MAX_RETURN+1][OUTCOMES];

  // query after a record of its own key (kind 0) or of the key that evicted
  // it (kind 1), by record distance; distance 0 counts the same cycle
  longint query_epoch[QUERY_DIST+1][2];
  longint query_total[QUERY_DIST+1][2];
  int query_offset_min;
  int query_offset_max;

  // ---------------------------------------------------------------------------
  // Monitor state
  // ---------------------------------------------------------------------------
  bit monitor_on;
  longint window_records;
  longint window_cycles;
  longint window_stalls;
  longint window_gaps;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Matrix helpers
  // ---------------------------------------------------------------------------
  function sre_tb_matrix_t pack_columns();
    sre_tb_matrix_t words;
    for (int c = 0; c < 76; c++) for (int w = 0; w < 4; w++) words[4*c+w] = columns[c][32*w+:32];
    return words;
  endfunction

  // Bit j of every heavy index below shared_bits comes from one shared
  // column, so a key's buckets sit at the same index in every sub-table, and
  // keys with the same set number share all of them. With partial set, bit
  // shared_bits of heavy index 2 adds a column of its own, so neighbouring
  // sets share three buckets. Light indices vary in their low light_bits bits
  // only.
  function sre_tb_matrix_t set_matrix(int shared_bits, bit partial, int light_bits);
    bit [127:0] shared[11];
    set_bits    = shared_bits;
    set_partial = partial;
    foreach (shared[j]) shared[j] = rng.next128();
    foreach (columns[c]) columns[c] = '0;
    for (int t = 0; t < int'(env.heavy_tables); t++)
    for (int j = 0; j < int'(env.heavy_bits); j++)
    columns[env.heavy_column(t)+j] = j < shared_bits ? shared[j] : '0;
    if (partial) columns[env.heavy_column(2)+shared_bits] = rng.next128();
    for (int r = 0; r < 2; r++)
    for (int j = 0; j < int'(env.light_bits); j++)
    columns[env.light_column(r)+j] = j < light_bits ? rng.next128() : '0;
    return pack_columns();
  endfunction

  // matrices drawn elsewhere, for the index helpers
  function void use_matrix(sre_tb_matrix_t words);
    foreach (columns[c])
    columns[c] = c < int'(env.hash_columns) ?
        {words[4*c+3], words[4*c+2], words[4*c+1], words[4*c]} : '0;
  endfunction

  function int unsigned index_of(bit [127:0] key, int first_column, int bits);
    int unsigned value;
    value = 0;
    for (int j = 0; j < bits; j++) value[j] = ^(key & columns[first_column+j]);
    return value;
  endfunction

  function int unsigned heavy_index(bit [127:0] key, int table_number);
    return index_of(key, env.heavy_column(table_number), env.heavy_bits);
  endfunction

  function int unsigned light_index(bit [127:0] key, int row);
    return index_of(key, env.light_column(row), env.light_bits);
  endfunction

  function int unsigned set_of(bit [127:0] key);
    int unsigned set_number;
    set_number = heavy_index(key, 0);
    if (set_partial) set_number |= ((heavy_index(key, 2) >> set_bits) & 1) << set_bits;
    return set_number;
  endfunction

  // ---------------------------------------------------------------------------
  // Keys and records
  // ---------------------------------------------------------------------------
  function int new_key();
    sre_tb_flow_t flow;
    bit [127:0] key;
    flow.src     = rng.next128();
    flow.dst     = rng.next128();
    flow.sport   = 16'(rng.next32());
    flow.dport   = 16'(rng.next32());
    flow.proto   = 8'(rng.next32());
    flow.version = 4'd4;
    key          = record_key(record_pack(flow, 16'd0, '0), 0);
    if (key_id.exists(key)) return key_id[key];
    flows.push_back(flow);
    keys.push_back(key);
    key_id[key] = keys.size() - 1;
    return keys.size() - 1;
  endfunction

  // IPv4 records carry noise in the unused upper address bits
  function bit [383:0] record_of(int id, int unsigned length);
    sre_tb_flow_t flow;
    flow = flows[id];
    flow.src[127:32] = {rng.next32(), rng.next64()};
    flow.dst[127:32] = {rng.next32(), rng.next64()};
    return record_pack(flow, 16'(length), {4'(rng.next32()), rng.next64()});
  endfunction

  // draws keys until each of the first set_count sets has per_set members
  function void fill_sets(int unsigned set_count, int unsigned per_set);
    int unsigned filled;
    int unsigned tries;
    flows.delete();
    keys.delete();
    key_id.delete();
    foreach (members[s]) members[s].delete();
    filled = 0;
    tries  = 0;
    while (filled < set_count) begin
      int          id;
      int unsigned set_number;
      id = new_key();
      set_number = set_of(keys[id]);
      if (set_number < set_count && members[set_number].size() < per_set) begin
        members[set_number].push_back(id);
        if (members[set_number].size() == per_set) filled++;
      end
      if (++tries > 400 * set_count * per_set) $fatal(1, "key sets do not fill");
    end
  endfunction

  function void shuffle_ids(ref int unsigned ids[$]);
    for (int i = ids.size() - 1; i > 0; i--) begin
      int unsigned j;
      int unsigned t;
      j = rng.below(i + 1);
      t = ids[i];
      ids[i] = ids[j];
      ids[j] = t;
    end
  endfunction

  function int unsigned byte_length();
    int unsigned pick;
    pick = rng.below(100);
    if (pick < 6) return 0;
    if (pick < 30) return rng.range(1, 64);
    if (pick < 55) return rng.range(65, 1500);
    if (pick < 75) return rng.range(1501, MAX_LENGTH - 1);
    if (pick < 88) return MAX_LENGTH;
    return 64 * rng.range(1, 1023);
  endfunction

  function int unsigned length_for(int count_mode);
    return count_mode == 1 ? byte_length() : 32'(draw_length(LENGTHS_TYPICAL));
  endfunction

  // ---------------------------------------------------------------------------
  // Heavy shadow
  // ---------------------------------------------------------------------------
  function void shadow_clear(int lambda_log2);
    shadow.delete();
    shadow_lambda_log2 = lambda_log2;
    shadow_evictions   = 0;
  endfunction

  function bit resident(bit [127:0] key);
    for (int t = 0; t < int'(env.heavy_tables); t++) begin
      int unsigned slot;
      slot = env.heavy_depth * t + heavy_index(key, t);
      if (shadow.exists(slot) && shadow[slot].key == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  function outcome_t shadow_record(bit [127:0] key, longint unsigned increment);
    int unsigned    slot     [4];
    shadow_bucket_t bucket;
    bit             flagged;
    int             smallest;

    for (int t = 0; t < int'(env.heavy_tables); t++)
    slot[t] = env.heavy_depth * t + heavy_index(key, t);

    // match
    for (int t = 0; t < int'(env.heavy_tables); t++) begin
      if (shadow.exists(slot[t]) && shadow[slot[t]].key == key) begin
        bucket = shadow[slot[t]];
        if (bucket.plus + increment > VOTE_MAX) begin
          bucket.flag = 1'b1;
          shadow[slot[t]] = bucket;
          return OUT_SATURATE;
        end
        bucket.plus += increment;
        shadow[slot[t]] = bucket;
        return OUT_MATCH;
      end
    end

    // install
    flagged = 1'b0;
    for (int t = 0; t < int'(env.heavy_tables); t++) begin
      if (!shadow.exists(slot[t])) begin
        bucket.key = key;
        bucket.plus = increment;
        bucket.minus = 0;
        bucket.flag = flagged;
        shadow[slot[t]] = bucket;
        return OUT_INSTALL;
      end
      flagged |= shadow[slot[t]].flag;
    end

    // charge
    smallest = 0;
    for (int t = 1; t < int'(env.heavy_tables); t++)
    if (shadow[slot[t]].plus < shadow[slot[smallest]].plus) smallest = t;
    bucket = shadow[slot[smallest]];
    if (bucket.minus + increment >= (bucket.plus << shadow_lambda_log2)) begin
      shadow_victim      = bucket.key;
      shadow_victim_plus = bucket.plus;
      shadow_evictions++;
      bucket.key = key;
      bucket.plus = increment;
      bucket.minus = 0;
      bucket.flag = 1'b1;
      shadow[slot[smallest]] = bucket;
      return OUT_EVICT;
    end
    bucket.minus = bucket.minus + increment > VOTE_MAX ? VOTE_MAX : bucket.minus + increment;
    shadow[slot[smallest]] = bucket;
    return OUT_CHARGE;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  // Places every accepted query after the records accepted before it (a
  // record of the same cycle first) and counts the ones that follow a record
  // of their own key or the eviction of their key.
  task query_monitor();
    int unsigned position;
    longint      record_cycle;
    int          query_number;
    position     = 0;
    record_cycle = -1;
    query_number = 0;
    while (monitor_on) begin
      @(posedge env.ctl.clk);
      if (env.records.vif.tvalid && env.records.vif.tready) begin
        position++;
        record_cycle = env.ctl.cycle;
      end
      if (env.queries.vif.tvalid && env.queries.vif.tready) begin
        bit [127:0] key;
        int         offset;
        key = env.queries.vif.tdata[127:0];
        offset = int'(position) - 15 * query_number;
        if (query_number == 0 || offset < query_offset_min) query_offset_min = offset;
        if (query_number == 0 || offset > query_offset_max) query_offset_max = offset;
        query_number++;
        for (int d = 1; d <= QUERY_DIST; d++) begin
          int p;
          p = int'(position) - d;
          if (p < 0 || p >= stream_key.size()) continue;
          if (stream_key[p] == key) begin
            query_epoch[d][0]++;
            if (d == 1 && record_cycle == env.ctl.cycle) query_epoch[0][0]++;
          end
          if (stream_outcome[p] == OUT_EVICT && stream_victim[p] == key) begin
            query_epoch[d][1]++;
            if (d == 1 && record_cycle == env.ctl.cycle) query_epoch[0][1]++;
          end
        end
      end
    end
  endtask

  // Record handshakes from the first one on, until expected records are in.
  task record_window(longint expected);
    window_records = 0;
    window_cycles  = 0;
    window_stalls  = 0;
    window_gaps    = 0;
    while (window_records < expected) begin
      bit valid;
      bit ready;
      @(posedge env.ctl.clk);
      valid = env.records.vif.tvalid;
      ready = env.records.vif.tready;
      if (window_records == 0 && !(valid && ready)) continue;
      window_cycles++;
      if (valid && ready) window_records++;
      else if (valid) window_stalls++;
      else window_gaps++;
    end
  endtask

  // one query alone, after everything sent so far, and its response
  task query_alone(bit [127:0] key, output bit [127:0] response);
    bit [383:0] none  [$];
    bit [143:0] qrys  [$];
    bit [143:0] query;
    response_monitor();
    query = env.make_query(key);
    tagged_responses.delete(query[143:128]);
    qrys.push_back(query);
    env.run_traffic(none, qrys);
    wait_response(query[143:128]);
    response = tagged_responses[query[143:128]];
  endtask

  task records_alone(bit [383:0] recs[$]);
    bit [143:0] none[$];
    env.run_traffic(recs, none);
  endtask

  // ---------------------------------------------------------------------------
  // Epoch changes
  // ---------------------------------------------------------------------------
  task next_epoch(sre_tb_matrix_t words, int count_mode, int lambda_log2);
    env.write_matrix(words);
    stage(0, count_mode, lambda_log2, 1'b1);
    env.command_swap();
  endtask

  function bit [511:0] active_completion();
    bit [511:0] comp;
    sre_model_epoch_completion(env.sb.epoch, 1, comp);
    return comp;
  endfunction

  // ===========================================================================
  // hazards
  // ===========================================================================
  // Every epoch runs rounds on fresh bucket sets, each with a pool of five to
  // nine keys that share all four buckets, plus a few keys of another set (or,
  // with partial sets, keys that share three buckets). Keys repeat at distances
  // of one to six records, and an evicted key is sent back one to five records
  // after its eviction. Records go back to back and a query is accepted every
  // 16 cycles, for keys chosen near the records it will follow.
  function void clear_epoch_coverage();
    foreach (pair_epoch[d, p, c]) pair_epoch[d][p][c] = 0;
    foreach (return_epoch[d, c]) return_epoch[d][c] = 0;
    foreach (query_epoch[d, k]) query_epoch[d][k] = 0;
    stream_key.delete();
    stream_outcome.delete();
    stream_victim.delete();
  endfunction

  function longint returns_at(int d);
    longint sum;
    sum = 0;
    for (int c = 0; c < OUTCOMES; c++) sum += return_epoch[d][c];
    return sum;
  endfunction

  function void hazard_stream(int count_mode, int unsigned record_count, ref bit [383:0] recs[$],
                              ref bit [143:0] qrys[$]);
    int          last_pos   [int];
    outcome_t    last_out   [int];
    int          evicted_at [int];
    int          scheduled  [int];
    int unsigned set_count;
    int unsigned set_number;
    int          position;

    set_count  = set_partial ? 2 << set_bits : 1 << set_bits;
    set_number = rng.below(set_count);
    position   = 0;
    recs.delete();
    qrys.delete();

    while (position < int'(record_count)) begin
      int unsigned pool      [$];
      int unsigned foreign   [$];
      int unsigned ids       [$];
      int          round_end;
      int unsigned other;
      int unsigned pool_size;

      // pool of this round and keys of a neighbouring set
      ids = members[set_number];
      shuffle_ids(ids);
      pool_size = rng.range(5, 9);
      for (int i = 0; i < int'(pool_size); i++) pool.push_back(ids[i]);
      other = set_partial ?
          set_number ^ (1 << set_bits) : (set_number + 1 + rng.below(set_count - 1)) % set_count;
      ids = members[other];
      shuffle_ids(ids);
      for (int i = 0; i < 3; i++) foreign.push_back(ids[i]);
      round_end  = position + int'(rng.range(120, 260));
      set_number = (set_number + 1) % set_count;

      while (position < round_end && position < int'(record_count)) begin
        int          id;
        int unsigned pick;
        int unsigned length;
        outcome_t    outcome;

        if (scheduled.exists(position)) begin
          id = scheduled[position];
        end else begin
          pick = rng.below(100);
          if (pick < 45 && position > 0) begin
            int d;
            d = 1 + rng.below(MAX_DIST);
            if (d > position) d = position;
            id = key_id[stream_key[position-d]];
          end else if (pick < 55) begin
            id = foreign[rng.below(foreign.size())];
          end else begin
            int unsigned outside[$];
            foreach (pool[i]) if (!resident(keys[pool[i]])) outside.push_back(pool[i]);
            if (outside.size() > 0 && rng.chance(60)) id = outside[rng.below(outside.size())];
            else id = pool[rng.below(pool.size())];
          end
        end

        length  = length_for(count_mode);
        outcome = shadow_record(keys[id], count_mode == 1 ? longint'(length) : 1);

        // distance to the key's previous record and to its eviction
        if (last_pos.exists(id) && position - last_pos[id] <= MAX_DIST)
          pair_epoch[position-last_pos[id]][last_out[id]][outcome]++;
        if (evicted_at.exists(id)) begin
          if (position - evicted_at[id] <= MAX_RETURN)
            return_epoch[position-evicted_at[id]][outcome]++;
          evicted_at.delete(id);
        end
        last_pos[id] = position;
        last_out[id] = outcome;

        recs.push_back(record_of(id, length));
        stream_key.push_back(keys[id]);
        stream_outcome.push_back(outcome);
        stream_victim.push_back(outcome == OUT_EVICT ? shadow_victim : '0);

        // the evicted key comes back at the least covered free distance
        if (outcome == OUT_EVICT) begin
          int victim;
          victim = key_id[shadow_victim];
          evicted_at[victim] = position;
          if (rng.chance(85)) begin
            int best;
            int start;
            best  = 0;
            start = rng.below(MAX_RETURN);
            for (int k = 0; k < MAX_RETURN; k++) begin
              int d;
              bit taken;
              d = 1 + (start + k) % MAX_RETURN;
              taken = scheduled.exists(position + d) != 0;
              if (!taken && best == 0) best = d;
              else if (!taken && returns_at(d) < returns_at(best)) best = d;
            end
            if (best != 0) scheduled[position+best] = victim;
          end
        end

        // a fresh entry is matched again at its least covered free distance
        if (outcome == OUT_EVICT || (outcome == OUT_INSTALL && rng.chance(60))) begin
          int best;
          int start;
          best  = 0;
          start = rng.below(MAX_DIST);
          for (int k = 0; k < MAX_DIST; k++) begin
            int d;
            bit taken;
            d = 1 + (start + k) % MAX_DIST;
            taken = scheduled.exists(position + d) != 0;
            if (!taken && best == 0) best = d;
            else if (!taken && pair_epoch[d][outcome][OUT_MATCH] < pair_epoch[best][outcome][OUT_MATCH])
              best = d;
          end
          if (best != 0) scheduled[position+best] = id;
        end
        position++;
      end
    end

    // Query k is accepted after about 15k + 1 records, so its key is taken
    // from the records just before that point.
    for (int k = 0; k < int'(record_count) / 16; k++) begin
      int                  at;
      int unsigned         pick;
      bit          [127:0] key;
      at   = 15 * k + 1;
      pick = rng.below(100);
      if (at < 1) key = stream_key[0];
      else if (pick < 35) key = stream_key[at-1];
      else if (pick < 65) begin
        key = stream_key[at-1];
        for (int d = 1; d <= 3 && at - d >= 0; d++)
        if (stream_outcome[at-d] == OUT_EVICT) begin
          key = stream_victim[at-d];
          break;
        end
      end else if (pick < 85) begin
        int back;
        back = at - int'(rng.range(1, 6));
        if (back < 0) back = 0;
        key = stream_key[back];
      end else if (pick < 92) key = stream_key[rng.below(stream_key.size())];
      else key = rng.next128();
      qrys.push_back(env.make_query(key));
    end
  endfunction

  function void add_coverage();
    foreach (pair_epoch[d, p, c]) pair_total[d][p][c] += pair_epoch[d][p][c];
    foreach (return_epoch[d, c]) return_total[d][c] += return_epoch[d][c];
    foreach (query_epoch[d, k]) query_total[d][k] += query_epoch[d][k];
  endfunction

  function void report_pairs(string title, longint pairs[MAX_DIST+1][OUTCOMES][OUTCOMES],
                             longint returns[MAX_RETURN+1][OUTCOMES]);
    $display("%s", title);
    $display({"  distance  install>match  match>match  evict>match  charge>charge",
              "  charge>evict  return:charge  return:evict"});
    for (int d = 1; d <= MAX_DIST; d++) begin
      string back_charge;
      string back_evict;
      back_charge = "-";
      back_evict  = "-";
      if (d <= MAX_RETURN) begin
        back_charge = $sformatf("%0d", returns[d][OUT_CHARGE]);
        back_evict  = $sformatf("%0d", returns[d][OUT_EVICT]);
      end
      $display("  %8d  %13d  %11d  %11d  %13d  %12d  %13s  %12s", d,
               pairs[d][OUT_INSTALL][OUT_MATCH], pairs[d][OUT_MATCH][OUT_MATCH],
               pairs[d][OUT_EVICT][OUT_MATCH], pairs[d][OUT_CHARGE][OUT_CHARGE],
               pairs[d][OUT_CHARGE][OUT_EVICT], back_charge, back_evict);
    end
  endfunction

  // every record distance in every epoch, and the rarer pairs over the test
  function void check_epoch_coverage(string what);
    for (int d = 1; d <= MAX_DIST; d++) begin
      if (pair_epoch[d][OUT_INSTALL][OUT_MATCH] == 0)
        env.fail($sformatf("%s: no install then match at distance %0d", what, d));
      if (pair_epoch[d][OUT_MATCH][OUT_MATCH] == 0)
        env.fail($sformatf("%s: no match then match at distance %0d", what, d));
      if (pair_epoch[d][OUT_EVICT][OUT_MATCH] == 0)
        env.fail($sformatf("%s: no eviction then match at distance %0d", what, d));
      if (pair_epoch[d][OUT_CHARGE][OUT_CHARGE] + pair_epoch[d][OUT_CHARGE][OUT_EVICT] == 0)
        env.fail($sformatf("%s: no charge then charge or eviction at distance %0d", what, d));
    end
    for (int d = 1; d <= MAX_RETURN; d++)
    if (returns_at(d) == 0) env.fail($sformatf("%s: no evicted key back at distance %0d", what, d));
  endfunction

  function void check_total_coverage();
    for (int d = 1; d <= MAX_DIST; d++)
    if (pair_total[d][OUT_CHARGE][OUT_EVICT] == 0)
      env.fail($sformatf("hazards: no charge then eviction at distance %0d", d));
    for (int d = 1; d <= MAX_RETURN; d++) begin
      if (return_total[d][OUT_CHARGE] == 0)
        env.fail($sformatf("hazards: no evicted key back as a charge at distance %0d", d));
      if (return_total[d][OUT_EVICT] == 0)
        env.fail($sformatf("hazards: no evicted key back as a reinstall at distance %0d", d));
    end
    for (int d = 1; d <= QUERY_DIST; d++) begin
      if (query_total[d][0] == 0)
        env.fail($sformatf("hazards: no query %0d records after its own key", d));
      if (query_total[d][1] == 0)
        env.fail($sformatf("hazards: no query %0d records after its key's eviction", d));
    end
    if (query_total[0][0] == 0) env.fail("hazards: no query in the cycle of its key's record");
    if (query_total[0][1] == 0) env.fail("hazards: no query in the cycle of its key's eviction");
  endfunction

  task hazards();
    // count mode, lambda log2, partial sets, light index bits
    int plan[8][4] = '{
        '{0, 1, 0, 16},
        '{0, 5, 1, 3},
        '{1, 1, 1, 16},
        '{1, 5, 0, 3},
        '{0, 1, 1, 3},
        '{0, 5, 0, 16},
        '{1, 1, 0, 3},
        '{1, 5, 1, 16}
    };
    int unsigned record_count = 10000;

    env.require_default_size("hazards");
    set_rates(100, 100, 75);
    env.sink.stall_permille = 0;
    foreach (pair_total[d, p, c]) pair_total[d][p][c] = 0;
    foreach (return_total[d, c]) return_total[d][c] = 0;
    foreach (query_total[d, k]) query_total[d][k] = 0;

    for (int e = 0; e < 8; e++) begin
      sre_tb_matrix_t          words;
      bit              [383:0] recs             [$];
      bit              [143:0] qrys             [$];
      longint unsigned         model_evictions;
      longint unsigned         evictions_before;
      string                   what;

      words = set_matrix(SET_BITS, plan[e][2] != 0, plan[e][3]);
      if (e == 0) env.bring_up(words, 0, plan[e][0], plan[e][1], 1'b1);
      else next_epoch(words, plan[e][0], plan[e][1]);
      what = $sformatf(
          "hazards epoch %0d (%s mode, lambda %0d, %s sets, %0d light index bits)",
          env.sb.epoch,
          plan[e][0] == 1 ? "byte" : "packet",
          1 << plan[e][1],
          plan[e][2] != 0 ? "partial" : "whole",
          plan[e][3]
      );

      fill_sets(set_partial ? 2 << set_bits : 1 << set_bits, 12);
      shadow_clear(plan[e][1]);
      clear_epoch_coverage();
      hazard_stream(plan[e][0], record_count, recs, qrys);

      evictions_before = sre_model_counter(CNT_EVICTIONS);
      monitor_on = 1'b1;
      fork
        query_monitor();
      join_none
      env.run_traffic(recs, qrys);
      monitor_on = 1'b0;
      @(posedge env.ctl.clk);

      model_evictions = sre_model_counter(CNT_EVICTIONS) - evictions_before;
      if (model_evictions != shadow_evictions)
        env.fail($sformatf(
                 "%s: stimulus shadow counts %0d evictions, the model %0d",
                 what,
                 shadow_evictions,
                 model_evictions
                 ));
      env.check_counters();
      report_pairs($sformatf(
                   "[%0d] %s: %0d records, %0d evictions, record pairs by distance",
                   env.ctl.cycle,
                   what,
                   recs.size(),
                   shadow_evictions
                   ), pair_epoch, return_epoch);
      $display(
          "  queries after own key at distance 0..3: %0d %0d %0d %0d, after its eviction: %0d %0d %0d %0d (offsets %0d to %0d)",
          query_epoch[0][0], query_epoch[1][0], query_epoch[2][0], query_epoch[3][0],
          query_epoch[0][1], query_epoch[1][1], query_epoch[2][1], query_epoch[3][1],
          query_offset_min, query_offset_max);
      check_epoch_coverage(what);
      add_coverage();
    end
    env.command_swap();
    report_pairs("hazards: record pairs by distance over all epochs", pair_total, return_total);
    check_total_coverage();
    env.finish(9, 8 * record_count / 16, "hazards");
  endtask

  // ===========================================================================
  // one_bucket
  // ===========================================================================
  // All heavy columns are zero, so every key maps to bucket 0 of all four
  // sub-tables. At λ = 2 and with s_axis_rec_tvalid held high, the record port
  // must accept a record in every cycle while the query port is idle.
  task one_bucket();
    sre_tb_matrix_t words;
    int unsigned    ids[$];
    int unsigned    window_count = 20480;

    set_rates(100, 100, 80);
    words = set_matrix(0, 1'b0, 16);
    env.bring_up(words, 0, 0, 1, 1'b1);
    for (int i = 0; i < 48; i++) ids.push_back(new_key());

    for (int mode = 0; mode < 2; mode++) begin
      bit              [383:0] recs             [$];
      bit              [143:0] qrys             [$];
      bit              [143:0] none             [$];
      longint unsigned         evictions_before;
      longint unsigned         evictions;
      string                   what;

      if (mode == 1) begin
        stage(0, 1, 1, 1'b1);
        env.command_swap();
      end
      what = mode == 1 ? "one_bucket byte mode" : "one_bucket packet mode";
      evictions_before = sre_model_counter(CNT_EVICTIONS);

      // no queries: a record in every cycle
      for (int i = 0; i < int'(window_count); i++)
      recs.push_back(record_of(ids[rng.skewed(ids.size())], length_for(mode)));
      fork
        record_window(longint'(window_count));
        env.run_traffic(recs, none);
      join
      $display(
          "[%0d] %s: %0d records in %0d cycles with tvalid held high, %0d stall cycles, %0d gaps, rate %0.4f records per cycle",
          env.ctl.cycle, what, window_records, window_cycles, window_stalls, window_gaps,
          real'(window_records) / real'(window_cycles));
      if (window_stalls != 0)
        env.fail($sformatf("%s: record port stalled in %0d cycles", what, window_stalls));
      if (window_gaps != 0)
        env.fail($sformatf("%s: source left %0d gaps, no-stall window void", what, window_gaps));
      if (window_records != longint'(window_count) || window_cycles != longint'(window_count))
        env.fail($sformatf("%s: %0d records in %0d cycles", what, window_records, window_cycles));

      // the same bucket set with queries saturated
      recs.delete();
      for (int i = 0; i < 3200; i++)
      recs.push_back(record_of(ids[rng.skewed(ids.size())], length_for(mode)));
      for (int i = 0; i < 200; i++)
      qrys.push_back(env.make_query(
                     rng.chance(85) ? keys[ids[rng.below(ids.size())]] : rng.next128()));
      env.run_traffic(recs, qrys);

      evictions = sre_model_counter(CNT_EVICTIONS) - evictions_before;
      $display("[%0d] %s: %0d evictions", env.ctl.cycle, what, evictions);
      if (evictions < 100) env.fail($sformatf("%s: only %0d evictions", what, evictions));
      env.check_counters();
    end
    env.command_swap();
    env.finish(3, 400, "one_bucket");
  endtask

  // ===========================================================================
  // light_saturation
  // ===========================================================================
  // Light indices take two bits in row 0 and three in row 1, so every key
  // lands on one of four or eight counters (two or four in byte mode). In each of three fresh bucket sets, four
  // residents are grown past the counter maximum, then light keys charge the
  // smallest until it is evicted with its whole vote+ into the saturated
  // counters, and churn on.
  task light_saturation();
    sre_tb_matrix_t words;

    env.require_default_size("light_saturation");
    set_rates(100, 100, 80);
    words = set_matrix(2, 1'b0, 2);
    columns[env.light_column(1)+2] = rng.next128();
    words = pack_columns();
    env.bring_up(words, 0, 0, 1, 1'b1);
    fill_sets(3, 28);
    response_monitor();

    for (int mode = 0; mode < 2; mode++) begin
      longint unsigned         saturations_before;
      longint unsigned         saturations;
      int                      big_evictions;
      bit              [511:0] comp;
      string                   what;

      if (mode == 1) begin
        stage(0, 1, 1, 1'b1);
        env.command_swap();
      end
      shadow_clear(1);
      what = mode == 1 ? "light_saturation byte mode" : "light_saturation packet mode";
      saturations_before = sre_model_counter(CNT_LIGHT_SAT);
      big_evictions = 0;

      for (int round = 0; round < 3; round++) begin
        bit          [383:0] recs     [$];
        bit          [143:0] qrys     [$];
        bit          [383:0] none     [$];
        int unsigned         order    [$];
        int unsigned         heavy_ids[$];
        int unsigned         light_ids[$];
        int unsigned         target   [4];
        int                  after;
        bit                  evicted;

        for (int i = 0; i < 4; i++) heavy_ids.push_back(members[round][i]);
        for (int i = 4; i < 28; i++) light_ids.push_back(members[round][i]);
        if (mode == 0) target = '{260 + 40 * round, 400, 700, 1000};
        else target = '{70 + 5 * round, 80, 90, 100};

        // residents, each installed once and then matched in random order
        for (int i = 0; i < 4; i++) for (int n = 1; n < int'(target[i]); n++) order.push_back(i);
        shuffle_ids(order);
        for (int i = 0; i < 4; i++) order.push_front(3 - i);
        foreach (order[i]) begin
          int unsigned length;
          length = mode == 1 ? MAX_LENGTH : 32'(draw_length(LENGTHS_TYPICAL));
          void'(shadow_record(keys[heavy_ids[order[i]]], mode == 1 ? longint'(length) : 1));
          recs.push_back(record_of(heavy_ids[order[i]], length));
        end

        // light keys until the smallest resident is evicted, then churn
        evicted = 1'b0;
        after   = 0;
        while (after < (mode == 1 ? 80 : 200)) begin
          int          id;
          int unsigned length;
          outcome_t    outcome;
          id = light_ids[rng.below(light_ids.size())];
          length = mode == 1 ? (rng.chance(80) ? MAX_LENGTH : byte_length()) :
              32'(draw_length(LENGTHS_TYPICAL));
          outcome = shadow_record(keys[id], mode == 1 ? longint'(length) : 1);
          recs.push_back(record_of(id, length));
          if (outcome == OUT_EVICT &&
              (mode == 1 ? (shadow_victim_plus + 63) / 64 > 65535 : shadow_victim_plus > 255)) begin
            big_evictions++;
            evicted = 1'b1;
          end
          if (evicted) after++;
          if (recs.size() > 20000) $fatal(1, "%s: resident never evicted", what);
        end

        for (int i = 0; i < int'(recs.size()) / 16; i++) begin
          int unsigned pick;
          pick = rng.below(100);
          qrys.push_back(env.make_query(
                         pick < 50 ? keys[heavy_ids[rng.below(
                             4
                         )]] : keys[light_ids[rng.below(
                             light_ids.size())]]
                         ));
        end
        env.run_traffic(recs, qrys);

        // every resident and some light keys, after the round
        qrys.delete();
        for (int i = 0; i < 4; i++) qrys.push_back(env.make_query(keys[heavy_ids[i]]));
        for (int i = 0; i < 8; i++) qrys.push_back(env.make_query(keys[light_ids[i]]));
        env.run_traffic(none, qrys);
      end

      // saturation actually reached, by the model's own count
      saturations = sre_model_counter(CNT_LIGHT_SAT) - saturations_before;
      comp = active_completion();
      $display(
          "[%0d] %s: %0d light updates lost units, lost tallies %0d %0d, rounding %0d, %0d evictions above the counter maximum",
          env.ctl.cycle, what, saturations, comp[367:320], comp[431:384], comp[495:448],
          big_evictions);
      if (saturations == 0) env.fail($sformatf("%s: no light saturation", what));
      if (comp[367:320] == 0 || comp[431:384] == 0)
        env.fail($sformatf("%s: a lost tally stayed zero", what));
      if (big_evictions < 3)
        env.fail($sformatf("%s: %0d evictions above the counter maximum", what, big_evictions));
      env.check_counters();
    end
    env.command_swap();
    env.finish(3, 300, "light_saturation");
  endtask

  // ===========================================================================
  // vplus_saturation_bytes
  // ===========================================================================
  // One key takes 1,048,592 records of 65,535 bytes, which leaves vote+ at
  // 2^36 - 16. A 15-byte record then fills it exactly, a zero-length record
  // still fits, and a 1-byte record overflows: vote+ holds, the flag is set
  // and the record's unit goes to the light part. Seventy more maximum-length
  // records overflow as well and saturate the key's 16-bit light counters.
  task vplus_saturation_bytes();
    int unsigned             big;
    int unsigned             others               [$];
    longint unsigned         full_records;
    longint unsigned         sent;
    longint unsigned         expected_saturations;
    longint unsigned         value;
    longint unsigned         limit;
    bit              [127:0] response;
    bit              [383:0] recs                 [$];
    bit              [143:0] qrys                 [$];
    longint                  started;

    set_rates(100, 100, 80);
    env.bring_up(env.random_matrix(), 0, 1, 5, 1'b1);
    for (int i = 0; i < 200; i++) others.push_back(new_key());
    big = new_key();
    response_monitor();

    limit        = VOTE_MAX;
    full_records = limit / 64'(MAX_LENGTH);
    sent         = 0;
    started      = env.ctl.cycle;
    while (sent < full_records) begin
      longint unsigned chunk;
      chunk = full_records - sent > 65536 ? 65536 : full_records - sent;
      recs.delete();
      qrys.delete();
      for (longint unsigned i = 0; i < chunk; i++) begin
        if (rng.below(64) == 0)
          recs.push_back(record_of(others[rng.below(others.size())], 32'(draw_length(LENGTHS_WIDE))
                         ));
        recs.push_back(record_of(big, MAX_LENGTH));
      end
      for (int i = 0; i < 8; i++)
      qrys.push_back(env.make_query(i % 2 == 0 ? keys[big] : keys[others[rng.below(others.size())]]
                     ));
      env.run_traffic(recs, qrys);
      sent += chunk;
      $display("[%0d] vplus_saturation_bytes: %0d of %0d maximum-length records sent",
               env.ctl.cycle, sent, full_records);
    end

    // exact fit, zero length, then the first overflow
    query_alone(keys[big], response);
    expect_response("vote+ at 2^36 - 16", response, 1'b1, 1'b0, full_records * MAX_LENGTH);
    recs.delete();
    recs.push_back(record_of(big, 32'(limit - full_records * MAX_LENGTH)));
    records_alone(recs);
    query_alone(keys[big], response);
    expect_response("vote+ filled to 2^36 - 1", response, 1'b1, 1'b0, limit);
    recs.delete();
    recs.push_back(record_of(big, 0));
    records_alone(recs);
    query_alone(keys[big], response);
    expect_response("zero-length record at 2^36 - 1", response, 1'b1, 1'b0, limit);
    env.read_counter(CNT_VPLUS_SAT, value);
    if (value != 0) env.fail($sformatf("VPLUS_SAT reads %0d before any overflow", value));

    recs.delete();
    recs.push_back(record_of(big, 1));
    records_alone(recs);
    expected_saturations = 1;
    query_alone(keys[big], response);
    if (response[56] !== 1'b1 || response[57] !== 1'b1 || response[55:16] < 40'(limit + 64) ||
        response[21:16] != 6'(limit))
      env.fail($sformatf(
               "first overflow: response found %0d flag %0d estimate %0d, expected found and flagged, 2^36 - 1 plus whole 64-byte units",
               response[56],
               response[57],
               response[55:16]
               ));
    env.read_counter(CNT_VPLUS_SAT, value);
    if (value != expected_saturations)
      env.fail($sformatf("VPLUS_SAT reads %0d after the first overflow", value));

    // overflowing maximum-length records into the light part, queries between
    recs.delete();
    qrys.delete();
    for (int i = 0; i < 70; i++) begin
      recs.push_back(record_of(big, MAX_LENGTH));
      if (i % 7 == 0)
        recs.push_back(record_of(others[rng.below(others.size())], 32'(draw_length(LENGTHS_WIDE))));
    end
    expected_saturations += 70;
    for (int i = 0; i < 6; i++) qrys.push_back(env.make_query(keys[big]));
    env.run_traffic(recs, qrys);
    query_alone(keys[big], response);
    if (response[56] !== 1'b1 || response[57] !== 1'b1 ||
        response[55:16] != 40'(limit + 64 * 65535))
      env.fail($sformatf(
               "after 71 overflows: response found %0d flag %0d estimate %0d, expected %0d",
               response[56],
               response[57],
               response[55:16],
               limit + 64 * 65535
               ));
    env.read_counter(CNT_VPLUS_SAT, value);
    if (value != expected_saturations)
      env.fail($sformatf("VPLUS_SAT reads %0d, expected %0d", value, expected_saturations));
    if (sre_model_counter(CNT_LIGHT_SAT) == 0)
      env.fail("vplus_saturation_bytes: light counters of the key never saturated");

    recs.delete();
    qrys.delete();
    for (int i = 0; i < 2000; i++)
      recs.push_back(
          record_of(
          rng.chance(10) ? big : others[rng.below(others.size())], 32'(draw_length(LENGTHS_WIDE))));
    for (int i = 0; i < 100; i++)
      qrys.push_back(env.make_query(keys[rng.chance(30)?big : others[rng.below(others.size())]]));
    env.run_traffic(recs, qrys);
    env.check_counters();
    $display("[%0d] vplus_saturation_bytes: %0d cycles from the first record to the last",
             env.ctl.cycle, env.ctl.cycle - started);
    env.command_swap();
    env.finish(2, 200, "vplus_saturation_bytes");
  endtask

  // ===========================================================================
  // big_flow
  // ===========================================================================
  // Byte mode at λ = 32. Flow F takes bucket 0 of sub-table 0 and grows to
  // 32,769 maximum-length records (2^31 + 32,767 bytes), while three keys of
  // the same set grow at least as large in the other sub-tables, so F stays
  // the smallest. λ times vote+ is then just above 2^36, and a product cut to
  // 36 bits would be about 1 MB. Other keys of the set charge F with far more
  // than that, which must not evict it. A second set checks the threshold
  // itself: vote- reaching exactly λ times vote+ evicts, one byte less does not.
  task big_flow();
    sre_tb_matrix_t          words;
    int unsigned             flow;
    int unsigned             rivals           [3];
    int unsigned             chargers         [$];
    int unsigned             light_flow;
    int unsigned             fillers          [3];
    int unsigned             probes           [$];
    int unsigned             grow             [4];
    longint unsigned         flow_bytes;
    longint unsigned         charged;
    longint unsigned         evictions_before;
    bit              [127:0] response;
    bit              [383:0] recs             [$];
    bit              [143:0] qrys             [$];
    longint                  started;

    env.require_default_size("big_flow");
    set_rates(100, 100, 80);
    words = set_matrix(1, 1'b0, 16);
    env.bring_up(words, 0, 1, 5, 1'b1);
    fill_sets(2, 48);
    shadow_clear(5);
    response_monitor();

    flow = members[0][0];
    for (int i = 0; i < 3; i++) rivals[i] = members[0][1+i];
    for (int i = 4; i < 44; i++) chargers.push_back(members[0][i]);
    light_flow = members[1][0];
    for (int i = 0; i < 3; i++) fillers[i] = members[1][1+i];
    for (int i = 4; i < 12; i++) probes.push_back(members[1][i]);

    // growth, in rounds of F and its three rivals
    grow = '{32769, 32769, 32770, 32770};
    flow_bytes = 64'(grow[0]) * MAX_LENGTH;
    started = env.ctl.cycle;
    evictions_before = sre_model_counter(CNT_EVICTIONS);
    for (int step = 0; step < 4; step++) begin
      recs.delete();
      qrys.delete();
      for (int n = step * 8193; n < (step + 1) * 8193 && n < int'(grow[3]); n++)
      for (int k = 0; k < 4; k++)
      if (n < int'(grow[k])) begin
        int id;
        id = k == 0 ? flow : rivals[k-1];
        void'(shadow_record(keys[id], 64'(MAX_LENGTH)));
        recs.push_back(record_of(id, MAX_LENGTH));
      end
      for (int i = 0; i < 16; i++)
      qrys.push_back(env.make_query(keys[i%2==0?flow : rivals[rng.below(3)]]));
      env.run_traffic(recs, qrys);
    end
    $display("[%0d] big_flow: flow grown to %0d bytes in %0d cycles", env.ctl.cycle, flow_bytes,
             env.ctl.cycle - started);
    query_alone(keys[flow], response);
    expect_response("flow past 2^31 bytes", response, 1'b1, 1'b0, flow_bytes);

    // charges far above the threshold cut to 36 bits
    recs.delete();
    qrys.delete();
    charged = 0;
    for (int i = 0; i < 4000; i++) begin
      int unsigned length;
      int unsigned pick;
      int unsigned id;
      pick   = rng.below(100);
      length = pick < 50 ? MAX_LENGTH : pick < 75 ? 1500 : rng.range(0, MAX_LENGTH);
      charged += 64'(length);
      id = chargers[rng.below(chargers.size())];
      if (shadow_record(keys[id], 64'(length)) != OUT_CHARGE)
        $fatal(1, "big_flow: a charger did not charge");
      recs.push_back(record_of(id, length));
    end
    for (int i = 0; i < 240; i++)
      qrys.push_back(env.make_query(keys[i%3==0?flow : chargers[rng.below(chargers.size())]]));
    env.run_traffic(recs, qrys);
    query_alone(keys[flow], response);
    expect_response("flow after charges", response, 1'b1, 1'b0, flow_bytes);
    if (sre_model_counter(CNT_EVICTIONS) != evictions_before)
      env.fail("big_flow: the model evicted during growth or charges");
    $display("[%0d] big_flow: %0d bytes charged against a threshold of %0d, no eviction",
             env.ctl.cycle, charged, flow_bytes << 5);

    // exact threshold in the other set: vote+ 100 at λ = 32 is 3,200 bytes
    recs.delete();
    recs.push_back(record_of(light_flow, 100));
    for (int i = 0; i < 3; i++) recs.push_back(record_of(fillers[i], 5000));
    recs.push_back(record_of(probes[0], 1500));
    recs.push_back(record_of(probes[1], 1500));
    recs.push_back(record_of(probes[2], 199));
    records_alone(recs);
    query_alone(keys[light_flow], response);
    expect_response("vote- at 3,199 of 3,200", response, 1'b1, 1'b0, 100);
    recs.delete();
    recs.push_back(record_of(probes[3], 0));
    records_alone(recs);
    query_alone(keys[light_flow], response);
    expect_response("zero-length charge at 3,199", response, 1'b1, 1'b0, 100);
    if (sre_model_counter(CNT_EVICTIONS) != evictions_before)
      env.fail("big_flow: the model evicted below the threshold");
    recs.delete();
    recs.push_back(record_of(probes[4], 1));
    records_alone(recs);
    query_alone(keys[light_flow], response);
    if (response[56] !== 1'b0)
      env.fail($sformatf(
               "vote- at the threshold: evicted key still found, estimate %0d", response[55:16]));
    query_alone(keys[probes[4]], response);
    if (response[56] !== 1'b1 || response[57] !== 1'b1)
      env.fail($sformatf(
               "vote- at the threshold: new key found %0d flag %0d", response[56], response[57]));
    if (sre_model_counter(CNT_EVICTIONS) != evictions_before + 1)
      env.fail($sformatf(
               "big_flow: the model counts %0d evictions at the threshold, expected 1",
               sre_model_counter(
                   CNT_EVICTIONS
               ) - evictions_before
               ));

    env.check_counters();
    $display("[%0d] big_flow: %0d cycles from the first record to the last", env.ctl.cycle,
             env.ctl.cycle - started);
    env.command_swap();
    env.finish(2, 250, "big_flow");
  endtask

  // ===========================================================================
  // vplus_saturation_packets
  // ===========================================================================
  // No simulation can send the 2^36 records that fill vote+ in packet mode, so
  // key K is written into its own bucket of sub-table 0 through the back door,
  // in the state that 2^36 - 4 records of K alone would have left: vote+
  // 2^36 - 4, vote- zero, flag clear and its own light indices, in the active
  // bank after initialization. The model takes the same bucket word. Three
  // records then fill vote+ exactly, and each later record of K overflows:
  // vote+ holds, the flag is set, the record's unit goes to K's light counters
  // (which saturate at 255), and the vote+ saturation counter counts it. Other
  // keys install around K, queries follow every step, and the epoch is
  // exported.
  task vplus_saturation_packets();
    sre_tb_matrix_t          words;
    int unsigned             big;
    int unsigned             others       [$];
    int unsigned             bank;
    int unsigned             status;
    int unsigned             overflows;
    bit              [127:0] key;
    bit              [255:0] word;
    bit              [127:0] response;
    bit              [383:0] recs         [$];
    bit              [143:0] qrys         [$];
    longint unsigned         value;
    longint unsigned         light_before;

    set_rates(100, 100, 80);
    words = env.random_matrix();
    use_matrix(words);
    env.bring_up(words, 0, 0, 3, 1'b1);
    big = new_key();
    key = keys[big];

    // other keys keep away from K's light counters
    while (others.size() < 40) begin
      int id;
      id = new_key();
      if (light_index(
              keys[id], 0
          ) != light_index(
              key, 0
          ) && light_index(
              keys[id], 1
          ) != light_index(
              key, 1
          ))
        others.push_back(id);
    end
    response_monitor();

    // K as 2^36 - 4 matches would have left it
    env.wait_quiet(20000);
    env.wait_exports();
    env.csr.read_ok(reg_status, status);
    bank = field_get(status, status_bank);
    if (bank != (env.sb.epoch & 1))
      env.fail($sformatf("STATUS bank %0d in epoch %0d", bank, env.sb.epoch));
    word          = '0;
    word[127:0]   = key;
    word[163:128] = 36'(VOTE_MAX - 3);
    word[201]     = 1'b1;
    word[217:202] = 16'(light_index(key, 0));
    word[233:218] = 16'(light_index(key, 1));
    env.preload_bucket(bank, 0, heavy_index(key, 0), word);
    $display(
        "[%0d] vplus_saturation_packets: key %032h preloaded into bank %0d, sub-table 0 bucket %0d, light indices %0d %0d",
        env.ctl.cycle, key, bank, heavy_index(key, 0), light_index(key, 0), light_index(key, 1));
    query_alone(key, response);
    expect_response("preloaded vote+ 2^36 - 4", response, 1'b1, 1'b0, VOTE_MAX - 3);

    // exact fill, with other keys between
    recs.delete();
    for (int i = 0; i < 3; i++) begin
      recs.push_back(record_of(big, 32'(draw_length(LENGTHS_TYPICAL))));
      recs.push_back(record_of(others[rng.below(others.size())], 32'(draw_length(LENGTHS_TYPICAL))
                     ));
    end
    records_alone(recs);
    query_alone(key, response);
    expect_response("vote+ filled to 2^36 - 1", response, 1'b1, 1'b0, VOTE_MAX);
    env.read_counter(CNT_VPLUS_SAT, value);
    if (value != 0) env.fail($sformatf("VPLUS_SAT reads %0d before any overflow", value));

    // the first overflow
    light_before = sre_model_counter(CNT_LIGHT_SAT);
    recs.delete();
    recs.push_back(record_of(big, 32'(draw_length(LENGTHS_TYPICAL))));
    records_alone(recs);
    overflows = 1;
    query_alone(key, response);
    expect_response("first overflow", response, 1'b1, 1'b1, VOTE_MAX + 1);
    env.read_counter(CNT_VPLUS_SAT, value);
    if (value != 1) env.fail($sformatf("VPLUS_SAT reads %0d after the first overflow", value));

    // overflows back to back and between other keys, queries close behind,
    // until K's light counters have lost 45 units each
    recs.delete();
    qrys.delete();
    for (int i = 0; i < 299; i++) begin
      recs.push_back(record_of(big, 32'(draw_length(LENGTHS_TYPICAL))));
      if (rng.chance(30))
        recs.push_back(record_of(others[rng.below(others.size())], 32'(draw_length(LENGTHS_TYPICAL))
                       ));
    end
    overflows += 299;
    for (int i = 0; i < 24; i++)
      qrys.push_back(env.make_query(rng.chance(60) ? key : keys[others[rng.below(others.size())]]));
    env.run_traffic(recs, qrys);
    query_alone(key, response);
    expect_response("after 300 overflows", response, 1'b1, 1'b1, VOTE_MAX + 255);
    env.read_counter(CNT_VPLUS_SAT, value);
    if (value != 64'(overflows))
      env.fail($sformatf("VPLUS_SAT reads %0d after %0d overflows", value, overflows));
    if (sre_model_counter(CNT_LIGHT_SAT) - light_before != 45)
      env.fail($sformatf(
               "the model counts %0d light saturations, 45 expected",
               sre_model_counter(
                   CNT_LIGHT_SAT
               ) - light_before
               ));
    env.check_counters();

    env.command_swap();
    env.finish(2, 26, "vplus_saturation_packets");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"hazards", "one_bucket", "light_saturation", "vplus_saturation_bytes",
                        "big_flow", "vplus_saturation_packets"};
  endfunction

  virtual task run(string name);
    case (name)
      "hazards":                  hazards();
      "one_bucket":               one_bucket();
      "light_saturation":         light_saturation();
      "vplus_saturation_bytes":   vplus_saturation_bytes();
      "big_flow":                 big_flow();
      "vplus_saturation_packets": vplus_saturation_packets();
      default:                    $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
