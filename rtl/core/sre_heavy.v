// =============================================================================
// sre_heavy.v : heavy part pipeline, HR to HW
// =============================================================================
`include "sre_defs.vh"

module sre_heavy #(
    parameter HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire clk,
    input wire rst_n,

    input wire                                                        hs_valid,
    input wire                                                        hs_query,
    input wire                                                        hs_bank,
    input wire [                                      `SRE_KEY_W-1:0] hs_key,
    input wire                                                        hs_count_mode,
    input wire [                                   `SRE_LAMBDA_W-1:0] hs_lambda_log2,
    input wire [                                      `SRE_INC_W-1:0] hs_increment,
    input wire [                                    `SRE_UNITS_W-1:0] hs_units,
    input wire [                                      `SRE_TAG_W-1:0] hs_tag,
    input wire [      HEAVY_TABLES*`SRE_HEAVY_IDX_W(HEAVY_DEPTH)-1:0] hs_heavy_index,
    input wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] hs_light_index,

    input  wire                                         maint_bank,
    input  wire                                         maint_all_banks,
    input  wire                                         maint_heavy_rd_en,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_rd_addr,
    input  wire                                         maint_heavy_wr_en,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_wr_addr,
    output wire [       HEAVY_TABLES*`SRE_BUCKET_W-1:0] heavy_maint_rd_data,

    output wire                                                        lop_valid,
    output wire                                                        lop_query,
    output wire                                                        lop_update,
    output wire                                                        lop_bank,
    output wire                                                        lop_count_mode,
    output wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] lop_index,
    output wire [                                     `SRE_VOTE_W-1:0] lop_units,
    output wire [                                    `SRE_ROUND_W-1:0] lop_rounding,
    output wire [                                      `SRE_TAG_W-1:0] lop_tag,
    output wire                                                        lop_found,
    output wire                                                        lop_flag,
    output wire [                                     `SRE_VOTE_W-1:0] lop_vote_plus,

    output wire stat_eviction,
    output wire stat_vplus_sat,
    output wire stat_heavy_bank
);

  localparam TABLES = HEAVY_TABLES;
  localparam IDX_W = `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam INDEX_W = TABLES * IDX_W;
  localparam KEY_W = `SRE_KEY_W;
  localparam VOTE_W = `SRE_VOTE_W;
  localparam INC_W = `SRE_INC_W;
  localparam UNITS_W = `SRE_UNITS_W;
  localparam TAG_W = `SRE_TAG_W;
  localparam LAMBDA_W = `SRE_LAMBDA_W;
  localparam ROUND_W = `SRE_ROUND_W;
  localparam BUCKET_W = `SRE_BUCKET_W;
  localparam LIDX_W = `SRE_LIGHT_ROWS * `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  localparam SIZE_SUPPORTED = `SRE_SIZES_SUPPORTED(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);

  generate
    if (!SIZE_SUPPORTED) begin : g_unsupported_size
      sre_heavy_size_not_supported u_size_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // HM registers
  // ---------------------------------------------------------------------------
  reg                hm_valid_reg;
  reg                hm_query_reg;
  reg                hm_bank_reg;
  reg [   KEY_W-1:0] hm_key_reg;
  reg                hm_count_mode_reg;
  reg [LAMBDA_W-1:0] hm_lambda_log2_reg;
  reg [   INC_W-1:0] hm_increment_reg;
  reg [ UNITS_W-1:0] hm_units_reg;
  reg [   TAG_W-1:0] hm_tag_reg;
  reg [ INDEX_W-1:0] hm_heavy_index_reg;
  reg [  LIDX_W-1:0] hm_light_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hm_valid_reg <= 1'b0;
      hm_bank_reg  <= 1'b0;
    end else begin
      hm_valid_reg <= hs_valid;
      hm_bank_reg  <= hs_bank;
    end
  end

  always @(posedge clk) begin
    hm_query_reg       <= hs_query;
    hm_key_reg         <= hs_key;
    hm_count_mode_reg  <= hs_count_mode;
    hm_lambda_log2_reg <= hs_lambda_log2;
    hm_increment_reg   <= hs_increment;
    hm_units_reg       <= hs_units;
    hm_tag_reg         <= hs_tag;
    hm_heavy_index_reg <= hs_heavy_index;
    hm_light_index_reg <= hs_light_index;
  end

  // ---------------------------------------------------------------------------
  // HD and HW stage state
  // ---------------------------------------------------------------------------
  reg                     hd_valid_reg;
  reg                     hd_query_reg;
  reg                     hd_bank_reg;
  reg [        KEY_W-1:0] hd_key_reg;
  reg                     hd_count_mode_reg;
  reg [        INC_W-1:0] hd_increment_reg;
  reg [      UNITS_W-1:0] hd_units_reg;
  reg [        TAG_W-1:0] hd_tag_reg;
  reg [      INDEX_W-1:0] hd_heavy_index_reg;
  reg [       LIDX_W-1:0] hd_light_index_reg;
  reg [       TABLES-1:0] hd_bucket_valid_reg;
  reg [       TABLES-1:0] hd_bucket_match_reg;
  reg [       TABLES-1:0] hd_bucket_flag_reg;
  reg [ TABLES*KEY_W-1:0] hd_bucket_key_reg;
  reg [TABLES*VOTE_W-1:0] hd_bucket_vote_plus_reg;
  reg [TABLES*VOTE_W-1:0] hd_bucket_vote_minus_reg;
  reg [TABLES*LIDX_W-1:0] hd_bucket_light_index_reg;
  reg [TABLES*VOTE_W-1:0] hd_sum_plain_reg;
  reg [       TABLES-1:0] hd_overflow_plain_reg;
  reg [TABLES*VOTE_W-1:0] hd_sum_grow_reg;
  reg [       TABLES-1:0] hd_overflow_grow_reg;
  reg [          INC_W:0] hd_sum_fresh_reg;
  reg [TABLES*VOTE_W-1:0] hd_minus_plain_reg;
  reg [TABLES*VOTE_W-1:0] hd_minus_charge_reg;
  reg [       TABLES-1:0] hd_evict_plain_reg;
  reg [       TABLES-1:0] hd_evict_grow_reg;
  reg [       TABLES-1:0] hd_evict_charge_reg;
  reg                     hd_evict_fresh_reg;
  reg [       TABLES-1:0] hd_min_plain_reg;
  reg [TABLES*TABLES-1:0] hd_min_grow_reg;
  reg [TABLES*TABLES-1:0] hd_min_fresh_reg;
  reg [       TABLES-1:0] hd_lower_flag_plain_reg;
  reg [TABLES*TABLES-1:0] hd_lower_flag_except_reg;
  reg [       TABLES-1:0] hd_shared_reg;
  reg                     hd_same_key_reg;

  reg                     hw_valid_reg;
  reg                     hw_query_reg;
  reg                     hw_bank_reg;
  reg                     hw_count_mode_reg;
  reg [      ROUND_W-1:0] hw_increment_low_reg;
  reg [      UNITS_W-1:0] hw_units_reg;
  reg [        TAG_W-1:0] hw_tag_reg;
  reg [      INDEX_W-1:0] hw_heavy_index_reg;
  reg [       LIDX_W-1:0] hw_light_index_reg;
  reg [       TABLES-1:0] hw_table_reg;
  reg                     hw_grow_reg;
  reg                     hw_fresh_reg;
  reg                     hw_charge_reg;
  reg [     BUCKET_W-1:0] hw_word_reg;
  reg                     hw_update_reg;
  reg                     hw_evict_reg;
  reg                     hw_overflow_reg;
  reg                     hw_found_reg;
  reg [       VOTE_W-1:0] hw_vote_plus_reg;
  reg                     hw_flag_reg;
  reg [       LIDX_W-1:0] hw_bucket_light_index_reg;

  // ---------------------------------------------------------------------------
  // Write window
  // ---------------------------------------------------------------------------
  // The HW word is the youngest entry, followed by the writes of the two cycles
  // before. Together they hold every write that a read now in HF missed,
  // including the one that met its read on the same edge. Entries age out by
  // cycles, and a table bit is set only for the sub-table that was written.
  // The oldest entry keeps only its word, because its hits are compared while
  // it is still the middle entry.
  reg [       TABLES-1:0] win1_table_reg;
  reg                     win1_bank_reg;
  reg [      INDEX_W-1:0] win1_index_reg;
  reg [     BUCKET_W-1:0] win1_word_reg;
  reg [     BUCKET_W-1:0] win2_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      win1_table_reg <= {TABLES{1'b0}};
      win1_bank_reg  <= 1'b0;
    end else begin
      win1_table_reg <= hw_table_reg;
      win1_bank_reg  <= hw_bank_reg;
    end
  end

  always @(posedge clk) begin
    win1_index_reg <= hw_heavy_index_reg;
    win1_word_reg  <= hw_word_reg;
    win2_word_reg  <= win1_word_reg;
  end

  // ---------------------------------------------------------------------------
  // Window hits, one stage ahead of HF
  // ---------------------------------------------------------------------------
  // The op now in HD writes in the cycle this op reaches HF, so it is matched
  // on every index and qualified there by its outcome.
  wire [TABLES-1:0] hit_pending_next;
  wire [TABLES-1:0] hit_recent_next;
  wire [TABLES-1:0] hit_oldest_next;

  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_hit
      localparam I = table_index * IDX_W;

      assign hit_pending_next[table_index] = hd_valid_reg && !hd_query_reg &&
          (hd_bank_reg == hm_bank_reg) &&
          (hd_heavy_index_reg[I+:IDX_W] == hm_heavy_index_reg[I+:IDX_W]);
      assign hit_recent_next[table_index] = hw_table_reg[table_index] &&
          (hw_bank_reg == hm_bank_reg) &&
          (hw_heavy_index_reg[I+:IDX_W] == hm_heavy_index_reg[I+:IDX_W]);
      assign hit_oldest_next[table_index] = win1_table_reg[table_index] &&
          (win1_bank_reg == hm_bank_reg) &&
          (win1_index_reg[I+:IDX_W] == hm_heavy_index_reg[I+:IDX_W]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // HF registers
  // ---------------------------------------------------------------------------
  reg                hf_valid_reg;
  reg                hf_query_reg;
  reg                hf_bank_reg;
  reg [   KEY_W-1:0] hf_key_reg;
  reg                hf_count_mode_reg;
  reg [LAMBDA_W-1:0] hf_lambda_log2_reg;
  reg [   INC_W-1:0] hf_increment_reg;
  reg [ UNITS_W-1:0] hf_units_reg;
  reg [   TAG_W-1:0] hf_tag_reg;
  reg [ INDEX_W-1:0] hf_heavy_index_reg;
  reg [  LIDX_W-1:0] hf_light_index_reg;
  reg [  TABLES-1:0] hf_hit_pending_reg;
  reg [  TABLES-1:0] hf_hit_recent_reg;
  reg [  TABLES-1:0] hf_hit_oldest_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hf_valid_reg <= 1'b0;
      hf_bank_reg  <= 1'b0;
    end else begin
      hf_valid_reg <= hm_valid_reg;
      hf_bank_reg  <= hm_bank_reg;
    end
  end

  always @(posedge clk) begin
    hf_query_reg       <= hm_query_reg;
    hf_key_reg         <= hm_key_reg;
    hf_count_mode_reg  <= hm_count_mode_reg;
    hf_lambda_log2_reg <= hm_lambda_log2_reg;
    hf_increment_reg   <= hm_increment_reg;
    hf_units_reg       <= hm_units_reg;
    hf_tag_reg         <= hm_tag_reg;
    hf_heavy_index_reg <= hm_heavy_index_reg;
    hf_light_index_reg <= hm_light_index_reg;
    hf_hit_pending_reg <= hit_pending_next;
    hf_hit_recent_reg  <= hit_recent_next;
    hf_hit_oldest_reg  <= hit_oldest_next;
  end

  // ---------------------------------------------------------------------------
  // Sub-table RAMs
  // ---------------------------------------------------------------------------
  wire [TABLES*BUCKET_W-1:0] ram_rd_data;

  sre_heavy_store #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .pipe_rd_en         (hs_valid),
      .pipe_rd_bank       (hs_bank),
      .pipe_rd_index      (hs_heavy_index),
      .pipe_data_bank     (hf_bank_reg),
      .pipe_rd_data       (ram_rd_data),
      .pipe_wr_table      (hw_table_reg),
      .pipe_wr_bank       (hw_bank_reg),
      .pipe_wr_index      (hw_heavy_index_reg),
      .pipe_wr_data       (hw_word_reg),
      .maint_bank         (maint_bank),
      .maint_all_banks    (maint_all_banks),
      .maint_heavy_rd_en  (maint_heavy_rd_en),
      .maint_rd_addr      (maint_rd_addr),
      .maint_heavy_wr_en  (maint_heavy_wr_en),
      .maint_wr_addr      (maint_wr_addr),
      .heavy_maint_rd_data(heavy_maint_rd_data)
  );

  // ---------------------------------------------------------------------------
  // HF stage
  // ---------------------------------------------------------------------------
  wire [       TABLES-1:0] hf_bucket_valid;
  wire [       TABLES-1:0] hf_bucket_match;
  wire [       TABLES-1:0] hf_bucket_flag;
  wire [ TABLES*KEY_W-1:0] hf_bucket_key;
  wire [TABLES*VOTE_W-1:0] hf_bucket_vote_plus;
  wire [TABLES*VOTE_W-1:0] hf_bucket_vote_minus;
  wire [TABLES*LIDX_W-1:0] hf_bucket_light_index;
  wire [TABLES*VOTE_W-1:0] hf_sum_plain;
  wire [       TABLES-1:0] hf_overflow_plain;
  wire [TABLES*VOTE_W-1:0] hf_sum_grow;
  wire [       TABLES-1:0] hf_overflow_grow;
  wire [          INC_W:0] hf_sum_fresh;
  wire [TABLES*VOTE_W-1:0] hf_minus_plain;
  wire [TABLES*VOTE_W-1:0] hf_minus_charge;
  wire [       TABLES-1:0] hf_evict_plain;
  wire [       TABLES-1:0] hf_evict_grow;
  wire [       TABLES-1:0] hf_evict_charge;
  wire                     hf_evict_fresh;
  wire [       TABLES-1:0] hf_min_plain;
  wire [TABLES*TABLES-1:0] hf_min_grow;
  wire [TABLES*TABLES-1:0] hf_min_fresh;
  wire [       TABLES-1:0] hf_lower_flag_plain;
  wire [TABLES*TABLES-1:0] hf_lower_flag_except;
  wire [       TABLES-1:0] hf_shared;
  wire                     hf_same_key;

  sre_heavy_fetch #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_fetch (
      .hf_bank          (hf_bank_reg),
      .hf_key           (hf_key_reg),
      .hf_lambda_log2   (hf_lambda_log2_reg),
      .hf_increment     (hf_increment_reg),
      .hf_heavy_index   (hf_heavy_index_reg),
      .hf_hit_pending   (hf_hit_pending_reg),
      .hf_hit_recent    (hf_hit_recent_reg),
      .hf_hit_oldest    (hf_hit_oldest_reg),
      .ram_rd_data      (ram_rd_data),
      .hw_table         (hw_table_reg),
      .hw_word          (hw_word_reg),
      .win1_word        (win1_word_reg),
      .win2_word        (win2_word_reg),
      .hd_valid         (hd_valid_reg),
      .hd_query         (hd_query_reg),
      .hd_bank          (hd_bank_reg),
      .hd_key           (hd_key_reg),
      .hd_increment     (hd_increment_reg),
      .hd_heavy_index   (hd_heavy_index_reg),
      .bucket_valid     (hf_bucket_valid),
      .bucket_match     (hf_bucket_match),
      .bucket_flag      (hf_bucket_flag),
      .bucket_key       (hf_bucket_key),
      .bucket_vote_plus (hf_bucket_vote_plus),
      .bucket_vote_minus(hf_bucket_vote_minus),
      .bucket_lights    (hf_bucket_light_index),
      .sum_plain        (hf_sum_plain),
      .overflow_plain   (hf_overflow_plain),
      .sum_grow         (hf_sum_grow),
      .overflow_grow    (hf_overflow_grow),
      .sum_fresh        (hf_sum_fresh),
      .minus_plain      (hf_minus_plain),
      .minus_charge     (hf_minus_charge),
      .evict_plain      (hf_evict_plain),
      .evict_grow       (hf_evict_grow),
      .evict_charge     (hf_evict_charge),
      .evict_fresh      (hf_evict_fresh),
      .min_plain        (hf_min_plain),
      .min_grow         (hf_min_grow),
      .min_fresh        (hf_min_fresh),
      .lower_flag_plain (hf_lower_flag_plain),
      .lower_flag_except(hf_lower_flag_except),
      .shared           (hf_shared),
      .same_key         (hf_same_key)
  );

  // ---------------------------------------------------------------------------
  // HD registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      hd_valid_reg <= 1'b0;
      hd_bank_reg  <= 1'b0;
    end else begin
      hd_valid_reg <= hf_valid_reg;
      hd_bank_reg  <= hf_bank_reg;
    end
  end

  always @(posedge clk) begin
    hd_query_reg              <= hf_query_reg;
    hd_key_reg                <= hf_key_reg;
    hd_count_mode_reg         <= hf_count_mode_reg;
    hd_increment_reg          <= hf_increment_reg;
    hd_units_reg              <= hf_units_reg;
    hd_tag_reg                <= hf_tag_reg;
    hd_heavy_index_reg        <= hf_heavy_index_reg;
    hd_light_index_reg        <= hf_light_index_reg;
    hd_bucket_valid_reg       <= hf_bucket_valid;
    hd_bucket_match_reg       <= hf_bucket_match;
    hd_bucket_flag_reg        <= hf_bucket_flag;
    hd_bucket_key_reg         <= hf_bucket_key;
    hd_bucket_vote_plus_reg   <= hf_bucket_vote_plus;
    hd_bucket_vote_minus_reg  <= hf_bucket_vote_minus;
    hd_bucket_light_index_reg <= hf_bucket_light_index;
    hd_sum_plain_reg          <= hf_sum_plain;
    hd_overflow_plain_reg     <= hf_overflow_plain;
    hd_sum_grow_reg           <= hf_sum_grow;
    hd_overflow_grow_reg      <= hf_overflow_grow;
    hd_sum_fresh_reg          <= hf_sum_fresh;
    hd_minus_plain_reg        <= hf_minus_plain;
    hd_minus_charge_reg       <= hf_minus_charge;
    hd_evict_plain_reg        <= hf_evict_plain;
    hd_evict_grow_reg         <= hf_evict_grow;
    hd_evict_charge_reg       <= hf_evict_charge;
    hd_evict_fresh_reg        <= hf_evict_fresh;
    hd_min_plain_reg          <= hf_min_plain;
    hd_min_grow_reg           <= hf_min_grow;
    hd_min_fresh_reg          <= hf_min_fresh;
    hd_lower_flag_plain_reg   <= hf_lower_flag_plain;
    hd_lower_flag_except_reg  <= hf_lower_flag_except;
    hd_shared_reg             <= hf_shared;
    hd_same_key_reg           <= hf_same_key;
  end

  // ---------------------------------------------------------------------------
  // HD stage
  // ---------------------------------------------------------------------------
  wire [  TABLES-1:0] hd_table_next;
  wire                hd_grow_next;
  wire                hd_fresh_next;
  wire                hd_charge_next;
  wire [BUCKET_W-1:0] hd_word_next;
  wire                hd_update_next;
  wire                hd_evict_next;
  wire                hd_overflow_next;
  wire                hd_found_next;
  wire [  VOTE_W-1:0] hd_vote_plus_next;
  wire                hd_flag_next;
  wire [  LIDX_W-1:0] hd_light_index_next;

  sre_heavy_decide #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_decide (
      .hd_valid            (hd_valid_reg),
      .hd_query            (hd_query_reg),
      .hd_key              (hd_key_reg),
      .hd_increment        (hd_increment_reg),
      .hd_light_index      (hd_light_index_reg),
      .hd_bucket_valid     (hd_bucket_valid_reg),
      .hd_bucket_match     (hd_bucket_match_reg),
      .hd_bucket_flag      (hd_bucket_flag_reg),
      .hd_bucket_key       (hd_bucket_key_reg),
      .hd_bucket_vote_plus (hd_bucket_vote_plus_reg),
      .hd_bucket_vote_minus(hd_bucket_vote_minus_reg),
      .hd_bucket_lights    (hd_bucket_light_index_reg),
      .hd_sum_plain        (hd_sum_plain_reg),
      .hd_overflow_plain   (hd_overflow_plain_reg),
      .hd_sum_grow         (hd_sum_grow_reg),
      .hd_overflow_grow    (hd_overflow_grow_reg),
      .hd_sum_fresh        (hd_sum_fresh_reg),
      .hd_minus_plain      (hd_minus_plain_reg),
      .hd_minus_charge     (hd_minus_charge_reg),
      .hd_evict_plain      (hd_evict_plain_reg),
      .hd_evict_grow       (hd_evict_grow_reg),
      .hd_evict_charge     (hd_evict_charge_reg),
      .hd_evict_fresh      (hd_evict_fresh_reg),
      .hd_min_plain        (hd_min_plain_reg),
      .hd_min_grow         (hd_min_grow_reg),
      .hd_min_fresh        (hd_min_fresh_reg),
      .hd_lower_flag_plain (hd_lower_flag_plain_reg),
      .hd_lower_flag_except(hd_lower_flag_except_reg),
      .hd_shared           (hd_shared_reg),
      .hd_same_key         (hd_same_key_reg),
      .hw_table            (hw_table_reg),
      .hw_grow             (hw_grow_reg),
      .hw_fresh            (hw_fresh_reg),
      .hw_charge           (hw_charge_reg),
      .hw_word             (hw_word_reg),
      .table_next          (hd_table_next),
      .grow_next           (hd_grow_next),
      .fresh_next          (hd_fresh_next),
      .charge_next         (hd_charge_next),
      .word_next           (hd_word_next),
      .update_next         (hd_update_next),
      .evict_next          (hd_evict_next),
      .overflow_next       (hd_overflow_next),
      .found_next          (hd_found_next),
      .vote_plus_next      (hd_vote_plus_next),
      .flag_next           (hd_flag_next),
      .light_index_next    (hd_light_index_next)
  );

  // ---------------------------------------------------------------------------
  // HW registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      hw_valid_reg    <= 1'b0;
      hw_bank_reg     <= 1'b0;
      hw_table_reg    <= {TABLES{1'b0}};
      hw_update_reg   <= 1'b0;
      hw_evict_reg    <= 1'b0;
      hw_overflow_reg <= 1'b0;
    end else begin
      hw_valid_reg    <= hd_valid_reg;
      hw_bank_reg     <= hd_bank_reg;
      hw_table_reg    <= hd_table_next;
      hw_update_reg   <= hd_update_next;
      hw_evict_reg    <= hd_evict_next;
      hw_overflow_reg <= hd_overflow_next;
    end
  end

  always @(posedge clk) begin
    hw_query_reg              <= hd_query_reg;
    hw_count_mode_reg         <= hd_count_mode_reg;
    hw_increment_low_reg      <= hd_increment_reg[ROUND_W-1:0];
    hw_units_reg              <= hd_units_reg;
    hw_tag_reg                <= hd_tag_reg;
    hw_heavy_index_reg        <= hd_heavy_index_reg;
    hw_light_index_reg        <= hd_light_index_reg;
    hw_grow_reg               <= hd_grow_next;
    hw_fresh_reg              <= hd_fresh_next;
    hw_charge_reg             <= hd_charge_next;
    hw_word_reg               <= hd_word_next;
    hw_found_reg              <= hd_found_next;
    hw_vote_plus_reg          <= hd_vote_plus_next;
    hw_flag_reg               <= hd_flag_next;
    hw_bucket_light_index_reg <= hd_light_index_next;
  end

  // ---------------------------------------------------------------------------
  // Light operation
  // ---------------------------------------------------------------------------
  // An eviction carries the evicted vote+ in packets or rounded up to 64-byte
  // units, and the rounding tally takes what the units add beyond it.
  wire [ VOTE_W-1:0] evict_round_up;
  wire [ VOTE_W-1:0] evict_units;
  wire [ VOTE_W-1:0] units_next;
  wire [ROUND_W-1:0] rounding_base;
  wire [ROUND_W-1:0] rounding_next;
  wire               found;

  assign evict_round_up = {{ROUND_W{1'b0}}, hw_vote_plus_reg[VOTE_W-1:ROUND_W]} +
      {{(VOTE_W - 1) {1'b0}}, |hw_vote_plus_reg[ROUND_W-1:0]};
  assign evict_units = hw_count_mode_reg ? evict_round_up : hw_vote_plus_reg;
  assign units_next = hw_evict_reg ? evict_units : {{(VOTE_W - UNITS_W) {1'b0}}, hw_units_reg};
  assign rounding_base = hw_evict_reg ? hw_vote_plus_reg[ROUND_W-1:0] : hw_increment_low_reg;
  assign rounding_next = hw_count_mode_reg ? ({ROUND_W{1'b0}} - rounding_base) : {ROUND_W{1'b0}};
  assign found = hw_query_reg && hw_found_reg;

  // ---------------------------------------------------------------------------
  // Light operation registers
  // ---------------------------------------------------------------------------
  reg               lop_valid_reg;
  reg               lop_query_reg;
  reg               lop_update_reg;
  reg               lop_bank_reg;
  reg               lop_count_mode_reg;
  reg [ LIDX_W-1:0] lop_index_reg;
  reg [ VOTE_W-1:0] lop_units_reg;
  reg [ROUND_W-1:0] lop_rounding_reg;
  reg [  TAG_W-1:0] lop_tag_reg;
  reg               lop_found_reg;
  reg               lop_flag_reg;
  reg [ VOTE_W-1:0] lop_vote_plus_reg;
  reg               stat_eviction_reg;
  reg               stat_vplus_sat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lop_valid_reg      <= 1'b0;
      lop_update_reg     <= 1'b0;
      lop_bank_reg       <= 1'b0;
      stat_eviction_reg  <= 1'b0;
      stat_vplus_sat_reg <= 1'b0;
    end else begin
      lop_valid_reg      <= hw_valid_reg;
      lop_update_reg     <= hw_update_reg;
      lop_bank_reg       <= hw_bank_reg;
      stat_eviction_reg  <= hw_evict_reg;
      stat_vplus_sat_reg <= hw_overflow_reg;
    end
  end

  always @(posedge clk) begin
    lop_query_reg      <= hw_query_reg;
    lop_count_mode_reg <= hw_count_mode_reg;
    lop_index_reg      <= hw_evict_reg ? hw_bucket_light_index_reg : hw_light_index_reg;
    lop_units_reg      <= units_next;
    lop_rounding_reg   <= rounding_next;
    lop_tag_reg        <= hw_tag_reg;
    lop_found_reg      <= found;
    lop_flag_reg       <= found && hw_flag_reg;
    lop_vote_plus_reg  <= {VOTE_W{found}} & hw_vote_plus_reg;
  end

  assign lop_valid       = lop_valid_reg;
  assign lop_query       = lop_query_reg;
  assign lop_update      = lop_update_reg;
  assign lop_bank        = lop_bank_reg;
  assign lop_count_mode  = lop_count_mode_reg;
  assign lop_index       = lop_index_reg;
  assign lop_units       = lop_units_reg;
  assign lop_rounding    = lop_rounding_reg;
  assign lop_tag         = lop_tag_reg;
  assign lop_found       = lop_found_reg;
  assign lop_flag        = lop_flag_reg;
  assign lop_vote_plus   = lop_vote_plus_reg;
  assign stat_eviction   = stat_eviction_reg;
  assign stat_vplus_sat  = stat_vplus_sat_reg;
  assign stat_heavy_bank = lop_bank_reg;

endmodule
