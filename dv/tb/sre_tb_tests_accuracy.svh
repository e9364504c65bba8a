// =============================================================================
// sre_tb_tests_accuracy.svh : top-level tests of accuracy on Zipf traces
// =============================================================================

// -----------------------------------------------------------------------------
// Settings and targets
// -----------------------------------------------------------------------------
localparam string ACCURACY_TRACES = "dv/tests/cases/zipf_traces.txt";
localparam int ACCURACY_LAMBDA_LOG2 = 3;
localparam real ACCURACY_F1_MIN = 0.98;
localparam real ACCURACY_ARE_MAX = 0.005;
localparam real ACCURACY_CARD_MAX = 0.03;
localparam int ACCURACY_QUERIES = 16;
localparam int ACCURACY_COUNTERS = 65536;

typedef struct {
  string           name;
  real             skew;
  int unsigned     packets;
  int unsigned     flows;
  longint unsigned seed;
  int unsigned     short_percent;
  int unsigned     short_min;
  int unsigned     short_max;
  int unsigned     long_min;
  int unsigned     long_max;
} sre_tb_trace_t;

typedef struct {
  bit [127:0]      key;
  longint unsigned truth;
  longint unsigned estimate;
  bit              found;
  bit              flag;
} sre_tb_miss_t;

class sre_tb_tests_accuracy extends sre_tb_tests;
  sre_tb_trace_t          trace;
  sre_tb_rng              trace_rng;
  real                    cdf             [];
  sre_tb_flow_t           flows           [];
  sre_tb_matrix_t         matrix;

  // exported epoch as found in host memory
  bit             [511:0] completion;
  bit             [255:0] heavy[bit            [127:0]];
  bit             [  7:0] counters        [2 ]          [ACCURACY_COUNTERS];
  int unsigned            flagged_buckets;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Trace parameters
  // ---------------------------------------------------------------------------
  function void load_trace(string name);
    string path;
    string line;
    int    fd;
    bit    found;

    if (!$value$plusargs("ZIPF_TRACES=%s", path)) path = ACCURACY_TRACES;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open the trace list %s", path);
    found = 1'b0;
    while (!found && $fgets(
        line, fd
    ) > 0) begin
      sre_tb_trace_t entry;
      int            fields;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields = $sscanf(
          line,
          "%s %f %d %d %d %d %d %d %d %d",
          entry.name,
          entry.skew,
          entry.packets,
          entry.flows,
          entry.seed,
          entry.short_percent,
          entry.short_min,
          entry.short_max,
          entry.long_min,
          entry.long_max
      );
      if (fields != 10) $fatal(1, "%s: malformed trace line: %s", path, line);
      if (entry.name == name) begin
        trace = entry;
        found = 1'b1;
      end
    end
    $fclose(fd);
    if (!found) $fatal(1, "trace %s is not in %s", name, path);
    if (trace.flows == 0 || trace.packets == 0 || trace.short_min > trace.short_max ||
        trace.long_min > trace.long_max || trace.long_max > 65535)
      $fatal(1, "trace %s has unusable parameters", name);
  endfunction

  // ---------------------------------------------------------------------------
  // Zipf generator
  // ---------------------------------------------------------------------------
  // Ranks are drawn by binary search in the cumulative weights k^-skew, and
  // every rank owns a distinct IPv4 5-tuple.
  function void build_trace();
    real         sum;
    bit  [103:0] tuple;
    bit          taken [bit [103:0]];

    trace_rng = new(trace.seed);
    cdf = new[trace.flows];
    sum = 0.0;
    for (int k = 0; k < int'(trace.flows); k++) begin
      sum += $pow(real'(k + 1), -trace.skew);
      cdf[k] = sum;
    end

    flows = new[trace.flows];
    for (int k = 0; k < int'(trace.flows); k++) begin
      sre_tb_flow_t flow;
      do begin
        flow.src = 128'(trace_rng.next32());
        flow.dst = 128'(trace_rng.next32());
        flow.sport = 16'(trace_rng.next32());
        flow.dport = trace_rng.chance(50) ? 16'(trace_rng.range(1, 1023)) : 16'(trace_rng.next32());
        flow.proto = trace_rng.chance(75) ? 8'd6 : trace_rng.chance(80) ? 8'd17 : 8'd1;
        tuple = {flow.proto, flow.dport, flow.sport, flow.dst[31:0], flow.src[31:0]};
      end while (taken.exists(
          tuple
      ));
      taken[tuple] = 1'b1;
      flow.version = 4'd4;
      flows[k] = flow;
    end
  endfunction

  function int unsigned draw_rank();
    real         u;
    int unsigned low;
    int unsigned high;
    u    = real'(trace_rng.next64() >> 11) / 9007199254740992.0 * cdf[trace.flows-1];
    low  = 0;
    high = trace.flows - 1;
    while (low < high) begin
      int unsigned middle;
      middle = (low + high) / 2;
      if (cdf[middle] > u) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // IPv4 records carry noise in the unused address and reserved bits
  function bit [383:0] next_packet();
    sre_tb_flow_t flow;
    bit [15:0]    length;
    flow = flows[draw_rank()];
    flow.src[127:32] = {trace_rng.next32(), trace_rng.next64()};
    flow.dst[127:32] = {trace_rng.next32(), trace_rng.next64()};
    if (trace_rng.chance(trace.short_percent))
      length = 16'(trace_rng.range(trace.short_min, trace.short_max));
    else length = 16'(trace_rng.range(trace.long_min, trace.long_max));
    return record_pack(flow, length, {4'(trace_rng.next32()), trace_rng.next64()});
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  // The record queue is topped up every 512 cycles so that it never runs dry,
  // and at even steps the key of the latest packet is queried.
  task send_trace();
    int unsigned sent;
    int unsigned query_step;
    int unsigned next_query;

    query_step = trace.packets / ACCURACY_QUERIES;
    next_query = query_step / 2;
    sent = 0;
    while (sent < trace.packets) begin
      while (env.records.queue.size() < 2048 && sent < trace.packets) begin
        bit [383:0] rec;
        rec = next_packet();
        sre_truth_record(rec, 0, 0);
        env.records.queue.push_back(rec);
        sent++;
        if (sent == next_query) begin
          env.queries.queue.push_back(env.make_query(record_key(rec, 0)));
          next_query += query_step;
        end
      end
      env.wait_cycles(512);
    end
    env.wait_quiet(20000);
  endtask

  // ---------------------------------------------------------------------------
  // Exported epoch
  // ---------------------------------------------------------------------------
  // The slot is copied from host memory once its completion record lands,
  // before the export check forgets it. That check compares the same beats
  // with the model.
  task capture_export(int unsigned slot);
    bit [63:0] slot_address;
    bit [63:0] comp_address;
    int unsigned waited;

    slot_address = env.slot_base + 64'(slot) * 64'(env.slot_stride);
    comp_address = env.comp_base + 64'(64 * slot);
    waited = 0;
    while (env.mem.writes_at(
        comp_address
    ) == 0) begin
      @(posedge env.ctl.clk);
      if (++waited > 400000) $fatal(1, "no completion record in slot %0d", slot);
    end
    completion = env.mem.beat_at(comp_address);

    heavy.delete();
    flagged_buckets = 0;
    for (int beat = 0; beat < 4096; beat++) begin
      bit [511:0] data;
      data = env.mem.beat_at(slot_address + 64 * 64'(beat));
      for (int half = 0; half < 2; half++) begin
        bit [255:0] bucket;
        bucket = data[256*half+:256];
        if (!bucket[201]) continue;
        if (bucket[200]) flagged_buckets++;
        heavy[bucket[127:0]] = bucket;
      end
    end

    // the hash used for keys outside the heavy part must agree with the
    // stored light indices
    foreach (heavy[key])
      if (light_index(key, 0) != heavy[key][217:202] || light_index(key, 1) != heavy[key][233:218])
        $fatal(1, "light hash of key %032h disagrees with its stored indices", key);

    // row r's counters are the bytes of its beats in order
    for (int beat = 0; beat < 2048; beat++) begin
      bit [511:0] data;
      data = env.mem.beat_at(slot_address + 64 * 64'(4096 + beat));
      for (int i = 0; i < 64; i++) counters[beat%2][64*(beat/2)+i] = data[8*i+:8];
    end
  endtask

  function bit [15:0] light_index(bit [127:0] key, int row);
    bit [15:0] index;
    for (int j = 0; j < 16; j++) begin
      int column;
      column = 44 + 16 * row + j;
      index[j] = ^(key & {matrix[4*column+3], matrix[4*column+2], matrix[4*column+1],
                          matrix[4*column]});
    end
    return index;
  endfunction

  function longint unsigned light_minimum(bit [15:0] index0, bit [15:0] index1);
    bit [7:0] first;
    bit [7:0] second;
    first  = counters[0][index0];
    second = counters[1][index1];
    return 64'(first < second ? first : second);
  endfunction

  // estimate of a key as a query at the end of the epoch would give it
  function longint unsigned estimate(bit [127:0] key, output bit found, output bit flag);
    bit [255:0] bucket;
    found = heavy.exists(key);
    if (!found) begin
      flag = 1'b0;
      return light_minimum(light_index(key, 0), light_index(key, 1));
    end
    bucket = heavy[key];
    flag   = bucket[200];
    if (!flag) return longint'(bucket[163:128]);
    return longint'(bucket[163:128]) + light_minimum(bucket[217:202], bucket[233:218]);
  endfunction

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  function real relative(real value, real exact);
    return (value > exact ? value - exact : exact - value) / exact;
  endfunction

  function void evaluate(string name);
    longint unsigned total;
    int unsigned     flow_count;
    longint unsigned true_heavy   [bit [127:0]];
    longint unsigned reported     [bit [127:0]];
    sre_tb_miss_t    false_pos    [$];
    sre_tb_miss_t    false_neg    [$];
    int unsigned     correct;
    int unsigned     true_flagged;
    int unsigned     true_absent;
    real             f1;
    real             error_sum;
    real             error_max;
    real             are;
    int unsigned     zeros        [2];
    real             cardinality  [2];
    real             light_mean;
    real             card_mean;
    real             card_error;
    bit              f1_met;
    bit              are_met;
    bit              card_met;

    total      = sre_truth_total();
    flow_count = sre_truth_flows();
    if (total != 64'(trace.packets))
      env.fail($sformatf("ground truth holds %0d packets, trace has %0d", total, trace.packets));
    if (completion[159:128] != 32'(trace.packets))
      env.fail($sformatf("completion record counts %0d records", completion[159:128]));

    // true heavy hitters, above 0.01 % of the epoch's packets
    for (int unsigned n = 0; n < flow_count; n++) begin
      bit              [127:0] key;
      longint unsigned         count;
      if (sre_truth_entry(n, key, count) != 0) $fatal(1, "ground truth entry %0d missing", n);
      if (count * 10000 > total) true_heavy[key] = count;
    end

    // reported set from the heavy part
    foreach (heavy[key]) begin
      bit              found;
      bit              flag;
      longint unsigned value;
      value = estimate(key, found, flag);
      if (value * 10000 > total) begin
        reported[key] = value;
        if (!true_heavy.exists(key)) begin
          sre_tb_miss_t miss;
          miss.key      = key;
          miss.truth    = sre_truth_count(key);
          miss.estimate = value;
          miss.found    = found;
          miss.flag     = flag;
          false_pos.push_back(miss);
        end
      end
    end

    // recall and relative error over the true heavy hitters
    correct      = 0;
    true_flagged = 0;
    true_absent  = 0;
    error_sum    = 0.0;
    error_max    = 0.0;
    foreach (true_heavy[key]) begin
      bit              found;
      bit              flag;
      longint unsigned value;
      real             error;
      value = estimate(key, found, flag);
      error = relative(real'(value), real'(true_heavy[key]));
      error_sum += error;
      if (error > error_max) error_max = error;
      if (flag) true_flagged++;
      if (!found) true_absent++;
      if (reported.exists(key)) begin
        correct++;
      end else begin
        sre_tb_miss_t miss;
        miss.key      = key;
        miss.truth    = true_heavy[key];
        miss.estimate = value;
        miss.found    = found;
        miss.flag     = flag;
        false_neg.push_back(miss);
      end
    end

    if (true_heavy.size() == 0) $fatal(1, "trace %s has no heavy hitter", trace.name);
    f1 = 2.0 * real'(correct) / real'(true_heavy.size() + reported.size());
    are = error_sum / real'(true_heavy.size());

    // Linear counting on each row, averaged, sees only flows with units in
    // the light part. A heavy entry with its flag clear has never put units
    // there, so those entries are added.
    zeros[0] = 32'(completion[80:64]);
    zeros[1] = 32'(completion[112:96]);
    for (int row = 0; row < 2; row++) begin
      if (zeros[row] == 0) $fatal(1, "row %0d has no zero counter", row);
      cardinality[row] = -real'(ACCURACY_COUNTERS) *
          $ln(real'(zeros[row]) / real'(ACCURACY_COUNTERS));
    end
    light_mean = (cardinality[0] + cardinality[1]) / 2.0;
    card_mean = light_mean + real'(heavy.size() - flagged_buckets);
    card_error = relative(card_mean, real'(flow_count));

    f1_met = f1 >= ACCURACY_F1_MIN;
    are_met = are <= ACCURACY_ARE_MAX;
    card_met = card_error <= ACCURACY_CARD_MAX;

    $display("[%0d] %s: accuracy of epoch %0d", env.ctl.cycle, name, env.sb.epoch - 1);
    $display("  trace                   %s, skew %.2f, %0d packets over %0d ranks, seed %0d",
             trace.name, trace.skew, trace.packets, trace.flows, trace.seed);
    $display("  lambda                  %0d", 1 << ACCURACY_LAMBDA_LOG2);
    $display("  flows in the trace      %0d", flow_count);
    $display("  heavy-hitter threshold  above %0d packets (0.01 %% of %0d)", total / 10000, total);
    $display("  heavy hitters           %0d true, %0d reported, %0d correct", true_heavy.size(),
             reported.size(), correct);
    $display("  misses                  %0d false positives, %0d false negatives",
             false_pos.size(), false_neg.size());
    $display("  F1                      %.5f      target at least %.2f   %s", f1, ACCURACY_F1_MIN,
             f1_met ? "met" : "MISSED");
    $display("  average relative error  %.4f %%     target at most %.1f %%  %s", 100.0 * are,
             100.0 * ACCURACY_ARE_MAX, are_met ? "met" : "MISSED");
    $display("  largest relative error  %.4f %%", 100.0 * error_max);
    $display("  true heavy hitters      %0d flagged, %0d not in the heavy part", true_flagged,
             true_absent);
    $display("  heavy buckets           %0d valid, %0d flagged, %0d evictions", heavy.size(),
             flagged_buckets, completion[223:192]);
    $display("  zero counters           row 0 %0d, row 1 %0d of %0d", zeros[0], zeros[1],
             ACCURACY_COUNTERS);
    $display("  light linear counting   row 0 %.0f, row 1 %.0f, mean %.0f (%.3f %% off alone)",
             cardinality[0], cardinality[1], light_mean, 100.0 * relative(light_mean,
                                                                          real'(flow_count)));
    $display("  cardinality             %.0f (mean plus %0d unflagged heavy entries), true %0d",
             card_mean, heavy.size() - flagged_buckets, flow_count);
    $display("  cardinality error       %.3f %%     target at most %.0f %%    %s",
             100.0 * card_error, 100.0 * ACCURACY_CARD_MAX, card_met ? "met" : "MISSED");

    foreach (false_pos[i])
    $display(
        "  false positive  key %032h  true %0d  estimate %0d  (flag %0d)",
        false_pos[i].key,
        false_pos[i].truth,
        false_pos[i].estimate,
        false_pos[i].flag
    );
    foreach (false_neg[i]) begin
      string place;
      if (!false_neg[i].found) place = "light part only";
      else if (false_neg[i].flag) place = "heavy, flag set";
      else place = "heavy, flag clear";
      $display("  false negative  key %032h  true %0d  estimate %0d  (%s)", false_neg[i].key,
               false_neg[i].truth, false_neg[i].estimate, place);
    end

    if (!f1_met) env.fail($sformatf("%s: F1 %.5f below %.2f", name, f1, ACCURACY_F1_MIN));
    if (!are_met)
      env.fail($sformatf(
               "%s: average relative error %.4f %% above %.1f %%",
               name,
               100.0 * are,
               100.0 * ACCURACY_ARE_MAX
               ));
    if (!card_met)
      env.fail($sformatf(
               "%s: cardinality error %.3f %% above %.0f %%",
               name,
               100.0 * card_error,
               100.0 * ACCURACY_CARD_MAX
               ));
  endfunction

  // ---------------------------------------------------------------------------
  // accuracy_s08, accuracy_s10, accuracy_s12
  // ---------------------------------------------------------------------------
  // One trace in one epoch, in IPv4 5-tuple and packet mode, with the light
  // array exported. Records go at full rate with a few queries.
  task accuracy(string name);
    int unsigned slot;

    env.require_default_size(name);
    load_trace(name.substr(9, name.len() - 1));
    build_trace();
    set_rates(100, 100, 100);
    env.mem.aw_ready_percent = 90;
    env.mem.w_ready_percent  = 95;
    env.mem.b_delay_max      = 20;
    matrix                   = env.random_matrix();
    env.bring_up(matrix, 0, 0, ACCURACY_LAMBDA_LOG2, 1'b1);

    send_trace();
    env.check_counters();
    env.command_swap();
    slot = env.producer;
    capture_export(slot);
    evaluate(name);
    env.finish(2, 64'(ACCURACY_QUERIES), name);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"accuracy_s08", "accuracy_s10", "accuracy_s12"};
  endfunction

  virtual task run(string name);
    if (has(name)) accuracy(name);
    else $fatal(1, "unknown test %s", name);
  endtask
endclass
