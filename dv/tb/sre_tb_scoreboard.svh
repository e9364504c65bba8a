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
  longint      request_cycle;
  longint      commit_cycle;
  bit          commit_exact;
  bit          commit_predicted;
  bit          waited;
  bit          export_enable;
  bit          light_enable;
} sre_tb_placement_t;

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
// Accepted records and queries and completed register writes are logged in
// acceptance order (a record before a query of the same cycle). In eager mode
// each entry goes to the reference model at once. In lazy mode the log is
// held until the environment places the next commit, so swaps that the
// design commits on its own are replayed in the cycle that the timer, the
// swap commands and the export of the other bank give them. Each query's
// expected response joins a queue that is compared bit for bit with the
// responses seen on m_axis_rsp.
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


  bit                           lazy;
  op_t                          log                   [$];
  bit                   [127:0] expected              [$];
  bit                   [127:0] seen                  [$];
  epoch_stats_t                 stats[int unsigned];
  int unsigned                  epoch;

  // expected response of every tag, kept for coverage counts of the tests
  bit                   [127:0] expected_of_tag[bit        [15:0]];

  longint                       records_accepted;
  longint                       queries_accepted;
  longint                       queries_fed;
  longint                       responses_seen;
  longint                       responses_checked;
  longint                       responses_found;
  longint                       responses_flagged;
  longint                       csr_writes;
  longint                       misaligned_writes;
  longint                       record_ready_low;
  longint                       record_cycles;
  int unsigned                  errors;
  int unsigned                  max_errors                          = 10;

  // matrix words of the design's size
  int unsigned                  matrix_words                        = 304;

  // ---------------------------------------------------------------------------
  // Configuration mirror, driven by the logged register writes
  // ---------------------------------------------------------------------------
  sre_tb_config_t               shadow;
  sre_tb_config_t               active;
  bit                           armed;
  int unsigned                  generation;
  bit                           export_enable;
  bit                           light_enable;

  // ---------------------------------------------------------------------------
  // Commit timing
  // ---------------------------------------------------------------------------
  virtual sre_tb_axi_if         axi_vif;
  bit                   [ 63:0] comp_base                           = '0;
  int unsigned                  ring_count                          = 0;
  int unsigned                  light_words                         = 8192;

  // The bank of an export is free a few cycles after the completion response,
  // and a dropped bank once its clear has swept every light word. Both are
  // left open by the specification, so a request this close to either may
  // find the bank free or not.
  int unsigned                  free_margin                         = 32;

  // a record or query is stamped up to this many cycles after its handshake
  int unsigned                  stamp_delay                         = 2;

  // commit that opened the current epoch, -1 when unknown
  longint                       last_commit                         = -1;
  bit                           last_export;

  // swap commands by the cycle they are carried out in
  longint                       command_requests      [$];

  // completion responses, and commits shown by a held CLOSED read
  longint                       completion_responses  [$];
  longint                       held_commits          [$];

  // latest rise of irq, and the commit it shows (-1 when unknown)
  longint                       irq_rise_cycle                      = -1;
  longint                       irq_commit                          = -1;
  local bit                     irq_last;

  local bit                     completion_flags      [$];
  local bit                     read_open;
  local bit             [ 11:0] read_address;
  local longint                 read_cycle;

  // ---------------------------------------------------------------------------
  // Record rate window
  // ---------------------------------------------------------------------------
  bit                           rate_on;
  int unsigned                  rate_need                           = 15;
  longint                       rate_cycles;
  longint                       rate_records;
  longint                       rate_queries;
  longint                       rate_gaps;
  longint                       rate_lost;
  longint                       rate_violations;
  int unsigned                  rate_worst;
  local bit             [ 15:0] rate_history;
  local int unsigned            rate_filled;

  local longint                 last_query_cycle                    = -1000;
  local longint                 last_fed_record_cycle;
  local longint                 op_number;
  local bit                     rsp_waiting;
  local bit                     in_reset;
  local bit             [127:0] rsp_held;

  // register write seen on the bus, logged at its address and data handshake
  local bit                     aw_taken;
  local bit                     w_taken;
  local bit             [ 11:0] aw_address;
  local bit             [ 31:0] w_data;
  local bit                     write_logged;
  local longint                 write_number;
  local bit                     write_misaligned;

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
    command_requests.delete();
    completion_responses.delete();
    held_commits.delete();
    epoch       = 0;
    last_commit = -1;
    irq_commit  = -1;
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
    if (address[1:0] != 2'b00) return;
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
  // The commit cycle is predicted from the epoch's first swap request and the
  // state of the other bank, and checked against the cycle that a held CLOSED
  // read or the rise of irq shows. Register writes are placed by the cycle in
  // which they were carried out. The design's record total and response
  // epochs decide only for records and queries stamped within stamp_delay
  // cycles of the commit, and the generation (armed_seen, -1 when unknown)
  // decides only for a shadow write that meets a waiting swap or a commit
  // whose cycle is unknown.
  task place_commit(longint unsigned closed_records, int armed_seen,
                    output sre_tb_placement_t placed);
    op_t         writes       [$];
    op_t         moved_queries[$];
    op_t         op;
    int          side         [$];
    int          last_old;
    int          first_new;
    int          answered;
    int          index;
    int          first_free;
    int          last_fixed;
    int          split;
    int          best;
    int          bank;
    longint      count;
    longint      old_cycle;
    longint      new_cycle;
    longint      request;
    longint      observed;
    longint      commit;
    longint      low;
    longint      high;
    longint      horizon;
    longint      free_from;
    longint      free_by;
    bit          waited;
    int unsigned old_epoch;

    old_epoch                = epoch;
    placed.closed_epoch      = old_epoch;
    placed.ambiguous_writes  = 0;
    placed.writes_before     = 0;
    placed.queries_moved     = 0;
    placed.queries_kept      = 0;
    placed.explained         = 1'b1;
    placed.moved_lead        = -1;
    placed.request_cycle     = -1;
    placed.commit_cycle      = -1;
    placed.commit_exact      = 1'b0;
    placed.commit_predicted  = 1'b0;
    placed.waited            = 1'b0;
    placed.last_before_cycle = -1;
    placed.first_after_cycle = -1;

    // last record of the closed epoch and first record of the next
    count                    = longint'(stats[epoch].records);
    last_old                 = -1;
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
    new_cycle = first_new >= 0 ? log[first_new].cycle : -1;

    // first request of the epoch
    request   = -1;
    if (last_commit >= 0) begin
      if (active.epoch_length > 2) request = last_commit + longint'(active.epoch_length) - 2;
      else if (active.epoch_length != 0) request = last_commit;
      while (command_requests.size() > 0 && command_requests[0] < last_commit) begin
        void'(command_requests.pop_front());
      end
      if (command_requests.size() > 0 && (request < 0 || command_requests[0] < request))
        request = command_requests[0];
      if (request < 0)
        fail($sformatf(
             "epoch %0d opened in cycle %0d closed without a timer or command request",
             old_epoch,
             last_commit
             ));
    end
    placed.request_cycle = request;

    // other bank: 0 busy at the request, 1 free, -1 either
    free_from = -1;
    free_by = -1;
    if (last_commit >= 0) begin
      if (last_export) begin
        free_from = ctl.cycle + 1;
        foreach (completion_responses[i])
        if (completion_responses[i] > last_commit + 16) begin
          free_from = completion_responses[i] + 1;
          free_by   = completion_responses[i] + longint'(free_margin);
          break;
        end
      end else begin
        free_from = last_commit + 17;
        free_by   = last_commit + 16 + longint'(light_words) + longint'(free_margin);
      end
    end
    bank = -1;
    if (request >= 0 && free_from >= 0) begin
      if (request < free_from) bank = 0;
      else if (free_by >= 0 && request >= free_by) bank = 1;
    end

    // commit cycle, seen or predicted
    observed = -1;
    if (held_commits.size() > 0) observed = held_commits[held_commits.size()-1];
    if (irq_commit >= 0) begin
      if (observed >= 0 && irq_commit != observed)
        fail($sformatf(
             "irq rose in cycle %0d for the commit that a held CLOSED read places in cycle %0d",
             irq_commit + 2,
             observed
             ));
      if (observed < 0) observed = irq_commit;
    end
    if (observed >= 0 && last_commit >= 0 && observed <= last_commit) begin
      fail($sformatf(
           "commit closing epoch %0d seen in cycle %0d, not after the commit in cycle %0d",
           old_epoch,
           observed,
           last_commit
           ));
      observed = -1;
    end
    commit = -1;
    waited = 1'b0;
    if (observed >= 0) begin
      commit = observed;
      if (request >= 0) begin
        waited = commit != request + 2;
        if (commit < request + 2)
          fail($sformatf(
               "commit closing epoch %0d in cycle %0d, before its request in cycle %0d plus two",
               old_epoch,
               commit,
               request
               ));
        else if (bank == 1 && waited)
          fail($sformatf(
               "request in cycle %0d found the other bank free (completion answered in cycle %0d) and committed in cycle %0d, expected %0d",
               request,
               free_from - 1,
               commit,
               request + 2
               ));
        else if (bank == 0 && !waited)
          fail($sformatf(
               "request in cycle %0d committed in cycle %0d while the other bank was busy until at least cycle %0d",
               request,
               commit,
               free_from
               ));
        else if (waited && commit < free_from + 2)
          fail($sformatf(
               "waiting swap committed in cycle %0d, before the other bank could be free in cycle %0d",
               commit,
               free_from
               ));
        else if (waited && free_by >= 0 && commit > (request < free_by ? free_by : request + 1) + 2)
          fail($sformatf(
               "waiting swap requested in cycle %0d committed in cycle %0d, the other bank was free by cycle %0d",
               request,
               commit,
               free_by
               ));
      end
    end else if (bank == 1) begin
      commit = request + 2;
      placed.commit_predicted = 1'b1;
    end

    // bounds of an unknown commit cycle
    if (commit >= 0) begin
      low  = commit;
      high = commit;
    end else begin
      low  = old_cycle + 1;
      high = new_cycle >= 0 ? new_cycle + longint'(stamp_delay) : ctl.cycle;
      if (request >= 0 && low < request + 2) low = request + 2;
      if (request >= 0 && free_from >= 0 && low < free_from + 2 && bank == 0) low = free_from + 2;
      if (request >= 0 && free_by >= 0 && high > (request < free_by ? free_by : request + 1) + 2)
        high = (request < free_by ? free_by : request + 1) + 2;
    end
    placed.commit_cycle = commit;
    placed.commit_exact = commit >= 0;
    placed.waited       = waited;

    // records stamped on the right side of the commit
    if (commit >= 0 && old_cycle >= commit)
      fail($sformatf(
           "record taken in cycle %0d counted in epoch %0d, which closed in cycle %0d",
           old_cycle,
           old_epoch,
           commit
           ));
    if (commit >= 0 && new_cycle >= 0 && new_cycle + longint'(stamp_delay) < commit)
      fail($sformatf(
           "record taken in cycle %0d counted in epoch %0d, which opened in cycle %0d",
           new_cycle,
           old_epoch + 1,
           commit
           ));

    // writes that may have been carried out before the commit
    horizon = high + 2;
    index   = 0;
    while (index < log.size()) begin
      if (log[index].cycle > horizon) break;
      if (log[index].kind == OP_CSR) begin
        writes.push_back(log[index]);
        log.delete(index);
        if (last_old >= index) last_old--;
        if (first_new > index) first_new--;
      end else begin
        index++;
      end
    end
    foreach (writes[i]) begin
      side.push_back(write_side(writes[i], low, waited || commit < 0) == write_side(
                     writes[i], high, waited || commit < 0) ? write_side(
                     writes[i], low, waited || commit < 0) : -1);
      if (writes[i].cycle + 2 + 16 >= low && writes[i].cycle + 2 <= high + 16)
        placed.ambiguous_writes++;
    end

    // closed epoch
    for (index = 0; index <= last_old; index++) feed(log.pop_front());

    // queries between the epochs' records, by the epoch that answered them
    index = 0;
    while (index < log.size() && log[index].kind != OP_RECORD) begin
      op = log[index];
      if (op.kind != OP_QUERY) begin
        index++;
        continue;
      end
      wait_response(queries_fed + longint'(moved_queries.size()), answered);
      if (answered == int'(old_epoch) && moved_queries.size() == 0) begin
        if (commit >= 0 && op.cycle >= commit)
          fail($sformatf(
               "query tag %04h taken in cycle %0d answered in epoch %0d, which closed in cycle %0d",
               op.data[143:128],
               op.cycle,
               old_epoch,
               commit
               ));
        feed(op);
        placed.queries_kept++;
      end else begin
        if (placed.moved_lead < 0) placed.moved_lead = high - op.cycle;
        if (answered != int'(old_epoch + 1))
          fail($sformatf(
               "query tag %04h around the commit closing epoch %0d answered in epoch %0d",
               op.data[143:128],
               old_epoch,
               answered
               ));
        else if (commit >= 0 && op.cycle + longint'(stamp_delay) < commit)
          fail($sformatf(
               "query tag %04h taken in cycle %0d answered in epoch %0d, which opened in cycle %0d",
               op.data[143:128],
               op.cycle,
               old_epoch + 1,
               commit
               ));
        moved_queries.push_back(op);
      end
      log.delete(index);
    end

    // writes before the commit, and the arm bit they leave
    first_free = 0;
    last_fixed = writes.size();
    foreach (side[i]) begin
      if (side[i] == 1) first_free = i + 1;
      if (side[i] == 0 && last_fixed == writes.size()) last_fixed = i;
    end
    if (first_free > last_fixed) begin
      fail($sformatf(
           "writes around the commit closing epoch %0d were carried out out of order", old_epoch));
      last_fixed = first_free;
    end
    split = first_free;
    if (armed_seen >= 0 && armed_after(writes, split) != armed_seen[0]) begin
      best = -1;
      for (int candidate = first_free; candidate <= last_fixed && best < 0; candidate++) begin
        if (armed_after(writes, candidate) == armed_seen[0]) best = candidate;
      end
      if (best < 0) begin
        placed.explained = 1'b0;
        fail($sformatf(
             "commit closing epoch %0d in cycle %0s was %0s, but the writes carried out before it leave the arm bit %0s",
             old_epoch,
             commit >= 0 ? $sformatf(
                 "%0d", commit
             ) : $sformatf(
                 "%0d to %0d", low, high
             ),
             armed_seen != 0 ? "armed" : "not armed",
             armed_seen != 0 ? "clear" : "set"
             ));
      end else begin
        split = best;
      end
    end
    placed.writes_before     = split;
    placed.last_before_cycle = split > 0 ? writes[split-1].cycle : -1;
    placed.first_after_cycle = split < writes.size() ? writes[split].cycle : -1;
    for (int i = 0; i < split; i++) feed(writes[i]);

    // commit, then the new epoch's boundary queries and later writes
    placed.armed = armed;
    op.kind      = OP_SWAP;
    op.key_mode  = -1;
    feed(op);
    foreach (moved_queries[i]) feed(moved_queries[i]);
    placed.queries_moved = moved_queries.size();
    for (int i = writes.size() - 1; i >= split; i--) log.push_front(writes[i]);

    // Writes carried out up to the hand-over, 16 cycles after the commit, go
    // to the model now. The next commit waits for the hand-over bank, so none
    // of them can belong to it, and the enables are then those of the
    // hand-over.
    while (ctl.cycle < high + 16) @(posedge ctl.clk);
    index = 0;
    while (index < log.size())
      if (log[index].kind == OP_CSR && log[index].cycle + 2 < high + 16) begin
        feed(log[index]);
        log.delete(index);
      end else begin
        index++;
      end
    placed.export_enable = export_enable;
    placed.light_enable = light_enable;

    // the new epoch starts from this commit
    last_commit = commit;
    last_export = placed.export_enable;
    while (command_requests.size() > 0 && command_requests[0] < high)
      void'(command_requests.pop_front());
    held_commits.delete();
    irq_commit = -1;
  endtask

  // Side of the commit in cycle c on which a write lands: 1 before, 0 after,
  // -1 either. A shadow write due in c - 1 or c is held to c + 1, except by a
  // swap that waited. The arm bit is sampled in c - 1, ahead of a write
  // carried out in that cycle.
  local function int write_side(op_t op, longint commit, bit waited);
    longint done;
    done = op.cycle + 2;
    if (is_shadow(op.address, matrix_words)) begin
      if (done <= commit - 2) return 1;
      if (done >= commit + 1) return 0;
      return waited ? -1 : 0;
    end
    if (op.address == reg_ctrl) return done <= commit - 2 ? 1 : 0;
    return done < commit ? 1 : 0;
  endfunction

  // arm bit at the commit with the first count writes before it
  local function bit armed_after(op_t writes[$], int count);
    bit state;
    state = armed;
    for (int i = 0; i < count; i++) begin
      if (writes[i].address == reg_ctrl) begin
        if ((writes[i].data[31:0] & ctrl_arm) != 0) state = 1'b1;
      end else if (is_shadow(writes[i].address, matrix_words)) begin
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
        write_misaligned = 1'b0;
        read_open = 1'b0;
        completion_flags.delete();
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
      if (axil_vif != null) begin
        watch_writes();
        watch_closed_reads();
      end
      if (axi_vif != null) watch_completions();
    end
  endtask

  // A CLOSED read due in a commit cycle c or in the 16 cycles after it is
  // answered in c + 18, which gives the exact cycle of the commit.
  local function void watch_closed_reads();
    if (read_open && axil_vif.rvalid) begin
      longint commit;
      read_open = 1'b0;
      if (ctl.cycle != read_cycle + 2) begin
        commit = ctl.cycle - 18;
        if (read_cycle + 1 < commit || read_cycle + 1 > commit + 16)
          fail($sformatf(
               "CLOSED register 0x%03h taken in cycle %0d answered in cycle %0d",
               read_address,
               read_cycle,
               ctl.cycle
               ));
        else begin
          held_commits.push_back(commit);
          if (!lazy) last_commit = commit;
        end
      end
    end
    if (axil_vif.arvalid && axil_vif.arready && axil_vif.araddr >= 12'(reg_closed_epoch) &&
        axil_vif.araddr <= 12'(reg_closed_bytes_hi)) begin
      read_open    = 1'b1;
      read_address = axil_vif.araddr;
      read_cycle   = ctl.cycle;
    end
  endfunction

  // response cycle of every completion record, by the order of the addresses
  local function void watch_completions();
    if (axi_vif.awvalid && axi_vif.awready)
      completion_flags.push_back(
          axi_vif.awaddr >= comp_base && axi_vif.awaddr < comp_base + 64 * 64'(ring_count));
    if (axi_vif.bvalid && axi_vif.bready && completion_flags.size() > 0)
      if (completion_flags.pop_front()) begin
        completion_responses.push_back(ctl.cycle);
        if (completion_responses.size() > 64) void'(completion_responses.pop_front());
      end
  endfunction

  // In lazy mode a register write is logged in the cycle its address and data
  // have both been taken, which is where it lands. A write answered with an
  // error changed nothing and leaves the log again. A write to an address that
  // is not word aligned must be answered with SLVERR and is never logged, so a
  // commit placed before its response cannot take it.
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
      aw_taken         = 1'b0;
      w_taken          = 1'b0;
      write_misaligned = aw_address[1:0] != 2'b00;
      if (lazy && !write_misaligned) begin
        op_t op;
        op.kind      = OP_CSR;
        op.address   = 32'(aw_address);
        op.data      = 384'(w_data);
        write_number = op_number;
        write_logged = 1'b1;
        if (op.address == reg_ctrl && (w_data & ctrl_swap) != 0)
          command_requests.push_back(ctl.cycle + 2);
        append(op);
      end
    end
    if (axil_vif.bvalid && axil_vif.bready) begin
      if (write_misaligned) begin
        misaligned_writes++;
        if (axil_vif.bresp != 2'b10)
          fail(
              $sformatf(
              "write to 0x%03h, which is not word aligned, answered %0d", aw_address, axil_vif.bresp
              ));
      end
      write_misaligned = 1'b0;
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
