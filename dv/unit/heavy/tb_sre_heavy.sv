// =============================================================================
// tb_sre_heavy.sv : heavy part unit testbench against a sequential model
// =============================================================================
`include "sre_defs.vh"

module tb_sre_heavy #(
    parameter int HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter int HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter int LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
);

  localparam int TABLES = HEAVY_TABLES;
  localparam int DEPTH = HEAVY_DEPTH;
  localparam int IDX_W = `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam int LIGHT_IDX_W = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam int LIDX_W = `SRE_LIGHT_ROWS * LIGHT_IDX_W;
  localparam int MAINT_W = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS);
  localparam int FIELD_W = `SRE_BKT_LIDX1_LSB - `SRE_BKT_LIDX0_LSB;
  localparam int BUCKET_W = `SRE_BUCKET_W;
  localparam longint LATENCY = `SRE_HEAVY_LATENCY;
  localparam longint MAINT_LATENCY = `SRE_MAINT_RD_LATENCY;
  localparam longint unsigned VOTE_MAX = (64'd1 << `SRE_VOTE_W) - 1;
  localparam longint DRAIN = LATENCY + 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit ports
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic                       hs_valid;
  logic                       hs_query;
  logic                       hs_bank;
  logic [     `SRE_KEY_W-1:0] hs_key;
  logic                       hs_count_mode;
  logic [  `SRE_LAMBDA_W-1:0] hs_lambda_log2;
  logic [     `SRE_INC_W-1:0] hs_increment;
  logic [   `SRE_UNITS_W-1:0] hs_units;
  logic [     `SRE_TAG_W-1:0] hs_tag;
  logic [   TABLES*IDX_W-1:0] hs_heavy_index;
  logic [         LIDX_W-1:0] hs_light_index;

  logic                       maint_bank;
  logic                       maint_all_banks;
  logic                       maint_heavy_rd_en;
  logic [        MAINT_W-1:0] maint_rd_addr;
  logic                       maint_heavy_wr_en;
  logic [        MAINT_W-1:0] maint_wr_addr;
  logic [TABLES*BUCKET_W-1:0] heavy_maint_rd_data;

  logic                       lop_valid;
  logic                       lop_query;
  logic                       lop_update;
  logic                       lop_bank;
  logic                       lop_count_mode;
  logic [         LIDX_W-1:0] lop_index;
  logic [    `SRE_VOTE_W-1:0] lop_units;
  logic [   `SRE_ROUND_W-1:0] lop_rounding;
  logic [     `SRE_TAG_W-1:0] lop_tag;
  logic                       lop_found;
  logic                       lop_flag;
  logic [    `SRE_VOTE_W-1:0] lop_vote_plus;
  logic                       stat_eviction;
  logic                       stat_vplus_sat;
  logic                       stat_heavy_bank;

  sre_heavy #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .hs_valid           (hs_valid),
      .hs_query           (hs_query),
      .hs_bank            (hs_bank),
      .hs_key             (hs_key),
      .hs_count_mode      (hs_count_mode),
      .hs_lambda_log2     (hs_lambda_log2),
      .hs_increment       (hs_increment),
      .hs_units           (hs_units),
      .hs_tag             (hs_tag),
      .hs_heavy_index     (hs_heavy_index),
      .hs_light_index     (hs_light_index),
      .maint_bank         (maint_bank),
      .maint_all_banks    (maint_all_banks),
      .maint_heavy_rd_en  (maint_heavy_rd_en),
      .maint_rd_addr      (maint_rd_addr),
      .maint_heavy_wr_en  (maint_heavy_wr_en),
      .maint_wr_addr      (maint_wr_addr),
      .heavy_maint_rd_data(heavy_maint_rd_data),
      .lop_valid          (lop_valid),
      .lop_query          (lop_query),
      .lop_update         (lop_update),
      .lop_bank           (lop_bank),
      .lop_count_mode     (lop_count_mode),
      .lop_index          (lop_index),
      .lop_units          (lop_units),
      .lop_rounding       (lop_rounding),
      .lop_tag            (lop_tag),
      .lop_found          (lop_found),
      .lop_flag           (lop_flag),
      .lop_vote_plus      (lop_vote_plus),
      .stat_eviction      (stat_eviction),
      .stat_vplus_sat     (stat_vplus_sat),
      .stat_heavy_bank    (stat_heavy_bank)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  longint unsigned rng_state;

  function automatic longint unsigned rnd64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int rnd(input int range);
    return int'(rnd64() % 64'(range));
  endfunction

  function automatic bit chance(input int percent);
    return rnd(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Operations and expected results
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                         query;
    bit                         bank;
    bit [127:0]                 key;
    bit                         count_mode;
    int unsigned                lambda_log2;
    int                         increment;
    int                         light_units;
    bit [15:0]                  tag;
    bit [TABLES-1:0][IDX_W-1:0] heavy_index;
    bit [LIDX_W-1:0]            light_index;
  } op_t;

  typedef struct {
    longint          issued;
    bit              query;
    bit              update;
    bit              bank;
    bit              count_mode;
    bit [LIDX_W-1:0] index;
    longint unsigned light_units;
    longint unsigned rounding;
    bit [15:0]       tag;
    bit              found;
    bit              flag;
    longint unsigned vote_plus;
    bit              eviction;
    bit              vplus_sat;
  } expect_t;

  typedef struct {
    bit [127:0]      key;
    longint unsigned vote_plus;
    longint unsigned vote_minus;
    bit              flag;
    bit              valid;
    bit [LIDX_W-1:0] light_index;
  } bucket_t;

  // ---------------------------------------------------------------------------
  // Sequential reference model
  // ---------------------------------------------------------------------------
  // Applies the record and query rules of the heavy part one operation at a
  // time, in issue order.
  class heavy_model;
    bucket_t store[2][TABLES][DEPTH];

    longint unsigned grows;
    longint unsigned installs;
    longint unsigned flagged_installs;
    longint unsigned charges;
    longint unsigned evictions;
    longint unsigned saturations;
    longint unsigned queries;
    longint unsigned found;
    longint unsigned minus_saturations;

    function void clear_address(bit bank, int address);
      for (int t = 0; t < TABLES; t++) begin
        store[bank][t][address] = '{default: 0};
      end
    endfunction

    function bit [BUCKET_W-1:0] word(bit bank, int t, int address);
      bucket_t b;
      bit [BUCKET_W-1:0] w;
      b = store[bank][t][address];
      w = '0;
      if (b.valid) begin
        w[127:0]   = b.key;
        w[163:128] = b.vote_plus[35:0];
        w[199:164] = b.vote_minus[35:0];
        w[200]     = b.flag;
        w[201]     = 1'b1;
        for (int r = 0; r < `SRE_LIGHT_ROWS; r++) begin
          w[`SRE_BKT_LIDX0_LSB+r*FIELD_W+:LIGHT_IDX_W] = b.light_index[r*LIGHT_IDX_W+:LIGHT_IDX_W];
        end
      end
      return w;
    endfunction

    // units and rounding of a light update that carries `amount` in the
    // op's count mode
    function void light_amount(bit count_mode, longint unsigned amount,
                               output longint unsigned light_units,
                               output longint unsigned rounding);
      if (count_mode) begin
        light_units    = (amount + 63) / 64;
        rounding = 64 * light_units - amount;
      end else begin
        light_units    = amount;
        rounding = 0;
      end
    endfunction

    function expect_t apply(op_t op);
      expect_t e;
      longint unsigned increment;
      longint unsigned light_units;
      int owner;
      int vacant;
      int victim;
      e = '{default: 0};
      increment = 64'(op.increment);
      light_units = 64'(op.light_units);
      e.query = op.query;
      e.bank = op.bank;
      e.count_mode = op.count_mode;
      e.tag = op.tag;

      owner = -1;
      for (int t = TABLES - 1; t >= 0; t--) begin
        bucket_t b;
        b = store[op.bank][t][op.heavy_index[t]];
        if (b.valid && b.key == op.key) owner = t;
      end

      if (op.query) begin
        queries++;
        e.index = op.light_index;
        if (owner >= 0) begin
          found++;
          e.found = 1'b1;
          e.flag = store[op.bank][owner][op.heavy_index[owner]].flag;
          e.vote_plus = store[op.bank][owner][op.heavy_index[owner]].vote_plus;
        end
        return e;
      end

      // rule 1, match
      if (owner >= 0) begin
        bucket_t b;
        b = store[op.bank][owner][op.heavy_index[owner]];
        if (b.vote_plus + increment <= VOTE_MAX) begin
          grows++;
          b.vote_plus += increment;
        end else begin
          saturations++;
          b.flag = 1'b1;
          e.update = 1'b1;
          e.vplus_sat = 1'b1;
          e.index = op.light_index;
          e.light_units = light_units;
          e.rounding = op.count_mode ? 64 * light_units - increment : 0;
        end
        store[op.bank][owner][op.heavy_index[owner]] = b;
        return e;
      end

      // rule 2, first empty bucket, flagged behind a flagged lower bucket
      vacant = -1;
      for (int t = TABLES - 1; t >= 0; t--) begin
        if (!store[op.bank][t][op.heavy_index[t]].valid) vacant = t;
      end
      if (vacant >= 0) begin
        bit lower_flag;
        lower_flag = 1'b0;
        for (int t = 0; t < vacant; t++) lower_flag |= store[op.bank][t][op.heavy_index[t]].flag;
        installs++;
        if (lower_flag) flagged_installs++;
        store[op.bank][vacant][op.heavy_index[vacant]] = '{
            key: op.key,
            vote_plus: increment,
            vote_minus: 0,
            flag: lower_flag,
            valid: 1'b1,
            light_index: op.light_index
        };
        return e;
      end

      // rule 3, charge the smallest vote+
      victim = 0;
      for (int t = 1; t < TABLES; t++) begin
        if (store[op.bank][t][op.heavy_index[t]].vote_plus <
            store[op.bank][victim][op.heavy_index[victim]].vote_plus) begin
          victim = t;
        end
      end
      begin
        bucket_t b;
        longint unsigned threshold;
        b = store[op.bank][victim][op.heavy_index[victim]];
        threshold = b.vote_plus << op.lambda_log2;
        e.update = 1'b1;
        if (b.vote_minus + increment >= threshold) begin
          evictions++;
          e.eviction = 1'b1;
          e.index = b.light_index;
          light_amount(op.count_mode, b.vote_plus, e.light_units, e.rounding);
          b = '{
              key: op.key,
              vote_plus: increment,
              vote_minus: 0,
              flag: 1'b1,
              valid: 1'b1,
              light_index: op.light_index
          };
        end else begin
          charges++;
          if (b.vote_minus + increment > VOTE_MAX) begin
            minus_saturations++;
            b.vote_minus = VOTE_MAX;
          end else begin
            b.vote_minus += increment;
          end
          e.index = op.light_index;
          e.light_units = light_units;
          e.rounding = op.count_mode ? 64 * light_units - increment : 0;
        end
        store[op.bank][victim][op.heavy_index[victim]] = b;
      end
      return e;
    endfunction
  endclass

  heavy_model model;

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  typedef struct {
    longint            issued;
    bit                bank;
    int                address;
    bit [BUCKET_W-1:0] words[TABLES];
  } read_expect_t;

  expect_t      expected_q    [$];
  read_expect_t read_q        [$];
  longint       errors;
  longint       checked_ops;
  longint       checked_reads;
  longint       issued_ops;
  longint       last_issue    [2];
  bit           checking;

  function automatic longint now();
    return longint'($time / 2);
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR t=%0d: %s", now(), message);
  endtask

  always @(posedge clk) begin
    // light operations
    if (!checking) begin
      // outputs are unknown until the first reset has been applied
    end else if (lop_valid) begin
      if (expected_q.size() == 0) begin
        fail("light operation without an issued op");
      end else begin
        expect_t e;
        e = expected_q.pop_front();
        checked_ops++;
        if (now() != e.issued + LATENCY + 1) fail($sformatf("latency, issued %0d", e.issued));
        if (lop_query != e.query || lop_bank != e.bank || lop_count_mode != e.count_mode ||
            lop_update != e.update) begin
          fail($sformatf(
               "kind query %0b/%0b bank %0b/%0b mode %0b/%0b update %0b/%0b",
               lop_query,
               e.query,
               lop_bank,
               e.bank,
               lop_count_mode,
               e.count_mode,
               lop_update,
               e.update
               ));
        end
        if (e.update && (lop_index != e.index || 64'(lop_units) != e.light_units ||
                         64'(lop_rounding) != e.rounding)) begin
          fail($sformatf(
               "update index %h/%h light_units %0d/%0d rounding %0d/%0d",
               lop_index,
               e.index,
               lop_units,
               e.light_units,
               lop_rounding,
               e.rounding
               ));
        end
        if (e.query && (lop_index != e.index || lop_tag != e.tag || lop_found != e.found)) begin
          fail($sformatf(
               "query index %h/%h tag %h/%h found %0b/%0b",
               lop_index,
               e.index,
               lop_tag,
               e.tag,
               lop_found,
               e.found
               ));
        end
        if (e.query && e.found && (lop_flag != e.flag || 64'(lop_vote_plus) != e.vote_plus)) begin
          fail($sformatf(
               "query flag %0b/%0b vote+ %0d/%0d", lop_flag, e.flag, lop_vote_plus, e.vote_plus));
        end
        if (stat_eviction != e.eviction || stat_vplus_sat != e.vplus_sat) begin
          fail($sformatf(
               "events eviction %0b/%0b saturation %0b/%0b",
               stat_eviction,
               e.eviction,
               stat_vplus_sat,
               e.vplus_sat
               ));
        end
        if ((e.eviction || e.vplus_sat) && stat_heavy_bank != e.bank) fail("event bank");
      end
    end else begin
      if (expected_q.size() != 0 && expected_q[0].issued + LATENCY + 1 <= now()) begin
        fail($sformatf("missing light operation of the op issued at %0d", expected_q[0].issued));
        void'(expected_q.pop_front());
      end
      if (stat_eviction || stat_vplus_sat) fail("event pulse without a light operation");
    end

    // maintenance reads
    if (read_q.size() != 0 && read_q[0].issued + MAINT_LATENCY + 1 == now()) begin
      read_expect_t r;
      r = read_q.pop_front();
      checked_reads++;
      for (int t = 0; t < TABLES; t++) begin
        if (heavy_maint_rd_data[t*BUCKET_W+:BUCKET_W] != r.words[t]) begin
          fail($sformatf(
               "bank %0d table %0d bucket %0d reads %h expected %h",
               r.bank,
               t,
               r.address,
               heavy_maint_rd_data[t*BUCKET_W+:BUCKET_W],
               r.words[t]
               ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  typedef struct {
    bit read;
    bit write;
    bit bank;
    bit all_banks;
    int read_address;
    int write_address;
  } maint_t;

  localparam maint_t MAINT_IDLE = '{default: 0};

  // One cycle: called just after an edge, it drives the op, if any, and the
  // maintenance request for the cycle that follows and waits for its end.
  task automatic cycle(input bit valid, input op_t op, input maint_t m);
    hs_valid <= valid;
    if (valid) begin
      expect_t e;
      e = model.apply(op);
      e.issued = now();
      expected_q.push_back(e);
      issued_ops++;
      last_issue[op.bank] = now();
      hs_query       <= op.query;
      hs_bank        <= op.bank;
      hs_key         <= op.key;
      hs_count_mode  <= op.count_mode;
      hs_lambda_log2 <= 3'(op.lambda_log2);
      hs_increment   <= 16'(op.increment);
      hs_units       <= 11'(op.light_units);
      hs_tag         <= op.tag;
      hs_heavy_index <= op.heavy_index;
      hs_light_index <= op.light_index;
    end else begin
      hs_query       <= 1'(rnd64());
      hs_bank        <= 1'(rnd64());
      hs_key         <= {rnd64(), rnd64()};
      hs_count_mode  <= 1'(rnd64());
      hs_lambda_log2 <= 3'(rnd64());
      hs_increment   <= 16'(rnd64());
      hs_units       <= 11'(rnd64());
      hs_tag         <= 16'(rnd64());
      hs_heavy_index <= (TABLES * IDX_W)'(rnd64());
      hs_light_index <= LIDX_W'(rnd64());
    end

    maint_heavy_rd_en <= m.read;
    maint_heavy_wr_en <= m.write;
    maint_bank        <= m.bank;
    maint_all_banks   <= m.all_banks;
    maint_rd_addr     <= m.read ? MAINT_W'(m.read_address) : MAINT_W'(rnd64());
    maint_wr_addr     <= m.write ? MAINT_W'(m.write_address) : MAINT_W'(rnd64());
    if (m.read) begin
      read_expect_t r;
      r.issued = now();
      r.bank = m.bank;
      r.address = m.read_address;
      for (int t = 0; t < TABLES; t++) r.words[t] = model.word(m.bank, t, m.read_address);
      read_q.push_back(r);
    end
    if (m.write) begin
      if (m.all_banks) begin
        model.clear_address(0, m.write_address);
        model.clear_address(1, m.write_address);
      end else begin
        model.clear_address(m.bank, m.write_address);
      end
    end
    @(posedge clk);
  endtask

  task automatic idle(input longint cycles);
    op_t none;
    none = '{default: 0};
    repeat (int'(cycles)) cycle(1'b0, none, MAINT_IDLE);
  endtask

  // Writes zeros to both banks from the first cycle, as the initialization does
  task automatic clear_all();
    op_t none;
    maint_t m;
    none = '{default: 0};
    for (int a = 0; a < DEPTH; a++) begin
      m = '{read: 0, write: 1, bank: 0, all_banks: 1, read_address: 0, write_address: a};
      cycle(1'b0, none, m);
    end
  endtask

  // Clears one bank, as the export does behind its sweep
  task automatic clear_bank(input bit bank);
    op_t none;
    maint_t m;
    none = '{default: 0};
    for (int a = 0; a < DEPTH; a++) begin
      m = '{read: 0, write: 1, bank: bank, all_banks: 0, read_address: 0, write_address: a};
      cycle(1'b0, none, m);
    end
  endtask

  // Reads every bucket of a bank and compares it with the model
  task automatic read_back(input bit bank);
    op_t none;
    maint_t m;
    none = '{default: 0};
    for (int a = 0; a < DEPTH; a++) begin
      m = '{read: 1, write: 0, bank: bank, all_banks: 0, read_address: a, write_address: 0};
      cycle(1'b0, none, m);
    end
    idle(MAINT_LATENCY + 2);
  endtask

  // ---------------------------------------------------------------------------
  // Key pools
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [127:0]                 key;
    bit [TABLES-1:0][IDX_W-1:0] heavy_index;
    bit [LIDX_W-1:0]            light_index;
  } key_info_t;

  typedef struct {
    int count_mode;
    int lambda_log2;
  } bank_config_t;

  key_info_t                pool             [     $];
  bit           [IDX_W-1:0] index_set        [TABLES] [2];
  int                       index_choices    [TABLES];
  int unsigned              pool_serial;
  int                       pool_own_percent;
  bank_config_t             bank_config      [     2];

  // Indices come from one or two candidates per sub-table, so every key of
  // the pool meets the others in the same buckets. Above sub-table 0 a key may
  // take a bucket of its own instead, which it finds empty when it returns
  // after an eviction below.
  task automatic new_pool(input int keys, input bit one_bucket, input bit keep_indices,
                          input int own_percent);
    pool.delete();
    pool_serial++;
    pool_own_percent = own_percent;
    if (!keep_indices) begin
      bit [IDX_W-1:0] shared_index;
      shared_index = IDX_W'(rnd64());
      for (int t = 0; t < TABLES; t++) begin
        index_choices[t] = one_bucket ? 1 : 1 + rnd(2);
        index_set[t][0]  = chance(30) ? shared_index : IDX_W'(rnd64());
        index_set[t][1]  = IDX_W'(rnd64());
      end
    end
    for (int k = 0; k < keys; k++) add_pool_key();
  endtask

  function automatic void add_pool_key();
    key_info_t info;
    info.key = {pool_serial, 32'(pool.size()), rnd64()};
    for (int t = 0; t < TABLES; t++) begin
      info.heavy_index[t] = (t > 0 && chance(pool_own_percent)) ? IDX_W'(rnd64()) :
          index_set[t][rnd(index_choices[t])];
    end
    info.light_index = LIDX_W'(rnd64());
    pool.push_back(info);
  endfunction

  function automatic int byte_length();
    int pick;
    pick = rnd(100);
    if (pick < 60) return 40 + rnd(1461);
    if (pick < 75) return rnd(64);
    if (pick < 85) return 65535 - rnd(4);
    return rnd(65536);
  endfunction

  function automatic op_t make_op(input bit bank, input int query_percent);
    op_t op;
    key_info_t info;
    op.bank = bank;
    op.count_mode = bank_config[bank].count_mode[0];
    op.lambda_log2 = bank_config[bank].lambda_log2;
    op.tag = 16'(rnd64());
    op.query = chance(query_percent);
    if (op.query && chance(25)) begin
      // a key that was never recorded
      info.key = {32'hFFFF_FFFF, 32'(rnd64()), rnd64()};
      for (int t = 0; t < TABLES; t++) info.heavy_index[t] = index_set[t][rnd(index_choices[t])];
      info.light_index = LIDX_W'(rnd64());
    end else if (!op.query && pool_own_percent > 0 && chance(2)) begin
      // a key that arrives late, after evictions below its own buckets
      add_pool_key();
      info = pool[$];
    end else begin
      info = pool[rnd(pool.size())];
    end
    op.key = info.key;
    op.heavy_index = info.heavy_index;
    op.light_index = info.light_index;
    if (op.query) begin
      op.increment   = rnd(65536);
      op.light_units = rnd(2048);
    end else if (op.count_mode) begin
      op.increment   = byte_length();
      op.light_units = (op.increment + 63) / 64;
    end else begin
      op.increment   = 1;
      op.light_units = 1;
    end
    return op;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed keys
  // ---------------------------------------------------------------------------
  // Buckets of the directed cases are handed out in order, so each case starts
  // on buckets that no earlier op has touched.
  int next_index[TABLES];

  function automatic bit [IDX_W-1:0] take_index(input int t);
    next_index[t]++;
    return IDX_W'(next_index[t]);
  endfunction

  function automatic key_info_t directed_key(input int serial,
                                             input bit [TABLES-1:0][IDX_W-1:0] indices);
    key_info_t info;
    info.key = {32'hD12E_C7ED, 32'(serial), rnd64()};
    info.heavy_index = indices;
    info.light_index = LIDX_W'(rnd64());
    return info;
  endfunction

  // Ops of bank 0 on one key. The unit adds the increment it is given, so
  // packet mode may carry any increment.
  function automatic op_t record_op(input key_info_t info, input int increment);
    op_t op;
    op.query = 1'b0;
    op.bank = 1'b0;
    op.key = info.key;
    op.count_mode = bank_config[0].count_mode[0];
    op.lambda_log2 = bank_config[0].lambda_log2;
    op.increment = increment;
    op.light_units = op.count_mode ? (increment + 63) / 64 : 1;
    op.tag = 16'(rnd64());
    op.heavy_index = info.heavy_index;
    op.light_index = info.light_index;
    return op;
  endfunction

  function automatic op_t query_op(input key_info_t info);
    op_t op;
    op = record_op(info, rnd(65536));
    op.query = 1'b1;
    op.light_units = rnd(2048);
    return op;
  endfunction

  // The model bucket of a key in sub-table t must hold the key with its flag set
  task automatic expect_flagged(input string name, input key_info_t info, input int t);
    bucket_t b;
    b = model.store[0][t][info.heavy_index[t]];
    if (!b.valid || b.key != info.key || !b.flag) begin
      fail($sformatf(
           "%s is not flagged in sub-table %0d (valid %0b flag %0b)", name, t, b.valid, b.flag));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  localparam int PHASE_ONE_BANK = 0;
  localparam int PHASE_MIXED_BANKS = 1;
  localparam int PHASE_SWEEP = 2;

  // Runs ops of one key pool. A sweep phase reads back and clears the other
  // bank through the maintenance channel while the ops run.
  task automatic run_phase(input int kind, input bit bank, input int ops, input int query_percent,
                           input int gap_percent);
    int     done;
    int     sweep_address;
    bit     sweep_bank;
    op_t    op;
    maint_t m;
    done = 0;
    sweep_bank = !bank;
    sweep_address = 0;
    if (kind == PHASE_SWEEP) begin
      while (now() < last_issue[sweep_bank] + DRAIN) idle(1);
    end
    while (done < ops || (kind == PHASE_SWEEP && sweep_address <= DEPTH)) begin
      bit valid;
      bit op_bank;
      m = MAINT_IDLE;
      if (kind == PHASE_SWEEP && sweep_address <= DEPTH && chance(80)) begin
        m.bank = sweep_bank;
        m.read = sweep_address < DEPTH;
        m.read_address = sweep_address;
        m.write = sweep_address > 0;
        m.write_address = sweep_address - 1;
        sweep_address++;
      end
      valid = done < ops && !chance(gap_percent);
      op_bank = (kind == PHASE_MIXED_BANKS) ? 1'(rnd(2)) : bank;
      op = make_op(op_bank, query_percent);
      cycle(valid, op, m);
      if (valid) done++;
    end
    if (kind == PHASE_SWEEP) begin
      // the swept bank starts a new epoch with a new configuration
      idle(2);
      bank_config[sweep_bank].count_mode  = rnd(2);
      bank_config[sweep_bank].lambda_log2 = 1 + rnd(5);
    end
  endtask

  // Resets with ops in flight, then clears both banks from the first cycle
  task automatic reset_in_traffic();
    longint reset_edge;
    int     dropped;
    for (int i = 0; i < 3; i++) cycle(1'b1, make_op(1'(rnd(2)), 20), MAINT_IDLE);
    reset_edge = now();
    rst_n    <= 1'b0;
    hs_valid <= 1'b0;
    maint_heavy_rd_en <= 1'b0;
    maint_heavy_wr_en <= 1'b0;
    // ops whose light operation falls after the reset edge are dropped
    dropped = 0;
    while (expected_q.size() != 0 && expected_q[$].issued > reset_edge - LATENCY) begin
      void'(expected_q.pop_back());
      dropped++;
    end
    repeat (1 + rnd(3)) @(posedge clk);
    rst_n <= 1'b1;
    clear_all();
    idle(3);
    $display("reset in traffic at %0d dropped %0d ops", reset_edge, dropped);
  endtask

  // Resets an idle unit and issues an op in the first cycle after reset
  task automatic reset_idle();
    idle(DRAIN);
    rst_n    <= 1'b0;
    hs_valid <= 1'b0;
    repeat (1 + rnd(3)) @(posedge clk);
    rst_n <= 1'b1;
    cycle(1'b1, make_op(1'(rnd(2)), 20), MAINT_IDLE);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // F installs in sub-table 0 and G evicts it there at lambda = 2. F returns
  // into its empty bucket of sub-table 1 and must be flagged, and with more
  // than two sub-tables J installs behind F's flagged bucket. The eviction is
  // 1 to 6 cycles ahead of F's return and F is as far ahead of J, so the
  // flags come through the bypass, each window entry and the RAM. Small
  // sub-tables are cleared between rounds so every round starts on empty
  // buckets.
  task automatic test_reinstall();
    bank_config[0] = '{count_mode: 0, lambda_log2: 1};
    for (int gap = 1; gap <= 6; gap++) begin
      typedef bit [TABLES-1:0][IDX_W-1:0] indices_t;
      key_info_t f;
      key_info_t g;
      key_info_t filler  [TABLES];
      key_info_t p;
      key_info_t j;
      indices_t  g_index;
      indices_t  f_index;
      indices_t  p_index;
      indices_t  j_index;
      bit        room;

      room = 1'b1;
      foreach (next_index[t]) room &= next_index[t] + 2 * TABLES < DEPTH;
      if (!room) begin
        idle(DRAIN);
        clear_bank(1'b0);
        idle(3);
        foreach (next_index[t]) next_index[t] = 0;
      end

      g_index[0] = take_index(0);
      p_index[0] = take_index(0);
      g_index[1] = take_index(1);
      f_index[1] = take_index(1);
      for (int t = 2; t < TABLES; t++) g_index[t] = take_index(t);
      f_index[0] = g_index[0];
      for (int t = 2; t < TABLES; t++) f_index[t] = take_index(t);
      f = directed_key(7 * gap, f_index);
      for (int k = 1; k < TABLES; k++) begin
        indices_t filler_index;
        for (int t = 0; t < TABLES; t++) filler_index[t] = t <= k ? g_index[t] : take_index(t);
        filler[k] = directed_key(7 * gap + k, filler_index);
      end
      g = directed_key(7 * gap + 4, g_index);
      for (int t = 1; t < TABLES; t++) p_index[t] = take_index(t);
      p = directed_key(7 * gap + 5, p_index);
      j_index[0] = p_index[0];
      j_index[1] = f_index[1];
      for (int t = 2; t < TABLES; t++) j_index[t] = take_index(t);
      j = directed_key(7 * gap + 6, j_index);

      // G's buckets fill with vote+ 1, F's the lowest
      cycle(1'b1, record_op(f, 1), MAINT_IDLE);
      for (int k = 1; k < TABLES; k++) cycle(1'b1, record_op(filler[k], 1), MAINT_IDLE);
      cycle(1'b1, record_op(p, 1), MAINT_IDLE);

      // charge, then evict F
      cycle(1'b1, record_op(g, 1), MAINT_IDLE);
      cycle(1'b1, record_op(g, 1), MAINT_IDLE);
      idle(longint'(gap) - 1);
      cycle(1'b1, record_op(f, 1), MAINT_IDLE);
      if (TABLES > 2) begin
        idle(longint'(gap) - 1);
        cycle(1'b1, record_op(j, 1), MAINT_IDLE);
      end
      expect_flagged("G after its eviction install", g, 0);
      expect_flagged($sformatf("F back %0d cycles after its eviction", gap), f, 1);
      if (TABLES > 2) expect_flagged($sformatf("J %0d cycles behind F", gap), j, 2);

      cycle(1'b1, query_op(f), MAINT_IDLE);
      if (TABLES > 2) cycle(1'b1, query_op(j), MAINT_IDLE);
      cycle(1'b1, query_op(g), MAINT_IDLE);
      idle(DRAIN);
    end
    $display("reinstall: %0d ops", issued_ops);
  endtask

  task automatic test_random(input longint target_ops);
    int phase;
    phase = 0;

    test_reinstall();

    // every record aimed at one bucket per sub-table, lambda = 2
    for (int mode = 0; mode < 2; mode++) begin
      bank_config[0] = '{count_mode: mode, lambda_log2: 1};
      new_pool(4 + 4 * mode + rnd(5), 1'b1, 1'b0, 0);
      run_phase(PHASE_ONE_BANK, 1'b0, 6000, 5, 0);
      new_pool(8, 1'b1, 1'b1, 0);
      run_phase(PHASE_ONE_BANK, 1'b0, 4000, 15, 20);
    end

    while (issued_ops < target_ops) begin
      int kind;
      int keys;
      int pick;
      bit bank;
      phase++;
      pick = rnd(100);
      kind = pick < 35 ? PHASE_SWEEP : pick < 65 ? PHASE_MIXED_BANKS : PHASE_ONE_BANK;
      keys = 4 + rnd(13);
      bank = 1'(rnd(2));
      new_pool(keys, chance(30), chance(30), chance(30) ? 10 + rnd(40) : 0);
      if (chance(15)) bank_config[bank].lambda_log2 = 1 + rnd(5);
      run_phase(kind, bank, 1000 + rnd(4000), rnd(30), chance(40) ? 0 : rnd(60));
      if (phase % 23 == 11) reset_in_traffic();
      if (phase % 23 == 5) reset_idle();
    end
  endtask

  // Grows four flows past 2^31 bytes at lambda = 32, saturates vote- of the
  // smallest with absent keys, then drives the largest into vote+ overflow.
  task automatic test_saturate();
    op_t op;
    bank_config[0] = '{count_mode: 1, lambda_log2: 5};
    new_pool(8, 1'b1, 1'b0, 0);
    while (pool[0].key == 0) new_pool(8, 1'b1, 1'b0, 0);

    for (int i = 0; i < 4 * 33000; i++) begin
      op = make_op(1'b0, 0);
      op.key = pool[i%4].key;
      op.light_index = pool[i%4].light_index;
      op.increment = 65535 - (i % 4);
      op.light_units = (op.increment + 63) / 64;
      cycle(1'b1, op, MAINT_IDLE);
    end
    $display("grown: %0d ops", issued_ops);

    // charges of absent keys against the smallest, interleaved with growth
    // of key 0 and queries of all keys
    for (
        int i = 0; i < 2400000 && (model.saturations < 2000 || model.minus_saturations < 2000); i++
    ) begin
      int pick;
      int k;
      pick = rnd(100);
      k = pick < 49 ? 4 + rnd(4) : pick < 97 ? 0 : rnd(8);
      op = make_op(1'b0, 0);
      op.query = pick >= 97;
      op.key = pool[k].key;
      op.light_index = pool[k].light_index;
      if (!op.query) begin
        op.increment   = 65535 - rnd(3);
        op.light_units = (op.increment + 63) / 64;
      end
      cycle(!chance(3), op, MAINT_IDLE);
    end
  endtask

  // Packet mode with the largest increment the unit takes. Key 0 grows to
  // vote+ overflow among other keys of its buckets, absent keys evict the
  // small ones, and queries read them all. New keys sharing key 0's bucket of
  // sub-table 0 install 1, 2 and 3 cycles behind an overflow of key 0, the
  // first right behind the first overflow, and must be flagged.
  task automatic test_packet_saturate();
    op_t op;
    int  behind;
    int  pick;
    int  k;
    bank_config[0] = '{count_mode: 0, lambda_log2: 1};
    new_pool(8, 1'b1, 1'b0, 0);
    while (pool[0].key == 0) new_pool(8, 1'b1, 1'b0, 0);

    // key 0 leads from the start, so it keeps sub-table 0
    for (int i = 0; i < 64; i++) begin
      op = record_op(pool[i<4?i : 0], 65535);
      cycle(1'b1, op, MAINT_IDLE);
    end

    behind = 0;
    for (int i = 0; i < 1300000 && (model.saturations < 1000 || behind < 3); i++) begin
      bucket_t lead;
      lead = model.store[0][0][pool[0].heavy_index[0]];
      if (lead.key != pool[0].key) fail("key 0 left sub-table 0");
      pick = rnd(100);
      if (pick < 93) begin
        k = 0;
      end else begin
        k = 1 + rnd(7);
      end
      op = pick >= 97 ? query_op(pool[k]) : record_op(pool[k], k == 0 ? 65535 : 1 + rnd(65535));

      if (k == 0 && !op.query && behind < 3 && (lead.flag || lead.vote_plus + 65535 > VOTE_MAX)) begin
        key_info_t newcomer;
        bit [TABLES-1:0][IDX_W-1:0] newcomer_index;
        newcomer_index[0] = pool[0].heavy_index[0];
        for (int t = 1; t < TABLES; t++) begin
          newcomer_index[t] = pool[0].heavy_index[t] + IDX_W'(1 + behind);
        end
        newcomer = directed_key(100 + behind, newcomer_index);
        cycle(1'b1, op, MAINT_IDLE);
        idle(longint'(behind));
        cycle(1'b1, record_op(newcomer, 1 + rnd(65535)), MAINT_IDLE);
        expect_flagged("key 0 after overflow", pool[0], 0);
        expect_flagged($sformatf("newcomer %0d cycles behind an overflow", behind + 1), newcomer,
                       1);
        cycle(1'b1, query_op(newcomer), MAINT_IDLE);
        behind++;
      end else begin
        cycle(!chance(2), op, MAINT_IDLE);
      end
    end
    $display("packet saturation: %0d ops, %0d newcomers behind an overflow", issued_ops, behind);
    if (behind < 3) fail("packet saturation test placed too few installs behind an overflow");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned seed;
    longint          target_ops;
    string           test_name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", target_ops)) target_ops = 200000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
    $display("tb_sre_heavy: test %s seed %0d ops %0d", test_name, seed, target_ops);

    model = new();
    errors = 0;
    checking = 1'b0;
    last_issue[0] = 0;
    last_issue[1] = 0;
    pool_serial = 0;
    foreach (next_index[t]) next_index[t] = 0;
    bank_config[0] = '{count_mode: 0, lambda_log2: 3};
    bank_config[1] = '{count_mode: 1, lambda_log2: 2};

    rst_n = 1'b0;
    hs_valid = 1'b0;
    maint_heavy_rd_en = 1'b0;
    maint_heavy_wr_en = 1'b0;
    maint_bank = 1'b0;
    maint_all_banks = 1'b0;
    repeat (4) @(posedge clk);
    checking = 1'b1;
    rst_n <= 1'b1;
    clear_all();
    idle(3);

    if (test_name == "saturate") begin
      test_saturate();
    end else if (test_name == "packet_saturate") begin
      test_packet_saturate();
    end else if (test_name == "random") begin
      test_random(target_ops);
    end else begin
      $fatal(1, "tb_sre_heavy: unknown test %s", test_name);
    end

    idle(DRAIN);
    read_back(1'b0);
    read_back(1'b1);
    idle(DRAIN);

    $display("ops %0d checked %0d, bucket reads %0d", issued_ops, checked_ops, checked_reads);
    $display("model: matches %0d installs %0d charges %0d evictions %0d vote+ saturations %0d",
             model.grows, model.installs, model.charges, model.evictions, model.saturations);
    $display("model: vote- saturations %0d queries %0d found %0d flagged installs %0d",
             model.minus_saturations, model.queries, model.found, model.flagged_installs);
    if (expected_q.size() != 0 || read_q.size() != 0) fail("results left outstanding");
    if (checked_reads < 2 * DEPTH) fail("bucket read-back incomplete");
    if (test_name == "saturate" && (model.saturations == 0 || model.minus_saturations == 0)) begin
      fail("saturation test reached no saturation");
    end
    if (test_name == "packet_saturate" && model.saturations == 0) begin
      fail("packet saturation test reached no saturation");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL tb_sre_heavy: %0d errors", errors);
    end
    $finish;
  end

endmodule
