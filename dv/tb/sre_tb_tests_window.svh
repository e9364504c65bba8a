// =============================================================================
// sre_tb_tests_window.svh : top-level test of the light forwarding window
// =============================================================================

// light word of an epoch kept by the reference model, zero on success
import "DPI-C" function int sre_model_light_word(
  input int unsigned epoch,
  input int unsigned row,
  input int unsigned word,
  output longint unsigned value
);

class sre_tb_tests_window extends sre_tb_tests_hazard;

  typedef struct {
    bit         has_record;
    bit [383:0] record;
    bit         has_query;
    bit [143:0] query;
  } window_slot_t;

  // one record whose light update the model has seen
  typedef struct {
    longint      cycle;
    int          id;
    int unsigned word0;
    int unsigned word1;
    bit          changed;
    bit          lost;
  } light_update_t;

  typedef enum int {
    PAIR_SAME,
    PAIR_SHARED,
    PAIR_SATURATE,
    QUERY_SAME,
    QUERY_SHARED
  } window_case_t;

  localparam int CASES = 5;
  localparam int MAX_GAP = 8;
  localparam int LIGHT_INDEX_BITS = 7;
  localparam int WORDS = 1 << (LIGHT_INDEX_BITS - 3);
  localparam int QUERY_SPACING = 16;

  // ---------------------------------------------------------------------------
  // Keys of the current epoch
  // ---------------------------------------------------------------------------
  int count_mode;
  int unsigned residents[3][$];
  int unsigned plain[$];
  int unsigned saturating[$];
  int unsigned pair_first[$];
  int unsigned pair_second[$];
  bit light_key[int];
  bit saturating_key[int];
  longint unsigned planned_units[int unsigned];

  // ---------------------------------------------------------------------------
  // Plan and model view
  // ---------------------------------------------------------------------------
  int plan_id[$];
  bit plan_light[$];
  longint unsigned model_words[2][WORDS];
  longint unsigned model_lost;
  light_update_t recent[$];
  longint last_query_cycle;
  bit watching;
  longint light_records;
  longint quiet_records;

  longint hits[2][CASES][MAX_GAP+1];

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Light geometry of a key
  // ---------------------------------------------------------------------------
  function int unsigned word_of(int id, int row);
    return light_index(keys[id], row) >> 3;
  endfunction

  function int unsigned counter_of(int id, int row);
    int unsigned index;
    index = light_index(keys[id], row);
    return count_mode == 1 ? index >> 1 : index;
  endfunction

  // counter of a key, numbered across both rows
  function int unsigned slot_of(int id, int row);
    return row << 16 | counter_of(id, row);
  endfunction

  function bit shares_word(int first, int second);
    return word_of(first, 0) == word_of(second, 0) || word_of(first, 1) == word_of(second, 1);
  endfunction

  function bit shares_counter(int first, int second);
    return counter_of(first, 0) == counter_of(second, 0) ||
        counter_of(first, 1) == counter_of(second, 1);
  endfunction

  function longint unsigned units_of(int unsigned length);
    return count_mode == 1 ? (64'(length) + 63) / 64 : 64'd1;
  endfunction

  function longint unsigned counter_max();
    return count_mode == 1 ? 65535 : 255;
  endfunction

  // Plain keys keep a quarter of their counters free, so that no update of
  // theirs is hidden by saturation.
  function bit has_room(int id);
    longint unsigned need;
    need = count_mode == 1 ? 1024 : 1;
    for (int row = 0; row < 2; row++) begin
      int unsigned slot;
      slot = slot_of(id, row);
      if (planned_units.exists(slot) && planned_units[slot] + need > counter_max() * 3 / 4)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Key roles
  // ---------------------------------------------------------------------------
  // Sets 0 and 1 hold four residents each with large vote+, so that every
  // other key of those sets is charged and sends its units to the light part.
  // One saturating key per distance gets counters that no other light key
  // touches. The plain keys avoid those counters.
  function void assign_keys();
    int unsigned candidates[$];
    bit          taken     [int unsigned];
    bit          free;

    foreach (residents[s]) begin
      residents[s].delete();
      for (int i = 0; i < 4; i++) residents[s].push_back(members[s][i]);
    end
    for (int s = 0; s < 2; s++)
    for (int i = 4; i < int'(members[s].size()); i++) candidates.push_back(members[s][i]);
    shuffle_ids(candidates);

    light_key.delete();
    saturating_key.delete();
    saturating.delete();
    plain.delete();
    foreach (candidates[i]) begin
      int id;
      id = candidates[i];
      light_key[id] = 1'b1;
      free = taken.exists(slot_of(id, 0)) == 0 && taken.exists(slot_of(id, 1)) == 0;
      if (saturating.size() < MAX_GAP && free) begin
        saturating.push_back(id);
        saturating_key[id] = 1'b1;
        taken[slot_of(id, 0)] = 1'b1;
        taken[slot_of(id, 1)] = 1'b1;
      end
    end
    foreach (candidates[i]) begin
      int id;
      id   = candidates[i];
      free = taken.exists(slot_of(id, 0)) == 0 && taken.exists(slot_of(id, 1)) == 0;
      if (saturating_key.exists(id) == 0 && free) plain.push_back(id);
    end
    if (saturating.size() < MAX_GAP || plain.size() < 16)
      $fatal(
          1,
          "light_window: %0d saturating and %0d plain keys, too few",
          saturating.size(),
          plain.size()
      );

    pair_first.delete();
    pair_second.delete();
    foreach (plain[i])
    foreach (plain[j])
    if (i != j && shares_word(plain[i], plain[j])) begin
      pair_first.push_back(plain[i]);
      pair_second.push_back(plain[j]);
    end
    if (pair_first.size() < 8)
      $fatal(1, "light_window: only %0d plain key pairs share a light word", pair_first.size());
  endfunction

  function int pick_plain();
    for (int tries = 0; tries < 100; tries++) begin
      int id;
      id = plain[rng.below(plain.size())];
      if (has_room(id)) return id;
    end
    $fatal(1, "light_window: plain counters are full");
    return -1;
  endfunction

  // a plain pair sharing a light word, half of them on one counter as well
  // when such pairs exist
  function void pick_shared(output int first, output int second);
    bit same_counter;
    same_counter = rng.chance(50);
    for (int tries = 0; tries < 400; tries++) begin
      int unsigned pick;
      pick   = rng.below(pair_first.size());
      first  = pair_first[pick];
      second = pair_second[pick];
      if (!has_room(first) || !has_room(second)) continue;
      if (tries < 200 && shares_counter(first, second) != same_counter) continue;
      return;
    end
    $fatal(1, "light_window: no shared-word pair with room left");
  endfunction

  // a plain key on other light words than every key in avoid, -1 if none
  function int unrelated_key(int avoid[$]);
    for (int tries = 0; tries < 40; tries++) begin
      int id;
      bit apart;
      id = plain[rng.below(plain.size())];
      apart = has_room(id);
      foreach (avoid[i]) if (shares_word(id, avoid[i])) apart = 1'b0;
      if (apart) return id;
    end
    return -1;
  endfunction

  // Byte-mode lengths stay mostly short, so that plain counters keep room
  // for every pair the plan needs.
  function int unsigned plain_length();
    int unsigned pick;
    if (count_mode == 0) return 32'(draw_length(LENGTHS_TYPICAL));
    pick = rng.below(100);
    if (pick < 5) return 0;
    if (pick < 15) return rng.range(1, 64);
    if (pick < 65) return rng.range(65, 1500);
    if (pick < 85) return rng.range(1501, 9000);
    if (pick < 95) return 64 * rng.range(1, 256);
    return MAX_LENGTH;
  endfunction

  // a zero-length record makes no light update, so the records of a pair
  // carry at least one byte
  function int unsigned pair_length();
    int unsigned length;
    length = plain_length();
    return length == 0 ? rng.range(1, 64) : length;
  endfunction

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------
  function void plan_record(ref window_slot_t slots[$], input int id, int unsigned length);
    window_slot_t slot;
    outcome_t     outcome;
    bit           light;

    outcome = shadow_record(keys[id], count_mode == 1 ? longint'(length) : 1);
    if (light_key.exists(id) && outcome != OUT_CHARGE)
      $fatal(1, "light_window: light key %0d was not charged (outcome %0d)", id, outcome);
    if (!light_key.exists(id) && !(outcome inside {OUT_INSTALL, OUT_MATCH}))
      $fatal(1, "light_window: resident %0d neither installed nor matched", id);
    light = outcome == OUT_CHARGE && units_of(length) != 0;
    if (light)
      for (int row = 0; row < 2; row++) begin
        int unsigned slot_index;
        slot_index = slot_of(id, row);
        if (planned_units.exists(slot_index)) planned_units[slot_index] += units_of(length);
        else planned_units[slot_index] = units_of(length);
      end

    slot.has_record = 1'b1;
    slot.record     = record_of(id, length);
    slot.has_query  = 1'b0;
    slot.query      = '0;
    slots.push_back(slot);
    plan_id.push_back(id);
    plan_light.push_back(light);
  endfunction

  function void plan_idle(ref window_slot_t slots[$]);
    window_slot_t slot;
    slot.has_record = 1'b0;
    slot.record     = '0;
    slot.has_query  = 1'b0;
    slot.query      = '0;
    slots.push_back(slot);
  endfunction

  // an idle cycle, a match of a resident of set 2, or a light update on
  // other words than the keys in avoid
  function void plan_filler(ref window_slot_t slots[$], input int avoid[$]);
    int unsigned pick;
    int          id;
    pick = rng.below(100);
    if (pick < 40) begin
      plan_idle(slots);
    end else if (pick < 70) begin
      plan_record(slots, residents[2][rng.below(4)], plain_length());
    end else begin
      id = unrelated_key(avoid);
      if (id < 0) plan_idle(slots);
      else plan_record(slots, id, plain_length());
    end
  endfunction

  // residents installed and grown far past the charges to come at λ = 32
  function void plan_residents(ref window_slot_t slots[$]);
    int unsigned order[$];
    int unsigned grow;
    for (int s = 0; s < 3; s++)
    for (int t = 0; t < 4; t++)
    plan_record(slots, residents[s][t], count_mode == 1 ? MAX_LENGTH : 40);
    for (int s = 0; s < 3; s++) begin
      grow = s == 2 ? 4 : count_mode == 1 ? 40 : 128;
      for (int t = 0; t < 4; t++) for (int n = 1; n < int'(grow); n++) order.push_back(4 * s + t);
    end
    shuffle_ids(order);
    foreach (order[i])
    plan_record(slots, residents[order[i]/4][order[i]%4], count_mode == 1 ? MAX_LENGTH : 40);
  endfunction

  // Each saturating key is brought to one update short of its counter
  // maximum: 254 in packet mode, and 64,211 in byte mode, where a first
  // maximum-length record (1,024 units) stays below 65,535 and a second one
  // loses 724 units.
  function void plan_fill(ref window_slot_t slots[$]);
    int unsigned order[$];
    int unsigned full;
    full = count_mode == 1 ? 62 : 254;
    foreach (saturating[k]) for (int n = 0; n < int'(full); n++) order.push_back(k);
    shuffle_ids(order);
    foreach (order[i]) begin
      if (rng.chance(10)) plan_idle(slots);
      plan_record(slots, saturating[order[i]], count_mode == 1 ? MAX_LENGTH : 64);
    end
    if (count_mode == 1) foreach (saturating[k]) plan_record(slots, saturating[k], 723 * 64 - 10);
  endfunction

  // Pairs of light updates on one word at distances 1 to 8: the same key
  // twice, two keys sharing a word in at least one row, and the same
  // saturating key crossing its maximum once per distance.
  function void plan_pairs(ref window_slot_t slots[$], input int repeats);
    int unsigned episodes[$];
    for (int d = 1; d <= MAX_GAP; d++) begin
      for (int n = 0; n < repeats; n++) begin
        episodes.push_back(PAIR_SAME << 8 | d);
        episodes.push_back(PAIR_SHARED << 8 | d);
      end
      episodes.push_back(PAIR_SATURATE << 8 | d);
    end
    shuffle_ids(episodes);

    foreach (episodes[e]) begin
      window_case_t kind;
      int           gap;
      int           first;
      int           second;
      int           avoid  [$];
      int unsigned  length;

      kind = window_case_t'(episodes[e] >> 8);
      gap  = int'(episodes[e] & 32'hFF);
      case (kind)
        PAIR_SAME: begin
          first  = pick_plain();
          second = first;
        end
        PAIR_SHARED: pick_shared(first, second);
        default: begin
          first  = saturating[gap-1];
          second = first;
        end
      endcase
      avoid  = '{first, second};
      length = kind == PAIR_SATURATE && count_mode == 1 ? MAX_LENGTH : pair_length();
      plan_record(slots, first, length);
      for (int k = 1; k < gap; k++) plan_filler(slots, avoid);
      length = kind == PAIR_SATURATE && count_mode == 1 ? MAX_LENGTH : pair_length();
      plan_record(slots, second, length);
      repeat (rng.below(4)) plan_filler(slots, avoid);
    end
  endfunction

  // A record and then a query at distances 0 to 8, of the same key or of a
  // key sharing a light word. Distance 0 puts both in one cycle, record first.
  function void plan_queries(ref window_slot_t slots[$], input int repeats);
    int unsigned episodes[$];
    for (int d = 0; d <= MAX_GAP; d++)
    for (int n = 0; n < repeats; n++) begin
      episodes.push_back(QUERY_SAME << 8 | d);
      if (d > 0) episodes.push_back(QUERY_SHARED << 8 | d);
    end
    shuffle_ids(episodes);

    foreach (episodes[e]) begin
      window_case_t kind;
      int           gap;
      int           first;
      int           second;
      int           avoid  [$];

      kind = window_case_t'(episodes[e] >> 8);
      gap  = int'(episodes[e] & 32'hFF);
      if (kind == QUERY_SHARED) begin
        pick_shared(first, second);
      end else begin
        first  = rng.chance(25) ? saturating[rng.below(saturating.size())] : pick_plain();
        second = first;
      end
      avoid = '{first, second};
      plan_record(slots, first, pair_length());
      for (int k = 1; k < gap; k++) plan_filler(slots, avoid);
      if (gap > 0) begin
        if (rng.chance(50)) plan_idle(slots);
        else plan_filler(slots, avoid);
      end
      slots[slots.size()-1].has_query = 1'b1;
      slots[slots.size()-1].query     = env.make_query(keys[second]);
      for (int k = 0; k < QUERY_SPACING; k++) plan_filler(slots, avoid);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  // One slot per cycle. A beat that is not taken is held, and later slots
  // wait for it, so every distance is measured at the handshakes.
  task drive(window_slot_t slots[$]);
    env.records.external = 1'b1;
    env.queries.external = 1'b1;
    foreach (slots[i]) begin
      bit          record_open;
      bit          query_open;
      int unsigned waited;
      record_open = slots[i].has_record;
      query_open  = slots[i].has_query;
      env.records.vif.tvalid <= record_open;
      env.queries.vif.tvalid <= query_open;
      if (record_open) env.records.vif.tdata <= slots[i].record;
      if (query_open) env.queries.vif.tdata <= slots[i].query;
      waited = 0;
      do begin
        @(posedge env.ctl.clk);
        if (record_open && env.records.vif.tready) begin
          record_open = 1'b0;
          env.records.vif.tvalid <= 1'b0;
        end
        if (query_open && env.queries.vif.tready) begin
          query_open = 1'b0;
          env.queries.vif.tvalid <= 1'b0;
        end
        if (++waited > 2000) $fatal(1, "light_window: slot %0d not taken in 2000 cycles", i);
      end while (record_open || query_open);
    end
    env.records.vif.tvalid <= 1'b0;
    env.queries.vif.tvalid <= 1'b0;
    env.records.external = 1'b0;
    env.queries.external = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Model view
  // ---------------------------------------------------------------------------
  function longint unsigned model_word(int row, int word);
    longint unsigned value;
    if (sre_model_light_word(env.sb.epoch, row, word, value) != 0)
      $fatal(1, "light_window: the model has no epoch %0d", env.sb.epoch);
    return value;
  endfunction

  function void load_model_view();
    for (int row = 0; row < 2; row++)
    for (int word = 0; word < WORDS; word++) model_words[row][word] = model_word(row, word);
    model_lost = sre_model_counter(CNT_LIGHT_SAT);
  endfunction

  // The scoreboard gives each accepted record to the model at the clock edge
  // of its handshake, so by the falling edge the model holds its update.
  function void note_record(bit [383:0] record, longint cycle);
    bit              [127:0] key;
    int                      id;
    int unsigned             own     [2];
    bit                      changed;
    bit                      lost;
    light_update_t           update;
    longint unsigned         value;

    key = record_key(record, 0);
    if (!key_id.exists(key) || plan_id.size() == 0) begin
      env.fail($sformatf("light_window: record %032h is not in the plan", key));
      return;
    end
    id = key_id[key];
    if (plan_id[0] != id)
      env.fail($sformatf(
               "light_window: record of key %0d taken where key %0d was planned", id, plan_id[0]));

    own[0]  = word_of(id, 0);
    own[1]  = word_of(id, 1);
    changed = 1'b0;
    for (int row = 0; row < 2; row++)
    for (int word = 0; word < WORDS; word++) begin
      value = model_word(row, word);
      if (value != model_words[row][word]) begin
        if (word != int'(own[row]))
          env.fail($sformatf(
                   "light_window: record of key %0d changed word %0d of row %0d in the model, its own is %0d",
                   id,
                   word,
                   row,
                   own[row]
                   ));
        changed = 1'b1;
        model_words[row][word] = value;
      end
    end
    value = sre_model_counter(CNT_LIGHT_SAT);
    lost = value != model_lost;
    model_lost = value;

    if ((changed || lost) != plan_light[0])
      env.fail($sformatf(
               "light_window: the plan %s a light update by key %0d, the model %s one",
               plan_light[0] ? "expects" : "expects no",
               id,
               changed || lost ? "made" : "made no"
               ));
    void'(plan_id.pop_front());
    void'(plan_light.pop_front());

    while (recent.size() > 0 && recent[0].cycle < cycle - longint'(MAX_GAP))
    void'(recent.pop_front());
    if (!(changed || lost)) begin
      quiet_records++;
      return;
    end
    light_records++;

    // a query before the earlier record would move the later one in the
    // pipeline, so such pairs are left out
    foreach (recent[i]) begin
      int gap;
      gap = int'(cycle - recent[i].cycle);
      if (gap < 1 || gap > MAX_GAP || last_query_cycle >= recent[i].cycle - 4) continue;
      if (recent[i].id == id) begin
        hits[count_mode][PAIR_SAME][gap]++;
        if (lost && recent[i].changed) hits[count_mode][PAIR_SATURATE][gap]++;
      end else if (recent[i].word0 == own[0] || recent[i].word1 == own[1]) begin
        hits[count_mode][PAIR_SHARED][gap]++;
      end
    end

    update.cycle   = cycle;
    update.id      = id;
    update.word0   = own[0];
    update.word1   = own[1];
    update.changed = changed;
    update.lost    = lost;
    recent.push_back(update);
  endfunction

  function void note_query(bit [127:0] key, longint cycle);
    int id;
    last_query_cycle = cycle;
    if (!key_id.exists(key)) return;
    id = key_id[key];
    foreach (recent[i]) begin
      int gap;
      gap = int'(cycle - recent[i].cycle);
      if (gap < 0 || gap > MAX_GAP) continue;
      if (recent[i].id == id) hits[count_mode][QUERY_SAME][gap]++;
      else if (recent[i].word0 == word_of(id, 0) || recent[i].word1 == word_of(id, 1))
        hits[count_mode][QUERY_SHARED][gap]++;
    end
  endfunction

  task watch();
    load_model_view();
    recent.delete();
    last_query_cycle = -1000;
    while (watching) begin
      bit             record_taken;
      bit             query_taken;
      bit     [383:0] record;
      bit     [127:0] key;
      longint         cycle;
      @(posedge env.ctl.clk);
      record_taken = env.records.vif.tvalid && env.records.vif.tready;
      query_taken  = env.queries.vif.tvalid && env.queries.vif.tready;
      record       = env.records.vif.tdata;
      key          = env.queries.vif.tdata[127:0];
      cycle        = env.ctl.cycle;
      @(negedge env.ctl.clk);
      if (record_taken) note_record(record, cycle);
      if (query_taken) note_query(key, cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  function void report_hits(string what);
    $display("%s: pairs by distance in cycles", what);
    $display("  distance  same key  shared word  saturating  query same  query shared");
    for (int d = 0; d <= MAX_GAP; d++)
    $display(
        "  %8d  %8d  %11d  %10d  %10d  %12d",
        d,
        hits[count_mode][PAIR_SAME][d],
        hits[count_mode][PAIR_SHARED][d],
        hits[count_mode][PAIR_SATURATE][d],
        hits[count_mode][QUERY_SAME][d],
        hits[count_mode][QUERY_SHARED][d]
    );
  endfunction

  function void check_hits(string what);
    string names[CASES] = '{
        "same-key pair",
        "shared-word pair",
        "saturating pair",
        "same-key query",
        "shared-word query"
    };
    for (int c = 0; c < CASES; c++)
    for (int d = c == QUERY_SAME ? 0 : 1; d <= MAX_GAP; d++)
    if (hits[count_mode][c][d] == 0)
      env.fail($sformatf("%s: no %s at distance %0d", what, names[c], d));
  endfunction

  // ===========================================================================
  // light_window
  // ===========================================================================
  // Heavy index bits above bit 1 are zero, so keys fall into four bucket
  // sets, and light indices use their seven low bits, so every light update
  // lands on one of 16 words per row. Each count mode runs in its own epoch
  // at λ = 32 with the light array exported.
  task light_window();
    foreach (hits[m, c, d]) hits[m][c][d] = 0;
    set_rates(100, 100, 85);
    env.sink.stall_permille = 0;

    for (int mode = 0; mode < 2; mode++) begin
      sre_tb_matrix_t          words;
      window_slot_t            slots            [$];
      bit              [383:0] none             [$];
      bit              [143:0] qrys             [$];
      longint unsigned         evictions_before;
      longint                  started;
      string                   what;

      count_mode = mode;
      what = mode == 1 ? "light_window byte mode" : "light_window packet mode";
      words = set_matrix(2, 1'b0, LIGHT_INDEX_BITS);
      if (mode == 0) env.bring_up(words, 0, 0, 5, 1'b1);
      else next_epoch(words, 1, 5);
      fill_sets(3, 48);
      assign_keys();
      shadow_clear(5);
      planned_units.delete();
      plan_id.delete();
      plan_light.delete();
      light_records = 0;
      quiet_records = 0;
      evictions_before = sre_model_counter(CNT_EVICTIONS);

      plan_residents(slots);
      plan_fill(slots);
      plan_pairs(slots, 6);
      plan_queries(slots, 3);

      started  = env.ctl.cycle;
      watching = 1'b1;
      fork
        watch();
      join_none
      drive(slots);

      // every light key and resident once more, after the last record
      foreach (plain[i]) qrys.push_back(env.make_query(keys[plain[i]]));
      foreach (saturating[i]) qrys.push_back(env.make_query(keys[saturating[i]]));
      foreach (residents[s])
      foreach (residents[s][t]) qrys.push_back(env.make_query(keys[residents[s][t]]));
      env.run_traffic(none, qrys);
      watching = 1'b0;
      @(posedge env.ctl.clk);
      @(posedge env.ctl.clk);

      if (plan_id.size() != 0)
        env.fail($sformatf("%s: %0d planned records never taken", what, plan_id.size()));
      if (sre_model_counter(CNT_EVICTIONS) != evictions_before)
        env.fail($sformatf(
                 "%s: the model evicted %0d entries, the plan none",
                 what,
                 sre_model_counter(
                     CNT_EVICTIONS
                 ) - evictions_before
                 ));
      env.check_counters();
      $display("[%0d] %s: %0d cycles, %0d light updates and %0d records without one",
               env.ctl.cycle, what, env.ctl.cycle - started, light_records, quiet_records);
      report_hits(what);
      check_hits(what);
    end

    env.command_swap();
    env.finish(3, 150, "light_window");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"light_window"};
  endfunction

  virtual task run(string name);
    case (name)
      "light_window": light_window();
      default:        $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
