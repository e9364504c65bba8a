// =============================================================================
// sre_tb_env.svh : testbench environment, configuration and export checks
// =============================================================================

localparam longint unsigned MASK48 = 64'hFFFF_FFFF_FFFF;

typedef struct {
  int unsigned epoch;
  bit          light;
  bit          data_error;
} sre_tb_export_t;

class sre_tb_env;
  virtual sre_tb_ctl_if         ctl;
  string                        test_name;
  sre_tb_source #(384)          records;
  sre_tb_source #(144)          queries;
  sre_tb_sink                   sink;
  sre_tb_axil                   csr;
  sre_tb_axi_mem                mem;
  sre_tb_scoreboard             sb;
  sre_tb_rng                    rng;

  // ---------------------------------------------------------------------------
  // Sizes of the design
  // ---------------------------------------------------------------------------
  int unsigned                  heavy_tables                        = 4;
  int unsigned                  heavy_depth                         = 2048;
  int unsigned                  light_counters                      = 65536;
  int unsigned                  heavy_bits                          = 11;
  int unsigned                  light_bits                          = 16;
  int unsigned                  light_words                         = 8192;
  int unsigned                  hash_columns                        = 76;
  int unsigned                  matrix_words                        = 304;
  int unsigned                  heavy_beats                         = 4096;
  int unsigned                  light_beats                         = 2048;
  int unsigned                  slot_beats                          = 6144;

  // ---------------------------------------------------------------------------
  // Ring in host memory
  // ---------------------------------------------------------------------------
  bit                   [ 63:0] slot_base                           = 64'h0000_0012_3400_0000;
  bit                   [ 31:0] slot_stride                         = 32'h0006_0000;
  int unsigned                  ring_count                          = 4;
  bit                   [ 63:0] comp_base                           = 64'h0000_0045_6789_AF80;
  int unsigned                  producer;

  // ---------------------------------------------------------------------------
  // Configuration mirror
  // ---------------------------------------------------------------------------
  sre_tb_matrix_t               shadow_matrix;
  sre_tb_matrix_t               epoch_matrix[int unsigned];
  int                           shadow_key_mode;
  int                           shadow_count_mode;
  int                           shadow_lambda_log2                  = 3;
  bit                           armed;
  int                           active_key_mode;
  int                           active_count_mode;
  int                           active_lambda_log2                  = 3;
  int unsigned                  generation;
  bit                           export_enable;
  bit                           light_enable;

  // ---------------------------------------------------------------------------
  // Export bookkeeping
  // ---------------------------------------------------------------------------
  sre_tb_export_t               pending_exports               [ $];
  bit                           export_checking;
  int unsigned                  exports_checked;
  int unsigned                  invariants_checked;
  int unsigned                  counter_checks;
  longint                       exported_expected;
  longint                       dropped_expected;
  longint                       deferred_expected;
  int unsigned                  valid_buckets;
  local bit             [127:0] columns                       [76];

  // vote+ that a test wrote into the design without records, by epoch
  longint unsigned              preloaded_votes[int unsigned];

  bit                   [ 15:0] next_tag;

  // ---------------------------------------------------------------------------
  // Epochs committed by the design
  // ---------------------------------------------------------------------------
  bit                           serving;
  bit                           hold_service                        = 1'b0;
  bit                           check_dropped_counter               = 1'b0;
  int unsigned                  commits_placed;
  int unsigned                  armed_commits;
  int unsigned                  unarmed_commits;
  int unsigned                  queries_moved;
  longint                       commit_cycles                 [ $];
  int unsigned                  commit_lengths                [ $];
  sre_tb_placement_t            placements                    [ $];

  function new(virtual sre_tb_ctl_if ctl, virtual sre_tb_stream_if #(384) rec_vif,
               virtual sre_tb_stream_if #(144) qry_vif, virtual sre_tb_stream_if #(128) rsp_vif,
               virtual sre_tb_axil_if axil_vif, virtual sre_tb_axi_if axi_vif,
               longint unsigned seed);
    this.ctl          = ctl;
    rng               = new(seed);
    records           = new(rec_vif, ctl, seed + 1);
    queries           = new(qry_vif, ctl, seed + 2);
    sink              = new(rsp_vif, ctl, seed + 3);
    csr               = new(axil_vif, ctl, seed + 4);
    mem               = new(axi_vif, ctl, seed + 5);
    sb                = new(rec_vif, qry_vif, rsp_vif, ctl);
    csr.scoreboard    = sb;
    sb.axil_vif       = axil_vif;
    sb.axi_vif        = axi_vif;
    deferred_expected = 0;
  endfunction

  task start_components();
    csr.idle_bus();
    fork
      records.run();
      queries.run();
      sink.run();
      mem.run();
      sb.run();
    join_none
  endtask

  function void fail(string text);
    sb.fail(text);
  endfunction

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  function int unsigned log2_exact(int unsigned value);
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < value) bits++;
    if ((1 << bits) != value) $fatal(1, "size %0d is not a power of two", value);
    return bits;
  endfunction

  function void set_test_name(string name);
    test_name = name;
  endfunction

  function void set_sizes(int unsigned tables, int unsigned depth, int unsigned counters);
    if (!(tables inside {2, 4}) || depth < 4 || depth > 2048 || counters < 64 ||
        counters > 65536 || counters < 8 * depth)
      $fatal(
          1,
          "unsupported size: %0d sub-tables of %0d buckets, %0d light counters",
          tables,
          depth,
          counters
      );
    heavy_tables    = tables;
    heavy_depth     = depth;
    light_counters  = counters;
    heavy_bits      = log2_exact(depth);
    light_bits      = log2_exact(counters);
    light_words     = counters / 8;
    hash_columns    = tables * heavy_bits + 2 * light_bits;
    matrix_words    = 4 * hash_columns;
    heavy_beats     = 32 * tables * depth / 64;
    light_beats     = 2 * counters / 64;
    slot_beats      = heavy_beats + light_beats;
    sb.matrix_words = matrix_words;
    sb.light_words  = light_words;
    sre_model_init(int'(tables), int'(depth), int'(counters));
    $display(
        "size: %0d sub-tables of %0d buckets, %0d light counters a row, %0d hash columns, slot of %0d beats",
        tables, depth, counters, hash_columns, slot_beats);
  endfunction

  function bit default_size();
    return heavy_tables == 4 && heavy_depth == 2048 && light_counters == 65536;
  endfunction

  function void require_default_size(string name);
    if (!default_size())
      $fatal(
          1,
          "%s is written for the default size (4 sub-tables of 2048 buckets, 65536 light counters) and cannot run with %0d sub-tables of %0d buckets and %0d light counters",
          name,
          heavy_tables,
          heavy_depth,
          light_counters
      );
  endfunction

  // first hash column of heavy index t and of light index r
  function int unsigned heavy_column(int unsigned table_number);
    return heavy_bits * table_number;
  endfunction

  function int unsigned light_column(int unsigned row);
    return heavy_tables * heavy_bits + light_bits * row;
  endfunction

  function longint unsigned heavy_bytes();
    return 64 * longint'(heavy_beats);
  endfunction

  function longint unsigned slot_bytes();
    return 64 * longint'(slot_beats);
  endfunction

  function int unsigned geometry_value();
    return heavy_tables | heavy_bits << 8 | light_bits << 16;
  endfunction

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge ctl.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and start-up
  // ---------------------------------------------------------------------------
  // Holds rst_n low for a few cycles, or for the given number of edges,
  // checks the identification registers in the first cycles after reset and
  // waits for STATUS.ready.
  task reset_and_init(int unsigned cycles = 0);
    int unsigned value;

    ctl.rst_n <= 1'b0;
    if (cycles == 0) wait_cycles(3 + rng.below(6));
    else wait_cycles(cycles);
    sb.reset_model(0, 0);
    sre_truth_reset();
    shadow_key_mode    = 0;
    shadow_count_mode  = 0;
    shadow_lambda_log2 = 3;
    active_key_mode    = 0;
    active_count_mode  = 0;
    active_lambda_log2 = 3;
    armed              = 1'b0;
    generation         = 0;
    export_enable      = 1'b0;
    light_enable       = 1'b0;
    producer           = 0;
    preloaded_votes.delete();
    foreach (shadow_matrix[i]) shadow_matrix[i] = '0;
    epoch_matrix.delete();
    epoch_matrix[0] = shadow_matrix;
    ctl.rst_n <= 1'b1;

    // first access right after reset
    csr.read_ok(reg_id, value);
    if (value != 32'h5352_4553) fail($sformatf("ID reads 0x%08h", value));
    csr.read_ok(reg_version, value);
    if (value != 32'h0001_0000) fail($sformatf("VERSION reads 0x%08h", value));
    csr.read_ok(reg_status, value);
    if ((value & status_ready) != 0) fail("STATUS.ready set right after reset");
    csr.read_ok(reg_epoch, value);
    if (value != 0) fail($sformatf("EPOCH reads %0d after reset", value));
    check_geometry();
  endtask

  // GEOMETRY and the end of the matrix registers
  task check_geometry();
    int unsigned value;
    bit [1:0]    resp;
    csr.read_ok(reg_geometry, value);
    if (value != geometry_value())
      fail($sformatf("GEOMETRY reads 0x%08h, expected 0x%08h", value, geometry_value()));
    csr.read(reg_matrix_base + 4 * (matrix_words - 1), value, resp);
    if (resp != 2'b00) fail($sformatf("last matrix word answered %0d", resp));
    csr.read(reg_matrix_base + 4 * matrix_words, value, resp);
    if (resp != 2'b10)
      fail($sformatf(
           "read of 0x%03h past the last matrix word answered %0d",
           reg_matrix_base + 4 * matrix_words,
           resp
           ));
  endtask

  task wait_ready();
    int unsigned value;
    int unsigned waited;
    waited = 0;
    forever begin
      csr.read_ok(reg_status, value);
      if ((value & status_ready) != 0) break;
      wait_cycles(50);
      waited += 60;
      if (waited > 20000) $fatal(1, "STATUS.ready not set %0d cycles after reset", waited);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task write_ring();
    csr.write_ok(reg_slot_base_lo, slot_base[31:0]);
    csr.write_ok(reg_slot_base_hi, slot_base[63:32]);
    csr.write_ok(reg_slot_stride, slot_stride);
    csr.write_ok(reg_comp_base_lo, comp_base[31:0]);
    csr.write_ok(reg_comp_base_hi, comp_base[63:32]);
    csr.write_ok(reg_ring_count, ring_count);
    producer      = 0;
    sb.comp_base  = comp_base;
    sb.ring_count = ring_count;
  endtask

  task write_matrix(sre_tb_matrix_t words);
    for (int i = 0; i < int'(matrix_words); i++) begin
      csr.write_ok(reg_matrix_base + 4 * i, words[i]);
      shadow_matrix[i] = words[i];
    end
    armed = 1'b0;
  endtask

  task write_mode(int key_mode, int count_mode, int lambda_log2);
    int unsigned value;
    value = field_put(key_mode, mode_key) | field_put(count_mode, mode_count) |
        field_put(lambda_log2, mode_lambda);
    csr.write_ok(reg_cfg_mode, value);
    shadow_key_mode    = key_mode;
    shadow_count_mode  = count_mode;
    shadow_lambda_log2 = lambda_log2 < 1 ? 1 : lambda_log2 > 5 ? 5 : lambda_log2;
    armed = 1'b0;
  endtask

  function int unsigned ctrl_enables();
    return (export_enable ? ctrl_export_enable : 0) | (light_enable ? ctrl_light_enable : 0);
  endfunction

  task write_enables(bit export_on, bit light_on);
    export_enable = export_on;
    light_enable  = light_on;
    csr.write_ok(reg_ctrl, ctrl_enables());
  endtask

  task arm();
    int unsigned value;
    csr.write_ok(reg_ctrl, ctrl_enables() | ctrl_arm);
    armed = 1'b1;
    csr.read_ok(reg_status, value);
    if ((value & status_armed) == 0) fail("STATUS.armed clear after arming");
  endtask

  function sre_tb_matrix_t random_matrix();
    sre_tb_matrix_t words;
    foreach (words[i]) words[i] = rng.next32();
    return words;
  endfunction

  // Reset, ring, matrices and first mode, then a command swap that applies
  // them and closes the empty epoch 0.
  task bring_up(sre_tb_matrix_t words, int key_mode, int count_mode, int lambda_log2, bit light_on);
    reset_and_init();
    write_ring();
    csr.write_ok(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error);
    csr.write_ok(reg_cfg_epoch_len, 0);
    write_matrix(words);
    write_mode(key_mode, count_mode, lambda_log2);
    write_enables(1'b1, light_on);
    arm();
    wait_ready();
    command_swap();
  endtask

  // ---------------------------------------------------------------------------
  // Heavy bucket back door
  // ---------------------------------------------------------------------------
  // Writes one bucket word into a bank of the design through the macro models
  // and the same word into the active bank of the model. The ports must be
  // quiet and the bank must be the active one.
  task preload_bucket(int unsigned bank, int unsigned table_number, int unsigned index,
                      bit [255:0] word);
    sb.flush();
    @(posedge ctl.clk);
    ctl.preload_bank  <= bank;
    ctl.preload_table <= table_number;
    ctl.preload_index <= index;
    ctl.preload_word  <= word;
    ctl.preload_valid <= 1'b1;
    @(posedge ctl.clk);
    ctl.preload_valid <= 1'b0;
    @(posedge ctl.clk);
    sre_model_bucket_write(table_number, index, word);
    if (word[201]) begin
      if (preloaded_votes.exists(sb.epoch)) preloaded_votes[sb.epoch] += 64'(word[163:128]);
      else preloaded_votes[sb.epoch] = 64'(word[163:128]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  task wait_quiet(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!records.idle() || !queries.idle() || sb.outstanding_queries() != 0) begin
      @(posedge ctl.clk);
      if (++waited > limit)
        $fatal(
            1,
            "traffic not drained after %0d cycles: %0d records and %0d queries left, %0d responses due",
            limit,
            records.queue.size(),
            queries.queue.size(),
            sb.outstanding_queries()
        );
    end
    wait_cycles(32);
  endtask

  task run_traffic(bit [383:0] recs[$], bit [143:0] qrys[$]);
    int unsigned limit;
    foreach (recs[i]) records.queue.push_back(recs[i]);
    foreach (qrys[i]) queries.queue.push_back(qrys[i]);
    limit = 20000 + 8 * recs.size() + 400 * qrys.size();
    wait_quiet(limit);
  endtask

  function bit [143:0] make_query(bit [127:0] key);
    next_tag++;
    return {next_tag, key};
  endfunction

  // ---------------------------------------------------------------------------
  // Command swap
  // ---------------------------------------------------------------------------
  // The ports must be quiet. Waits for the previous export check, so that the
  // swap never defers, then swaps and checks the registers latched at the
  // commit. The export of the closed epoch is checked in the background.
  task command_swap();
    int unsigned    value;
    int unsigned    old_epoch;
    int unsigned    waited;
    int unsigned    low;
    int unsigned    high;
    sre_tb_export_t closed;

    wait_quiet(20000);
    waited = 0;
    while (export_checking) begin
      @(posedge ctl.clk);
      if (++waited > 400000) $fatal(1, "export check of the previous epoch did not end");
    end

    old_epoch = sb.epoch;
    csr.read_ok(reg_epoch, value);
    if (value != old_epoch) fail($sformatf("EPOCH reads %0d, expected %0d", value, old_epoch));
    sb.last_commit = -1;
    sb.last_export = export_enable;
    csr.write_ok(reg_ctrl, ctrl_enables() | ctrl_swap);

    waited = 0;
    forever begin
      csr.read_ok(reg_epoch, value);
      if (value == old_epoch + 1) break;
      if (value != old_epoch)
        fail($sformatf("EPOCH reads %0d after a swap from %0d", value, old_epoch));
      if (++waited > 2000) $fatal(1, "swap from epoch %0d did not commit", old_epoch);
      wait_cycles(4);
    end

    // configuration of the new epoch
    if (armed) begin
      active_key_mode    = shadow_key_mode;
      active_count_mode  = shadow_count_mode;
      active_lambda_log2 = shadow_lambda_log2;
      generation++;
      armed = 1'b0;
      epoch_matrix[old_epoch+1] = shadow_matrix;
    end else begin
      epoch_matrix[old_epoch+1] = epoch_matrix[old_epoch];
    end
    sb.swap(active_key_mode, active_count_mode);

    // registers latched at the commit
    csr.read_ok(reg_closed_epoch, value);
    if (value != old_epoch) fail($sformatf("CLOSED_EPOCH %0d, expected %0d", value, old_epoch));
    csr.read_ok(reg_closed_records, value);
    if (value != 32'(sb.stats[old_epoch].records))
      fail($sformatf("CLOSED_RECORDS %0d, expected %0d", value, sb.stats[old_epoch].records));
    csr.read_ok(reg_closed_filtered, value);
    if (value != 32'(sb.stats[old_epoch].filtered))
      fail($sformatf("CLOSED_FILTERED %0d, expected %0d", value, sb.stats[old_epoch].filtered));
    csr.read_ok(reg_closed_bytes_lo, low);
    csr.read_ok(reg_closed_bytes_hi, high);
    if ({high[15:0], low} != 48'(sb.stats[old_epoch].bytes))
      fail($sformatf("CLOSED_BYTES %0d, expected %0d", {high[15:0], low}, sb.stats[old_epoch].bytes
           ));
    csr.read_ok(reg_act_mode, value);
    if (field_get(
            value, mode_key
        ) != active_key_mode || field_get(
            value, mode_count
        ) != active_count_mode || field_get(
            value, mode_lambda
        ) != active_lambda_log2)
      fail($sformatf(
           "ACT_MODE 0x%08h, expected key %0d count %0d lambda log2 %0d",
           value,
           active_key_mode,
           active_count_mode,
           active_lambda_log2
           ));
    csr.read_ok(reg_status, value);
    if (field_get(value, status_generation) != generation)
      fail($sformatf(
           "STATUS generation %0d, expected %0d", field_get(value, status_generation), generation));
    if (field_get(value, status_bank) != ((old_epoch + 1) & 1))
      fail($sformatf("STATUS bank %0d in epoch %0d", field_get(value, status_bank), old_epoch + 1));
    if ((value & status_armed) != 0) fail("STATUS.armed still set after the commit");
    csr.read_ok(reg_irq_status, value);
    if ((value & irq_epoch_closed) == 0) fail("IRQ_STATUS.epoch_closed clear after a swap");
    csr.write_ok(reg_irq_status, irq_epoch_closed);

    // hand-over of the closed bank
    closed.epoch = old_epoch;
    closed.light = light_enable;
    closed.data_error = 1'b0;
    if (export_enable) begin
      exported_expected++;
      pending_exports.push_back(closed);
      export_checking = 1'b1;
      wait_cycles(40);
      fork
        check_export();
      join_none
    end else begin
      dropped_expected++;
      sre_model_epoch_free(old_epoch);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Epochs committed by the design
  // ---------------------------------------------------------------------------
  // From start_lazy on, the scoreboard holds its log and a background task
  // serves the interrupt. At each epoch-closed cause it reads the registers
  // latched at the commit and has the scoreboard place and check the commit,
  // checks the latched totals and the active configuration, and hands the
  // closed epoch to the export check or counts it as dropped.
  // At each export-done cause it checks the oldest pending export. Ports and
  // the register bus must be quiet when it starts.
  task start_lazy();
    wait_quiet(20000);
    wait_exports();
    sb.held_commits.delete();
    sb.irq_commit = -1;
    sb.lazy = 1'b1;
    csr.write_ok(reg_irq_enable,
                 irq_epoch_closed | irq_export_done | irq_data_error | irq_comp_error);
    serving = 1'b1;
    fork
      serve_epochs();
    join_none
  endtask

  task serve_epochs();
    int unsigned status;
    int unsigned idle_reads;
    int unsigned closed_epoch;
    longint      rise;
    longint      last_clear;
    idle_reads = 0;
    last_clear = -1;
    forever begin
      @(posedge ctl.clk);
      if (!serving) break;
      if (!ctl.irq || hold_service) continue;
      rise = sb.irq_rise_cycle;
      csr.read_ok(reg_irq_status, status);
      if ((status & (irq_epoch_closed | irq_export_done | irq_data_error | irq_comp_error)) == 0)
      begin
        // the level can trail a clearing write by a few cycles
        if (++idle_reads > 20) fail($sformatf("irq high with IRQ_STATUS 0x%08h", status));
        continue;
      end
      idle_reads = 0;
      if ((status & irq_epoch_closed) != 0) begin
        // The rise of irq trails the commit by two cycles only when the
        // commit alone raised it since the last clearing write. CLOSED_EPOCH
        // is read ahead of the clearing write, so that the read is held by
        // the commit and shows its cycle.
        sb.irq_commit = status == irq_epoch_closed && rise > last_clear ? rise - 2 : -1;
        csr.read_ok(reg_closed_epoch, closed_epoch);
        csr.write_ok(reg_irq_status, irq_epoch_closed);
        last_clear = ctl.cycle;
        serve_commit();
      end
      if ((status & irq_export_done) != 0) begin
        csr.write_ok(reg_irq_status, irq_export_done);
        last_clear = ctl.cycle;
        serve_export();
      end
      if ((status & (irq_data_error | irq_comp_error)) != 0) begin
        fail($sformatf("IRQ_STATUS 0x%08h shows an export error", status));
        csr.write_ok(reg_irq_status, status & (irq_data_error | irq_comp_error));
      end
    end
  endtask

  task serve_commit();
    int unsigned       closed_epoch;
    int unsigned       closed_records;
    int unsigned       closed_filtered;
    int unsigned       low;
    int unsigned       high;
    int unsigned       epoch_now;
    int unsigned       status;
    int unsigned       mode;
    int unsigned       length;
    int unsigned       seen_generation;
    int                armed_seen;
    longint unsigned   count;
    longint            cycle;
    sre_tb_placement_t placed;
    sre_tb_export_t    closed;

    cycle = ctl.cycle;
    csr.read_ok(reg_closed_epoch, closed_epoch);
    csr.read_ok(reg_closed_records, closed_records);
    csr.read_ok(reg_closed_filtered, closed_filtered);
    csr.read_ok(reg_closed_bytes_lo, low);
    csr.read_ok(reg_closed_bytes_hi, high);
    csr.read_ok(reg_status, status);
    csr.read_ok(reg_act_mode, mode);
    csr.read_ok(reg_act_epoch_len, length);
    csr.read_ok(reg_epoch, epoch_now);
    if (closed_epoch != sb.epoch)
      fail($sformatf("CLOSED_EPOCH %0d, the scoreboard is in epoch %0d", closed_epoch, sb.epoch));
    if (epoch_now != sb.epoch + 1)
      fail($sformatf("EPOCH %0d right after the commit closing epoch %0d", epoch_now, sb.epoch));

    // the generation tells whether the commit was armed
    seen_generation = field_get(status, status_generation);
    if (seen_generation == sb.generation) armed_seen = 0;
    else if (seen_generation == ((sb.generation + 1) & 32'hFFFF)) armed_seen = 1;
    else begin
      armed_seen = -1;
      fail(
          $sformatf(
          "STATUS generation %0d after a commit from generation %0d", seen_generation, sb.generation
          ));
    end

    sb.place_commit(64'(closed_records), armed_seen, placed);
    placements.push_back(placed);
    commit_cycles.push_back(placed.commit_cycle >= 0 ? placed.commit_cycle : cycle);
    commit_lengths.push_back(sb.active.epoch_length);
    commits_placed++;
    queries_moved += placed.queries_moved;
    if (placed.armed) armed_commits++;
    else unarmed_commits++;

    // totals latched at the commit
    count = sb.stats[closed_epoch].filtered;
    if (closed_filtered != 32'(count))
      fail($sformatf("CLOSED_FILTERED %0d, expected %0d", closed_filtered, count));
    count = sb.stats[closed_epoch].bytes;
    if ({high[15:0], low} != 48'(count))
      fail($sformatf("CLOSED_BYTES %0d, expected %0d", {high[15:0], low}, 48'(count)));

    // configuration of the new epoch
    if (field_get(
            mode, mode_key
        ) != sb.active.key_mode || field_get(
            mode, mode_count
        ) != sb.active.count_mode || field_get(
            mode, mode_lambda
        ) != sb.active.lambda_log2)
      fail($sformatf(
           "ACT_MODE 0x%08h in epoch %0d, expected key %0d count %0d lambda log2 %0d",
           mode,
           sb.epoch,
           sb.active.key_mode,
           sb.active.count_mode,
           sb.active.lambda_log2
           ));
    if (length != sb.active.epoch_length)
      fail($sformatf(
           "ACT_EPOCH_LEN %0d in epoch %0d, expected %0d", length, sb.epoch, sb.active.epoch_length
           ));
    active_key_mode        = sb.active.key_mode;
    active_count_mode      = sb.active.count_mode;
    active_lambda_log2     = sb.active.lambda_log2;
    generation             = sb.generation;
    epoch_matrix[sb.epoch] = sb.active.matrix;
    $display(
        "[%0d] commit closing epoch %0d after %0d records in cycle %0d (%0s), request in cycle %0d%0s: %0s, generation %0d, %0d writes near it (%0d placed before), %0d queries answered in the new epoch (earliest %0d cycles before it)",
        cycle, closed_epoch, closed_records, placed.commit_cycle,
        placed.commit_predicted ? "predicted" : placed.commit_exact ? "seen" : "unknown",
        placed.request_cycle, placed.waited ? ", waited" : "",
        placed.armed ? "armed" : "not armed", sb.generation, placed.ambiguous_writes,
        placed.writes_before, placed.queries_moved, placed.moved_lead);

    // hand-over of the closed bank
    closed.epoch      = closed_epoch;
    closed.light      = placed.light_enable;
    closed.data_error = 1'b0;
    if (placed.export_enable) begin
      exported_expected++;
      pending_exports.push_back(closed);
      export_checking = 1'b1;
    end else begin
      dropped_expected++;
      sre_model_epoch_free(closed_epoch);
      if (check_dropped_counter) begin
        wait_cycles(40);
        read_counter(CNT_DROPPED, count);
        if (count != dropped_expected)
          fail($sformatf(
               "DROPPED reads %0d after epoch %0d was dropped, expected %0d",
               count,
               closed_epoch,
               dropped_expected
               ));
      end
    end
  endtask

  task serve_export();
    sre_tb_export_t export_item;
    int unsigned    slot;
    if (pending_exports.size() == 0) begin
      fail("export done with no epoch handed over for export");
      return;
    end
    export_item = pending_exports.pop_front();
    slot = producer;
    check_slot(export_item, slot);
    export_checking = pending_exports.size() > 0;
  endtask

  // swap command while traffic may be running, placed by the background task
  task request_swap();
    csr.write_ok(reg_ctrl, ctrl_enables() | ctrl_swap);
  endtask

  // arm bit set without reading it back, as a commit may take it at once
  task arm_write();
    csr.write_ok(reg_ctrl, ctrl_enables() | ctrl_arm);
    armed = 1'b1;
  endtask

  task wait_epoch(int unsigned number, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (sb.epoch < number) begin
      @(posedge ctl.clk);
      if (++waited > limit)
        $fatal(
            1,
            "epoch %0d not placed after %0d cycles, scoreboard in epoch %0d",
            number,
            limit,
            sb.epoch
        );
    end
  endtask

  // Ends a lazy test: traffic drains, a command swap closes the last epoch,
  // its export is checked and the background task stops. The timer must be
  // off in the active configuration.
  task finish_lazy(int unsigned min_exports, longint min_responses, string name);
    int unsigned target;
    wait_quiet(40000);
    wait_exports();
    if (sb.active.epoch_length != 0) fail("finish_lazy with the epoch timer still running");
    target = sb.epoch + 1;
    request_swap();
    wait_epoch(target, 20000);
    wait_exports();
    serving = 1'b0;
    wait_cycles(4);
    finish(min_exports, min_responses, name);
  endtask

  // ---------------------------------------------------------------------------
  // Export check
  // ---------------------------------------------------------------------------
  task check_export();
    sre_tb_export_t export_item;
    int unsigned    value;
    int unsigned    waited;
    int unsigned    slot;

    export_item = pending_exports.pop_front();
    slot = producer;

    // completion interrupt
    waited = 0;
    while (!ctl.irq) begin
      @(posedge ctl.clk);
      if (++waited > 300000)
        $fatal(1, "no interrupt for the export of epoch %0d", export_item.epoch);
    end
    csr.read_ok(reg_irq_status, value);
    if ((value & irq_export_done) == 0)
      fail($sformatf("IRQ_STATUS 0x%08h without export_done for epoch %0d", value, export_item.epoch
           ));
    if ((value & (irq_data_error | irq_comp_error)) != 0)
      fail($sformatf("IRQ_STATUS 0x%08h shows an export error", value));
    csr.write_ok(reg_irq_status, irq_export_done);
    csr.read_ok(reg_irq_pending, value);
    if ((value & irq_export_done) != 0) fail("IRQ_PENDING.export_done still set after clearing");
    check_slot(export_item, slot);
    export_checking = pending_exports.size() > 0;
  endtask

  // Producer index, completion record, every beat of the slot and the
  // invariants of an export that has finished, then the slot is freed.
  task check_slot(sre_tb_export_t export_item, int unsigned slot);
    int unsigned         value;
    bit          [ 63:0] slot_address;
    bit          [ 63:0] comp_address;
    bit          [511:0] comp_expected;
    bit          [511:0] comp_seen;
    int unsigned         beat_count;
    int unsigned         mismatches;

    csr.read_ok(reg_producer, value);
    producer = (slot + 1) % ring_count;
    if (value != producer) fail($sformatf("PRODUCER %0d, expected %0d", value, producer));

    // completion record
    comp_address = comp_base + 64 * slot;
    if (mem.writes_at(comp_address) != 1)
      fail($sformatf(
           "completion record of slot %0d written %0d times", slot, mem.writes_at(comp_address)));
    comp_seen = mem.beat_at(comp_address);
    sre_model_epoch_completion(export_item.epoch, int'(export_item.light), comp_expected);
    comp_expected[57] = export_item.data_error;
    if (comp_seen !== comp_expected) report_completion(export_item.epoch, comp_expected, comp_seen);
    check_totals(export_item.epoch, comp_seen);
    mem.forget(comp_address);

    // slot contents
    slot_address = slot_base + 64'(slot) * 64'(slot_stride);
    beat_count   = export_item.light ? slot_beats : heavy_beats;
    if (mem.written_in(slot_address, 64'(slot_stride)) != beat_count)
      fail($sformatf(
           "slot %0d holds %0d written beats, expected %0d",
           slot,
           mem.written_in(
               slot_address, 64'(slot_stride)
           ),
           beat_count
           ));
    load_columns(export_item.epoch);
    mismatches = 0;
    for (int beat = 0; beat < beat_count; beat++) begin
      bit [511:0] expected_beat;
      bit [ 63:0] address;
      address = slot_address + 64'(64 * beat);
      sre_model_epoch_beat(export_item.epoch, beat, expected_beat);
      if (mem.writes_at(address) != 1) begin
        mismatches++;
        if (mismatches <= 4)
          fail($sformatf(
               "epoch %0d beat %0d written %0d times",
               export_item.epoch,
               beat,
               mem.writes_at(
                   address
               )
               ));
      end else if (mem.beat_at(address) !== expected_beat) begin
        mismatches++;
        if (mismatches <= 4)
          report_beat(export_item.epoch, slot_address, beat, expected_beat, mem.beat_at(address));
      end
    end
    if (mismatches > 0)
      fail($sformatf(
           "epoch %0d: %0d of %0d beats differ from the model",
           export_item.epoch,
           mismatches,
           beat_count
           ));
    check_slot_invariants(export_item, slot_address, comp_seen);
    for (int beat = 0; beat < beat_count; beat++) mem.forget(slot_address + 64'(64 * beat));

    sre_model_epoch_free(export_item.epoch);
    csr.write_ok(reg_consumer, (slot + 1) % ring_count);
    exports_checked++;
    $display(
        "[%0d] epoch %0d exported to slot %0d and checked: %0d beats, %0d records, %0d filtered, %0d evictions, %0d valid buckets",
        ctl.cycle, export_item.epoch, slot, beat_count, comp_seen[159:128], comp_seen[191:160],
        comp_seen[223:192], valid_buckets);
  endtask

  function void report_completion(int unsigned epoch, bit [511:0] want, bit [511:0] got);
    fail($sformatf(
         {
           "completion record of epoch %0d differs\n",
           "  field       expected          seen\n",
           "  epoch       %-16d  %0d\n",
           "  generation  %-16d  %0d\n",
           "  key_mode    %-16d  %0d\n",
           "  count_mode  %-16d  %0d\n",
           "  lambda_log2 %-16d  %0d\n",
           "  light       %-16d  %0d\n",
           "  data_error  %-16d  %0d\n",
           "  zero0       %-16d  %0d\n",
           "  zero1       %-16d  %0d\n",
           "  records     %-16d  %0d\n",
           "  filtered    %-16d  %0d\n",
           "  evictions   %-16d  %0d\n",
           "  bytes       %-16d  %0d\n",
           "  lost0       %-16d  %0d\n",
           "  lost1       %-16d  %0d\n",
           "  rounding    %-16d  %0d\n",
           "  expected %0128h\n  seen     %0128h"
         },
         epoch,
         want[31:0],
         got[31:0],
         want[47:32],
         got[47:32],
         want[49:48],
         got[49:48],
         want[50],
         got[50],
         want[53:51],
         got[53:51],
         want[56],
         got[56],
         want[57],
         got[57],
         want[80:64],
         got[80:64],
         want[112:96],
         got[112:96],
         want[159:128],
         got[159:128],
         want[191:160],
         got[191:160],
         want[223:192],
         got[223:192],
         want[303:256],
         got[303:256],
         want[367:320],
         got[367:320],
         want[431:384],
         got[431:384],
         want[495:448],
         got[495:448],
         want,
         got
         ));
  endfunction

  function void report_beat(int unsigned epoch, bit [63:0] slot_address, int beat, bit [511:0] want,
                            bit [511:0] got);
    if (beat < int'(heavy_beats)) begin
      for (int half = 0; half < 2; half++) begin
        bit [255:0] w;
        bit [255:0] g;
        int         bucket_number;
        w = want[256*half+:256];
        g = got[256*half+:256];
        bucket_number = 2 * beat + half;
        if (w !== g)
          fail($sformatf(
               {
                 "epoch %0d sub-table %0d bucket %0d differs\n",
                 "  expected key %032h v+ %0d v- %0d flag %0d valid %0d lidx %04h %04h\n",
                 "  seen     key %032h v+ %0d v- %0d flag %0d valid %0d lidx %04h %04h"
               },
               epoch,
               bucket_number % int'(heavy_tables),
               bucket_number / int'(heavy_tables),
               w[127:0],
               w[163:128],
               w[199:164],
               w[200],
               w[201],
               w[217:202],
               w[233:218],
               g[127:0],
               g[163:128],
               g[199:164],
               g[200],
               g[201],
               g[217:202],
               g[233:218]
               ));
        if (w !== g && w[201]) describe_key(epoch, slot_address, w[127:0]);
      end
    end else begin
      fail($sformatf(
           "epoch %0d light beat %0d (row %0d, words %0d to %0d) differs\n  expected %0128h\n  seen     %0128h",
           epoch,
           beat - int'(heavy_beats),
           (beat - int'(heavy_beats)) % 2,
           8 * ((beat - int'(heavy_beats)) / 2),
           8 * ((beat - int'(heavy_beats)) / 2) + 7,
           want,
           got
           ));
    end
  endfunction

  // the four buckets of a key, as expected and as exported
  function void describe_key(int unsigned epoch, bit [63:0] slot_address, bit [127:0] key);
    for (int t = 0; t < int'(heavy_tables); t++) begin
      int unsigned number;
      bit [511:0] want;
      bit [511:0] seen;
      bit [255:0] w;
      bit [255:0] g;
      number = heavy_tables * int'(hash(key, heavy_column(t), heavy_bits)) + t;
      sre_model_epoch_beat(epoch, number / 2, want);
      w = want[256*(number%2)+:256];
      seen = mem.beat_at(slot_address + 64 * 64'(number / 2));
      g = seen[256*(number%2)+:256];
      $display(
          "    key's sub-table %0d bucket %0d: expected %s v+ %0d v- %0d flag %0d valid %0d, seen %s v+ %0d v- %0d flag %0d valid %0d",
          t, number / heavy_tables, w[127:0] == key ? "same key " : "other key", w[163:128],
          w[199:164], w[200], w[201], g[127:0] == key ? "same key " : "other key", g[163:128],
          g[199:164], g[200], g[201]);
    end
  endfunction

  // totals of the completion record against the testbench's own count
  function void check_totals(int unsigned epoch, bit [511:0] comp);
    sre_tb_scoreboard::epoch_stats_t stats;
    stats = sb.stats[epoch];
    if (comp[31:0] != epoch)
      fail($sformatf("completion epoch %0d, expected %0d", comp[31:0], epoch));
    if (comp[159:128] != 32'(stats.records))
      fail($sformatf(
           "epoch %0d completion records %0d, sent %0d", epoch, comp[159:128], stats.records));
    if (comp[191:160] != 32'(stats.filtered))
      fail($sformatf(
           "epoch %0d completion filtered %0d, sent %0d", epoch, comp[191:160], stats.filtered));
    if (comp[303:256] != 48'(stats.bytes))
      fail($sformatf("epoch %0d completion bytes %0d, sent %0d", epoch, comp[303:256], stats.bytes
           ));
    if (comp[49:48] != 2'(stats.key_mode) || comp[50] != 1'(stats.count_mode))
      fail($sformatf(
           "epoch %0d completion modes key %0d count %0d, expected %0d %0d",
           epoch,
           comp[49:48],
           comp[50],
           stats.key_mode,
           stats.count_mode
           ));
  endfunction

  // ---------------------------------------------------------------------------
  // Invariants from the exported data
  // ---------------------------------------------------------------------------
  // Every valid bucket must sit at its key's heavy index, carry its key's light
  // indices and own its key alone. With the light area present, the sum
  // invariant of each row is checked from the counters, tallies and vote+.
  function void check_slot_invariants(sre_tb_export_t item, bit [63:0] slot_address,
                                      bit [511:0] comp);
    bit          [ 47:0] vote_sum;
    bit          [ 47:0] counter_sum[2];
    int unsigned         zeros      [2];
    bit          [ 47:0] left;
    bit          [ 47:0] right;
    bit                  byte_mode;
    bit          [255:0] bucket;
    int                  owner      [bit [127:0]];
    int unsigned         bad;

    load_columns(item.epoch);
    byte_mode = sb.stats[item.epoch].count_mode == 1;

    vote_sum = '0;
    bad = 0;
    valid_buckets = 0;
    for (int beat = 0; beat < int'(heavy_beats); beat++) begin
      bit [511:0] data;
      data = mem.beat_at(slot_address + 64'(64 * beat));
      for (int half = 0; half < 2; half++) begin
        int unsigned number;
        int unsigned table_number;
        int unsigned bucket_number;
        bucket = data[256*half+:256];
        number = 2 * beat + half;
        table_number = number % heavy_tables;
        bucket_number = number / heavy_tables;
        if (!bucket[201]) begin
          if (bucket != '0)
            bucket_fault(bad, $sformatf(
                         "epoch %0d invalid bucket %0d of sub-table %0d not zero",
                         item.epoch,
                         bucket_number,
                         table_number
                         ));
          continue;
        end
        vote_sum += 48'(bucket[163:128]);
        valid_buckets++;
        if (bucket[255:234] != '0)
          bucket_fault(bad, $sformatf(
                       "epoch %0d bucket %0d of sub-table %0d has reserved bits set",
                       item.epoch,
                       bucket_number,
                       table_number
                       ));
        if (32'(hash(bucket[127:0], heavy_column(table_number), heavy_bits)) != bucket_number)
          bucket_fault(bad, $sformatf(
                       "epoch %0d key %032h in bucket %0d of sub-table %0d, hash gives %0d",
                       item.epoch,
                       bucket[127:0],
                       bucket_number,
                       table_number,
                       hash(
                           bucket[127:0], heavy_column(table_number), heavy_bits
                       )
                       ));
        if (bucket[217:202] != hash(
                bucket[127:0], light_column(0), light_bits
            ) || bucket[233:218] != hash(
                bucket[127:0], light_column(1), light_bits
            ))
          bucket_fault(bad, $sformatf(
                       "epoch %0d key %032h stores light indices %04h %04h, hash gives %04h %04h",
                       item.epoch,
                       bucket[127:0],
                       bucket[217:202],
                       bucket[233:218],
                       hash(
                           bucket[127:0], light_column(0), light_bits
                       ),
                       hash(
                           bucket[127:0], light_column(1), light_bits
                       )
                       ));
        if (owner.exists(bucket[127:0]) != 0)
          bucket_fault(bad, $sformatf(
                       "epoch %0d key %032h owns two buckets", item.epoch, bucket[127:0]));
        owner[bucket[127:0]] = number;
      end
    end
    if (bad > 0)
      fail($sformatf("epoch %0d: %0d heavy entries break the bucket rules", item.epoch, bad));
    if (!item.light) return;

    // light rows
    counter_sum[0] = '0;
    counter_sum[1] = '0;
    zeros[0] = 0;
    zeros[1] = 0;
    for (int beat = 0; beat < int'(light_beats); beat++) begin
      bit [511:0] data;
      int         row;
      row  = beat % 2;
      data = mem.beat_at(slot_address + 64 * 64'(heavy_beats + beat));
      if (byte_mode) begin
        for (int i = 0; i < 32; i++) begin
          counter_sum[row] += 48'(data[16*i+:16]);
          if (data[16*i+:16] == 0) zeros[row]++;
        end
      end else begin
        for (int i = 0; i < 64; i++) begin
          counter_sum[row] += 48'(data[8*i+:8]);
          if (data[8*i+:8] == 0) zeros[row]++;
        end
      end
    end
    if (comp[80:64] != 17'(zeros[0]) || comp[112:96] != 17'(zeros[1]))
      fail($sformatf(
           "epoch %0d zero counts %0d %0d, light area has %0d %0d",
           item.epoch,
           comp[80:64],
           comp[112:96],
           zeros[0],
           zeros[1]
           ));

    // a preloaded vote+ was never counted in the totals
    if (preloaded_votes.exists(item.epoch)) vote_sum -= 48'(preloaded_votes[item.epoch]);
    for (int row = 0; row < 2; row++) begin
      bit [47:0] lost;
      lost = row == 0 ? comp[367:320] : comp[431:384];
      if (byte_mode) begin
        left  = 64 * (counter_sum[row] + lost) - comp[495:448] + vote_sum;
        right = comp[303:256];
      end else begin
        left  = counter_sum[row] + lost + vote_sum;
        right = 48'(comp[159:128] - comp[191:160]);
        if (comp[495:448] != '0)
          fail($sformatf("epoch %0d rounding tally %0d in packet mode", item.epoch, comp[495:448]));
      end
      if (left != right)
        fail($sformatf(
             "epoch %0d row %0d sum invariant: counters %0d lost %0d rounding %0d vote+ %0d give %0d, total %0d",
             item.epoch,
             row,
             counter_sum[row],
             lost,
             comp[495:448],
             vote_sum,
             left,
             right
             ));
    end
    invariants_checked++;
  endfunction

  function void load_columns(int unsigned epoch);
    sre_tb_matrix_t words;
    words = epoch_matrix[epoch];
    foreach (columns[c]) columns[c] = '0;
    for (int c = 0; c < int'(hash_columns); c++)
    columns[c] = {words[4*c+3], words[4*c+2], words[4*c+1], words[4*c]};
  endfunction

  function void bucket_fault(ref int unsigned bad, input string text);
    if (bad < 4) fail(text);
    bad++;
  endfunction

  function bit [15:0] hash(bit [127:0] key, int first_column, int bits);
    bit [15:0] index;
    index = '0;
    for (int j = 0; j < bits; j++) index[j] = ^(key & columns[first_column+j]);
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  task check_counters();
    longint unsigned value;
    longint unsigned filtered;
    sb.flush();
    for (int n = 0; n < 10; n++) begin
      longint unsigned want;
      csr.read_counter(n, value);
      case (n)
        CNT_DEFERRED:      want = (deferred_expected & MASK48);
        CNT_EXPORTED:      want = (exported_expected & MASK48);
        CNT_DROPPED:       want = (dropped_expected & MASK48);
        CNT_EXPORT_ERRORS: want = (mem.error_responses & MASK48);
        default:           want = (sre_model_counter(n) & MASK48);
      endcase
      if (value != want)
        fail($sformatf("counter %s reads %0d, expected %0d", counter_names[n], value, want));
    end

    // independent of the model
    filtered = 0;
    foreach (sb.stats[e]) filtered += sb.stats[e].filtered;
    if (sre_model_counter(CNT_RECORDS) != (sb.records_accepted & MASK48))
      fail($sformatf(
           "model counts %0d records, %0d accepted",
           sre_model_counter(
               CNT_RECORDS
           ),
           sb.records_accepted
           ));
    if (sre_model_counter(CNT_QUERIES) != (sb.queries_accepted & MASK48))
      fail($sformatf(
           "model counts %0d queries, %0d accepted",
           sre_model_counter(
               CNT_QUERIES
           ),
           sb.queries_accepted
           ));
    if (sre_model_counter(CNT_FILTERED) != (filtered & MASK48))
      fail($sformatf(
           "model counts %0d filtered, %0d sent", sre_model_counter(CNT_FILTERED), filtered));
    counter_checks++;
  endtask

  task read_counter(int n, output longint unsigned value);
    csr.read_counter(n, value);
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task wait_exports();
    int unsigned waited;
    waited = 0;
    while (export_checking) begin
      @(posedge ctl.clk);
      if (++waited > 400000) $fatal(1, "export check did not end");
    end
  endtask

  // Passes only when every check ran at least as often as the test requires
  // and nothing failed.
  task finish(int unsigned min_exports, longint min_responses, string name);
    wait_quiet(20000);
    wait_exports();
    check_counters();
    sb.final_check();
    if (mem.data.size() != 0)
      fail($sformatf("%0d beats written outside the checked slots and records", mem.data.size()));
    if (mem.protocol_errors != 0) fail($sformatf("%0d AXI4 protocol errors", mem.protocol_errors));
    if (exports_checked < min_exports)
      fail($sformatf("%0d exports checked, test needs %0d", exports_checked, min_exports));
    if (sb.responses_checked < min_responses)
      fail($sformatf("%0d responses checked, test needs %0d", sb.responses_checked, min_responses));
    if (invariants_checked == 0) fail("sum invariant never checked");
    $display("[%0d] %s: record port ready in %0d of %0d cycles", ctl.cycle, name,
             sb.record_cycles - sb.record_ready_low, sb.record_cycles);
    $display(
        "[%0d] %s: %0d records, %0d queries, %0d responses (%0d found, %0d flagged), %0d exports, %0d invariant checks, %0d counter checks, %0d AXI4 bursts (%0d outstanding at most)",
        ctl.cycle, name, sb.records_accepted, sb.queries_accepted, sb.responses_checked,
        sb.responses_found, sb.responses_flagged, exports_checked, invariants_checked,
        counter_checks, mem.bursts, mem.max_outstanding);
    if (sb.errors != 0) $fatal(1, "%s FAILED with %0d errors", name, sb.errors);
    $display("PASS %s", test_name != "" ? test_name : name);
  endtask
endclass
