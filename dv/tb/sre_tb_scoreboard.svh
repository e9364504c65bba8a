// =============================================================================
// sre_tb_scoreboard.svh : port monitor, operation log and response checks
// =============================================================================

typedef bit [31:0] sre_tb_matrix_t[304];

// configuration as seen by software, shadow or active
typedef struct {
  int             key_mode;
  int             count_mode;
  int             lambda_log2;
  int unsigned    epoch_length;
  sre_tb_matrix_t matrix;
} sre_tb_config_t;

// where a lazy swap was placed and why
typedef struct {
  int unsigned closed_epoch;
  bit          armed;
  int          ambiguous_writes;
  int          writes_before;
  int          queries_moved;
  int          queries_kept;
  bit          explained;
  longint      last_before_cycle;
  longint      first_after_cycle;
  longint      moved_lead;
} sre_tb_placement_t;

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
// Accepted records and queries and completed register writes are logged in
// acceptance order (a record before a query of the same cycle). In eager mode
// each entry goes to the reference model at once. In lazy mode the log is
// held until the test places the next epoch boundary by the record total of
// the closed epoch, so swaps that the design commits on its own can be
// replayed in the right place. Each query's expected response joins a queue
// that is compared bit for bit with the responses seen on m_axis_rsp.
class sre_tb_scoreboard;
  virtual sre_tb_stream_if #(384) rec_vif;
  virtual sre_tb_stream_if #(144) qry_vif;
  virtual sre_tb_stream_if #(128) rsp_vif;
  virtual sre_tb_axil_if axil_vif;
  virtual sre_tb_ctl_if ctl;

  typedef enum int {
    OP_RECORD,
    OP_QUERY,
    OP_CSR,
    OP_SWAP
  } op_kind_t;

  typedef struct {
    op_kind_t    kind;
    bit [383:0]  data;
    int unsigned address;
    int          key_mode;
    int          count_mode;
    longint      cycle;
    longint      number;
  } op_t;

  typedef struct {
    longint unsigned records;
    longint unsigned filtered;
    longint unsigned bytes;
    longint unsigned queries;
    int              key_mode;
    int              count_mode;
  } epoch_stats_t;


  bit                        lazy;
  op_t                       log                   [$];
  bit                [127:0] expected              [$];
  bit                [127:0] seen                  [$];
  epoch_stats_t              stats[int unsigned];
  int unsigned               epoch;

  // expected response of every tag, kept for coverage counts of the tests
  bit                [127:0] expected_of_tag[bit        [15:0]];

  longint                    records_accepted;
  longint                    queries_accepted;
  longint                    queries_fed;
  longint                    responses_seen;
  longint                    responses_checked;
  longint                    responses_found;
  longint                    responses_flagged;
  longint                    csr_writes;
  longint                    record_ready_low;
  longint                    record_cycles;
  int unsigned               errors;
  int unsigned               max_errors                          = 10;

  // matrix words of the design's size
  int unsigned               matrix_words                        = 304;

  // ---------------------------------------------------------------------------
  // Configuration mirror, driven by the logged register writes
  // ---------------------------------------------------------------------------
  sre_tb_config_t            shadow;
  sre_tb_config_t            active;
  bit                        armed;
  int unsigned               generation;
  bit                        export_enable;
  bit                        light_enable;

  // cycles either side of a boundary in which a register write may have
  // landed before or after the commit
  int unsigned               boundary_slack                      = 16;

  // Latest rise of irq, and the rise that announced the commit being placed
  // (-1 when unknown). The commit cycle is at or before that rise, so nothing
  // taken from then on can belong to the closed epoch.
  longint                    irq_rise_cycle                      = -1;
  longint                    commit_bound                        = -1;
  local bit                  irq_last;

  // ---------------------------------------------------------------------------
  // Record rate window
  // ---------------------------------------------------------------------------
  bit                        rate_on;
  int unsigned               rate_need                           = 15;
  longint                    rate_cycles;
  longint                    rate_records;
  longint                    rate_queries;
  longint                    rate_gaps;
  longint                    rate_lost;
  longint                    rate_violations;
  int unsigned               rate_worst;
  local bit          [ 15:0] rate_history;
  local int unsigned         rate_filled;

  local longint              last_query_cycle                    = -1000;
  local longint              last_fed_record_cycle;
  local longint              op_number;
  local bit                  rsp_waiting;
  local bit                  in_reset;
  local bit          [127:0] rsp_held;

  // register write seen on the bus, logged at its address and data handshake
  local bit                  aw_taken;
  local bit                  w_taken;
  local bit          [ 11:0] aw_address;
  local bit          [ 31:0] w_data;
  local bit                  write_logged;
  local longint              write_number;

  function new(virtual sre_tb_stream_if #(384) rec_vif, virtual sre_tb_stream_if #(144) qry_vif,
               virtual sre_tb_stream_if #(128) rsp_vif, virtual sre_tb_ctl_if ctl);
    this.rec_vif = rec_vif;
    this.qry_vif = qry_vif;
    this.rsp_vif = rsp_vif;
    this.ctl = ctl;
    lazy = 1'b0;
    config_reset();
  endfunction

  function void fail(string text);
    errors++;
    $display("ERROR [%0d] %s", ctl.cycle, text);
    if (errors >= max_errors) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  function void reset_model(int key_mode, int count_mode);
    sre_model_reset();
    log.delete();
    expected.delete();
    seen.delete();
    stats.delete();
    expected_of_tag.delete();
    epoch = 0;
    config_reset();
    start_epoch(key_mode, count_mode);
  endfunction

  local function void config_reset();
    shadow.key_mode     = 0;
    shadow.count_mode   = 0;
    shadow.lambda_log2  = 3;
    shadow.epoch_length = 0;
    foreach (shadow.matrix[i]) shadow.matrix[i] = '0;
    active        = shadow;
    armed         = 1'b0;
    generation    = 0;
    export_enable = 1'b0;
    light_enable  = 1'b0;
  endfunction

  local function void start_epoch(int key_mode, int count_mode);
    epoch_stats_t fresh;
    fresh.records    = 0;
    fresh.filtered   = 0;
    fresh.bytes      = 0;
    fresh.queries    = 0;
    fresh.key_mode   = key_mode;
    fresh.count_mode = count_mode;
    stats[epoch]     = fresh;
  endfunction

  // register write as the mirror sees it, the same rules as the model
  local function void mirror_write(int unsigned address, int unsigned data);
    int unsigned offset;
    if (address == reg_cfg_mode) begin
      shadow.key_mode    = int'(field_get(data, mode_key));
      shadow.count_mode  = int'(field_get(data, mode_count));
      shadow.lambda_log2 = int'(field_get(data, mode_lambda));
      if (shadow.lambda_log2 < 1) shadow.lambda_log2 = 1;
      if (shadow.lambda_log2 > 5) shadow.lambda_log2 = 5;
      armed = 1'b0;
    end else if (address == reg_cfg_epoch_len) begin
      shadow.epoch_length = data;
      armed = 1'b0;
    end else if (address >= reg_matrix_base && address < reg_matrix_base + 4 * matrix_words) begin
      offset = (address - reg_matrix_base) / 4;
      shadow.matrix[offset] = data;
      armed = 1'b0;
    end else if (address == reg_ctrl) begin
      if ((data & ctrl_arm) != 0) armed = 1'b1;
      export_enable = (data & ctrl_export_enable) != 0;
      light_enable  = (data & ctrl_light_enable) != 0;
    end
  endfunction

  local function void feed(op_t op);
    bit [127:0] response;
    case (op.kind)
      OP_RECORD: begin
        sre_model_record(op.data);
        stats[epoch].records++;
        last_fed_record_cycle = op.cycle;
        if (!record_counted(op.data, stats[epoch].key_mode)) stats[epoch].filtered++;
        else stats[epoch].bytes += 64'(record_length(op.data));
      end
      OP_QUERY: begin
        sre_model_query(op.data[143:0], response);
        stats[epoch].queries++;
        queries_fed++;
        expected.push_back(response);
        expected_of_tag[op.data[143:128]] = response;
        compare_responses();
      end
      OP_CSR: begin
        sre_model_csr_write(op.address, op.data[31:0]);
        mirror_write(op.address, op.data[31:0]);
      end
      OP_SWAP: begin
        sre_model_swap();
        epoch++;
        if (armed) begin
          active = shadow;
          generation = (generation + 1) & 32'hFFFF;
          armed = 1'b0;
        end
        if (sre_model_epoch() != epoch)
          fail($sformatf("model epoch %0d after swap, expected %0d", sre_model_epoch(), epoch));
        if (op.key_mode < 0) start_epoch(active.key_mode, active.count_mode);
        else start_epoch(op.key_mode, op.count_mode);
      end
      default: ;
    endcase
  endfunction

  local function void append(op_t op);
    op.cycle  = ctl.cycle;
    op.number = op_number++;
    if (lazy) log.push_back(op);
    else feed(op);
  endfunction

  // Write completed through the register driver. In lazy mode with the bus
  // watched, the monitor has logged it at its handshake instead.
  function void csr_write(int unsigned address, int unsigned data);
    op_t op;
    csr_writes++;
    if (lazy && axil_vif != null) return;
    op.kind = OP_CSR;
    op.address = address;
    op.data = 384'(data);
    append(op);
  endfunction

  // a committed command swap, placed after everything accepted so far
  function void swap(int key_mode, int count_mode);
    op_t op;
    op.kind = OP_SWAP;
    op.key_mode = key_mode;
    op.count_mode = count_mode;
    append(op);
  endfunction

  // A swap committed by the design after the given record total of the
  // current epoch. Queries logged between that record and the next one are
  // placed in the new epoch.
  function void place_swap(longint unsigned closed_records, int key_mode, int count_mode);
    op_t op;
    while (log.size() > 0 && stats[epoch].records < closed_records) feed(log.pop_front());
    while (log.size() > 0 && log[0].kind == OP_CSR) feed(log.pop_front());
    if (stats[epoch].records != closed_records)
      fail($sformatf(
           "epoch %0d closed after %0d records, only %0d logged",
           epoch,
           closed_records,
           stats[epoch].records
           ));
    op.kind = OP_SWAP;
    op.key_mode = key_mode;
    op.count_mode = count_mode;
    feed(op);
  endfunction

  // ---------------------------------------------------------------------------
  // Lazy placement of a commit
  // ---------------------------------------------------------------------------
  // Places the swap after the closed epoch's last record. A query between that
  // record and the next one goes to the epoch named by its response, so the
  // task waits for that response. A register write logged within
  // boundary_slack cycles of the boundary may have landed on either side. It
  // is put where the design's evidence says (armed_seen is 1 when the
  // generation moved at the commit, 0 when it did not, -1 when unknown),
  // keeping the writes in order and as close to their logged cycles as
  // possible.
  task place_commit(longint unsigned closed_records, int armed_seen,
                    output sre_tb_placement_t placed);
    op_t         held_writes    [$];
    op_t         moved_queries  [$];
    op_t         op;
    int          last_old;
    int          first_new;
    int          answered;
    bit          past_first_new;
    longint      old_cycle;
    longint      new_cycle;
    longint      count;
    int          index;
    int          split;
    int          best;
    bit          state;
    int unsigned old_epoch;

    old_epoch               = epoch;
    placed.closed_epoch     = old_epoch;
    placed.ambiguous_writes = 0;
    placed.writes_before    = 0;
    placed.queries_moved    = 0;
    placed.queries_kept     = 0;
    placed.explained        = 1'b1;
    placed.moved_lead       = -1;

    // last record of the closed epoch and first record of the next
    count                   = longint'(stats[epoch].records);
    last_old                = -1;
    if (count > longint'(closed_records))
      fail($sformatf(
           "epoch %0d closed after %0d records, %0d already given to the model",
           epoch,
           closed_records,
           count
           ));
    for (index = 0; index < log.size() && count < longint'(closed_records); index++)
      if (log[index].kind == OP_RECORD) begin
        count++;
        last_old = index;
      end
    if (count != longint'(closed_records))
      fail($sformatf(
           "epoch %0d closed after %0d records, only %0d logged", epoch, closed_records, count));
    first_new = -1;
    for (index = last_old + 1; index < log.size(); index++)
      if (log[index].kind == OP_RECORD) begin
        first_new = index;
        break;
      end
    old_cycle = last_old >= 0 ? log[last_old].cycle : last_fed_record_cycle;
    new_cycle = first_new >= 0 ? log[first_new].cycle : ctl.cycle;
    if (commit_bound >= 0 && last_old >= 0 && old_cycle >= commit_bound)
      fail($sformatf(
           "record taken in cycle %0d counted in epoch %0d, whose commit raised irq in cycle %0d",
           old_cycle,
           epoch,
           commit_bound
           ));

    // closed epoch, writes near the boundary held back
    for (index = 0; index <= last_old; index++) begin
      op = log.pop_front();
      if (op.kind == OP_CSR && op.cycle + longint'(boundary_slack) >= old_cycle)
        held_writes.push_back(op);
      else feed(op);
    end

    // entries up to the next record and writes just after it
    index = 0;
    past_first_new = 1'b0;
    while (index < log.size()) begin
      op = log[index];
      if (op.kind == OP_RECORD) begin
        if (op.cycle > new_cycle + longint'(boundary_slack)) break;
        past_first_new = 1'b1;
        index++;
      end else if (op.kind == OP_CSR) begin
        if (op.cycle > new_cycle + longint'(boundary_slack)) break;
        held_writes.push_back(op);
        log.delete(index);
      end else if (op.kind == OP_QUERY && !past_first_new) begin
        wait_response(queries_fed + longint'(moved_queries.size()), answered);
        if (answered == int'(old_epoch) && moved_queries.size() == 0) begin
          if (commit_bound >= 0 && op.cycle >= commit_bound)
            fail($sformatf(
                 "query tag %04h taken in cycle %0d answered in epoch %0d, whose commit raised irq in cycle %0d",
                 op.data[143:128],
                 op.cycle,
                 old_epoch,
                 commit_bound
                 ));
          feed(op);
          placed.queries_kept++;
        end else begin
          if (commit_bound >= 0 && placed.moved_lead < 0)
            placed.moved_lead = commit_bound - op.cycle;
          if (answered != int'(old_epoch + 1))
            fail($sformatf(
                 "query tag %04h around the commit closing epoch %0d answered in epoch %0d",
                 op.data[143:128],
                 old_epoch,
                 answered
                 ));
          moved_queries.push_back(op);
        end
        log.delete(index);
      end else begin
        index++;
      end
    end

    // writes on either side of the commit
    placed.ambiguous_writes = held_writes.size();
    split = 0;
    foreach (held_writes[i]) if (held_writes[i].cycle <= old_cycle + 1) split = i + 1;
    if (armed_seen >= 0) begin
      best = -1;
      for (int distance = 0; distance <= held_writes.size() && best < 0; distance++) begin
        for (int sign = 0; sign < 2 && best < 0; sign++) begin
          int candidate;
          candidate = sign == 0 ? split - distance : split + distance;
          if (candidate < 0 || candidate > held_writes.size()) continue;
          state = armed_after(held_writes, candidate);
          if (state == armed_seen[0]) best = candidate;
        end
      end
      if (best < 0) begin
        placed.explained = 1'b0;
        fail($sformatf(
             "commit closing epoch %0d was %0s, which no order of the %0d writes around it explains",
             old_epoch,
             armed_seen != 0 ? "armed" : "not armed",
             held_writes.size()
             ));
      end else begin
        split = best;
      end
    end
    placed.writes_before     = split;
    placed.last_before_cycle = split > 0 ? held_writes[split-1].cycle : -1;
    placed.first_after_cycle = split < held_writes.size() ? held_writes[split].cycle : -1;
    for (int i = 0; i < split; i++) feed(held_writes[i]);
    placed.armed = armed;
    op.kind      = OP_SWAP;
    op.key_mode  = -1;
    feed(op);
    foreach (moved_queries[i]) feed(moved_queries[i]);
    placed.queries_moved = moved_queries.size();
    for (int i = split; i < held_writes.size(); i++) feed(held_writes[i]);
    commit_bound = -1;
  endtask

  // arm bit at the commit with the first count held writes before it
  local function bit armed_after(op_t writes[$], int count);
    bit state;
    state = armed;
    for (int i = 0; i < count; i++) begin
      if (writes[i].address == reg_ctrl) begin
        if ((writes[i].data[31:0] & ctrl_arm) != 0) state = 1'b1;
      end else if (writes[i].address == reg_cfg_mode || writes[i].address == reg_cfg_epoch_len ||
                   (writes[i].address >= reg_matrix_base &&
                    writes[i].address < reg_matrix_base + 4 * matrix_words)) begin
        state = 1'b0;
      end
    end
    return state;
  endfunction

  // epoch field of the response to query number n, once it has been seen
  local task wait_response(longint number, output int answered);
    int unsigned waited;
    waited = 0;
    while (responses_seen <= number) begin
      @(posedge ctl.clk);
      if (++waited > 50000) begin
        fail($sformatf("no response to query %0d for %0d cycles", number, waited));
        answered = -1;
        return;
      end
    end
    answered = int'(seen[number-responses_checked][95:64]);
  endtask

  // gives every logged entry to the model
  function void flush();
    while (log.size() > 0) feed(log.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  local function void compare_responses();
    while (expected.size() > 0 && seen.size() > 0) begin
      bit [127:0] want;
      bit [127:0] got;
      want = expected.pop_front();
      got  = seen.pop_front();
      responses_checked++;
      if (want[56]) responses_found++;
      if (want[57]) responses_flagged++;
      if (want !== got)
        fail($sformatf(
             "response %0d: expected tag %04h est %0d found %0d flag %0d mode %0d epoch %0d gen %0d (%032h), seen tag %04h est %0d found %0d flag %0d mode %0d epoch %0d gen %0d (%032h)",
             responses_checked - 1,
             want[15:0],
             want[55:16],
             want[56],
             want[57],
             want[58],
             want[95:64],
             want[111:96],
             want,
             got[15:0],
             got[55:16],
             got[56],
             got[57],
             got[58],
             got[95:64],
             got[111:96],
             got
             ));
    end
  endfunction

  function longint outstanding_queries();
    return queries_accepted - responses_seen;
  endfunction

  // ---------------------------------------------------------------------------
  // Record rate window
  // ---------------------------------------------------------------------------
  // From rate_start on, every cycle counts toward the rate, and once 16 cycles
  // have passed every run of 16 cycles must hold at least need record
  // handshakes. The record source must offer a beat in every cycle of the
  // window, and a cycle without one is counted as a gap.
  function void rate_start(int unsigned need);
    rate_on         = 1'b1;
    rate_need       = need;
    rate_cycles     = 0;
    rate_records    = 0;
    rate_queries    = 0;
    rate_gaps       = 0;
    rate_lost       = 0;
    rate_violations = 0;
    rate_worst      = 16;
    rate_history    = '0;
    rate_filled     = 0;
  endfunction

  function void rate_stop();
    rate_on = 1'b0;
  endfunction

  local function void rate_sample(bit record_taken, bit query_taken);
    int unsigned in_window;
    rate_cycles++;
    if (record_taken) rate_records++;
    if (query_taken) rate_queries++;
    if (!rec_vif.tvalid) rate_gaps++;
    else if (!rec_vif.tready) rate_lost++;
    rate_history = {rate_history[14:0], record_taken};
    if (rate_filled < 16) rate_filled++;
    if (rate_filled < 16) return;
    in_window = $countones(rate_history);
    if (in_window < rate_worst) rate_worst = in_window;
    if (in_window < rate_need) begin
      rate_violations++;
      if (rate_violations <= 3)
        fail($sformatf(
             "only %0d record handshakes in the 16 cycles up to this one, %0d needed",
             in_window,
             rate_need
             ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  task run();
    forever begin
      bit record_taken;
      bit query_taken;
      @(posedge ctl.clk);
      // outputs are checked once reset has been sampled
      if (!ctl.rst_n) begin
        if (in_reset && (rec_vif.tready !== 1'b0 || qry_vif.tready !== 1'b0))
          fail("stream port ready during reset");
        if (in_reset && rsp_vif.tvalid !== 1'b0) fail("m_axis_rsp_tvalid during reset");
        rsp_waiting = 1'b0;
        in_reset = 1'b1;
        aw_taken = 1'b0;
        w_taken = 1'b0;
        write_logged = 1'b0;
        continue;
      end
      in_reset = 1'b0;

      // response channel stability
      if (rsp_waiting) begin
        if (!rsp_vif.tvalid) fail("m_axis_rsp_tvalid dropped before tready");
        else if (rsp_vif.tdata !== rsp_held) fail("m_axis_rsp_tdata changed before tready");
      end
      rsp_waiting = rsp_vif.tvalid && !rsp_vif.tready;
      rsp_held = rsp_vif.tdata;

      // record port ready, counted from the first record on
      if (records_accepted > 0) begin
        record_cycles++;
        if (!rec_vif.tready) record_ready_low++;
      end

      // record before query of the same cycle
      record_taken = rec_vif.tvalid && rec_vif.tready;
      query_taken  = qry_vif.tvalid && qry_vif.tready;
      if (record_taken) begin
        op_t op;
        op.kind = OP_RECORD;
        op.data = rec_vif.tdata;
        records_accepted++;
        append(op);
      end
      if (query_taken) begin
        op_t op;
        if (ctl.cycle - last_query_cycle < 16)
          fail($sformatf(
               "query accepted %0d cycles after the previous one", ctl.cycle - last_query_cycle));
        if (outstanding_queries() >= 4) fail("query accepted without a free response credit");
        last_query_cycle = ctl.cycle;
        op.kind = OP_QUERY;
        op.data = 384'(qry_vif.tdata);
        queries_accepted++;
        append(op);
      end
      if (rsp_vif.tvalid && rsp_vif.tready) begin
        if (responses_seen >= queries_accepted) fail("response without a query");
        responses_seen++;
        seen.push_back(rsp_vif.tdata);
        compare_responses();
      end
      if (rate_on) rate_sample(record_taken, query_taken);
      if (ctl.irq === 1'b1 && !irq_last) irq_rise_cycle = ctl.cycle;
      irq_last = ctl.irq === 1'b1;
      if (axil_vif != null) watch_writes();
    end
  endtask

  // In lazy mode a register write is logged in the cycle its address and data
  // have both been taken, which is where it lands. A write answered with an
  // error changed nothing and leaves the log again.
  local function void watch_writes();
    if (axil_vif.awvalid && axil_vif.awready) begin
      aw_taken   = 1'b1;
      aw_address = axil_vif.awaddr;
    end
    if (axil_vif.wvalid && axil_vif.wready) begin
      w_taken = 1'b1;
      w_data  = axil_vif.wdata;
    end
    if (aw_taken && w_taken) begin
      aw_taken = 1'b0;
      w_taken  = 1'b0;
      if (lazy) begin
        op_t op;
        op.kind      = OP_CSR;
        op.address   = 32'(aw_address);
        op.data      = 384'(w_data);
        write_number = op_number;
        write_logged = 1'b1;
        append(op);
      end
    end
    if (axil_vif.bvalid && axil_vif.bready) begin
      if (write_logged && axil_vif.bresp != 2'b00) begin
        int found;
        found = -1;
        foreach (log[i]) if (log[i].kind == OP_CSR && log[i].number == write_number) found = i;
        if (found >= 0) log.delete(found);
        else fail("register write answered with an error after the model had it");
      end
      write_logged = 1'b0;
    end
  endfunction

  // every accepted query answered and compared
  function void final_check();
    flush();
    compare_responses();
    if (expected.size() != 0) fail($sformatf("%0d responses missing", expected.size()));
    if (seen.size() != 0) fail($sformatf("%0d responses unexplained", seen.size()));
    if (responses_checked != queries_accepted)
      fail($sformatf("%0d responses checked for %0d queries", responses_checked, queries_accepted));

    // each query may take the record port one cycle of ready, and nothing else
    if (record_ready_low > queries_accepted)
      fail($sformatf(
           "record port not ready in %0d of %0d cycles with %0d queries",
           record_ready_low,
           record_cycles,
           queries_accepted
           ));
  endfunction
endclass
