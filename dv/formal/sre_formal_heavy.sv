// =============================================================================
// sre_formal_heavy.sv : heavy part against a sequential reference
// =============================================================================
`include "sre_defs.vh"

module sre_formal_heavy #(
    parameter int HEAVY_TABLES   = 2,
    parameter int HEAVY_DEPTH    = 4,
    parameter int LIGHT_COUNTERS = 64,
    // 0 packets, 1 bytes, 2 free per operation
    parameter int COUNT_MODES    = 2,
    parameter int COVERS         = 0,
    // nonzero proves relations of sre_heavy_fetch on free inputs instead, one
    // bit per group: plain, grown, charged, fresh, flags
    parameter int ARITHMETIC     = 0
) (
    input logic clk,

    // free operation, sampled every cycle
    input logic                     in_valid,
    input logic                     in_query,
    input logic [              1:0] in_key,
    input logic                     in_bank,
    input logic                     in_count_mode,
    input logic [`SRE_LAMBDA_W-1:0] in_lambda_log2,
    input logic [   `SRE_LEN_W-1:0] in_length,
    input logic [   `SRE_TAG_W-1:0] in_tag
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int T = HEAVY_TABLES;
  localparam int B = HEAVY_DEPTH;
  localparam int BANKS = `SRE_BANKS;
  localparam int ROWS = `SRE_LIGHT_ROWS;
  localparam int KEYS = 4;
  localparam int HIDX_W = `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam int LIDX_W = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam int LBUS_W = ROWS * LIDX_W;
  localparam int FIELD_W = `SRE_BKT_LIDX1_LSB - `SRE_BKT_LIDX0_LSB;
  localparam int KEY_W = `SRE_KEY_W;
  localparam int VOTE_W = `SRE_VOTE_W;
  localparam int INC_W = `SRE_INC_W;
  localparam int UNITS_W = `SRE_UNITS_W;
  localparam int ROUND_W = `SRE_ROUND_W;
  localparam int TAG_W = `SRE_TAG_W;
  localparam int LAMBDA_W = `SRE_LAMBDA_W;
  localparam int BUCKET_W = `SRE_BUCKET_W;
  localparam int THRESH_W = `SRE_THRESH_W;
  localparam int SUM_W = `SRE_TALLY_W;

  localparam logic [VOTE_W-1:0] VOTE_MAX = `SRE_VOTE_MAX;

  // ---------------------------------------------------------------------------
  // Free constants
  // ---------------------------------------------------------------------------
  // Registers without reset that only hold themselves take one arbitrary value
  // for the whole trace. The tracked buckets are the candidate set of key 0 in
  // the tracked bank, and because its indices are free every bucket set of
  // either bank is covered.
  logic [KEYS-1:0][ KEY_W-1:0]             pool_key;
  logic [KEYS-1:0][     T-1:0][HIDX_W-1:0] pool_hidx;
  logic [KEYS-1:0][LBUS_W-1:0]             pool_lidx;
  logic                                    track_bank;

  always_ff @(posedge clk) begin
    pool_key   <= pool_key;
    pool_hidx  <= pool_hidx;
    pool_lidx  <= pool_lidx;
    track_bank <= track_bank;
  end

  always_comb begin
    for (int i = 0; i < KEYS; i++) begin
      for (int j = i + 1; j < KEYS; j++) begin
        assume (pool_key[i] != pool_key[j]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and start
  // ---------------------------------------------------------------------------
  // Step 0 resets the control state. The RAM contents are free, and in step 1
  // they are constrained to a reachable table that the reference takes over.
  logic [1:0] phase_reg = 2'd0;

  always_ff @(posedge clk) begin
    if (phase_reg != 2'd2) begin
      phase_reg <= phase_reg + 2'd1;
    end
  end

  logic rst_n;
  logic starting;

  assign rst_n    = phase_reg != 2'd0;
  assign starting = phase_reg == 2'd1;

  // ---------------------------------------------------------------------------
  // Operation
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic                query;
    logic                bank;
    logic [1:0]          key_id;
    logic                count_mode;
    logic [LAMBDA_W-1:0] lambda_log2;
    logic [INC_W-1:0]    increment;
    logic [UNITS_W-1:0]  light_units;
    logic [TAG_W-1:0]    tag;
  } operation_t;

  operation_t        hs_op;
  logic       [16:0] length_round;

  assign length_round = 17'(in_length) + 17'd63;

  always_comb begin
    hs_op             = '0;
    hs_op.valid       = rst_n && in_valid;
    hs_op.query       = in_query;
    hs_op.bank        = in_bank;
    hs_op.key_id      = in_key;
    hs_op.count_mode  = (COUNT_MODES < 2) ? COUNT_MODES[0] : in_count_mode;
    hs_op.lambda_log2 = in_lambda_log2;
    hs_op.tag         = in_tag;
    if (hs_op.count_mode) begin
      hs_op.increment   = in_length;
      hs_op.light_units = UNITS_W'(length_round[16:6]);
    end else begin
      hs_op.increment   = INC_W'(1);
      hs_op.light_units = UNITS_W'(1);
    end
  end

  always_comb begin
    assume (in_lambda_log2 >= `SRE_LAMBDA_LOG2_MIN);
    assume (in_lambda_log2 <= `SRE_LAMBDA_LOG2_MAX);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic [      T-1:0][BUCKET_W-1:0] heavy_maint_rd_data;

  logic                             lop_valid;
  logic                             lop_query;
  logic                             lop_update;
  logic                             lop_bank;
  logic                             lop_count_mode;
  logic [ LBUS_W-1:0]               lop_index;
  logic [ VOTE_W-1:0]               lop_units;
  logic [ROUND_W-1:0]               lop_rounding;
  logic [  TAG_W-1:0]               lop_tag;
  logic                             lop_found;
  logic                             lop_flag;
  logic [ VOTE_W-1:0]               lop_vote_plus;
  logic                             stat_eviction;
  logic                             stat_vplus_sat;
  logic                             stat_heavy_bank;

  // The maintenance port belongs to the export and clear of the inactive bank
  // and stays idle here.
  sre_heavy #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_heavy (
      .clk                (clk),
      .rst_n              (rst_n),
      .hs_valid           (hs_op.valid),
      .hs_query           (hs_op.query),
      .hs_bank            (hs_op.bank),
      .hs_key             (pool_key[hs_op.key_id]),
      .hs_count_mode      (hs_op.count_mode),
      .hs_lambda_log2     (hs_op.lambda_log2),
      .hs_increment       (hs_op.increment),
      .hs_units           (hs_op.light_units),
      .hs_tag             (hs_op.tag),
      .hs_heavy_index     (pool_hidx[hs_op.key_id]),
      .hs_light_index     (pool_lidx[hs_op.key_id]),
      .maint_bank         (1'b0),
      .maint_all_banks    (1'b0),
      .maint_heavy_rd_en  (1'b0),
      .maint_rd_addr      ('0),
      .maint_heavy_wr_en  (1'b0),
      .maint_wr_addr      ('0),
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
  // Bucket words
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic              flag;
    logic [KEY_W-1:0]  key;
    logic [VOTE_W-1:0] vote_plus;
    logic [VOTE_W-1:0] vote_minus;
    logic [LBUS_W-1:0] light_index;
  } bucket_t;

  function automatic logic [BUCKET_W-1:0] pack_bucket(input bucket_t bucket);
    logic [BUCKET_W-1:0] word;
    word                                     = '0;
    word[`SRE_BKT_KEY_LSB+:KEY_W]            = bucket.key;
    word[`SRE_BKT_VPLUS_LSB+:VOTE_W]         = bucket.vote_plus;
    word[`SRE_BKT_VMINUS_LSB+:VOTE_W]        = bucket.vote_minus;
    word[`SRE_BKT_FLAG_BIT]                  = bucket.flag;
    word[`SRE_BKT_VALID_BIT]                 = bucket.valid;
    word[`SRE_BKT_LIDX0_LSB+:LIDX_W]         = bucket.light_index[0+:LIDX_W];
    word[`SRE_BKT_LIDX0_LSB+FIELD_W+:LIDX_W] = bucket.light_index[LIDX_W+:LIDX_W];
    return word;
  endfunction

  function automatic bucket_t unpack_bucket(input logic [BUCKET_W-1:0] word);
    bucket_t bucket;
    bucket.valid                       = word[`SRE_BKT_VALID_BIT];
    bucket.flag                        = word[`SRE_BKT_FLAG_BIT];
    bucket.key                         = word[`SRE_BKT_KEY_LSB+:KEY_W];
    bucket.vote_plus                   = word[`SRE_BKT_VPLUS_LSB+:VOTE_W];
    bucket.vote_minus                  = word[`SRE_BKT_VMINUS_LSB+:VOTE_W];
    bucket.light_index[0+:LIDX_W]      = word[`SRE_BKT_LIDX0_LSB+:LIDX_W];
    bucket.light_index[LIDX_W+:LIDX_W] = word[`SRE_BKT_LIDX0_LSB+FIELD_W+:LIDX_W];
    return bucket;
  endfunction

  // What the specification guarantees of a bucket word in table t at index:
  // an empty bucket is all zeros, unused bits are zero, and a pool key sits
  // only at its own index with its own light indices.
  function automatic logic bucket_reachable(input logic [BUCKET_W-1:0] word, input int table_id,
                                            input logic [HIDX_W-1:0] index);
    bucket_t bucket;
    logic    good;
    bucket = unpack_bucket(word);
    good   = word == pack_bucket(bucket);
    if (!bucket.valid && word != '0) begin
      good = 1'b0;
    end
    for (int k = 0; k < KEYS; k++) begin
      if (bucket.valid && bucket.key == pool_key[k]) begin
        if (pool_hidx[k][table_id] != index || bucket.light_index != pool_lidx[k]) begin
          good = 1'b0;
        end
      end
    end
    return good;
  endfunction

  // ---------------------------------------------------------------------------
  // RAM taps
  // ---------------------------------------------------------------------------
  // At the formal size every sub-table RAM is built from flops and is read in
  // place.
  logic [BANKS-1:0][T-1:0][       B-1:0][BUCKET_W-1:0] ram_word;
  logic [BANKS-1:0][T-1:0]                             ram_wr_en;
  logic [BANKS-1:0][T-1:0][  HIDX_W-1:0]               ram_wr_addr;
  logic [BANKS-1:0][T-1:0][BUCKET_W-1:0]               ram_wr_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_tap_bank
    for (genvar t = 0; t < T; t++) begin : g_tap_table
      for (genvar i = 0; i < B; i++) begin : g_tap_bucket
        assign ram_word[b][t][i] = u_heavy.u_store.g_bank[b].g_table[t].u_ram.g_flops.mem_reg[i];
      end
      assign ram_wr_en[b][t]   = u_heavy.u_store.g_bank[b].g_table[t].ram_wr_en;
      assign ram_wr_addr[b][t] = u_heavy.u_store.g_bank[b].g_table[t].ram_wr_addr;
      assign ram_wr_data[b][t] = u_heavy.u_store.g_bank[b].g_table[t].ram_wr_data;
    end
  end

  // Read register of each RAM, holding the word of the read one cycle ago
  logic [BANKS-1:0][T-1:0][BUCKET_W-1:0] ram_read_word;

  for (genvar b = 0; b < BANKS; b++) begin : g_tap_read_bank
    for (genvar t = 0; t < T; t++) begin : g_tap_read_table
      assign ram_read_word[b][t] = u_heavy.u_store.g_bank[b].g_table[t].u_ram.g_flops.read_word_reg;
    end
  end

  // Words that the HF stage forwards and that the HD stage decides on
  logic    [T-1:0][BUCKET_W-1:0] fetched_word;
  bucket_t [T-1:0]               decided;

  for (genvar t = 0; t < T; t++) begin : g_tap_stage
    assign fetched_word[t]        = u_heavy.u_fetch.g_bucket[t].word;
    assign decided[t].valid       = u_heavy.u_decide.occupied[t];
    assign decided[t].flag        = u_heavy.u_decide.current_flag[t];
    assign decided[t].key         = u_heavy.u_decide.current_key[t*KEY_W+:KEY_W];
    assign decided[t].vote_plus   = u_heavy.u_decide.current_vote_plus[t*VOTE_W+:VOTE_W];
    assign decided[t].vote_minus  = u_heavy.u_decide.current_vote_minus[t*VOTE_W+:VOTE_W];
    assign decided[t].light_index = u_heavy.u_decide.current_light_index[t*LBUS_W+:LBUS_W];
  end

  logic [T-1:0][BUCKET_W-1:0] tracked_ram;

  always_comb begin
    tracked_ram = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < T; t++) begin
        for (int i = 0; i < B; i++) begin
          if (track_bank == b[0] && pool_hidx[0][t] == HIDX_W'(i)) begin
            tracked_ram[t] = ram_word[b][t][i];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operation pipeline
  // ---------------------------------------------------------------------------
  operation_t hm_op_reg;
  operation_t hf_op_reg;
  operation_t hd_op_reg;
  operation_t hw_op_reg;

  always_ff @(posedge clk) begin
    hm_op_reg <= hs_op;
    hf_op_reg <= hm_op_reg;
    hd_op_reg <= hf_op_reg;
    hw_op_reg <= hd_op_reg;
    if (!rst_n) begin
      hm_op_reg.valid <= 1'b0;
      hf_op_reg.valid <= 1'b0;
      hd_op_reg.valid <= 1'b0;
      hw_op_reg.valid <= 1'b0;
    end
  end

  // increments, units and λ of one operation agree with its count mode
  function automatic logic op_consistent(input operation_t stage_op);
    logic [INC_W:0] round_up;
    round_up = {1'b0, stage_op.increment} + (INC_W + 1)'(63);
    if (stage_op.lambda_log2 < `SRE_LAMBDA_LOG2_MIN || stage_op.lambda_log2 > `SRE_LAMBDA_LOG2_MAX) begin
      return 1'b0;
    end
    if (COUNT_MODES < 2 && stage_op.count_mode != COUNT_MODES[0]) begin
      return 1'b0;
    end
    if (stage_op.count_mode) begin
      return stage_op.light_units == UNITS_W'(round_up[INC_W:6]);
    end
    return stage_op.increment == INC_W'(1) && stage_op.light_units == UNITS_W'(1);
  endfunction

  function automatic logic at_tracked(input operation_t stage_op, input int table_id);
    return stage_op.valid && stage_op.bank == track_bank &&
        pool_hidx[stage_op.key_id][table_id] == pool_hidx[0][table_id];
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  // Every stage register of a valid operation holds that operation's fields
  logic checking;

  assign checking = rst_n && ARITHMETIC == 0;

  always_comb begin
    if (checking) begin
      assert (!hm_op_reg.valid || op_consistent(hm_op_reg));
      assert (!hf_op_reg.valid || op_consistent(hf_op_reg));
      assert (!hd_op_reg.valid || op_consistent(hd_op_reg));
      assert (!hw_op_reg.valid || op_consistent(hw_op_reg));
      assert (u_heavy.hm_valid_reg == hm_op_reg.valid);
      assert (u_heavy.hf_valid_reg == hf_op_reg.valid);
      assert (u_heavy.hd_valid_reg == hd_op_reg.valid);
      assert (u_heavy.hw_valid_reg == hw_op_reg.valid);
      if (hm_op_reg.valid) begin
        assert (u_heavy.hm_query_reg == hm_op_reg.query);
        assert (u_heavy.hm_bank_reg == hm_op_reg.bank);
        assert (u_heavy.hm_key_reg == pool_key[hm_op_reg.key_id]);
        assert (u_heavy.hm_count_mode_reg == hm_op_reg.count_mode);
        assert (u_heavy.hm_lambda_log2_reg == hm_op_reg.lambda_log2);
        assert (u_heavy.hm_increment_reg == hm_op_reg.increment);
        assert (u_heavy.hm_units_reg == hm_op_reg.light_units);
        assert (u_heavy.hm_tag_reg == hm_op_reg.tag);
        assert (u_heavy.hm_heavy_index_reg == pool_hidx[hm_op_reg.key_id]);
        assert (u_heavy.hm_light_index_reg == pool_lidx[hm_op_reg.key_id]);
      end
      if (hf_op_reg.valid) begin
        assert (u_heavy.hf_query_reg == hf_op_reg.query);
        assert (u_heavy.hf_bank_reg == hf_op_reg.bank);
        assert (u_heavy.hf_key_reg == pool_key[hf_op_reg.key_id]);
        assert (u_heavy.hf_count_mode_reg == hf_op_reg.count_mode);
        assert (u_heavy.hf_lambda_log2_reg == hf_op_reg.lambda_log2);
        assert (u_heavy.hf_increment_reg == hf_op_reg.increment);
        assert (u_heavy.hf_units_reg == hf_op_reg.light_units);
        assert (u_heavy.hf_tag_reg == hf_op_reg.tag);
        assert (u_heavy.hf_heavy_index_reg == pool_hidx[hf_op_reg.key_id]);
        assert (u_heavy.hf_light_index_reg == pool_lidx[hf_op_reg.key_id]);
      end
      if (hd_op_reg.valid) begin
        assert (u_heavy.hd_query_reg == hd_op_reg.query);
        assert (u_heavy.hd_bank_reg == hd_op_reg.bank);
        assert (u_heavy.hd_key_reg == pool_key[hd_op_reg.key_id]);
        assert (u_heavy.hd_count_mode_reg == hd_op_reg.count_mode);
        assert (u_heavy.hd_increment_reg == hd_op_reg.increment);
        assert (u_heavy.hd_units_reg == hd_op_reg.light_units);
        assert (u_heavy.hd_tag_reg == hd_op_reg.tag);
        assert (u_heavy.hd_heavy_index_reg == pool_hidx[hd_op_reg.key_id]);
        assert (u_heavy.hd_light_index_reg == pool_lidx[hd_op_reg.key_id]);
      end
      if (hw_op_reg.valid) begin
        assert (u_heavy.hw_query_reg == hw_op_reg.query);
        assert (u_heavy.hw_bank_reg == hw_op_reg.bank);
        assert (u_heavy.hw_count_mode_reg == hw_op_reg.count_mode);
        assert (u_heavy.hw_increment_low_reg == hw_op_reg.increment[ROUND_W-1:0]);
        assert (u_heavy.hw_units_reg == hw_op_reg.light_units);
        assert (u_heavy.hw_tag_reg == hw_op_reg.tag);
        assert (u_heavy.hw_heavy_index_reg == pool_hidx[hw_op_reg.key_id]);
        assert (u_heavy.hw_light_index_reg == pool_lidx[hw_op_reg.key_id]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bucket arithmetic of the specification
  // ---------------------------------------------------------------------------
  function automatic logic [VOTE_W:0] plus_add(input logic [VOTE_W-1:0] vote_plus,
                                               input logic [VOTE_W-1:0] increment);
    return {1'b0, vote_plus} + {1'b0, increment};
  endfunction

  function automatic logic [VOTE_W-1:0] minus_add(input logic [VOTE_W-1:0] vote_minus,
                                                  input logic [VOTE_W-1:0] increment);
    logic [VOTE_W:0] sum;
    sum = {1'b0, vote_minus} + {1'b0, increment};
    return sum[VOTE_W] ? VOTE_MAX : sum[VOTE_W-1:0];
  endfunction

  // vote- plus the increment reaches λ times vote+, at full width
  function automatic logic evict_test(
      input logic [VOTE_W-1:0] vote_plus, input logic [VOTE_W-1:0] vote_minus,
      input logic [VOTE_W-1:0] increment, input logic [LAMBDA_W-1:0] lambda_log2);
    logic [THRESH_W-1:0] charged;
    logic [THRESH_W-1:0] threshold;
    charged   = THRESH_W'({1'b0, vote_minus} + {1'b0, increment});
    threshold = THRESH_W'(vote_plus) << lambda_log2;
    return charged >= threshold;
  endfunction

  // one-hot smallest vote+, ties to the lowest table
  function automatic logic [T-1:0] lowest_min(input logic [T-1:0][VOTE_W-1:0] vote_plus);
    logic [T-1:0] result;
    int           lowest;
    lowest = 0;
    for (int t = 1; t < T; t++) begin
      if (vote_plus[t] < vote_plus[lowest]) begin
        lowest = t;
      end
    end
    result         = '0;
    result[lowest] = 1'b1;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Fetch arithmetic
  // ---------------------------------------------------------------------------
  // HF computes every sum and test of a bucket for each way that the op ahead
  // can change it. The arith tasks prove on free inputs that each result
  // equals the specification's formula applied to the bucket as that op
  // leaves it. The other tasks take the same relations as assumptions, which
  // spares the solver re-proving wide adder identities in every step.
  logic [       T-1:0][VOTE_W-1:0] rel_vote_plus;
  logic [       T-1:0][VOTE_W-1:0] rel_vote_minus;
  logic [   INC_W-1:0]             rel_increment;
  logic [   INC_W-1:0]             rel_lead;
  logic [LAMBDA_W-1:0]             rel_lambda_log2;
  logic [       T-1:0][VOTE_W-1:0] rel_sum_plain;
  logic [       T-1:0]             rel_overflow_plain;
  logic [       T-1:0][VOTE_W-1:0] rel_sum_grow;
  logic [       T-1:0]             rel_overflow_grow;
  logic [     INC_W:0]             rel_sum_fresh;
  logic [       T-1:0][VOTE_W-1:0] rel_minus_plain;
  logic [       T-1:0][VOTE_W-1:0] rel_minus_charge;
  logic [       T-1:0]             rel_evict_plain;
  logic [       T-1:0]             rel_evict_grow;
  logic [       T-1:0]             rel_evict_charge;
  logic                            rel_evict_fresh;
  logic [       T-1:0]             rel_min_plain;
  logic [       T-1:0][     T-1:0] rel_min_grow;
  logic [       T-1:0][     T-1:0] rel_min_fresh;

  if (ARITHMETIC != 0) begin : g_arithmetic
    // free inputs, one step deep
    logic [       T-1:0][BUCKET_W-1:0] free_words;
    logic [   KEY_W-1:0]               free_key;
    logic [   INC_W-1:0]               free_increment;
    logic [   INC_W-1:0]               free_lead;
    logic [LAMBDA_W-1:0]               free_lambda_log2;
    logic [       T-1:0][  HIDX_W-1:0] free_index;

    always_ff @(posedge clk) begin
      free_words       <= free_words;
      free_key         <= free_key;
      free_increment   <= free_increment;
      free_lead        <= free_lead;
      free_lambda_log2 <= free_lambda_log2;
      free_index       <= free_index;
    end

    logic [T-1:0]             bucket_valid;
    logic [T-1:0]             bucket_match;
    logic [T-1:0]             bucket_flag;
    logic [T-1:0][ KEY_W-1:0] bucket_key;
    logic [T-1:0][LBUS_W-1:0] bucket_lights;
    logic [T-1:0][     T-1:0] lower_flag_except;
    logic [T-1:0]             lower_flag_plain;
    logic [T-1:0]             shared;
    logic                     same_key;

    sre_heavy_fetch #(
        .HEAVY_TABLES  (HEAVY_TABLES),
        .HEAVY_DEPTH   (HEAVY_DEPTH),
        .LIGHT_COUNTERS(LIGHT_COUNTERS)
    ) u_fetch_free (
        .hf_bank          (1'b0),
        .hf_key           (free_key),
        .hf_lambda_log2   (free_lambda_log2),
        .hf_increment     (free_increment),
        .hf_heavy_index   (free_index),
        .hf_hit_pending   ('0),
        .hf_hit_recent    ('0),
        .hf_hit_oldest    ('0),
        .ram_rd_data      (free_words),
        .hw_table         ('0),
        .hw_word          ('0),
        .win1_word        ('0),
        .win2_word        ('0),
        .hd_valid         (1'b0),
        .hd_query         (1'b0),
        .hd_bank          (1'b0),
        .hd_key           (free_key),
        .hd_increment     (free_lead),
        .hd_heavy_index   (free_index),
        .bucket_valid     (bucket_valid),
        .bucket_match     (bucket_match),
        .bucket_flag      (bucket_flag),
        .bucket_key       (bucket_key),
        .bucket_vote_plus (rel_vote_plus),
        .bucket_vote_minus(rel_vote_minus),
        .sum_plain        (rel_sum_plain),
        .overflow_plain   (rel_overflow_plain),
        .sum_grow         (rel_sum_grow),
        .overflow_grow    (rel_overflow_grow),
        .sum_fresh        (rel_sum_fresh),
        .minus_plain      (rel_minus_plain),
        .minus_charge     (rel_minus_charge),
        .evict_plain      (rel_evict_plain),
        .evict_grow       (rel_evict_grow),
        .evict_charge     (rel_evict_charge),
        .evict_fresh      (rel_evict_fresh),
        .min_plain        (rel_min_plain),
        .min_grow         (rel_min_grow),
        .min_fresh        (rel_min_fresh),
        .lower_flag_plain (lower_flag_plain),
        .lower_flag_except(lower_flag_except),
        .shared           (shared),
        .same_key         (same_key),
        .bucket_lights    (bucket_lights)
    );

    assign rel_increment   = free_increment;
    assign rel_lead        = free_lead;
    assign rel_lambda_log2 = free_lambda_log2;
  end else begin : g_pipeline_fetch
    // The relations are taken on the HD registers, so they bind exactly the
    // values that the decision uses. The lead increment and λ are those that
    // HF saw one cycle earlier.
    logic [   INC_W-1:0] lead_seen_reg;
    logic [LAMBDA_W-1:0] lambda_seen_reg;

    always_ff @(posedge clk) begin
      lead_seen_reg   <= u_heavy.hd_increment_reg;
      lambda_seen_reg <= u_heavy.hf_lambda_log2_reg;
    end

    assign rel_vote_plus      = u_heavy.hd_bucket_vote_plus_reg;
    assign rel_vote_minus     = u_heavy.hd_bucket_vote_minus_reg;
    assign rel_increment      = u_heavy.hd_increment_reg;
    assign rel_lead           = lead_seen_reg;
    assign rel_lambda_log2    = lambda_seen_reg;
    assign rel_sum_plain      = u_heavy.hd_sum_plain_reg;
    assign rel_overflow_plain = u_heavy.hd_overflow_plain_reg;
    assign rel_sum_grow       = u_heavy.hd_sum_grow_reg;
    assign rel_overflow_grow  = u_heavy.hd_overflow_grow_reg;
    assign rel_sum_fresh      = u_heavy.hd_sum_fresh_reg;
    assign rel_minus_plain    = u_heavy.hd_minus_plain_reg;
    assign rel_minus_charge   = u_heavy.hd_minus_charge_reg;
    assign rel_evict_plain    = u_heavy.hd_evict_plain_reg;
    assign rel_evict_grow     = u_heavy.hd_evict_grow_reg;
    assign rel_evict_charge   = u_heavy.hd_evict_charge_reg;
    assign rel_evict_fresh    = u_heavy.hd_evict_fresh_reg;
    assign rel_min_plain      = u_heavy.hd_min_plain_reg;
    assign rel_min_grow       = u_heavy.hd_min_grow_reg;
    assign rel_min_fresh      = u_heavy.hd_min_fresh_reg;
  end

  // key match and the flags below each install target
  logic [    T-1:0]            rel_valid;
  logic [    T-1:0]            rel_match;
  logic [    T-1:0]            rel_flag;
  logic [    T-1:0][KEY_W-1:0] rel_key;
  logic [KEY_W-1:0]            rel_op_key;
  logic [    T-1:0]            rel_lower_plain;
  logic [    T-1:0][    T-1:0] rel_lower_except;

  if (ARITHMETIC != 0) begin : g_arithmetic_flags
    assign rel_valid        = g_arithmetic.bucket_valid;
    assign rel_match        = g_arithmetic.bucket_match;
    assign rel_flag         = g_arithmetic.bucket_flag;
    assign rel_key          = g_arithmetic.bucket_key;
    assign rel_op_key       = g_arithmetic.free_key;
    assign rel_lower_plain  = g_arithmetic.lower_flag_plain;
    assign rel_lower_except = g_arithmetic.lower_flag_except;
  end else begin : g_pipeline_flags
    assign rel_valid        = u_heavy.hd_bucket_valid_reg;
    assign rel_match        = u_heavy.hd_bucket_match_reg;
    assign rel_flag         = u_heavy.hd_bucket_flag_reg;
    assign rel_key          = u_heavy.hd_bucket_key_reg;
    assign rel_op_key       = u_heavy.hd_key_reg;
    assign rel_lower_plain  = u_heavy.hd_lower_flag_plain_reg;
    assign rel_lower_except = u_heavy.hd_lower_flag_except_reg;
  end

  logic relation_flags;

  always_comb begin
    relation_flags = 1'b1;
    for (int t = 0; t < T; t++) begin
      logic below;
      if (rel_match[t] != (rel_valid[t] && rel_key[t] == rel_op_key)) begin
        relation_flags = 1'b0;
      end
      below = 1'b0;
      for (int b = 0; b < t; b++) begin
        below = below || rel_flag[b];
      end
      if (rel_lower_plain[t] != below) begin
        relation_flags = 1'b0;
      end
      for (int left_out = 0; left_out < T; left_out++) begin
        below = 1'b0;
        for (int b = 0; b < t; b++) begin
          if (b != left_out) begin
            below = below || rel_flag[b];
          end
        end
        if (rel_lower_except[left_out][t] != below) begin
          relation_flags = 1'b0;
        end
      end
    end
  end

  logic [T-1:0] relation_plain;
  logic [T-1:0] relation_grow;
  logic [T-1:0] relation_charge;
  logic         relation_fresh;
  logic         relation_lambda;

  always_comb begin
    logic [VOTE_W-1:0]             increment;
    logic [VOTE_W-1:0]             lead;
    logic [  VOTE_W:0]             plain;
    logic [  VOTE_W:0]             grown;
    logic [  VOTE_W:0]             regrown;
    logic [VOTE_W-1:0]             charged;
    logic [     T-1:0][VOTE_W-1:0] changed;

    increment = VOTE_W'(rel_increment);
    lead = VOTE_W'(rel_lead);
    relation_lambda = rel_lambda_log2 >= `SRE_LAMBDA_LOG2_MIN &&
        rel_lambda_log2 <= `SRE_LAMBDA_LOG2_MAX;

    // bucket as read
    relation_fresh = rel_sum_fresh == (INC_W + 1)'(plus_add(lead, increment)) &&
        rel_evict_fresh == evict_test(lead, '0, increment, rel_lambda_log2) &&
        rel_min_plain == lowest_min(rel_vote_plus);
    for (int t = 0; t < T; t++) begin
      plain = plus_add(rel_vote_plus[t], increment);
      charged = minus_add(rel_vote_minus[t], lead);
      relation_plain[t] = rel_sum_plain[t] == plain[VOTE_W-1:0] &&
          rel_overflow_plain[t] == plain[VOTE_W] &&
          rel_minus_plain[t] == minus_add(rel_vote_minus[t], increment) && rel_evict_plain[t] ==
          evict_test(rel_vote_plus[t], rel_vote_minus[t], increment, rel_lambda_log2);

      // bucket charged by the op ahead
      relation_charge[t] = rel_minus_charge[t] == minus_add(charged, increment) &&
          rel_evict_charge[t] == evict_test(rel_vote_plus[t], charged, increment, rel_lambda_log2);

      // bucket grown by the op ahead, which only happens without overflow
      grown = plus_add(rel_vote_plus[t], lead);
      regrown = plus_add(grown[VOTE_W-1:0], increment);
      changed = rel_vote_plus;
      changed[t] = grown[VOTE_W-1:0];
      relation_grow[t] = grown[VOTE_W] || (rel_sum_grow[t] == regrown[VOTE_W-1:0] &&
          rel_overflow_grow[t] == regrown[VOTE_W] &&
          rel_evict_grow[t] == evict_test(grown[VOTE_W-1:0], rel_vote_minus[t], increment,
                                          rel_lambda_log2) &&
          rel_min_grow[t] == lowest_min(changed));

      // bucket filled by the op ahead
      changed = rel_vote_plus;
      changed[t] = lead;
      relation_fresh = relation_fresh && rel_min_fresh[t] == lowest_min(changed);
    end
  end

  logic relations_hold;

  assign relations_hold = relation_flags && (!relation_lambda ||
      (&relation_plain && &relation_grow && &relation_charge && relation_fresh));

  always_comb begin
    if (ARITHMETIC != 0) begin
      assume (relation_lambda);
      if (ARITHMETIC[0]) assert (&relation_plain);
      if (ARITHMETIC[1]) assert (&relation_grow);
      if (ARITHMETIC[2]) assert (&relation_charge);
      if (ARITHMETIC[3]) assert (relation_fresh);
      if (ARITHMETIC[4]) assert (relation_flags);
    end else if (rst_n) begin
      assume (relations_hold);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference decision
  // ---------------------------------------------------------------------------
  // The rules of the record update are applied to the words that HD decides
  // on. Those words are proved equal to the sequential state further down,
  // so together the two checks give the sequential update.
  typedef struct packed {
    logic                valid;
    logic                query;
    logic                bank;
    logic [1:0]          key_id;
    logic                count_mode;
    logic [INC_W-1:0]    increment;
    logic [TAG_W-1:0]    tag;
    logic [T-1:0]        write_table;
    logic [BUCKET_W-1:0] word;
    logic                update;
    logic                evict;
    logic                overflow;
    logic                found;
    logic                flag;
    logic [VOTE_W-1:0]   vote_plus;
    logic [LBUS_W-1:0]   index;
    logic [VOTE_W-1:0]   light_units;
    logic [ROUND_W-1:0]  rounding;
    logic [LAMBDA_W-1:0] lambda_log2;
    logic                install;
    logic                evicted_zero;
    logic                minus_saturated;
    logic                lower_flagged;
    logic                grow;
    logic                charge;
    logic [VOTE_W-1:0]   old_vote_plus;
    logic [VOTE_W-1:0]   replaced_vote_plus;
  } expect_t;

  expect_t                             decision;
  operation_t                          op;
  logic       [ KEY_W-1:0]             op_key;
  logic       [     T-1:0]             match;
  logic                                any_match;
  logic                                any_empty;
  int                                  match_table;
  int                                  empty_table;
  int                                  min_table;
  logic                                lower_flag;
  bucket_t                             chosen;
  bucket_t                             written;
  logic       [     T-1:0]             smallest;
  logic       [     T-1:0][VOTE_W-1:0] decided_vote_plus;
  logic       [VOTE_W-1:0]             op_increment;
  logic       [  VOTE_W:0]             plus_sum;
  logic       [  VOTE_W:0]             minus_raw;
  logic       [  VOTE_W:0]             evict_round_up;
  logic       [VOTE_W+6:0]             evict_bytes;
  logic       [ INC_W+6:0]             record_bytes;

  assign op     = hd_op_reg;
  assign op_key = pool_key[op.key_id];

  always_comb begin
    for (int t = 0; t < T; t++) begin
      match[t] = decided[t].valid && decided[t].key == op_key;
    end

    // first match, first empty and smallest vote+, ties to the lowest table
    any_match   = 1'b0;
    any_empty   = 1'b0;
    match_table = 0;
    empty_table = 0;
    for (int t = T - 1; t >= 0; t--) begin
      if (match[t]) begin
        any_match   = 1'b1;
        match_table = t;
      end
      if (!decided[t].valid) begin
        any_empty   = 1'b1;
        empty_table = t;
      end
    end
    for (int t = 0; t < T; t++) begin
      decided_vote_plus[t] = decided[t].vote_plus;
    end
    smallest  = lowest_min(decided_vote_plus);
    min_table = 0;
    for (int t = 0; t < T; t++) begin
      if (smallest[t]) begin
        min_table = t;
      end
    end
    lower_flag = 1'b0;
    for (int t = 0; t < T; t++) begin
      if (t < empty_table && decided[t].flag) begin
        lower_flag = 1'b1;
      end
    end

    chosen = decided[any_match?match_table : min_table];
    op_increment = VOTE_W'(op.increment);
    plus_sum = plus_add(chosen.vote_plus, op_increment);
    minus_raw = {1'b0, chosen.vote_minus} + {1'b0, op_increment};
    evict_round_up = {1'b0, chosen.vote_plus} + (VOTE_W + 1)'(63);
    evict_bytes = (VOTE_W + 7)'(evict_round_up[VOTE_W:6]) << 6;
    record_bytes = (INC_W + 7)'(op.light_units) << 6;

    decision = '0;
    decision.valid = op.valid;
    decision.query = op.query;
    decision.bank = op.bank;
    decision.key_id = op.key_id;
    decision.count_mode = op.count_mode;
    decision.increment = op.increment;
    decision.tag = op.tag;
    decision.lambda_log2 = op.lambda_log2;
    decision.old_vote_plus = chosen.vote_plus;
    decision.replaced_vote_plus = chosen.valid ? chosen.vote_plus : '0;
    decision.index = pool_lidx[op.key_id];
    decision.light_units = VOTE_W'(op.light_units);
    decision.rounding = op.count_mode ? ROUND_W'(record_bytes - (INC_W + 7)'(op.increment)) : '0;

    written = chosen;

    if (op.valid && op.query) begin
      decision.found     = any_match;
      decision.flag      = any_match && chosen.flag;
      decision.vote_plus = any_match ? chosen.vote_plus : '0;
    end else if (op.valid) begin
      // match
      if (any_match) begin
        decision.write_table[match_table] = 1'b1;
        if (!plus_sum[VOTE_W]) begin
          decision.grow     = 1'b1;
          written.vote_plus = plus_sum[VOTE_W-1:0];
        end else begin
          written.flag      = 1'b1;
          decision.update   = 1'b1;
          decision.overflow = 1'b1;
        end

        // install
      end else if (any_empty) begin
        decision.replaced_vote_plus       = '0;
        decision.write_table[empty_table] = 1'b1;
        decision.install                  = 1'b1;
        decision.lower_flagged            = lower_flag;
        written.valid                     = 1'b1;
        written.flag                      = lower_flag;
        written.key                       = op_key;
        written.vote_plus                 = VOTE_W'(op.increment);
        written.vote_minus                = '0;
        written.light_index               = pool_lidx[op.key_id];

        // charge, with eviction at λ times vote+
      end else begin
        decision.write_table[min_table] = 1'b1;
        if (evict_test(chosen.vote_plus, chosen.vote_minus, op_increment, op.lambda_log2)) begin
          decision.update = 1'b1;
          decision.evict = 1'b1;
          decision.install = 1'b1;
          decision.evicted_zero = chosen.valid && chosen.key == pool_key[0];
          decision.index = chosen.light_index;
          decision.light_units      = op.count_mode ? VOTE_W'(evict_round_up[VOTE_W:6]) : chosen.vote_plus;
          decision.rounding   = op.count_mode ?
              ROUND_W'(evict_bytes - (VOTE_W + 7)'(chosen.vote_plus)) : '0;
          written.flag = 1'b1;
          written.key = op_key;
          written.vote_plus = VOTE_W'(op.increment);
          written.vote_minus = '0;
          written.light_index = pool_lidx[op.key_id];
        end else begin
          decision.update          = 1'b1;
          decision.charge          = 1'b1;
          decision.minus_saturated = minus_raw[VOTE_W];
          written.vote_minus       = minus_add(chosen.vote_minus, op_increment);
        end
      end
    end

    decision.word = pack_bucket(written);
  end

  // ---------------------------------------------------------------------------
  // Expectation pipeline
  // ---------------------------------------------------------------------------
  expect_t              hw_expect_reg;
  expect_t              lop_expect_reg;
  bucket_t [     T-1:0] hw_decided_reg;
  logic    [ SUM_W-1:0] heavy_change_reg;

  logic    [ SUM_W-1:0] heavy_change;
  bucket_t              replaced;
  logic    [VOTE_W-1:0] replaced_vote_plus;

  // vote+ change of the one bucket that the design writes, from its own word
  always_comb begin
    replaced = '0;
    for (int t = 0; t < T; t++) begin
      if (u_heavy.hw_table_reg[t]) begin
        replaced = hw_decided_reg[t];
      end
    end
    replaced_vote_plus = replaced.valid ? replaced.vote_plus : '0;
    heavy_change       = '0;
    if (|u_heavy.hw_table_reg) begin
      heavy_change = SUM_W'(u_heavy.hw_word_reg[`SRE_BKT_VPLUS_LSB+:VOTE_W]) -
          SUM_W'(replaced_vote_plus);
    end
  end

  always_ff @(posedge clk) begin
    hw_expect_reg    <= decision;
    lop_expect_reg   <= hw_expect_reg;
    hw_decided_reg   <= decided;
    heavy_change_reg <= heavy_change;
    if (!rst_n) begin
      hw_expect_reg.valid  <= 1'b0;
      lop_expect_reg.valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequential state of the tracked buckets
  // ---------------------------------------------------------------------------
  // ref_word holds every write that has reached the RAM. ref_view adds the
  // write now in HW, which is the state that the operation in HD and the
  // forwarded words in HF must see.
  logic [T-1:0][BUCKET_W-1:0] ref_word;
  logic [T-1:0][BUCKET_W-1:0] ref_view;
  logic [T-1:0]               ref_write;

  always_comb begin
    for (int t = 0; t < T; t++) begin
      ref_write[t] = hw_expect_reg.valid && hw_expect_reg.write_table[t] &&
          hw_expect_reg.bank == track_bank &&
          pool_hidx[hw_expect_reg.key_id][t] == pool_hidx[0][t];
      ref_view[t] = ref_write[t] ? hw_expect_reg.word : ref_word[t];
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < T; t++) begin
      if (ref_write[t]) begin
        ref_word[t] <= hw_expect_reg.word;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Initial table
  // ---------------------------------------------------------------------------
  logic [KEYS-1:0][BANKS-1:0][T-1:0] pool_owner;

  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < T; t++) begin
          pool_owner[k][b][t] = 1'b0;
          for (int i = 0; i < B; i++) begin
            if (ram_word[b][t][i][`SRE_BKT_VALID_BIT] &&
                ram_word[b][t][i][`SRE_BKT_KEY_LSB+:KEY_W] == pool_key[k]) begin
              pool_owner[k][b][t] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (starting) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < T; t++) begin
          for (int i = 0; i < B; i++) begin
            assume (bucket_reachable(ram_word[b][t][i], t, HIDX_W'(i)));
          end
        end
      end
      for (int k = 0; k < KEYS; k++) begin
        for (int b = 0; b < BANKS; b++) begin
          assume ($countones(pool_owner[k][b]) <= 1);
        end
      end
      assume (ref_word == tracked_ram);
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding equivalence
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      for (int t = 0; t < T; t++) begin
        // RAM contents
        assert (tracked_ram[t] == ref_word[t]);

        // forwarded word in HF
        if (at_tracked(hf_op_reg, t)) begin
          assert (fetched_word[t] == ref_view[t]);
        end

        // word decided on in HD
        if (at_tracked(hd_op_reg, t)) begin
          assert (pack_bucket(decided[t]) == ref_view[t]);
          assert (decided[t].valid == ref_view[t][`SRE_BKT_VALID_BIT]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding at every address
  // ---------------------------------------------------------------------------
  // The design's own state of a bucket is its RAM word, or the word now in HW
  // when that op writes it. Every operation from HM on must see exactly that
  // state at its buckets. An operation in HM still holds its read, and the
  // write of one cycle ago sits in the first window entry. These lemmas hold
  // at untracked buckets too and let k-induction close in a few steps.
  logic [BANKS-1:0][     T-1:0][B-1:0][BUCKET_W-1:0] design_state;
  logic [    T-1:0][HIDX_W-1:0]                      hw_index;
  logic [    T-1:0][HIDX_W-1:0]                      win1_index;

  assign hw_index   = u_heavy.hw_heavy_index_reg;
  assign win1_index = u_heavy.win1_index_reg;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < T; t++) begin
        for (int i = 0; i < B; i++) begin
          design_state[b][t][i] = ram_word[b][t][i];
          if (u_heavy.hw_table_reg[t] && u_heavy.hw_bank_reg == b[0] &&
              hw_index[t] == HIDX_W'(i)) begin
            design_state[b][t][i] = u_heavy.hw_word_reg;
          end
        end
      end
    end
  end

  logic [T-1:0][  HIDX_W-1:0] hm_index;
  logic [T-1:0][  HIDX_W-1:0] hf_index;
  logic [T-1:0][  HIDX_W-1:0] hd_index;
  logic [T-1:0][BUCKET_W-1:0] hm_pending;

  assign hm_index = pool_hidx[hm_op_reg.key_id];
  assign hf_index = pool_hidx[hf_op_reg.key_id];
  assign hd_index = pool_hidx[hd_op_reg.key_id];

  always_comb begin
    for (int t = 0; t < T; t++) begin
      hm_pending[t] = ram_read_word[hm_op_reg.bank][t];
      if (u_heavy.win1_table_reg[t] && u_heavy.win1_bank_reg == hm_op_reg.bank &&
          win1_index[t] == hm_index[t]) begin
        hm_pending[t] = u_heavy.win1_word_reg;
      end
      if (u_heavy.hw_table_reg[t] && u_heavy.hw_bank_reg == hm_op_reg.bank &&
          hw_index[t] == hm_index[t]) begin
        hm_pending[t] = u_heavy.hw_word_reg;
      end
    end
  end

  // Unused bits stay zero and an empty bucket stays all zeros, in every word
  function automatic logic bucket_clean(input logic [BUCKET_W-1:0] word);
    return word == pack_bucket(unpack_bucket(word)) && (word[`SRE_BKT_VALID_BIT] || word == '0);
  endfunction

  always_comb begin
    if (checking) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < T; t++) begin
          for (int i = 0; i < B; i++) begin
            assert (bucket_clean(ram_word[b][t][i]));
          end
        end
      end
      for (int t = 0; t < T; t++) begin
        if (hm_op_reg.valid) begin
          assert (hm_pending[t] == design_state[hm_op_reg.bank][t][hm_index[t]]);
        end
        if (hf_op_reg.valid) begin
          assert (fetched_word[t] == design_state[hf_op_reg.bank][t][hf_index[t]]);
        end
        if (hd_op_reg.valid) begin
          assert (pack_bucket(decided[t]) == design_state[hd_op_reg.bank][t][hd_index[t]]);
        end
        assert (ref_view[t] == design_state[track_bank][t][pool_hidx[0][t]]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome registers
  // ---------------------------------------------------------------------------
  // The outcome that HW holds for the light operation and for the bypass of
  // the next decision, and the neighbour compares that HD holds
  always_comb begin
    if (checking) begin
      assert (u_heavy.hw_update_reg == (hw_expect_reg.valid && hw_expect_reg.update));
      assert (u_heavy.hw_evict_reg == (hw_expect_reg.valid && hw_expect_reg.evict));
      assert (u_heavy.hw_overflow_reg == (hw_expect_reg.valid && hw_expect_reg.overflow));
      if (hw_expect_reg.valid && hw_expect_reg.query) begin
        assert (u_heavy.hw_found_reg == hw_expect_reg.found);
        if (hw_expect_reg.found) begin
          assert (u_heavy.hw_flag_reg == hw_expect_reg.flag);
          assert (u_heavy.hw_vote_plus_reg == hw_expect_reg.vote_plus);
        end
      end
      if (hw_expect_reg.valid && !hw_expect_reg.query) begin
        assert (u_heavy.hw_grow_reg == hw_expect_reg.grow);
        assert (u_heavy.hw_fresh_reg == hw_expect_reg.install);
        assert (u_heavy.hw_charge_reg == hw_expect_reg.charge);
      end
      if (hw_expect_reg.valid && !hw_expect_reg.query) begin
        assert (heavy_change == SUM_W'(hw_expect_reg.word[`SRE_BKT_VPLUS_LSB+:VOTE_W]) -
                                SUM_W'(hw_expect_reg.replaced_vote_plus));
      end
      if (hw_expect_reg.valid && hw_expect_reg.evict) begin
        assert (u_heavy.hw_vote_plus_reg == hw_expect_reg.old_vote_plus);
        assert (u_heavy.hw_bucket_light_index_reg == hw_expect_reg.index);
      end
      if (hd_op_reg.valid) begin
        for (int t = 0; t < T; t++) begin
          assert (u_heavy.hd_shared_reg[t] == (hw_op_reg.valid && !hw_op_reg.query &&
                                               hw_op_reg.bank == hd_op_reg.bank &&
                                               pool_hidx[hw_op_reg.key_id][t] == hd_index[t]));
        end
        if (hw_op_reg.valid) begin
          assert (u_heavy.hd_same_key_reg == (hw_op_reg.key_id == hd_op_reg.key_id));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bucket writes
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      assert (u_heavy.hw_table_reg == (hw_expect_reg.valid ? hw_expect_reg.write_table : '0));
      if (hw_expect_reg.valid && |hw_expect_reg.write_table) begin
        assert (u_heavy.hw_word_reg == hw_expect_reg.word);
        assert (u_heavy.hw_bank_reg == hw_expect_reg.bank);
      end
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < T; t++) begin
          assert (ram_wr_en[b][t] == (hw_expect_reg.valid && hw_expect_reg.write_table[t] &&
                                      hw_expect_reg.bank == b[0]));
          if (ram_wr_en[b][t]) begin
            assert (ram_wr_addr[b][t] == pool_hidx[hw_expect_reg.key_id][t]);
            assert (ram_wr_data[b][t] == hw_expect_reg.word);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Light operation
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      assert (lop_valid == lop_expect_reg.valid);
      assert (stat_eviction == (lop_expect_reg.valid && lop_expect_reg.evict));
      assert (stat_vplus_sat == (lop_expect_reg.valid && lop_expect_reg.overflow));
      if (lop_expect_reg.valid) begin
        assert (lop_query == lop_expect_reg.query);
        assert (lop_bank == lop_expect_reg.bank);
        assert (stat_heavy_bank == lop_expect_reg.bank);
        assert (lop_count_mode == lop_expect_reg.count_mode);
        assert (lop_found == lop_expect_reg.found);
        assert (lop_flag == lop_expect_reg.flag);
        assert (lop_vote_plus == lop_expect_reg.vote_plus);
        if (lop_expect_reg.query) begin
          assert (lop_index == lop_expect_reg.index);
          assert (lop_tag == lop_expect_reg.tag);
        end else begin
          assert (lop_update == lop_expect_reg.update);
        end
        if (lop_expect_reg.update) begin
          assert (lop_index == lop_expect_reg.index);
          assert (lop_units == lop_expect_reg.light_units);
          assert (lop_rounding == lop_expect_reg.rounding);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Heavy half of the row sum
  // ---------------------------------------------------------------------------
  // Per record, the vote+ change of the written bucket plus the units sent to
  // the light part equals the increment, with 64 units less the rounding in
  // byte mode. Taken modulo 2^48 like the tallies.
  logic [SUM_W-1:0] light_share;

  always_comb begin
    light_share = '0;
    if (lop_update) begin
      light_share = lop_count_mode ?
          (SUM_W'(lop_units) << 6) - SUM_W'(lop_rounding) : SUM_W'(lop_units);
    end
    if (checking && lop_expect_reg.valid && !lop_expect_reg.query) begin
      assert (heavy_change_reg + light_share == SUM_W'(lop_expect_reg.increment));
    end
    if (checking && lop_expect_reg.valid && lop_expect_reg.query) begin
      assert (heavy_change_reg == '0);
      assert (!lop_update);
    end
  end

  // ---------------------------------------------------------------------------
  // Single ownership and reachable words
  // ---------------------------------------------------------------------------
  // Key 0 owns at most one of its candidate buckets in the tracked bank, both
  // in the RAM and in the state that includes the write in HW.
  logic [T-1:0] ram_owner;
  logic [T-1:0] view_owner;

  always_comb begin
    for (int t = 0; t < T; t++) begin
      ram_owner[t] = tracked_ram[t][`SRE_BKT_VALID_BIT] &&
          tracked_ram[t][`SRE_BKT_KEY_LSB+:KEY_W] == pool_key[0];
      view_owner[t] = ref_view[t][`SRE_BKT_VALID_BIT] &&
          ref_view[t][`SRE_BKT_KEY_LSB+:KEY_W] == pool_key[0];
    end
    if (checking) begin
      assert ($countones(ram_owner) <= 1);
      assert ($countones(view_owner) <= 1);
      for (int t = 0; t < T; t++) begin
        assert (bucket_reachable(ref_word[t], t, pool_hidx[0][t]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  // The cover task shows that the proof reaches each case from the free start
  // state. DD-1 is key 0 evicted from the tracked bank and installed again
  // within three cycles, inside the read-to-write window.
  logic [1:0] evicted_age_reg;
  logic       evicted_now;
  logic       reinstalled_now;

  assign evicted_now = hw_expect_reg.valid && hw_expect_reg.evicted_zero &&
      hw_expect_reg.bank == track_bank;
  assign reinstalled_now = hw_expect_reg.valid && hw_expect_reg.install &&
      hw_expect_reg.key_id == 2'd0 && hw_expect_reg.bank == track_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evicted_age_reg <= '0;
    end else if (evicted_now) begin
      evicted_age_reg <= 2'd1;
    end else if (evicted_age_reg != 2'd0) begin
      evicted_age_reg <= evicted_age_reg + 2'd1;
    end
  end

  logic [T-1:0] touched_tracked;
  logic [T-1:0] young_tracked;
  logic [T-1:0] recent_tracked;
  logic [T-1:0] oldest_tracked;

  for (genvar t = 0; t < T; t++) begin : g_cover_stage
    assign touched_tracked[t] = at_tracked(hd_op_reg, t) && u_heavy.u_decide.touch[t];
    assign young_tracked[t] = at_tracked(hf_op_reg, t) && u_heavy.u_fetch.hit_young[t];
    assign recent_tracked[t] = at_tracked(
        hf_op_reg, t
    ) && u_heavy.hf_hit_recent_reg[t] && !u_heavy.u_fetch.hit_young[t];
    assign oldest_tracked[t] = at_tracked(
        hf_op_reg, t
    ) && u_heavy.hf_hit_oldest_reg[t] && !u_heavy.hf_hit_recent_reg[t] &&
        !u_heavy.u_fetch.hit_young[t];
  end

  always_comb begin
    if (COVERS != 0 && rst_n) begin
      cover (stat_eviction && lop_expect_reg.lambda_log2 == `SRE_LAMBDA_LOG2_MIN);
      cover (stat_eviction && lop_expect_reg.lambda_log2 == `SRE_LAMBDA_LOG2_MAX);
      cover (stat_vplus_sat);
      cover (lop_expect_reg.valid && lop_expect_reg.minus_saturated);
      cover (lop_expect_reg.valid && lop_expect_reg.lower_flagged);
      cover (lop_valid && lop_found && lop_flag);
      cover (stat_eviction && lop_count_mode && lop_rounding != '0);
      cover (lop_update && !stat_eviction && lop_count_mode && lop_rounding != '0);
      cover (reinstalled_now && evicted_age_reg != 2'd0);
      cover (|touched_tracked);
      cover (|young_tracked);
      cover (|recent_tracked);
      cover (|oldest_tracked);
    end
  end

endmodule
