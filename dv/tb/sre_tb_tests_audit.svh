// =============================================================================
// sre_tb_tests_audit.svh : top-level tests of reset gating, slot claims and strobes
// =============================================================================

class sre_tb_tests_audit extends sre_tb_tests_export;

  localparam bit [1:0] RESP_OKAY = 2'b00;

  function new(sre_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task wait_beats(longint target, int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (env.mem.beats < target) begin
      @(posedge env.ctl.clk);
      if (++waited > limit) $fatal(1, "%s: export did not start within %0d cycles", what, limit);
    end
  endtask

  // response to a query tag, as seen on m_axis_rsp
  task capture_response(bit [15:0] tag, int unsigned limit, output bit [127:0] response);
    virtual sre_tb_stream_if #(128) vif;
    int unsigned                    waited;
    vif = env.sink.vif;
    waited = 0;
    forever begin
      @(posedge env.ctl.clk);
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1 && vif.tdata[15:0] == tag) begin
        response = vif.tdata;
        break;
      end
      if (++waited > limit) $fatal(1, "no response to query tag %04h in %0d cycles", tag, limit);
    end
  endtask

  // one write driven on the bus with the given strobes, the register driver
  // locked out meanwhile
  task strobe_write(int unsigned address, int unsigned data, bit [3:0] strobe, bit [1:0] want,
                    string what);
    virtual sre_tb_axil_if       vif;
    int unsigned                 waited;
    bit                          aw_done;
    bit                          w_done;
    bit                    [1:0] resp;

    vif = env.csr.vif;
    env.csr.claim(1'b1, 1'b1);
    vif.awaddr  <= 12'(address);
    vif.awprot  <= 3'(rng.below(8));
    vif.wdata   <= data;
    vif.wstrb   <= strobe;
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
      if (++waited > 200) $fatal(1, "%s: write to 0x%03h not taken", what, address);
    end
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.bvalid && vif.bready) begin
        resp = vif.bresp;
        break;
      end
      if (++waited > 200) $fatal(1, "%s: write to 0x%03h not answered", what, address);
    end
    vif.bready <= 1'b0;
    vif.wstrb  <= 4'hF;
    env.csr.free(1'b1, 1'b1);
    if (resp != want)
      env.fail($sformatf(
               "%s: write 0x%08h to 0x%03h with strobes %04b answered %0d, expected %0d",
               what,
               data,
               address,
               strobe,
               resp,
               want
               ));
    if (resp == RESP_OKAY) env.sb.csr_write(address, data);
  endtask

  // ===========================================================================
  // reset_held_valids
  // ===========================================================================
  // rst_n falls in the middle of an export burst with records and queries in
  // flight. From that cycle on a record, a query, a register write and a
  // register read are offered without a break, through the reset and after it.
  // In every cycle of the reset, including the first, every ready of the slave
  // ports and every valid of the master ports must be low. After the reset the
  // register accesses are taken in the second cycle and answered on time, no
  // burst starts during initialization, and the record and the query are taken
  // once initialization ends, record first. The query then finds the record in
  // epoch 0, and that epoch and the next are exported bit for bit.
  local bit                  watch_on;
  local bit                  init_watch;
  local int unsigned         reset_edges;
  local int unsigned         reset_offered;
  local int unsigned         reset_faults;
  local int unsigned         init_bursts;

  local bit                  hold_record_on;
  local bit                  hold_query_on;
  local bit          [383:0] held_record;
  local bit          [143:0] held_query;
  local longint              record_taken;
  local longint              query_taken;

  local bit                  axil_done;
  local longint              axil_aw;
  local longint              axil_w;
  local longint              axil_ar;
  local longint              axil_b;
  local longint              axil_r;
  local bit          [  1:0] axil_bresp;
  local bit          [  1:0] axil_rresp;
  local int unsigned         axil_rdata;

  local function void reset_fault(string text);
    reset_faults++;
    if (reset_faults <= 8) env.fail(text);
  endfunction

  local task watch_reset();
    virtual sre_tb_axil_if          axil;
    virtual sre_tb_axi_if           axi;
    virtual sre_tb_stream_if #(384) rec;
    virtual sre_tb_stream_if #(144) qry;
    virtual sre_tb_stream_if #(128) rsp;
    axil = env.csr.vif;
    axi  = env.mem.vif;
    rec  = env.records.vif;
    qry  = env.queries.vif;
    rsp  = env.sink.vif;
    while (watch_on) begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n !== 1'b0) begin
        if (init_watch && (axi.awvalid === 1'b1 || axi.wvalid === 1'b1)) init_bursts++;
        continue;
      end
      reset_edges++;
      if (rec.tvalid === 1'b1 && qry.tvalid === 1'b1 && axil.awvalid === 1'b1 &&
          axil.wvalid === 1'b1 && axil.arvalid === 1'b1)
        reset_offered++;
      if (rec.tready !== 1'b0 || qry.tready !== 1'b0)
        reset_fault($sformatf(
                    "reset cycle %0d: s_axis_rec_tready %b, s_axis_qry_tready %b",
                    reset_edges,
                    rec.tready,
                    qry.tready
                    ));
      if (axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.arready !== 1'b0)
        reset_fault($sformatf(
                    "reset cycle %0d: s_axil_awready %b, s_axil_wready %b, s_axil_arready %b",
                    reset_edges,
                    axil.awready,
                    axil.wready,
                    axil.arready
                    ));
      if (rsp.tvalid !== 1'b0 || axil.bvalid !== 1'b0 || axil.rvalid !== 1'b0)
        reset_fault($sformatf(
                    "reset cycle %0d: m_axis_rsp_tvalid %b, s_axil_bvalid %b, s_axil_rvalid %b",
                    reset_edges,
                    rsp.tvalid,
                    axil.bvalid,
                    axil.rvalid
                    ));
      if (axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0 || axi.bready !== 1'b0)
        reset_fault($sformatf(
                    "reset cycle %0d: m_axi_awvalid %b, m_axi_wvalid %b, m_axi_bready %b",
                    reset_edges,
                    axi.awvalid,
                    axi.wvalid,
                    axi.bready
                    ));
    end
  endtask

  // The sources leave tvalid low in reset at every edge, so the held beats
  // are driven again just after each edge.
  local task hold_streams();
    virtual sre_tb_stream_if #(384) rec;
    virtual sre_tb_stream_if #(144) qry;
    rec = env.records.vif;
    qry = env.queries.vif;
    forever begin
      #0.1;
      rec.tvalid <= hold_record_on;
      qry.tvalid <= hold_query_on;
      if (hold_record_on) rec.tdata <= held_record;
      if (hold_query_on) qry.tdata <= held_query;
      if (!hold_record_on && !hold_query_on) break;
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n === 1'b1) begin
        if (hold_record_on && rec.tvalid === 1'b1 && rec.tready === 1'b1) begin
          hold_record_on = 1'b0;
          record_taken   = env.ctl.cycle;
        end
        if (hold_query_on && qry.tvalid === 1'b1 && qry.tready === 1'b1) begin
          hold_query_on = 1'b0;
          query_taken   = env.ctl.cycle;
        end
      end
    end
  endtask

  // a write and a read offered until taken, with both responses taken at once
  local task hold_axil(int unsigned write_address, int unsigned write_data,
                       int unsigned read_address);
    virtual sre_tb_axil_if vif;
    int unsigned           waited;
    vif       = env.csr.vif;
    axil_aw   = -1;
    axil_w    = -1;
    axil_ar   = -1;
    axil_b    = -1;
    axil_r    = -1;
    axil_done = 1'b0;
    waited    = 0;
    forever begin
      #0.1;
      vif.awaddr  <= 12'(write_address);
      vif.wdata   <= write_data;
      vif.wstrb   <= 4'hF;
      vif.araddr  <= 12'(read_address);
      vif.awvalid <= axil_aw < 0;
      vif.wvalid  <= axil_w < 0;
      vif.arvalid <= axil_ar < 0;
      vif.bready  <= 1'b1;
      vif.rready  <= 1'b1;
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n === 1'b1) begin
        if (axil_aw < 0 && vif.awvalid && vif.awready) axil_aw = env.ctl.cycle;
        if (axil_w < 0 && vif.wvalid && vif.wready) axil_w = env.ctl.cycle;
        if (axil_ar < 0 && vif.arvalid && vif.arready) axil_ar = env.ctl.cycle;
        if (axil_b < 0 && vif.bvalid && vif.bready) begin
          axil_b     = env.ctl.cycle;
          axil_bresp = vif.bresp;
        end
        if (axil_r < 0 && vif.rvalid && vif.rready) begin
          axil_r     = env.ctl.cycle;
          axil_rresp = vif.rresp;
          axil_rdata = vif.rdata;
        end
        if (axil_b >= 0 && axil_r >= 0) break;
        if (++waited > 200) $fatal(1, "register accesses held through a reset not answered");
      end
    end
    #0.1;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
    axil_done = 1'b1;
  endtask

  task reset_held_valids();
    bit                   [383:0] recs     [$];
    bit                   [143:0] qrys     [$];
    bit                   [383:0] rec;
    bit                   [143:0] qry;
    bit                   [127:0] response;
    bit                   [127:0] want;
    virtual sre_tb_axi_if         axi;
    longint                       beats;
    longint                       first;
    int unsigned                  target;
    int unsigned                  waited;
    int unsigned                  hold;
    int unsigned                  length;

    need("reset in an export burst");
    need("valids held through reset");
    need("accesses held from the first cycle");

    set_rates(100, 80, 70);
    env.ring_count = 4;
    bring_up_export(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(500, 80, 15);

    // epoch 1 is exported while epoch 2 takes traffic
    epoch(3000, 100, LENGTHS_TYPICAL);
    make_records(recs, 30000, LENGTHS_TYPICAL);
    make_queries(qrys, 400, env.active_key_mode);
    beats = env.mem.beats;
    swap_command();
    foreach (recs[i]) env.records.queue.push_back(recs[i]);
    foreach (qrys[i]) env.queries.queue.push_back(qrys[i]);

    // reset right after a beat that is not the last of its burst, with a
    // response due
    axi    = env.mem.vif;
    target = rng.range(300, 3000);
    waited = 0;
    forever begin
      @(posedge env.ctl.clk);
      if (env.mem.beats >= beats + longint'(target) && axi.wvalid && axi.wready && !axi.wlast &&
          env.sb.outstanding_queries() != 0)
        break;
      if (++waited > 40000) $fatal(1, "no export burst with a query open to reset into");
    end
    if (env.records.queue.size() == 0) env.fail("record traffic ended before the reset");
    reach("reset in an export burst");

    // The record and the query are held for epoch 0 of the reset
    // configuration, key mode 0 and zero matrices.
    rec = make_record(rng.below(pool.size()), LENGTHS_TYPICAL);
    rec[315:312] = 4'd4;
    qry = env.make_query(record_key(rec, 0));
    length = rng.next32() | 32'h1;

    env.records.external = 1'b1;
    env.queries.external = 1'b1;
    env.ctl.rst_n <= 1'b0;
    reset_edges    = 0;
    reset_offered  = 0;
    reset_faults   = 0;
    init_bursts    = 0;
    init_watch     = 1'b0;
    watch_on       = 1'b1;
    held_record    = rec;
    held_query     = qry;
    hold_record_on = 1'b1;
    hold_query_on  = 1'b1;
    record_taken   = -1;
    query_taken    = -1;
    fork
      watch_reset();
      hold_streams();
      hold_axil(reg_cfg_epoch_len, length, reg_id);
    join_none

    @(posedge env.ctl.clk);
    reset_state();
    hold = 3 + rng.below(6);
    repeat (hold - 1) @(posedge env.ctl.clk);
    init_watch = 1'b1;
    env.ctl.rst_n <= 1'b1;
    first  = env.ctl.cycle + 1;

    waited = 0;
    while (hold_record_on || hold_query_on || !axil_done) begin
      @(posedge env.ctl.clk);
      if (++waited > env.light_words + 2000)
        $fatal(1, "record, query or register access not taken %0d cycles after reset", waited);
    end
    init_watch = 1'b0;
    capture_response(qry[143:128], 1000, response);
    watch_on = 1'b0;
    env.records.external = 1'b0;
    env.queries.external = 1'b0;

    // no transfer in reset
    $display(
        "[%0d] reset_held_valids: %0d reset cycles, %0d with every slave valid held, %0d faults",
        env.ctl.cycle, reset_edges, reset_offered, reset_faults);
    if (reset_edges != hold)
      env.fail($sformatf("%0d reset cycles watched, rst_n was low for %0d", reset_edges, hold));
    if (reset_offered != reset_edges)
      env.fail($sformatf(
               "valids held in only %0d of %0d reset cycles, the check is void",
               reset_offered,
               reset_edges
               ));
    else reach("valids held through reset");

    // register accesses taken in the second cycle
    $display(
        "[%0d] reset_held_valids: write address in cycle %0d, data in %0d, response in %0d, read in %0d, response in %0d after reset",
        env.ctl.cycle, axil_aw - first, axil_w - first, axil_b - first, axil_ar - first,
        axil_r - first);
    if (axil_aw != first + 1 || axil_w != first + 1 || axil_ar != first + 1)
      env.fail($sformatf(
               "accesses held from the first cycle taken in cycles %0d (address), %0d (data) and %0d (read), expected 1",
               axil_aw - first,
               axil_w - first,
               axil_ar - first
               ));
    if (axil_b != first + 4 || axil_bresp != RESP_OKAY)
      env.fail($sformatf(
               "held write answered %0d in cycle %0d after reset, expected OKAY in cycle 4",
               axil_bresp,
               axil_b - first
               ));
    if (axil_r != first + 3 || axil_rresp != RESP_OKAY || axil_rdata != 32'h5352_4553)
      env.fail($sformatf(
               "held read of ID answered %0d with 0x%08h in cycle %0d after reset, expected OKAY with 0x53524553 in cycle 3",
               axil_rresp,
               axil_rdata,
               axil_r - first
               ));
    if (axil_bresp == RESP_OKAY) begin
      env.sb.csr_write(reg_cfg_epoch_len, length);
      shadow_length = length;
    end

    // record and query taken once initialization ends
    $display(
        "[%0d] reset_held_valids: record taken in cycle %0d and query in cycle %0d after reset, %0d cycles with a burst during initialization",
        env.ctl.cycle, record_taken - first, query_taken - first, init_bursts);
    if (record_taken - first < longint'(env.light_words) ||
        record_taken - first > longint'(env.light_words) + 64)
      env.fail($sformatf(
               "record held from the first cycle taken in cycle %0d, initialization takes %0d plus a few",
               record_taken - first,
               env.light_words
               ));
    if (query_taken - first < longint'(env.light_words) ||
        query_taken - first > longint'(env.light_words) + 64)
      env.fail($sformatf(
               "query held from the first cycle taken in cycle %0d, initialization takes %0d plus a few",
               query_taken - first,
               env.light_words
               ));
    if (init_bursts != 0)
      env.fail($sformatf("m_axi valid in %0d cycles of initialization", init_bursts));

    // the query sees the record, which installed into an empty bucket
    want        = '0;
    want[15:0]  = qry[143:128];
    want[55:16] = query_taken >= record_taken ? 40'd1 : 40'd0;
    want[56]    = query_taken >= record_taken;
    if (response !== want)
      env.fail($sformatf(
               "response to the held query %032h, expected %032h (record in cycle %0d, query in cycle %0d)",
               response,
               want,
               record_taken - first,
               query_taken - first
               ));
    expect_reg(reg_cfg_epoch_len, length, "CFG_EPOCH_LEN written in the first cycles after reset");
    reach("accesses held from the first cycle");

    // epoch 0 with the held record, then a full epoch
    configure(env.random_matrix(), 0, 0, 3, 1'b1);
    epoch(4000, 150, LENGTHS_TYPICAL);
    env.check_counters();
    swap_command();
    finish_export(next_export(1'b0, 1'b0, 0, 1'b1));
    pass(3, 100, "reset_held_valids");
  endtask

  // ===========================================================================
  // claim_latch
  // ===========================================================================
  // The light array enable counts as it stands when the slot is claimed. An
  // export claims its slot at the hand-over when the ring has room, so a
  // change while it runs has no effect. An epoch that waits for a full ring
  // claims its slot when software frees one, so a change while it waits
  // applies. Each case is run with the light array turned on and turned off.
  task claim_latch();
    sre_tb_export_case_t item;
    longint              beats;
    longint              bursts;
    int unsigned         consumer;
    string               what;

    need("changed during the export");
    need("changed while waiting");

    set_rates(90, 50, 70);
    env.ring_count = 3;
    bring_up_export(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(400, 80, 15);

    // changed while the export runs
    for (int round = 0; round < 2; round++) begin
      bit light;
      light = round == 1;
      what  = $sformatf("light array %0s during the export", light ? "cleared" : "set");
      env.write_enables(1'b1, light);
      epoch(2000, 60, LENGTHS_TYPICAL);
      beats = env.mem.beats;
      swap_command();
      item = next_export(1'b0, 1'b0, 0, 1'b1);
      wait_beats(beats + 64, 4000, what);
      env.write_enables(1'b1, !light);
      $display("[%0d] claim_latch: %s, slot claimed with the light array %0s", env.ctl.cycle, what,
               light ? "on" : "off");
      finish_export(item);
      reach("changed during the export");
    end

    // changed while the epoch waits for a slot
    consumer = env.producer;
    for (int round = 0; round < 2; round++) begin
      bit light;
      light = round == 1;
      what  = $sformatf("light array %0s while waiting", light ? "set" : "cleared");
      fill_ring(consumer);
      env.write_enables(1'b1, !light);
      epoch(1500, 50, LENGTHS_TYPICAL);
      bursts = env.mem.bursts;
      swap_command();
      item = next_export(1'b0, 1'b0, 0, 1'b0);
      env.exported_expected--;
      env.wait_cycles(200);
      expect_status(status_pending | status_busy | status_waiting, status_busy | status_waiting,
                    "with the ring full");
      env.write_enables(1'b1, light);
      env.wait_cycles(200);
      expect_status(status_busy | status_waiting, status_busy | status_waiting,
                    "after the light array changed while waiting");
      if (env.mem.bursts != bursts) env.fail($sformatf("%s: bursts with the ring full", what));

      // one slot freed claims it with the light array as it stands
      consumer = (consumer + 1) % env.ring_count;
      env.csr.write_ok(reg_consumer, consumer);
      env.exported_expected++;
      item.light = light;
      $display("[%0d] claim_latch: %s, slot freed with the light array %0s", env.ctl.cycle, what,
               light ? "on" : "off");
      finish_export(item);
      consumer = env.producer;
      env.csr.write_ok(reg_consumer, consumer);
      reach("changed while waiting");
    end
    env.check_counters();
    pass(9, 200, "claim_latch");
  endtask

  // ===========================================================================
  // ring_below_two
  // ===========================================================================
  // A slot count below two keeps the ring full. With the count at its reset
  // value of zero and export enabled, the closed epoch waits without a burst,
  // the next swap waits behind it and is counted once, and clearing export
  // enable drops both epochs. At a count of one a free slot cannot be made,
  // and a consumer index of one is refused. At a count of two epochs are
  // exported. A write to the slot count or to the slot stride then resets
  // both ring indices, so the next export lands in slot 0 again.
  task ring_wait_check(longint bursts, string what);
    expect_status(status_busy | status_waiting, status_busy | status_waiting, what);
    expect_reg(reg_producer, 0, what);
    if (env.mem.bursts != bursts)
      env.fail($sformatf("%s: %0d bursts written", what, env.mem.bursts - bursts));
  endtask

  task ring_rewrite(int unsigned address, int unsigned value, string what);
    env.write_enables(1'b0, 1'b1);
    wait_idle(20000);
    env.csr.write_ok(address, value);
    if (address == reg_ring_count) begin
      env.ring_count    = value;
      env.sb.ring_count = value;
    end
    env.producer = 0;
    claim_slot   = 0;
    expect_reg(reg_producer, 0, what);
    expect_reg(reg_consumer, 0, what);
    env.write_enables(1'b1, 1'b1);
  endtask

  task ring_below_two();
    longint bursts;
    string  what;

    need("count zero");
    need("count one");
    need("count two");
    need("indices reset");

    set_rates(90, 50, 70);
    shadow_length = 0;
    active_length = 0;
    length_of[0]  = 0;

    // ring written with a slot count of zero, its reset value
    env.reset_and_init();
    env.ring_count = 0;
    env.write_ring();
    env.csr.write_ok(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error);
    write_epoch_length(0);
    env.write_matrix(env.random_matrix());
    env.write_mode(0, 0, 3);
    env.write_enables(1'b1, 1'b1);
    env.arm();
    env.wait_ready();
    make_pool(400, 80, 15);

    // count zero: epoch 0 waits, the swap behind it waits too
    what = "slot count zero";
    epoch(1500, 40, LENGTHS_TYPICAL);
    bursts = env.mem.bursts;
    swap_command();
    env.wait_cycles(300);
    ring_wait_check(bursts, what);
    expect_counter(CNT_EXPORTED, 0, what);
    epoch(1000, 40, LENGTHS_TYPICAL);
    request_swap();
    env.deferred_expected++;
    env.wait_cycles(20);
    expect_status(status_pending | status_busy | status_waiting,
                  status_pending | status_busy | status_waiting, what);
    env.wait_cycles(3000);
    expect_reg(reg_epoch, 1, what);
    ring_wait_check(bursts, what);
    expect_counter(CNT_DEFERRED, 1, what);

    // dropped once export is disabled, and the waiting swap commits
    env.write_enables(1'b0, 1'b1);
    dropped(0);
    wait_epoch(2, 20000);
    commit_seen(CLOSED_CLEAR);
    dropped(1);
    wait_idle(20000);
    expect_status(status_pending | status_busy | status_waiting, 0, "after the drops");
    expect_counter(CNT_DROPPED, 2, "after the drops");
    expect_counter(CNT_EXPORTED, 0, "after the drops");
    if (env.mem.bursts != bursts) env.fail("bursts written for an epoch of a ring of zero slots");
    reach("count zero");

    // count one: the ring cannot be freed
    what = "slot count one";
    ring_rewrite(reg_ring_count, 1, what);
    epoch(1000, 40, LENGTHS_TYPICAL);
    bursts = env.mem.bursts;
    swap_command();
    env.wait_cycles(300);
    ring_wait_check(bursts, what);
    write_expect(reg_consumer, 0, RESP_OKAY, "CONSUMER 0 with one slot");
    write_expect(reg_consumer, 1, RESP_SLVERR, "CONSUMER 1 with one slot");
    env.wait_cycles(2000);
    ring_wait_check(bursts, {what, ", consumer written"});
    env.write_enables(1'b0, 1'b1);
    dropped(2);
    wait_idle(20000);
    expect_counter(CNT_DROPPED, 3, "after the drop at one slot");
    if (env.mem.bursts != bursts) env.fail("bursts written for an epoch of a ring of one slot");
    reach("count one");

    // count two: exported
    ring_rewrite(reg_ring_count, 2, "slot count two");
    epoch(2000, 60, LENGTHS_TYPICAL);
    swap_command();
    item_export();
    expect_reg(reg_producer, 1, "PRODUCER after the first export at two slots");
    reach("count two");

    // indices reset by a count write and by a stride write
    ring_rewrite(reg_ring_count, 2, "slot count rewritten");
    epoch(2000, 60, LENGTHS_TYPICAL);
    swap_command();
    item_export();
    ring_rewrite(reg_slot_stride, env.slot_stride, "slot stride rewritten");
    epoch(2000, 60, LENGTHS_TYPICAL);
    swap_command();
    item_export();
    reach("indices reset");
    env.check_counters();
    pass(3, 100, "ring_below_two");
  endtask

  // export of the epoch closed last, into slot 0
  task item_export();
    sre_tb_export_case_t item;
    item = next_export(1'b0, 1'b0, 0, 1'b1);
    if (item.slot != 0) env.fail($sformatf("slot claim mirror at %0d, expected 0", item.slot));
    finish_export(item);
  endtask

  // ===========================================================================
  // axil_wstrb
  // ===========================================================================
  // s_axil_wstrb is ignored and every write is a full word. A new matrix set,
  // mode, epoch length, interrupt enable and arm bit are written with every
  // strobe pattern, including none, and read back whole. The armed set then
  // runs an epoch that is exported bit for bit against the model, which takes
  // every word whole.
  task axil_wstrb();
    sre_tb_matrix_t words;
    int unsigned    mode;
    int unsigned    length;
    int unsigned    value;
    int unsigned    status;
    int unsigned    mismatches;

    need("matrix words");
    need("control registers");

    set_rates(90, 50, 70);
    env.ring_count = 4;
    bring_up_export(env.random_matrix(), 0, 0, 3, 1'b1);
    make_pool(600, 50, 45);
    epoch(2000, 60, LENGTHS_TYPICAL);

    // matrices, strobes cycling through all sixteen patterns
    words = env.random_matrix();
    for (int i = 0; i < int'(env.matrix_words); i++) begin
      strobe_write(reg_matrix_base + 4 * i, words[i], 4'(i), RESP_OKAY, "matrix word");
      env.shadow_matrix[i] = words[i];
    end
    env.armed  = 1'b0;
    mismatches = 0;
    for (int i = 0; i < int'(env.matrix_words); i++) begin
      env.csr.read_ok(reg_matrix_base + 4 * i, value);
      if (value != words[i]) begin
        mismatches++;
        if (mismatches <= 4)
          env.fail($sformatf(
                   "matrix word %0d written with strobes %04b reads 0x%08h, 0x%08h written",
                   i,
                   4'(i),
                   value,
                   words[i]
                   ));
      end
    end
    if (mismatches == 0) reach("matrix words");

    // mode with byte 0 off, epoch length and enables with no strobe at all
    mode = field_put(2, mode_key) | field_put(1, mode_count) | field_put(1, mode_lambda);
    strobe_write(reg_cfg_mode, mode, 4'b1110, RESP_OKAY, "CFG_MODE");
    env.shadow_key_mode    = 2;
    env.shadow_count_mode  = 1;
    env.shadow_lambda_log2 = 1;
    expect_reg(reg_cfg_mode, mode, "CFG_MODE written with strobes 1110");
    length = rng.next32() | 32'h8000_0001;
    strobe_write(reg_cfg_epoch_len, length, 4'b0001, RESP_OKAY, "CFG_EPOCH_LEN");
    expect_reg(reg_cfg_epoch_len, length, "CFG_EPOCH_LEN written with strobes 0001");
    strobe_write(reg_cfg_epoch_len, 0, 4'b1000, RESP_OKAY, "CFG_EPOCH_LEN");
    expect_reg(reg_cfg_epoch_len, 0, "CFG_EPOCH_LEN cleared with strobes 1000");
    strobe_write(reg_irq_enable, 32'hF, 4'b0000, RESP_OKAY, "IRQ_ENABLE");
    expect_reg(reg_irq_enable, 32'hF, "IRQ_ENABLE written with no strobe");
    strobe_write(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error, 4'b0010,
                 RESP_OKAY, "IRQ_ENABLE");
    expect_reg(reg_irq_enable, irq_export_done | irq_data_error | irq_comp_error,
               "IRQ_ENABLE written with strobes 0010");
    strobe_write(reg_ctrl, env.ctrl_enables() | ctrl_arm, 4'b0000, RESP_OKAY, "CTRL");
    env.armed = 1'b1;
    env.csr.read_ok(reg_status, status);
    if ((status & status_armed) == 0)
      env.fail("STATUS.armed clear after an arm write with no strobe");
    else reach("control registers");

    // the armed set runs an epoch, exported against the model
    env.command_swap();
    epoch(3000, 100, LENGTHS_WIDE);
    env.check_counters();
    env.command_swap();
    env.finish(3, 150, "axil_wstrb");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual function bit has(string name);
    return name inside {"reset_held_valids", "claim_latch", "ring_below_two", "axil_wstrb"};
  endfunction

  virtual task run(string name);
    case (name)
      "reset_held_valids": reset_held_valids();
      "claim_latch":       claim_latch();
      "ring_below_two":    ring_below_two();
      "axil_wstrb":        axil_wstrb();
      default:             $fatal(1, "unknown test %s", name);
    endcase
  endtask
endclass
