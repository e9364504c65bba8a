// =============================================================================
// sre_tb_tests_ring.svh : top-level tests of the ring index reset
// =============================================================================

class sre_tb_tests_ring extends sre_tb_tests_axil;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // axil_ring_reset_read
  // ---------------------------------------------------------------------------
  // A write to RING_COUNT or SLOT_STRIDE, with export disabled and the export
  // unit idle, resets PRODUCER and CONSUMER to zero. Before each write one
  // epoch is exported into slot 0, so PRODUCER reads 1, and CONSUMER is
  // moved to 2 or more. One read of either index is then aimed so that it is
  // carried out in the write's own cycle or one to three cycles after it.
  // The read in the write's cycle is ordered first and returns the old index,
  // and every later read returns zero. Half of the rounds write the value
  // the register already holds. A last export checks that the next claim
  // takes slot 0.
  localparam int READ_FIRST = 0;
  localparam int READ_LAST = 3;
  localparam int unsigned EPOCH_RECORDS = 600;
  localparam int unsigned EPOCH_QUERIES = 20;
  localparam int unsigned STRIDE_STEP = 32'h0001_0000;

  int unsigned base_count;
  int unsigned base_stride;

  function string register_name(int unsigned address);
    if (address == reg_ring_count) return "RING_COUNT";
    if (address == reg_slot_stride) return "SLOT_STRIDE";
    if (address == reg_producer) return "PRODUCER";
    if (address == reg_consumer) return "CONSUMER";
    return $sformatf("0x%03h", address);
  endfunction

  function string read_place(int offset);
    if (offset == 0) return "in the write's own cycle";
    if (offset == 1) return "1 cycle after the write";
    return $sformatf("%0d cycles after the write", offset);
  endfunction

  function string check_name(int unsigned target, int unsigned index, int offset);
    return $sformatf("%0s read %0s to %0s", register_name(index), read_place(offset),
                     register_name(target));
  endfunction

  task wait_export_idle(int unsigned limit);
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

  task index_check(int unsigned address, int unsigned want, string when);
    int unsigned value;
    env.csr.read_ok(address, value);
    if (value != want)
      env.fail($sformatf(
               "%s: %0s reads %0d, expected %0d", when, register_name(address), value, want));
  endtask

  // one epoch of traffic, exported and checked in the slot at PRODUCER
  task export_epoch();
    if (!env.export_enable) env.write_enables(1'b1, 1'b1);
    epoch(EPOCH_RECORDS, EPOCH_QUERIES, LENGTHS_TYPICAL);
    env.command_swap();
    env.wait_exports();
  endtask

  // value for the ring register, either the one it holds or the other one
  function int unsigned ring_value(int unsigned target, bit same_value);
    if (target == reg_ring_count) begin
      if (same_value) return env.ring_count;
      return env.ring_count == base_count ? base_count + 1 : base_count;
    end
    if (same_value) return env.slot_stride;
    return env.slot_stride == base_stride ? base_stride + STRIDE_STEP : base_stride;
  endfunction

  task race_round(int round, int unsigned target, int unsigned index, int offset, bit same_value);
    sre_tb_axil_order_t  orders       [3] = '{AXIL_TOGETHER, AXIL_AW_FIRST, AXIL_W_FIRST};
    sre_tb_axil_order_t  order;
    sre_tb_axil_plan_t   write_plan;
    sre_tb_axil_plan_t   read_plan;
    sre_tb_axil_timing_t write_timing;
    sre_tb_axil_timing_t read_timing;
    int unsigned         value;
    int unsigned         consumer;
    int unsigned         old_index;
    int unsigned         want;
    int unsigned         gap;
    longint              start;
    longint              aw_offer;
    longint              w_offer;
    longint              last;
    string               target_name;
    string               index_name;
    string               order_name;
    string               place;
    string               when;

    // PRODUCER at 1, CONSUMER at 2 or more
    if (env.producer == 0) export_epoch();
    env.write_enables(1'b0, 1'b1);
    wait_export_idle(2000);
    consumer = rng.range(2, env.ring_count - 1);
    env.csr.write_ok(reg_consumer, consumer);
    consumer_value = consumer;
    when = $sformatf("round %0d, before the write", round);
    index_check(reg_producer, env.producer, when);
    index_check(reg_consumer, consumer, when);
    old_index = index == reg_producer ? env.producer : consumer;

    // The read handshake falls offset + 1 cycles after the write's later
    // handshake, so both are carried out offset cycles apart.
    value = ring_value(target, same_value);
    order = orders[round%3];
    gap = order == AXIL_TOGETHER ? 0 : order == AXIL_AW_FIRST ? 2 : 3;
    write_plan = axil_plan(order, gap, rng.below(2), 2);
    read_plan = axil_plan(AXIL_TOGETHER, 0, rng.below(2), 32'(3 + int'(gap) + offset));
    target_name = register_name(target);
    index_name = register_name(index);
    place = read_place(offset);
    order_name = order == AXIL_TOGETHER ? "together" :
        order == AXIL_AW_FIRST ? "address first" : "data first";
    when = $sformatf(
        "round %0d: %0s written with %0s value 0x%08h (%0s), %0s read %0s",
        round,
        target_name,
        same_value ? "its own" : "a new",
        value,
        order_name,
        index_name,
        place
    );

    @(posedge env.ctl.clk);
    start = env.ctl.cycle;
    offers(write_plan, start, aw_offer, w_offer);
    fork
      env.csr.write_plan(target, value, write_plan, write_timing);
      env.csr.read_plan(index, read_plan, read_timing);
    join
    last = write_taken(write_timing);

    // ring mirrors
    if (write_timing.resp == OKAY) begin
      if (target == reg_ring_count) begin
        env.ring_count    = value;
        env.sb.ring_count = value;
      end else begin
        env.slot_stride = value;
      end
      env.producer   = 0;
      consumer_value = 0;
    end

    // write timing and response
    if (write_timing.aw != aw_offer || write_timing.w != w_offer)
      env.fail($sformatf(
               "%s: address offered in cycle %0d and data in %0d, taken in %0d and %0d",
               when,
               aw_offer,
               w_offer,
               write_timing.aw,
               write_timing.w
               ));
    if (write_timing.resp != OKAY)
      env.fail($sformatf(
               "%s: write answered %0d with export disabled and idle", when, write_timing.resp));
    if (write_timing.response_valid != last + 3)
      env.fail($sformatf(
               "%s: write held from cycle %0d answered in cycle %0d",
               when,
               last,
               write_timing.response_valid
               ));

    // the raced read
    want = offset == 0 ? old_index : 0;
    if (read_timing.ar != last + 1 + longint'(offset))
      env.fail($sformatf(
               "%s: read taken in cycle %0d, write held from %0d", when, read_timing.ar, last));
    else if (read_timing.resp != OKAY)
      env.fail($sformatf("%s: read answered %0d", when, read_timing.resp));
    else if (read_timing.data != want)
      env.fail($sformatf(
               "%s: %0s returned %0d, expected %0d (%0s)",
               when,
               index_name,
               read_timing.data,
               want,
               offset == 0 ? "read first, old index" : "reset by the write"
               ));
    else reach(check_name(target, index, offset));
    $display(
        "[%0d] axil_ring_reset_read %s: write taken in cycle %0d, read taken in %0d, %0d returned",
        env.ctl.cycle, when, last, read_timing.ar, read_timing.data);

    // both indices reset, the register written
    index_check(reg_producer, 0, when);
    index_check(reg_consumer, 0, when);
    index_check(target, value, when);
  endtask

  task axil_ring_reset_read();
    int unsigned targets[2];
    int unsigned indices[2];
    int          round;

    targets = '{reg_ring_count, reg_slot_stride};
    indices = '{reg_producer, reg_consumer};
    foreach (targets[t])
      foreach (indices[i])
        for (int offset = READ_FIRST; offset <= READ_LAST; offset++)
          need(check_name(targets[t], indices[i], offset));

    begin_test(1'b1);
    set_rates(60, 30, 70);
    env.bring_up(env.random_matrix(), 0, 0, 3, 1'b1);
    env.wait_exports();
    known_reset();
    make_pool(400, 80, 15);
    base_count = env.ring_count;
    base_stride = env.slot_stride;

    round = 0;
    foreach (targets[t]) begin
      foreach (indices[i]) begin
        for (int offset = READ_FIRST; offset <= READ_LAST; offset++) begin
          race_round(round, targets[t], indices[i], offset, (offset + i) % 2 == 1);
          round++;
        end
      end
    end

    // the next claim after a reset takes slot 0
    export_epoch();
    end_test(1 + round, 200, "axil_ring_reset_read");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"axil_ring_reset_read"};
  endfunction

  virtual task run(string name);
    case (name)
      "axil_ring_reset_read": axil_ring_reset_read();
      default:                $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
