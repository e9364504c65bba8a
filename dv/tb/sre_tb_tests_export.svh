// =============================================================================
// sre_tb_tests_export.svh : top-level tests of export ring, errors and resets
// =============================================================================

// one export as the test expects it to end
typedef struct {
  int unsigned epoch;
  int unsigned slot;
  bit          light;
  bit          data_error;
  bit          comp_error;
  bit [63:0]   error_page;
  bit          free;
} sre_tb_export_case_t;

class sre_tb_tests_export extends sre_tb_tests;

  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned MIN_EPOCH_LENGTH = 8600;

  // checks a test must reach before it may pass
  local int unsigned         reached[string];
  local string               required                [$];

  // epoch lengths and slot claims
  int unsigned               shadow_length;
  int unsigned               active_length;
  int unsigned               length_of[int unsigned];
  int unsigned               claim_slot;

  // exports checked in order by a background worker
  local sre_tb_export_case_t worker_queue            [$];
  local bit                  worker_started;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  function void need(string name);
    required.push_back(name);
  endfunction

  function void reach(string name);
    if (reached.exists(name)) reached[name]++;
    else reached[name] = 1;
  endfunction

  task pass(int unsigned min_exports, longint min_responses, string name);
    foreach (required[i])
      if (!reached.exists(required[i])) env.fail($sformatf("check '%s' never ran", required[i]));
    env.finish(min_exports, min_responses, name);
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task expect_reg(int unsigned address, int unsigned want, string name);
    int unsigned value;
    env.csr.read_ok(address, value);
    if (value != want) env.fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, value, want));
  endtask

  task expect_status(int unsigned mask, int unsigned want, string when);
    int unsigned value;
    env.csr.read_ok(reg_status, value);
    if ((value & mask) != want)
      env.fail($sformatf(
               "STATUS 0x%08h %s: bits 0x%02h read 0x%02h, expected 0x%02h",
               value,
               when,
               mask,
               value & mask,
               want
               ));
  endtask

  task write_expect(int unsigned address, int unsigned data, bit [1:0] want, string name);
    bit [1:0] resp;
    env.csr.write(address, data, resp);
    if (resp != want)
      env.fail($sformatf("write 0x%08h to %s answered %0d, expected %0d", data, name, resp, want));
  endtask

  task counter_value(int n, output longint unsigned value);
    env.csr.read_counter(n, value);
  endtask

  task expect_counter(int n, longint unsigned want, string when);
    longint unsigned value;
    env.csr.read_counter(n, value);
    if (value != want)
      env.fail($sformatf(
               "counter %s reads %0d %s, expected %0d", counter_names[n], value, when, want));
  endtask

  // String arguments of timed tasks are built in a variable first, because
  // the simulator frees a concatenated temporary too early across a wait.
  task expect_high_words_zero();
    string text;
    for (int n = 0; n < 10; n++) begin
      text = $sformatf("high word of counter %s after reset", counter_names[n]);
      expect_reg(reg_counter[n] + 4, 0, text);
    end
  endtask

  task write_epoch_length(int unsigned cycles);
    env.csr.write_ok(reg_cfg_epoch_len, cycles);
    shadow_length = cycles;
    env.armed = 1'b0;
  endtask

  // waits until STATUS.busy is clear
  task wait_idle(int unsigned limit);
    int unsigned value;
    int unsigned waited;
    waited = 0;
    forever begin
      env.csr.read_ok(reg_status, value);
      if ((value & status_busy) == 0) break;
      env.wait_cycles(16);
      waited += 20;
      if (waited > limit) $fatal(1, "STATUS.busy still set after %0d cycles", waited);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  task expect_irq_pin(bit want, string when);
    env.wait_cycles(2);
    if (env.ctl.irq !== want)
      env.fail($sformatf("irq %b %s, expected %b", env.ctl.irq, when, want));
  endtask

  // A cause that is set goes through enable, pending, the pin and a write of
  // one to clear it. Other set causes are left as they are.
  task exercise_cause(int unsigned cause, string name);
    string       text;
    int unsigned status;
    int unsigned enable;
    int unsigned value;

    env.csr.read_ok(reg_irq_status, status);
    if ((status & cause) == 0) begin
      env.fail($sformatf("IRQ_STATUS 0x%08h without %s", status, name));
      return;
    end
    env.csr.read_ok(reg_irq_enable, enable);

    // masked
    env.csr.write_ok(reg_irq_enable, 0);
    text = $sformatf("IRQ_PENDING with %s masked", name);
    expect_reg(reg_irq_pending, 0, text);
    text = $sformatf("with %s set and every cause masked", name);
    expect_irq_pin(1'b0, text);

    // enabled
    env.csr.write_ok(reg_irq_enable, cause);
    text = $sformatf("IRQ_PENDING with only %s enabled", name);
    expect_reg(reg_irq_pending, cause, text);
    text = $sformatf("with %s set and enabled", name);
    expect_irq_pin(1'b1, text);

    // writing zero clears nothing
    env.csr.write_ok(reg_irq_status, 0);
    env.csr.read_ok(reg_irq_status, value);
    if (value != status)
      env.fail($sformatf("IRQ_STATUS 0x%08h after writing zero, was 0x%08h", value, status));

    // write one to clear
    env.csr.write_ok(reg_irq_status, cause);
    env.csr.read_ok(reg_irq_status, value);
    if ((value & cause) != 0) env.fail($sformatf("%s still set after writing 1", name));
    if ((value & ~cause) != (status & ~cause))
      env.fail($sformatf("clearing %s changed IRQ_STATUS from 0x%08h to 0x%08h", name, status, value
               ));
    text = $sformatf("IRQ_PENDING after clearing %s", name);
    expect_reg(reg_irq_pending, 0, text);
    text = $sformatf("after clearing %s", name);
    expect_irq_pin(1'b0, text);

    env.csr.write_ok(reg_irq_enable, enable);
    text = $sformatf("cause %s", name);
    reach(text);
  endtask

  // ---------------------------------------------------------------------------
  // Swaps
  // ---------------------------------------------------------------------------
  task request_swap();
    env.csr.write_ok(reg_ctrl, env.ctrl_enables() | ctrl_swap);
  endtask

  task wait_epoch(int unsigned target, int unsigned limit);
    int unsigned value;
    int unsigned waited;
    waited = 0;
    forever begin
      env.csr.read_ok(reg_epoch, value);
      if (value == target) break;
      if (value > target) begin
        env.fail($sformatf("EPOCH reads %0d while waiting for %0d", value, target));
        break;
      end
      env.wait_cycles(4);
      waited += 8;
      if (waited > limit) $fatal(1, "epoch %0d not reached after %0d cycles", target, waited);
    end
  endtask

  // Mirrors a commit that the design has made while the ports were quiet and
  // checks the registers latched by it. The epoch-closed cause is checked and
  // cleared, run through every interrupt check, or left alone.
  typedef enum int {
    CLOSED_CLEAR,
    CLOSED_EXERCISE,
    CLOSED_KEEP
  } closed_irq_t;

  task commit_seen(closed_irq_t irq_mode);
    int unsigned old_epoch;
    int unsigned value;
    int unsigned low;
    int unsigned high;

    old_epoch = env.sb.epoch;
    if (env.armed) begin
      env.active_key_mode    = env.shadow_key_mode;
      env.active_count_mode  = env.shadow_count_mode;
      env.active_lambda_log2 = env.shadow_lambda_log2;
      env.generation++;
      env.armed = 1'b0;
      env.epoch_matrix[old_epoch+1] = env.shadow_matrix;
      active_length = shadow_length;
    end else begin
      env.epoch_matrix[old_epoch+1] = env.epoch_matrix[old_epoch];
    end
    length_of[old_epoch+1] = active_length;
    env.sb.swap(env.active_key_mode, env.active_count_mode);

    // latched at the commit
    expect_reg(reg_closed_epoch, old_epoch, "CLOSED_EPOCH");
    expect_reg(reg_closed_records, 32'(env.sb.stats[old_epoch].records), "CLOSED_RECORDS");
    expect_reg(reg_closed_filtered, 32'(env.sb.stats[old_epoch].filtered), "CLOSED_FILTERED");
    env.csr.read_ok(reg_closed_bytes_lo, low);
    env.csr.read_ok(reg_closed_bytes_hi, high);
    if ({high[15:0], low} != 48'(env.sb.stats[old_epoch].bytes))
      env.fail($sformatf(
               "CLOSED_BYTES %0d, expected %0d", {high[15:0], low}, env.sb.stats[old_epoch].bytes));
    expect_reg(reg_act_mode, field_put(env.active_key_mode, mode_key) | field_put(
               env.active_count_mode, mode_count) | field_put(env.active_lambda_log2, mode_lambda),
               "ACT_MODE");
    expect_reg(reg_act_epoch_len, active_length, "ACT_EPOCH_LEN");
    env.csr.read_ok(reg_status, value);
    if (field_get(value, status_generation) != env.generation)
      env.fail(
          $sformatf(
          "STATUS generation %0d, expected %0d", field_get(value, status_generation), env.generation
          ));
    if (field_get(value, status_bank) != ((old_epoch + 1) & 1))
      env.fail($sformatf(
               "STATUS bank %0d in epoch %0d", field_get(value, status_bank), old_epoch + 1));

    case (irq_mode)
      CLOSED_CLEAR: begin
        env.csr.read_ok(reg_irq_status, value);
        if ((value & irq_epoch_closed) == 0) env.fail("IRQ_STATUS.epoch_closed clear after a swap");
        env.csr.write_ok(reg_irq_status, irq_epoch_closed);
      end
      CLOSED_EXERCISE: exercise_cause(irq_epoch_closed, "epoch_closed");
      default: ;
    endcase
  endtask

  // Command swap with quiet ports that must commit at once.
  task swap_command(closed_irq_t irq_mode = CLOSED_CLEAR);
    int unsigned old_epoch;
    env.wait_quiet(20000);
    old_epoch = env.sb.epoch;
    request_swap();
    wait_epoch(old_epoch + 1, 400);
    commit_seen(irq_mode);
  endtask

  // export of the epoch closed last, claiming the next slot
  function sre_tb_export_case_t next_export(bit data_error, bit comp_error, bit [63:0] error_page,
                                            bit free);
    sre_tb_export_case_t item;
    item.epoch      = env.sb.epoch - 1;
    item.slot       = claim_slot;
    item.light      = env.light_enable;
    item.data_error = data_error;
    item.comp_error = comp_error;
    item.error_page = error_page;
    item.free       = free;
    if (!comp_error) claim_slot = (claim_slot + 1) % env.ring_count;
    env.exported_expected++;
    return item;
  endfunction

  // closed epoch dropped without export
  function void dropped(int unsigned epoch);
    env.dropped_expected++;
    sre_model_epoch_free(epoch);
  endfunction

  // ---------------------------------------------------------------------------
  // Export checks
  // ---------------------------------------------------------------------------
  function bit [63:0] slot_address(int unsigned slot);
    return env.slot_base + 64'(slot) * 64'(env.slot_stride);
  endfunction

  function bit [63:0] comp_address(int unsigned slot);
    return env.comp_base + 64'(64 * slot);
  endfunction

  function void inject(bit [63:0] address, bit [1:0] resp);
    env.mem.inject_by_address[address] = resp;
  endfunction

  // Every 4 KiB page of a slot starts a burst, because no burst crosses a
  // page. These count the pages that start in the heavy area and in the slot.
  function int unsigned heavy_pages();
    return int'((env.heavy_bytes() + 4095) / 4096);
  endfunction

  function int unsigned slot_pages();
    return int'((env.slot_bytes() + 4095) / 4096);
  endfunction

  // the first page that starts in the light area
  function bit [63:0] light_page();
    bit [63:0] offset;
    offset = 64'(heavy_pages()) * 4096;
    if (offset >= env.slot_bytes())
      $fatal(1, "no 4 KiB page starts in the light area of a %0d-byte slot", env.slot_bytes());
    return offset;
  endfunction

  // waits for export_done or comp_error
  task wait_export_end(int unsigned epoch, output int unsigned status);
    int unsigned waited;
    waited = 0;
    forever begin
      env.csr.read_ok(reg_irq_status, status);
      if ((status & (irq_export_done | irq_comp_error)) != 0) break;
      env.wait_cycles(16);
      waited += 20;
      if (waited > 60000) $fatal(1, "export of epoch %0d did not end in %0d cycles", epoch, waited);
    end
  endtask

  // causes, ring indices, failed-completion registers and the slot
  task export_result(sre_tb_export_case_t item, int unsigned status);
    int unsigned want;
    int unsigned value;
    int unsigned producer;
    string       text;

    want = item.comp_error ? irq_comp_error : irq_export_done;
    if ((status & (irq_export_done | irq_comp_error)) != want)
      env.fail($sformatf(
               "IRQ_STATUS 0x%08h at the end of the export of epoch %0d", status, item.epoch));
    if (((status & irq_data_error) != 0) != item.data_error)
      env.fail($sformatf(
               "IRQ_STATUS 0x%08h: data_error %s for the export of epoch %0d",
               status,
               item.data_error ? "missing" : "raised",
               item.epoch
               ));
    env.csr.write_ok(reg_irq_status, status & (irq_export_done | irq_data_error | irq_comp_error));
    env.csr.read_ok(reg_irq_status, value);
    if ((value & (irq_export_done | irq_data_error | irq_comp_error)) != 0)
      env.fail($sformatf("IRQ_STATUS 0x%08h after clearing the export causes", value));

    producer = item.comp_error ? item.slot : (item.slot + 1) % env.ring_count;
    text = $sformatf("PRODUCER after epoch %0d", item.epoch);
    expect_reg(reg_producer, producer, text);
    env.producer = producer;
    if (item.comp_error) begin
      expect_reg(reg_fail_epoch, item.epoch, "FAIL_EPOCH");
      expect_reg(reg_fail_slot, item.slot, "FAIL_SLOT");
      reach("failed completion registers");
    end

    check_slot(item);
    if (item.free && !item.comp_error) env.csr.write_ok(reg_consumer, producer);
  endtask

  // Slot and completion record against the model. Beats of the page of a
  // failed burst may be missing, all others must be written once and match.
  function void check_slot(sre_tb_export_case_t item);
    bit             [ 63:0] slot_at;
    bit             [ 63:0] comp_at;
    bit             [511:0] comp_expected;
    bit             [511:0] comp_seen;
    int unsigned            beat_count;
    int unsigned            missing;
    int unsigned            mismatches;
    sre_tb_export_t         export_item;
    string                  note;

    slot_at    = slot_address(item.slot);
    comp_at    = comp_address(item.slot);
    beat_count = item.light ? env.slot_beats : env.heavy_beats;
    env.load_columns(item.epoch);

    // completion record
    if (item.comp_error) begin
      if (env.mem.writes_at(comp_at) != 0)
        env.fail($sformatf("failed completion record of epoch %0d stored", item.epoch));
    end else begin
      if (env.mem.writes_at(comp_at) != 1)
        env.fail(
            $sformatf(
            "completion record of slot %0d written %0d times", item.slot, env.mem.writes_at(comp_at)
            ));
      comp_seen = env.mem.beat_at(comp_at);
      sre_model_epoch_completion(item.epoch, int'(item.light), comp_expected);
      comp_expected[57] = item.data_error;
      if (comp_seen !== comp_expected) env.report_completion(item.epoch, comp_expected, comp_seen);
      env.check_totals(item.epoch, comp_seen);
      if (item.data_error) reach("data_error in completion record");
    end

    // error injection must have met a burst start
    if (item.error_page != 0 && env.mem.inject_by_address.exists(item.error_page))
      env.fail($sformatf("no burst of epoch %0d started at 0x%016h", item.epoch, item.error_page));

    // data
    missing = 0;
    mismatches = 0;
    for (int beat = 0; beat < beat_count; beat++) begin
      bit [511:0] expected_beat;
      bit [ 63:0] address;
      bit         in_page;
      address = slot_at + 64'(64 * beat);
      in_page = item.error_page != 0 && address >= item.error_page &&
          address < item.error_page + 4096;
      sre_model_epoch_beat(item.epoch, beat, expected_beat);
      if (env.mem.writes_at(address) == 0 && in_page) begin
        missing++;
      end else if (env.mem.writes_at(address) != 1) begin
        mismatches++;
        if (mismatches <= 4)
          env.fail(
              $sformatf(
              "epoch %0d beat %0d written %0d times", item.epoch, beat, env.mem.writes_at(address)
              ));
      end else if (env.mem.beat_at(address) !== expected_beat) begin
        mismatches++;
        if (mismatches <= 4)
          env.report_beat(item.epoch, slot_at, beat, expected_beat, env.mem.beat_at(address));
      end
    end
    if (mismatches > 0)
      env.fail(
          $sformatf(
          "epoch %0d: %0d of %0d beats differ from the model", item.epoch, mismatches, beat_count));
    if (env.mem.written_in(slot_at, 64'(env.slot_stride)) != beat_count - missing)
      env.fail($sformatf(
               "slot %0d holds %0d written beats, expected %0d",
               item.slot,
               env.mem.written_in(
                   slot_at, 64'(env.slot_stride)
               ),
               beat_count - missing
               ));

    // invariants need a whole slot
    if (item.error_page == 0 && !item.comp_error) begin
      export_item.epoch = item.epoch;
      export_item.light = item.light;
      export_item.data_error = item.data_error;
      env.check_slot_invariants(export_item, slot_at, comp_seen);
    end

    for (int beat = 0; beat < beat_count; beat++) env.mem.forget(slot_at + 64'(64 * beat));
    env.mem.forget(comp_at);
    sre_model_epoch_free(item.epoch);
    env.exports_checked++;
    note = "";
    if (item.data_error) note = {note, ", data error"};
    if (item.comp_error) note = {note, ", completion error"};
    $display("[%0d] epoch %0d exported to slot %0d and checked%s: %0d beats, %0d missing",
             env.ctl.cycle, item.epoch, item.slot, note, beat_count, missing);
  endfunction

  task finish_export(sre_tb_export_case_t item);
    int unsigned status;
    wait_export_end(item.epoch, status);
    export_result(item, status);
  endtask

  // background worker for exports that end while the test goes on
  task worker_loop();
    sre_tb_export_case_t item;
    forever begin
      while (worker_queue.size() == 0) @(posedge env.ctl.clk);
      item = worker_queue[0];
      finish_export(item);
      void'(worker_queue.pop_front());
    end
  endtask

  task queue_export(sre_tb_export_case_t item);
    if (!worker_started) begin
      worker_started = 1'b1;
      fork
        worker_loop();
      join_none
    end
    worker_queue.push_back(item);
  endtask

  task wait_worker(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (worker_queue.size() > 0) begin
      @(posedge env.ctl.clk);
      if (++waited > limit) $fatal(1, "%0d exports still unchecked", worker_queue.size());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and bring-up
  // ---------------------------------------------------------------------------
  // Forgets everything that a reset ends: queued beats, the model, mirrors,
  // the counts that the counters are checked against and the memory contents.
  // Call while rst_n is low and sampled.
  task reset_state();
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

    env.shadow_key_mode      = 0;
    env.shadow_count_mode    = 0;
    env.shadow_lambda_log2   = 3;
    env.active_key_mode      = 0;
    env.active_count_mode    = 0;
    env.active_lambda_log2   = 3;
    env.armed                = 1'b0;
    env.generation           = 0;
    env.export_enable        = 1'b0;
    env.light_enable         = 1'b0;
    env.producer             = 0;
    foreach (env.shadow_matrix[i]) env.shadow_matrix[i] = '0;
    env.epoch_matrix.delete();
    env.epoch_matrix[0]   = env.shadow_matrix;
    env.exported_expected = 0;
    env.dropped_expected  = 0;
    env.deferred_expected = 0;
    env.pending_exports.delete();
    env.export_checking = 1'b0;

    env.mem.drop_contents();
    shadow_length = 0;
    active_length = 0;
    length_of.delete();
    length_of[0] = 0;
    claim_slot   = 0;
  endtask

  // bring-up after reset_and_init, as the environment does it
  task configure(sre_tb_matrix_t words, int key_mode, int count_mode, int lambda_log2,
                 bit light_on);
    wait_idle(20000);
    env.write_ring();
    env.csr.write_ok(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error);
    write_epoch_length(0);
    env.write_matrix(words);
    env.write_mode(key_mode, count_mode, lambda_log2);
    env.write_enables(1'b1, light_on);
    env.arm();
    env.wait_ready();
    env.command_swap();
    env.wait_exports();
    claim_slot = env.producer;
  endtask

  task bring_up_export(sre_tb_matrix_t words, int key_mode, int count_mode, int lambda_log2,
                       bit light_on);
    shadow_length = 0;
    active_length = 0;
    length_of[0]  = 0;
    env.bring_up(words, key_mode, count_mode, lambda_log2, light_on);
    env.wait_exports();
    claim_slot = env.producer;
  endtask

  // Every register holds its reset value and every counter is zero. The
  // high words are read first, before any low word has latched them.
  task check_reset_values();
    int unsigned value;
    int unsigned mode_reset;

    mode_reset = field_put(3, mode_lambda);
    expect_high_words_zero();
    for (int n = 0; n < 10; n++) expect_counter(n, 0, "after reset");
    expect_reg(reg_ctrl, 0, "CTRL after reset");
    expect_reg(reg_epoch, 0, "EPOCH after reset");
    expect_reg(reg_irq_status, 0, "IRQ_STATUS after reset");
    expect_reg(reg_irq_enable, 0, "IRQ_ENABLE after reset");
    expect_reg(reg_irq_pending, 0, "IRQ_PENDING after reset");
    expect_reg(reg_cfg_mode, mode_reset, "CFG_MODE after reset");
    expect_reg(reg_cfg_epoch_len, 0, "CFG_EPOCH_LEN after reset");
    expect_reg(reg_act_mode, mode_reset, "ACT_MODE after reset");
    expect_reg(reg_act_epoch_len, 0, "ACT_EPOCH_LEN after reset");
    expect_reg(reg_slot_base_lo, 0, "SLOT_BASE_LO after reset");
    expect_reg(reg_slot_base_hi, 0, "SLOT_BASE_HI after reset");
    expect_reg(reg_slot_stride, 0, "SLOT_STRIDE after reset");
    expect_reg(reg_ring_count, 0, "RING_COUNT after reset");
    expect_reg(reg_comp_base_lo, 0, "COMP_BASE_LO after reset");
    expect_reg(reg_comp_base_hi, 0, "COMP_BASE_HI after reset");
    expect_reg(reg_producer, 0, "PRODUCER after reset");
    expect_reg(reg_consumer, 0, "CONSUMER after reset");
    expect_reg(reg_fail_epoch, 0, "FAIL_EPOCH after reset");
    expect_reg(reg_fail_slot, 0, "FAIL_SLOT after reset");
    expect_reg(reg_closed_epoch, 0, "CLOSED_EPOCH after reset");
    expect_reg(reg_closed_records, 0, "CLOSED_RECORDS after reset");
    expect_reg(reg_closed_filtered, 0, "CLOSED_FILTERED after reset");
    expect_reg(reg_closed_bytes_lo, 0, "CLOSED_BYTES_LO after reset");
    expect_reg(reg_closed_bytes_hi, 0, "CLOSED_BYTES_HI after reset");
    for (int i = 0; i < int'(env.matrix_words); i++) begin
      env.csr.read_ok(reg_matrix_base + 4 * i, value);
      if (value != 0) env.fail($sformatf("matrix word %0d reads 0x%08h after reset", i, value));
    end
    if (env.ctl.irq !== 1'b0) env.fail("irq high after reset");
    env.wait_ready();
    expect_reg(reg_status, status_ready, "STATUS once initialized after reset");
    expect_reg(reg_irq_status, 0, "IRQ_STATUS once initialized after reset");
    reach("reset values");
  endtask

  // ---------------------------------------------------------------------------
  // export_errors
  // ---------------------------------------------------------------------------
  // Epochs 1 and 2 get SLVERR and DECERR on a data burst, epochs 3 and 5 on
  // their completion record. Epochs 3, 4 and 5 then land in the banks of the
  // failed epochs, and epochs 4 and 6 reuse the slots whose completion failed.
  task export_errors();
    sre_tb_export_case_t        item;
    bit                  [63:0] page;
    int unsigned                status;
    int unsigned                value;
    int unsigned                held_slot;

    need("cause data_error");
    need("cause comp_error");
    need("cause export_done");
    need("data_error in completion record");
    need("failed completion registers");
    need("producer held");
    need("slot reused");

    set_rates(90, 50, 70);
    env.ring_count = 4;
    bring_up_export(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(400, 80, 15);

    // epoch 1: SLVERR on a heavy burst
    epoch(2500, 80, LENGTHS_TYPICAL);
    page = slot_address(claim_slot) + 64'(4096 * rng.below(heavy_pages()));
    inject(page, RESP_SLVERR);
    swap_command();
    item = next_export(1'b1, 1'b0, page, 1'b1);
    wait_export_end(item.epoch, status);
    exercise_cause(irq_data_error, "data_error");
    exercise_cause(irq_export_done, "export_done");
    export_result(item, status);
    env.check_counters();

    // epoch 2: DECERR on the first light burst that starts a page
    epoch(2500, 80, LENGTHS_TYPICAL);
    page = slot_address(claim_slot) + light_page();
    inject(page, RESP_DECERR);
    swap_command();
    item = next_export(1'b1, 1'b0, page, 1'b1);
    finish_export(item);
    env.check_counters();

    // epoch 3: SLVERR on the completion record, in the bank of epoch 1
    epoch(2500, 80, LENGTHS_TYPICAL);
    held_slot = claim_slot;
    inject(comp_address(claim_slot), RESP_SLVERR);
    swap_command();
    item = next_export(1'b0, 1'b1, 0, 1'b1);
    wait_export_end(item.epoch, status);
    exercise_cause(irq_comp_error, "comp_error");
    export_result(item, status);
    env.wait_cycles(300);
    expect_reg(reg_producer, held_slot, "PRODUCER 300 cycles after a completion error");
    reach("producer held");
    wait_idle(20000);
    expect_status(status_pending | status_busy | status_waiting, 0, "after a completion error");
    env.check_counters();

    // epoch 4: reuses the slot, in the bank of epoch 2
    epoch(2500, 80, LENGTHS_TYPICAL);
    swap_command();
    item = next_export(1'b0, 1'b0, 0, 1'b1);
    if (item.slot != held_slot) env.fail("slot claim mirror out of step");
    finish_export(item);
    reach("slot reused");

    // epoch 5: DECERR on the completion record, in the bank of epoch 3
    epoch(2500, 80, LENGTHS_TYPICAL);
    held_slot = claim_slot;
    inject(comp_address(claim_slot), RESP_DECERR);
    swap_command();
    item = next_export(1'b0, 1'b1, 0, 1'b1);
    wait_export_end(item.epoch, status);
    if ((status & irq_export_done) != 0) env.fail("export_done raised by a failed completion");
    export_result(item, status);
    env.check_counters();

    // epochs 6 and 7: the slot again, then the bank of epoch 5
    for (int e = 0; e < 2; e++) begin
      epoch(2500, 80, LENGTHS_TYPICAL);
      swap_command();
      item = next_export(1'b0, 1'b0, 0, 1'b1);
      if (e == 0 && item.slot != held_slot) env.fail("slot claim mirror out of step");
      finish_export(item);
    end
    env.csr.read_ok(reg_irq_status, value);
    if (value != 0) env.fail($sformatf("IRQ_STATUS 0x%08h after the last export", value));
    if (env.mem.error_responses != 4)
      env.fail($sformatf("%0d error responses given, test needs 4", env.mem.error_responses));
    pass(8, 400, "export_errors");
  endtask

  // ---------------------------------------------------------------------------
  // ring_full
  // ---------------------------------------------------------------------------
  // A ring of three slots is filled by exports that software does not free.
  // The next closed epoch then waits for a slot, and the swap after it waits
  // for that epoch's bank while further requests are absorbed. Freeing one
  // slot lets both go on and fills the ring again, and freeing every slot
  // lets the last one out.
  task fill_ring(int unsigned consumer);
    while ((env.producer + 1) % env.ring_count != consumer) begin
      epoch(2000, 60, LENGTHS_TYPICAL);
      swap_command();
      finish_export(next_export(1'b0, 1'b0, 0, 1'b0));
      expect_status(status_pending | status_busy | status_waiting, 0, "with the ring filling");
    end
  endtask

  task ring_full();
    sre_tb_export_case_t item;
    sre_tb_export_case_t held;
    longint              bursts;
    longint unsigned     value;
    int unsigned         old_epoch;
    int unsigned         consumer;

    need("waiting");
    need("pending");
    need("absorbed");
    need("full again");

    set_rates(90, 50, 70);
    env.ring_count = 3;
    bring_up_export(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(300, 80, 15);
    consumer = env.producer;

    for (int round = 0; round < 2; round++) begin
      fill_ring(consumer);
      if (round == 0) begin
        write_expect(reg_consumer, env.ring_count, RESP_SLVERR, "CONSUMER (beyond the ring)");
        expect_reg(reg_consumer, consumer, "CONSUMER after a refused write");
      end

      // the closed epoch waits for a slot
      epoch(2000, 60, LENGTHS_TYPICAL);
      bursts = env.mem.bursts;
      swap_command();
      held = next_export(1'b0, 1'b0, 0, 1'b0);
      env.exported_expected--;
      env.wait_cycles(200);
      expect_status(status_pending | status_busy | status_waiting, status_busy | status_waiting,
                    "with the ring full");
      reach("waiting");
      env.check_counters();

      // the next swap waits for the bank, counted once
      epoch(1000, 40, LENGTHS_TYPICAL);
      old_epoch = env.sb.epoch;
      request_swap();
      env.deferred_expected++;
      env.wait_cycles(20);
      expect_status(status_pending | status_busy | status_waiting,
                    status_pending | status_busy | status_waiting, "with a swap waiting");
      reach("pending");
      for (int i = 0; i < 3; i++) begin
        env.wait_cycles(rng.range(5, 300));
        request_swap();
      end
      expect_counter(CNT_DEFERRED, env.deferred_expected, "after absorbed requests");
      expect_reg(reg_epoch, old_epoch, "EPOCH with a swap waiting");
      reach("absorbed");

      // records and queries still flow into the open epoch
      epoch(1500, 40, LENGTHS_TYPICAL);
      if (env.mem.bursts != bursts) env.fail("AXI4 bursts while the ring was full");

      // one slot freed: the waiting export, then the waiting swap, whose
      // epoch finds the ring full again
      consumer = (consumer + 1) % env.ring_count;
      env.csr.write_ok(reg_consumer, consumer);
      env.exported_expected++;
      finish_export(held);
      wait_epoch(old_epoch + 1, 2000);
      commit_seen(CLOSED_CLEAR);
      item = next_export(1'b0, 1'b0, 0, 1'b0);
      env.exported_expected--;
      env.wait_cycles(200);
      expect_status(status_pending | status_busy | status_waiting, status_busy | status_waiting,
                    "with the ring full again");
      reach("full again");

      // every slot freed
      consumer = env.producer;
      env.csr.write_ok(reg_consumer, consumer);
      env.exported_expected++;
      finish_export(item);
      env.check_counters();
      consumer = env.producer;
      env.csr.write_ok(reg_consumer, consumer);
    end
    expect_counter(CNT_DEFERRED, 2, "at the end");

    // free ring, the next epoch goes straight out
    epoch(2000, 60, LENGTHS_TYPICAL);
    swap_command();
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    counter_value(CNT_EXPORTED, value);
    $display("[%0d] ring_full: %0d exports, %0d deferred swaps", env.ctl.cycle, value,
             env.deferred_expected);
    pass(10, 300, "ring_full");
  endtask

  // ---------------------------------------------------------------------------
  // epoch_min_length
  // ---------------------------------------------------------------------------
  // Timer epochs at the minimum length never defer with a memory that takes
  // one beat per cycle and answers within 100 cycles. Epochs shorter than the
  // sweep itself (8,192 light words after the 16-cycle drain) defer every
  // time. The export duration is measured from the commit to the export-done
  // interrupt. The figures hold at the default size only.
  task timer_epochs(int unsigned count, int unsigned records);
    bit [383:0] recs[$];
    bit [143:0] qrys[$];
    for (int i = 0; i < count; i++) begin
      int unsigned target;
      target = env.sb.epoch + 1;
      make_records(recs, records, LENGTHS_TYPICAL);
      make_queries(qrys, 10, env.active_key_mode);
      env.run_traffic(recs, qrys);
      wait_epoch(target, length_of[env.sb.epoch] + 20000);
      commit_seen(CLOSED_CLEAR);
      queue_export(next_export(1'b0, 1'b0, 0, 1'b1));
    end
  endtask

  task measure_export(string memory, output longint duration);
    longint committed;
    longint waited;
    env.wait_quiet(20000);
    wait_worker(40000);
    env.csr.write_ok(reg_irq_enable, irq_epoch_closed | irq_export_done);
    env.csr.write_ok(reg_irq_status, irq_epoch_closed | irq_export_done);
    expect_irq_pin(1'b0, "before the measured swap");
    request_swap();

    waited = 0;
    while (env.ctl.irq !== 1'b1) begin
      @(posedge env.ctl.clk);
      if (++waited > 2000) $fatal(1, "no epoch_closed interrupt for the measured swap");
    end
    committed = env.ctl.cycle;
    env.csr.write_ok(reg_irq_status, irq_epoch_closed);
    expect_irq_pin(1'b0, "after clearing epoch_closed of the measured swap");
    waited = 0;
    while (env.ctl.irq !== 1'b1) begin
      @(posedge env.ctl.clk);
      if (++waited > 40000) $fatal(1, "no export_done interrupt for the measured export");
    end
    duration = env.ctl.cycle - committed;
    $display(
        "[%0d] epoch_min_length: export of epoch %0d took %0d cycles from the commit to the export-done interrupt (%s)",
        env.ctl.cycle, env.sb.epoch, duration, memory);
    env.csr.write_ok(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error);
    wait_epoch(env.sb.epoch + 1, 100);
    commit_seen(CLOSED_KEEP);
    queue_export(next_export(1'b0, 1'b0, 0, 1'b1));
    wait_worker(40000);
  endtask

  task epoch_min_length();
    int unsigned     below;
    longint          slow;
    longint          fast;
    longint unsigned deferred;
    int unsigned     deferring;

    env.require_default_size("epoch_min_length");
    need("above");
    need("below");
    need("measured");

    below = 8100;
    set_rates(100, 60, 80);
    env.ring_count = 4;
    bring_up_export(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(300, 80, 15);

    // memory at the stated limit
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent  = 100;
    env.mem.b_delay_min      = 99;
    env.mem.b_delay_max      = 99;
    epoch(400, 20, LENGTHS_TYPICAL);
    measure_export("memory answering in 100 cycles", slow);
    if (slow > longint'(MIN_EPOCH_LENGTH))
      env.fail($sformatf(
               "export takes %0d cycles, above the minimum epoch length %0d", slow, MIN_EPOCH_LENGTH
               ));

    // timer epochs at the minimum
    write_epoch_length(MIN_EPOCH_LENGTH);
    env.arm();
    epoch(300, 10, LENGTHS_TYPICAL);
    swap_command();
    queue_export(next_export(1'b0, 1'b0, 0, 1'b1));
    timer_epochs(6, 300);
    counter_value(CNT_DEFERRED, deferred);
    if (deferred != 0)
      env.fail($sformatf("%0d swaps deferred with epochs of %0d cycles", deferred, MIN_EPOCH_LENGTH
               ));
    reach("above");

    // shorter epochs, each request waits for the previous export
    write_epoch_length(below);
    env.arm();
    timer_epochs(1, 300);
    deferring = 0;
    for (int i = 0; i < 6; i++) begin
      if (i == 5) begin
        write_epoch_length(0);
        env.arm();
      end
      timer_epochs(1, 300);
      if (length_of[env.sb.epoch-1] != below) env.fail("epoch length mirror out of step");
      deferring++;
    end
    wait_worker(40000);
    env.deferred_expected += longint'(deferring);
    counter_value(CNT_DEFERRED, deferred);
    $display("[%0d] epoch_min_length: %0d deferred swaps in %0d epochs of %0d cycles, none at %0d",
             env.ctl.cycle, deferred, deferring, below, MIN_EPOCH_LENGTH);
    if (deferred != longint'(deferring))
      env.fail($sformatf(
               "%0d swaps deferred in %0d epochs of %0d cycles", deferred, deferring, below));
    reach("below");

    // zero-latency memory
    env.mem.b_delay_min = 0;
    env.mem.b_delay_max = 0;
    epoch(400, 20, LENGTHS_TYPICAL);
    measure_export("zero-latency memory", fast);
    if (fast < 8192) env.fail($sformatf("export of %0d cycles is shorter than the sweep", fast));
    reach("measured");
    pass(16, 100, "epoch_min_length");
  endtask

  // ---------------------------------------------------------------------------
  // ring_shutdown
  // ---------------------------------------------------------------------------
  // Writes to every ring register must be refused with SLVERR and change
  // nothing, together with the ring indices.
  function int unsigned ring_register(int i, output string name);
    case (i)
      0: begin
        name = "SLOT_BASE_LO";
        return reg_slot_base_lo;
      end
      1: begin
        name = "SLOT_BASE_HI";
        return reg_slot_base_hi;
      end
      2: begin
        name = "SLOT_STRIDE";
        return reg_slot_stride;
      end
      3: begin
        name = "RING_COUNT";
        return reg_ring_count;
      end
      4: begin
        name = "COMP_BASE_LO";
        return reg_comp_base_lo;
      end
      default: begin
        name = "COMP_BASE_HI";
        return reg_comp_base_hi;
      end
    endcase
  endfunction

  task ring_writes_refused(string when);
    int unsigned old_values[6];
    int unsigned producer;
    int unsigned consumer;
    int unsigned address;
    int unsigned value;
    string       name;
    string       text;

    env.csr.read_ok(reg_producer, producer);
    env.csr.read_ok(reg_consumer, consumer);
    for (int i = 0; i < 6; i++) begin
      address = ring_register(i, name);
      env.csr.read_ok(address, old_values[i]);
    end
    for (int i = 0; i < 6; i++) begin
      address = ring_register(i, name);
      value = address == reg_ring_count ? old_values[i] + 1 : old_values[i] ^ 32'h0040_1000;
      text = $sformatf("%s %s", name, when);
      write_expect(address, value, RESP_SLVERR, text);
    end
    for (int i = 0; i < 6; i++) begin
      address = ring_register(i, name);
      text = $sformatf("%s after refused writes %s", name, when);
      expect_reg(address, old_values[i], text);
    end
    expect_reg(reg_producer, producer, "PRODUCER after refused ring writes");
    expect_reg(reg_consumer, consumer, "CONSUMER after refused ring writes");
    text = $sformatf("refused %s", when);
    reach(text);
  endtask

  task ring_shutdown();
    sre_tb_export_case_t item;
    longint              bursts;
    int unsigned         old_epoch;
    int unsigned         value;
    longint              beats;

    need("refused while enabled and idle");
    need("refused while enabled and busy");
    need("refused while disabled and dropping");
    need("refused while disabled and exporting");
    need("new ring");
    need("started export finished");

    set_rates(90, 50, 70);
    env.ring_count = 3;
    bring_up_export(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(300, 80, 15);
    ring_writes_refused("while enabled and idle");

    // epochs 1 and 2 fill the ring, epoch 3 waits and the next swap pends
    for (int e = 0; e < 2; e++) begin
      epoch(2000, 60, LENGTHS_TYPICAL);
      swap_command();
      finish_export(next_export(1'b0, 1'b0, 0, 1'b0));
    end
    epoch(2000, 60, LENGTHS_TYPICAL);
    bursts = env.mem.bursts;
    swap_command();
    env.wait_cycles(100);
    expect_status(status_busy | status_waiting, status_busy | status_waiting, "with the ring full");
    epoch(1000, 40, LENGTHS_TYPICAL);
    old_epoch = env.sb.epoch;
    request_swap();
    env.deferred_expected++;
    env.wait_cycles(20);
    expect_status(status_pending, status_pending, "with a swap waiting");
    ring_writes_refused("while enabled and busy");

    // export disabled: epoch 3 dropped, then the waiting swap commits and
    // epoch 4 is dropped as well
    env.write_enables(1'b0, 1'b1);
    env.csr.read_ok(reg_status, value);
    if ((value & status_waiting) != 0) env.fail("STATUS.waiting still set after disabling export");
    if ((value & status_busy) != 0) ring_writes_refused("while disabled and dropping");
    else env.fail("STATUS.busy clear right after the waiting epoch was dropped");
    dropped(old_epoch - 1);
    wait_epoch(old_epoch + 1, 20000);
    commit_seen(CLOSED_CLEAR);
    dropped(old_epoch);
    wait_idle(20000);
    expect_status(status_pending | status_busy | status_waiting, 0, "after the drops");
    if (env.mem.bursts != bursts) env.fail("AXI4 bursts for a dropped epoch");

    // later swaps commit at once
    epoch(1500, 40, LENGTHS_TYPICAL);
    swap_command();
    dropped(env.sb.epoch - 1);
    wait_idle(20000);
    expect_counter(CNT_DEFERRED, env.deferred_expected, "after the drops");
    expect_counter(CNT_DROPPED, env.dropped_expected, "after the drops");

    // new ring while disabled and idle
    $display("[%0d] ring_shutdown: ring rewritten with export disabled and idle", env.ctl.cycle);
    env.slot_base   = 64'h0000_0077_0000_0000 + 64'(rng.below(4096)) * 64'h1000;
    env.slot_stride = 32'h0007_0000;
    env.ring_count  = 5;
    env.comp_base   = 64'h0000_0099_1234_0040;
    env.write_ring();
    expect_reg(reg_slot_base_lo, env.slot_base[31:0] & 32'hFFFF_F000, "SLOT_BASE_LO rewritten");
    expect_reg(reg_slot_base_hi, env.slot_base[63:32], "SLOT_BASE_HI rewritten");
    expect_reg(reg_slot_stride, env.slot_stride & 32'hFFFF_F000, "SLOT_STRIDE rewritten");
    expect_reg(reg_ring_count, env.ring_count, "RING_COUNT rewritten");
    expect_reg(reg_comp_base_lo, env.comp_base[31:0] & 32'hFFFF_FFC0, "COMP_BASE_LO rewritten");
    expect_reg(reg_comp_base_hi, env.comp_base[63:32], "COMP_BASE_HI rewritten");
    expect_reg(reg_producer, 0, "PRODUCER after the ring was rewritten");
    expect_reg(reg_consumer, 0, "CONSUMER after the ring was rewritten");
    claim_slot = 0;

    // re-enabled: the next epoch goes to the new ring
    env.write_enables(1'b1, 1'b1);
    epoch(2500, 80, LENGTHS_TYPICAL);
    swap_command();
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    reach("new ring");

    // an export that has started is not stopped
    epoch(2500, 80, LENGTHS_TYPICAL);
    beats = env.mem.beats;
    swap_command();
    item = next_export(1'b0, 1'b0, 0, 1'b1);
    for (int waited = 0; env.mem.beats < beats + 200; waited++) begin
      @(posedge env.ctl.clk);
      if (waited > 4000) $fatal(1, "export of epoch %0d did not start", item.epoch);
    end
    env.write_enables(1'b0, 1'b1);
    ring_writes_refused("while disabled and exporting");
    finish_export(item);
    wait_idle(20000);
    expect_counter(CNT_DROPPED, env.dropped_expected, "after an export outlived its enable");
    reach("started export finished");
    pass(5, 300, "ring_shutdown");
  endtask

  // ---------------------------------------------------------------------------
  // reset_mid_traffic
  // ---------------------------------------------------------------------------
  // Reset in the middle of an export burst, with records and queries queued
  // and in flight, after earlier epochs left non-zero values in most
  // registers. Every register then reads its reset value, and a full epoch is
  // exported bit-exact.
  task reset_mid_traffic();
    bit                   [383:0] recs           [$];
    bit                   [143:0] qrys           [$];
    sre_tb_matrix_t               words;
    longint                       beats;
    int unsigned                  target;
    int unsigned                  waited;
    longint                       records_before;
    longint                       queries_before;
    virtual sre_tb_axi_if         axi;

    need("reset values");
    need("failed completion registers");
    need("mid-burst");

    set_rates(100, 80, 70);
    env.ring_count = 4;
    bring_up_export(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(500, 80, 15);

    // epoch 1 fails its completion, so FAIL_EPOCH and FAIL_SLOT hold values
    epoch(3000, 100, LENGTHS_TYPICAL);
    inject(comp_address(claim_slot), RESP_DECERR);
    swap_command();
    finish_export(next_export(1'b0, 1'b1, 0, 1'b1));

    // registers away from their reset values
    write_epoch_length(123456);
    env.write_mode(2, 1, 5);
    env.csr.write_ok(reg_irq_enable,
                     irq_epoch_closed | irq_export_done | irq_data_error | irq_comp_error);

    // epoch 2 is exported while epoch 3 takes traffic
    epoch(3000, 100, LENGTHS_TYPICAL);
    make_records(recs, 30000, LENGTHS_TYPICAL);
    make_queries(qrys, 400, env.active_key_mode);
    beats = env.mem.beats;
    env.wait_quiet(20000);
    request_swap();
    wait_epoch(env.sb.epoch + 1, 400);
    commit_seen(CLOSED_CLEAR);
    env.exported_expected++;
    foreach (recs[i]) env.records.queue.push_back(recs[i]);
    foreach (qrys[i]) env.queries.queue.push_back(qrys[i]);

    // reset right after a beat that is not the last of its burst
    axi = env.mem.vif;
    target = rng.range(500, 4000);
    waited = 0;
    forever begin
      @(posedge env.ctl.clk);
      if (env.mem.beats >= beats + longint'(target) && axi.wvalid && axi.wready && !axi.wlast)
        break;
      if (++waited > 40000) $fatal(1, "no export burst to reset into");
    end
    env.ctl.rst_n <= 1'b0;
    if (env.records.queue.size() == 0 || env.queries.queue.size() == 0)
      env.fail("traffic no longer flowing at the reset");
    records_before = env.sb.records_accepted;
    queries_before = env.sb.queries_accepted;
    $display(
        "[%0d] reset_mid_traffic: reset %0d beats into the export of epoch %0d, %0d records and %0d queries left queued, %0d responses due",
        env.ctl.cycle, env.mem.beats - beats, env.sb.epoch - 1, env.records.queue.size(),
        env.queries.queue.size(), env.sb.outstanding_queries());
    reach("mid-burst");
    @(posedge env.ctl.clk);
    reset_state();
    env.reset_and_init();
    check_reset_values();

    // a full epoch after the reset
    words = env.random_matrix();
    configure(words, 0, 0, 3, 1'b1);
    epoch(6000, 200, LENGTHS_TYPICAL);
    env.check_counters();
    swap_command();
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    $display("[%0d] reset_mid_traffic: %0d records and %0d queries before the reset",
             env.ctl.cycle, records_before, queries_before);
    pass(4, 200, "reset_mid_traffic");
  endtask

  // ---------------------------------------------------------------------------
  // reset_one_cycle
  // ---------------------------------------------------------------------------
  // rst_n is low at exactly one edge while PRODUCER and CONSUMER read 2 and
  // the ports are idle. Every ready and valid output is low in that cycle,
  // every register then reads its reset value, and an epoch after a new
  // bring-up is exported bit-exact.
  localparam int GATED_OUTPUTS = 11;
  localparam int GATED_READIES = 5;

  function logic [GATED_OUTPUTS-1:0] gated_levels();
    virtual sre_tb_axil_if axil;
    virtual sre_tb_axi_if  axi;
    axil = env.csr.vif;
    axi  = env.mem.vif;
    return {
      axi.bready,
      axi.wvalid,
      axi.awvalid,
      env.sink.vif.tvalid,
      axil.rvalid,
      axil.bvalid,
      axil.arready,
      axil.wready,
      axil.awready,
      env.queries.vif.tready,
      env.records.vif.tready
    };
  endfunction

  function string gated_name(int i);
    string names[GATED_OUTPUTS] = '{
        "s_axis_rec_tready",
        "s_axis_qry_tready",
        "s_axil_awready",
        "s_axil_wready",
        "s_axil_arready",
        "s_axil_bvalid",
        "s_axil_rvalid",
        "m_axis_rsp_tvalid",
        "m_axi_awvalid",
        "m_axi_wvalid",
        "m_axi_bready"
    };
    return names[i];
  endfunction

  // Runs beside the reset from the edge that drives rst_n low. Levels are
  // read in the middle of the cycle, away from the edges.
  task one_cycle_reset_checks();
    logic [GATED_OUTPUTS-1:0] levels;

    #0.5;
    if (env.ctl.rst_n !== 1'b0) env.fail("rst_n not low in the reset cycle");
    levels = gated_levels();
    for (int i = 0; i < GATED_OUTPUTS; i++)
      if (levels[i] !== 1'b0)
        env.fail($sformatf("%s %b in the reset cycle", gated_name(i), levels[i]));

    // the only edge with rst_n low
    @(posedge env.ctl.clk);
    reset_state();
    #0.5;
    if (env.ctl.rst_n !== 1'b1) env.fail("rst_n still low after one edge");
    if (env.ctl.irq !== 1'b0) env.fail("irq high in the first cycle after a one-cycle reset");
    reach("one-cycle reset");
  endtask

  task reset_one_cycle();
    logic [GATED_OUTPUTS-1:0] levels;

    need("one-cycle reset");
    need("reset values");

    set_rates(100, 80, 70);
    env.ring_count = 4;
    bring_up_export(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(400, 80, 15);

    // epoch 0 went to slot 0, epoch 1 goes to slot 1
    epoch(3000, 100, LENGTHS_TYPICAL);
    swap_command();
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    env.check_counters();
    wait_idle(20000);
    expect_reg(reg_producer, 2, "PRODUCER before the reset");
    expect_reg(reg_consumer, 2, "CONSUMER before the reset");

    // readies high in the cycle before the reset, so the reset cycle checks
    // see them fall
    env.wait_cycles(4);
    #0.5;
    levels = gated_levels();
    for (int i = 0; i < GATED_READIES; i++)
      if (levels[i] !== 1'b1)
        env.fail($sformatf("%s %b with idle ports before the reset", gated_name(i), levels[i]));
    @(posedge env.ctl.clk);
    $display("[%0d] reset_one_cycle: rst_n low for one edge with PRODUCER 2", env.ctl.cycle);
    fork
      env.reset_and_init(1);
      one_cycle_reset_checks();
    join
    check_reset_values();

    // the ring again, then a full epoch
    configure(env.random_matrix(), 0, 0, 3, 1'b1);
    epoch(4000, 150, LENGTHS_TYPICAL);
    env.check_counters();
    swap_command();
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    pass(4, 100, "reset_one_cycle");
  endtask

  // ---------------------------------------------------------------------------
  // first_cycle
  // ---------------------------------------------------------------------------
  // Holds a beat on a stream port from the first cycle with rst_n high until
  // it is taken. The source leaves tvalid low while its queue is empty, so the
  // beat is driven again just after every edge.
  task hold_record(bit [383:0] beat, output longint taken);
    virtual sre_tb_stream_if #(384) vif;
    vif = env.records.vif;
    @(posedge env.ctl.clk);
    if (vif.tvalid !== 1'b1 || vif.tdata !== beat)
      env.fail("record not offered in the first cycle");
    forever begin
      if (vif.tready === 1'b1) begin
        taken = env.ctl.cycle;
        break;
      end
      #0.1;
      vif.tvalid <= 1'b1;
      vif.tdata  <= beat;
      @(posedge env.ctl.clk);
    end
  endtask

  task hold_query(bit [143:0] beat, output longint taken);
    virtual sre_tb_stream_if #(144) vif;
    vif = env.queries.vif;
    @(posedge env.ctl.clk);
    if (vif.tvalid !== 1'b1 || vif.tdata !== beat) env.fail("query not offered in the first cycle");
    forever begin
      if (vif.tready === 1'b1) begin
        taken = env.ctl.cycle;
        break;
      end
      #0.1;
      vif.tvalid <= 1'b1;
      vif.tdata  <= beat;
      @(posedge env.ctl.clk);
    end
  endtask

  // one read and one write presented in the first cycle with rst_n high
  task first_axil(output longint read_taken, output longint write_taken, output int unsigned rdata,
                  output bit [1:0] rresp, output bit [1:0] bresp);
    virtual sre_tb_axil_if vif;
    bit                    ar_done;
    bit                    aw_done;
    bit                    w_done;
    bit                    r_done;
    bit                    b_done;
    int unsigned           waited;

    vif = env.csr.vif;
    ar_done = 1'b0;
    aw_done = 1'b0;
    w_done = 1'b0;
    r_done = 1'b0;
    b_done = 1'b0;
    waited = 0;
    @(posedge env.ctl.clk);
    if (vif.arvalid !== 1'b1 || vif.awvalid !== 1'b1 || vif.wvalid !== 1'b1)
      env.fail("AXI4-Lite read and write not offered in the first cycle");
    while (!(r_done && b_done)) begin
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        read_taken = env.ctl.cycle;
        vif.arvalid <= 1'b0;
      end
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        write_taken = env.ctl.cycle;
        vif.wvalid <= 1'b0;
      end
      if (vif.rvalid && vif.rready && !r_done) begin
        r_done = 1'b1;
        rdata  = vif.rdata;
        rresp  = vif.rresp;
        vif.rready <= 1'b0;
      end
      if (vif.bvalid && vif.bready && !b_done) begin
        b_done = 1'b1;
        bresp  = vif.bresp;
        vif.bready <= 1'b0;
      end
      if (++waited > 200) $fatal(1, "AXI4-Lite accesses of the first cycle not answered");
      if (!(r_done && b_done)) @(posedge env.ctl.clk);
    end
    if (!ar_done || !aw_done || !w_done) env.fail("AXI4-Lite response before its handshake");
  endtask

  // STATUS polled back to back until ready, with the last cycle a read found
  // it clear and the first cycle one found it set
  task poll_ready(output longint last_clear, output longint first_set);
    int unsigned value;
    int unsigned delay;
    longint      start;
    delay = env.csr.max_delay;
    env.csr.max_delay = 0;
    last_clear = 0;
    forever begin
      start = env.ctl.cycle;
      env.csr.read_ok(reg_status, value);
      if ((value & status_ready) != 0) begin
        first_set = env.ctl.cycle;
        break;
      end
      last_clear = start;
      if (env.ctl.cycle > start + 20000) $fatal(1, "STATUS.ready never set");
    end
    env.csr.max_delay = delay;
  endtask

  task hold_reset();
    env.ctl.rst_n <= 1'b0;
    env.wait_cycles(3 + rng.below(6));
    reset_state();
  endtask

  task first_cycle();
    sre_tb_flow_t                  flow;
    bit                    [383:0] rec;
    bit                    [143:0] qry;
    longint                        first;
    longint                        rec_taken;
    longint                        qry_taken;
    longint                        read_taken;
    longint                        write_taken;
    longint                        last_clear;
    longint                        first_set;
    int unsigned                   rdata;
    bit                    [  1:0] rresp;
    bit                    [  1:0] bresp;
    int unsigned                   value;
    int unsigned                   gap_min;
    int unsigned                   gap_max;
    virtual sre_tb_axil_if         axil;

    need("first-cycle accesses");
    need("swap during initialization");

    set_rates(90, 50, 70);
    env.ring_count = 4;
    make_pool(200, 90, 10);
    rec = make_record(0, LENGTHS_TYPICAL);
    rec[315:312] = 4'd4;
    qry = env.make_query(record_key(rec, 0));

    // reset, then every port driven in the first cycle with rst_n high
    @(posedge env.ctl.clk);
    hold_reset();
    axil = env.csr.vif;
    @(posedge env.ctl.clk);
    first = env.ctl.cycle + 1;
    env.ctl.rst_n <= 1'b1;
    #0.1;
    axil.araddr <= 12'(reg_id);
    axil.arvalid <= 1'b1;
    axil.rready <= 1'b1;
    axil.awaddr <= 12'(reg_irq_enable);
    axil.wdata <= irq_data_error | irq_comp_error;
    axil.wstrb <= 4'hF;
    axil.awvalid <= 1'b1;
    axil.wvalid <= 1'b1;
    axil.bready <= 1'b1;
    env.records.vif.tvalid <= 1'b1;
    env.records.vif.tdata <= rec;
    env.queries.vif.tvalid <= 1'b1;
    env.queries.vif.tdata <= qry;
    fork
      hold_record(rec, rec_taken);
      hold_query(qry, qry_taken);
      begin
        first_axil(read_taken, write_taken, rdata, rresp, bresp);
        poll_ready(last_clear, first_set);
      end
    join
    env.sb.csr_write(reg_irq_enable, irq_data_error | irq_comp_error);

    $display(
        "[%0d] first_cycle: AXI4-Lite read taken in cycle %0d and write in cycle %0d after reset",
        env.ctl.cycle, read_taken - first, write_taken - first);
    $display(
        "[%0d] first_cycle: STATUS.ready rose between cycles %0d and %0d after reset, record taken in cycle %0d, query in cycle %0d",
        env.ctl.cycle, last_clear - first, first_set - first, rec_taken - first, qry_taken - first);
    if (rresp != 2'b00 || rdata != 32'h5352_4553)
      env.fail($sformatf("first-cycle read of ID answered %0d with 0x%08h", rresp, rdata));
    if (bresp != 2'b00) env.fail($sformatf("first-cycle write answered %0d", bresp));
    expect_reg(reg_irq_enable, irq_data_error | irq_comp_error,
               "IRQ_ENABLE written in the first cycle");
    if (rec_taken < last_clear)
      env.fail($sformatf(
               "record taken in cycle %0d, STATUS.ready still clear in cycle %0d",
               rec_taken - first,
               last_clear - first
               ));
    if (rec_taken > first_set + 8)
      env.fail($sformatf(
               "record taken in cycle %0d, STATUS.ready already set in cycle %0d",
               rec_taken - first,
               first_set - first
               ));
    if (qry_taken < last_clear)
      env.fail($sformatf(
               "query taken in cycle %0d, STATUS.ready still clear in cycle %0d",
               qry_taken - first,
               last_clear - first
               ));
    if (rec_taken - first < longint'(env.light_words) ||
        rec_taken - first > longint'(env.light_words) + 64)
      env.fail($sformatf(
               "initialization took %0d cycles, expected %0d plus a few",
               rec_taken - first,
               env.light_words
               ));
    reach("first-cycle accesses");

    // the record and query of the first cycle land in epoch 0
    configure(env.random_matrix(), 0, 0, 3, 1'b1);
    epoch(3000, 100, LENGTHS_TYPICAL);
    swap_command();
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    env.check_counters();

    // A swap command during initialization waits for its end. The checks take
    // about 80 cycles, so the gaps shrink where initialization is short.
    if (env.light_words < 128)
      $fatal(
          1,
          "first_cycle needs at least 128 cycles of initialization, the size gives %0d",
          env.light_words
      );
    gap_min = env.light_words >= 8192 ? 20 : 2;
    gap_max = env.light_words >= 8192 ? 400 : 8;
    hold_reset();
    env.ctl.rst_n <= 1'b1;
    env.wait_cycles(rng.range(gap_min, gap_max));
    request_swap();
    env.deferred_expected++;
    expect_status(status_ready | status_pending, status_pending,
                  "with a swap sent during initialization");
    expect_reg(reg_epoch, 0, "EPOCH during initialization");
    expect_counter(CNT_DEFERRED, 1, "during initialization");
    request_swap();
    env.wait_cycles(rng.range(gap_min, gap_max));
    request_swap();
    expect_counter(CNT_DEFERRED, 1, "after more swaps during initialization");
    env.csr.read_ok(reg_status, value);
    if ((value & status_ready) != 0) env.fail("initialization ended before the checks ran");
    env.wait_ready();
    wait_epoch(1, 400);
    commit_seen(CLOSED_CLEAR);
    dropped(0);
    expect_counter(CNT_DEFERRED, 1, "after the held swap");
    reach("swap during initialization");

    // then a normal epoch
    configure(env.random_matrix(), 0, 0, 3, 1'b1);
    epoch(3000, 100, LENGTHS_TYPICAL);
    swap_command();
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    pass(4, 100, "first_cycle");
  endtask

  // ---------------------------------------------------------------------------
  // counters
  // ---------------------------------------------------------------------------
  // Heavy indices 0 and T/2 take one bit each and the others none, so keys
  // share a few bucket sets and evictions are frequent. Light indices are all
  // zero, so every light update lands on one counter per row, and
  // maximum-length records saturate it in byte mode. The first epoch opens
  // with 40 directed evictions of maximum-length records, whose 80 light
  // updates of 1,024 units saturate that counter on their own.
  function void saturating_records(ref bit [383:0] recs[$], input int unsigned count);
    for (int i = 0; i < count; i++) begin
      bit [383:0] rec;
      rec = make_record(rng.below(pool.size()), LENGTHS_TYPICAL);
      rec[311:296] = 16'hFFFF;
      recs.push_back(rec);
    end
  endfunction

  // IPv6 records and records of an unknown version, placed at random among
  // the others
  function void filtered_records(ref bit [383:0] recs[$], input int unsigned count);
    for (int i = 0; i < count; i++) begin
      bit [383:0] rec;
      rec = make_record(rng.below(pool.size()), LENGTHS_WIDE);
      rec[315:312] = i % 2 == 0 ? 4'd6 : 4'(rng.range(7, 15));
      recs.insert(rng.below(recs.size() + 1), rec);
    end
  endfunction

  task counters();
    sre_tb_matrix_t          words;
    bit              [383:0] recs      [$];
    bit              [143:0] qrys      [$];
    bit              [ 63:0] page;
    longint unsigned         value;
    int unsigned             low;
    int unsigned             later;
    int unsigned             high      [3];
    int unsigned             old_epoch;

    need("cause epoch_closed");
    need("cause export_done");
    need("cause data_error");
    need("cause comp_error");
    need("latch");

    set_rates(100, 100, 70);
    env.ring_count = 4;
    words = env.random_matrix();
    for (int c = 0; c < int'(env.hash_columns); c++)
      for (int w = 0; w < 4; w++)
        words[4*c+w] = (c == 0 || c == int'(env.heavy_column(env.heavy_tables / 2))) ?
            rng.next32() : 32'h0;

    // high words before any low word is read
    env.reset_and_init();
    expect_high_words_zero();
    configure(words, 0, 1, 1, 1'b1);
    expect_reg(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error, "IRQ_ENABLE");
    write_expect(reg_irq_enable, 32'hFFFF_FFFF, 2'b00, "IRQ_ENABLE");
    expect_reg(reg_irq_enable, 32'hF, "IRQ_ENABLE with every bit written");
    env.csr.write_ok(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error);

    // epoch 1: byte mode at λ = 2, evictions and light saturations
    make_pool(40, 85, 10);
    run_evictions(40, 16'hFFFF);
    make_records(recs, 4000, LENGTHS_WIDE);
    saturating_records(recs, 400);
    filtered_records(recs, 8);
    make_queries(qrys, 200, env.active_key_mode);
    env.run_traffic(recs, qrys);
    env.sb.flush();
    if (sre_model_counter(CNT_EVICTIONS) == 0) env.fail("stimulus made no eviction");
    if (sre_model_counter(CNT_LIGHT_SAT) == 0) env.fail("stimulus saturated no light counter");
    if (sre_model_counter(CNT_FILTERED) == 0) env.fail("stimulus sent no filtered record");
    env.check_counters();

    // epoch_closed, then a data error with export_done
    page = slot_address(claim_slot) + 64'(4096 * rng.below(slot_pages()));
    inject(page, RESP_DECERR);
    swap_command(CLOSED_EXERCISE);
    begin
      sre_tb_export_case_t item;
      int unsigned status;
      item = next_export(1'b1, 1'b0, page, 1'b1);
      wait_export_end(item.epoch, status);
      exercise_cause(irq_data_error, "data_error");
      exercise_cause(irq_export_done, "export_done");
      export_result(item, status);
    end
    env.check_counters();

    // epoch 2: packet mode, completion error
    env.write_mode(0, 0, 1);
    env.arm();
    make_records(recs, 4000, LENGTHS_TYPICAL);
    make_queries(qrys, 200, env.active_key_mode);
    env.run_traffic(recs, qrys);
    inject(comp_address(claim_slot), RESP_SLVERR);
    swap_command();
    begin
      sre_tb_export_case_t item;
      int unsigned status;
      item = next_export(1'b0, 1'b1, 0, 1'b1);
      wait_export_end(item.epoch, status);
      exercise_cause(irq_comp_error, "comp_error");
      export_result(item, status);
    end
    env.check_counters();

    // epochs 3 and 4: the swap closing epoch 4 waits for the export of epoch 3
    make_records(recs, 3000, LENGTHS_TYPICAL);
    make_queries(qrys, 100, env.active_key_mode);
    env.run_traffic(recs, qrys);
    swap_command();
    begin
      sre_tb_export_case_t item;
      item = next_export(1'b0, 1'b0, 0, 1'b1);
      epoch(500, 20, LENGTHS_TYPICAL);
      old_epoch = env.sb.epoch;
      request_swap();
      env.deferred_expected++;
      request_swap();
      expect_status(status_pending, status_pending, "with a swap waiting for an export");
      finish_export(item);
    end
    wait_epoch(old_epoch + 1, 2000);
    commit_seen(CLOSED_CLEAR);
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    env.check_counters();

    // epoch 5 dropped
    env.write_enables(1'b0, 1'b1);
    epoch(2000, 60, LENGTHS_TYPICAL);
    swap_command();
    dropped(env.sb.epoch - 1);
    wait_idle(20000);
    env.check_counters();

    // low word first: the high word holds until the next low read
    for (int n = 0; n < 10; n++) begin
      env.csr.read_ok(reg_counter[n], low);
      env.csr.read_ok(reg_counter[n] + 4, high[0]);
      env.csr.read_ok(reg_counter[n] + 4, high[1]);
      if (high[1] != high[0])
        env.fail($sformatf(
                 "high word of %s moved from 0x%04h to 0x%04h without a low read",
                 counter_names[n],
                 high[0],
                 high[1]
                 ));
      if (high[0][31:16] != 0)
        env.fail($sformatf(
                 "high word of %s reads 0x%08h with bits above 47", counter_names[n], high[0]));
    end
    env.write_enables(1'b1, 1'b1);
    env.csr.read_ok(reg_counter[CNT_RECORDS], low);
    epoch(1000, 40, LENGTHS_TYPICAL);
    env.csr.read_ok(reg_counter[CNT_RECORDS] + 4, high[2]);
    if (high[2] != 0) env.fail($sformatf("latched high word of RECORDS reads 0x%08h", high[2]));
    env.csr.read_ok(reg_counter[CNT_RECORDS], later);
    if (later != low + 1000)
      env.fail($sformatf("RECORDS low word %0d after 1000 more records from %0d", later, low));
    reach("latch");

    swap_command();
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    counter_value(CNT_EVICTIONS, value);
    $display(
        "[%0d] counters: %0d evictions, %0d light saturations, %0d deferred, %0d exported, %0d dropped, %0d export errors",
        env.ctl.cycle, value, sre_model_counter(CNT_LIGHT_SAT), env.deferred_expected,
        env.exported_expected, env.dropped_expected, env.mem.error_responses);
    pass(5, 600, "counters");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"export_errors", "ring_full", "epoch_min_length", "ring_shutdown",
                        "reset_mid_traffic", "first_cycle", "counters", "reset_one_cycle"};
  endfunction

  virtual task run(string name);
    case (name)
      "export_errors":     export_errors();
      "ring_full":         ring_full();
      "epoch_min_length":  epoch_min_length();
      "ring_shutdown":     ring_shutdown();
      "reset_mid_traffic": reset_mid_traffic();
      "first_cycle":       first_cycle();
      "counters":          counters();
      "reset_one_cycle":   reset_one_cycle();
      default:             $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
