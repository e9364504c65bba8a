// =============================================================================
// sre_tb_scoreboard.svh : port monitor, operation log and response checks
// =============================================================================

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
  } op_t;

  typedef struct {
    longint unsigned records;
    longint unsigned filtered;
    longint unsigned bytes;
    longint unsigned queries;
    int              key_mode;
    int              count_mode;
  } epoch_stats_t;

  bit                   lazy;
  op_t                  log                 [$];
  bit           [127:0] expected            [$];
  bit           [127:0] seen                [$];
  epoch_stats_t         stats[int unsigned];
  int unsigned          epoch;

  longint               records_accepted;
  longint               queries_accepted;
  longint               responses_seen;
  longint               responses_checked;
  longint               responses_found;
  longint               responses_flagged;
  longint               csr_writes;
  longint               record_ready_low;
  longint               record_cycles;
  int unsigned          errors;
  int unsigned          max_errors               = 10;

  local longint         last_query_cycle         = -1000;
  local bit             rsp_waiting;
  local bit             in_reset;
  local bit     [127:0] rsp_held;

  function new(virtual sre_tb_stream_if #(384) rec_vif, virtual sre_tb_stream_if #(144) qry_vif,
               virtual sre_tb_stream_if #(128) rsp_vif, virtual sre_tb_ctl_if ctl);
    this.rec_vif = rec_vif;
    this.qry_vif = qry_vif;
    this.rsp_vif = rsp_vif;
    this.ctl = ctl;
    lazy = 1'b0;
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
    epoch = 0;
    start_epoch(key_mode, count_mode);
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

  local function void feed(op_t op);
    bit [127:0] response;
    case (op.kind)
      OP_RECORD: begin
        sre_model_record(op.data);
        stats[epoch].records++;
        if (!record_counted(op.data, stats[epoch].key_mode)) stats[epoch].filtered++;
        else stats[epoch].bytes += 64'(record_length(op.data));
      end
      OP_QUERY: begin
        sre_model_query(op.data[143:0], response);
        stats[epoch].queries++;
        expected.push_back(response);
        compare_responses();
      end
      OP_CSR:  sre_model_csr_write(op.address, op.data[31:0]);
      OP_SWAP: begin
        sre_model_swap();
        epoch++;
        if (sre_model_epoch() != epoch)
          fail($sformatf("model epoch %0d after swap, expected %0d", sre_model_epoch(), epoch));
        start_epoch(op.key_mode, op.count_mode);
      end
      default: ;
    endcase
  endfunction

  local function void append(op_t op);
    if (lazy) log.push_back(op);
    else feed(op);
  endfunction

  function void csr_write(int unsigned address, int unsigned data);
    op_t op;
    op.kind = OP_CSR;
    op.address = address;
    op.data = 384'(data);
    csr_writes++;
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
  // Monitor
  // ---------------------------------------------------------------------------
  task run();
    forever begin
      @(posedge ctl.clk);
      // outputs are checked once reset has been sampled
      if (!ctl.rst_n) begin
        if (in_reset && (rec_vif.tready !== 1'b0 || qry_vif.tready !== 1'b0))
          fail("stream port ready during reset");
        if (in_reset && rsp_vif.tvalid !== 1'b0) fail("m_axis_rsp_tvalid during reset");
        rsp_waiting = 1'b0;
        in_reset = 1'b1;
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
      if (rec_vif.tvalid && rec_vif.tready) begin
        op_t op;
        op.kind = OP_RECORD;
        op.data = rec_vif.tdata;
        records_accepted++;
        append(op);
      end
      if (qry_vif.tvalid && qry_vif.tready) begin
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
    end
  endtask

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
