// =============================================================================
// sre_heavy_fetch.v : heavy HF stage, window forwarding and bucket tests
// =============================================================================
`include "sre_defs.vh"

module sre_heavy_fetch #(
    parameter HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire                                                  hf_bank,
    input wire [                                `SRE_KEY_W-1:0] hf_key,
    input wire [                             `SRE_LAMBDA_W-1:0] hf_lambda_log2,
    input wire [                                `SRE_INC_W-1:0] hf_increment,
    input wire [HEAVY_TABLES*`SRE_HEAVY_IDX_W(HEAVY_DEPTH)-1:0] hf_heavy_index,
    input wire [                              HEAVY_TABLES-1:0] hf_hit_pending,
    input wire [                              HEAVY_TABLES-1:0] hf_hit_recent,
    input wire [                              HEAVY_TABLES-1:0] hf_hit_oldest,
    input wire [                HEAVY_TABLES*`SRE_BUCKET_W-1:0] ram_rd_data,

    input wire [ HEAVY_TABLES-1:0] hw_table,
    input wire [`SRE_BUCKET_W-1:0] hw_word,
    input wire [`SRE_BUCKET_W-1:0] win1_word,
    input wire [`SRE_BUCKET_W-1:0] win2_word,

    input wire                                                  hd_valid,
    input wire                                                  hd_query,
    input wire                                                  hd_bank,
    input wire [                                `SRE_KEY_W-1:0] hd_key,
    input wire [                                `SRE_INC_W-1:0] hd_increment,
    input wire [HEAVY_TABLES*`SRE_HEAVY_IDX_W(HEAVY_DEPTH)-1:0] hd_heavy_index,

    output wire [             HEAVY_TABLES-1:0] bucket_valid,
    output wire [             HEAVY_TABLES-1:0] bucket_match,
    output wire [             HEAVY_TABLES-1:0] bucket_flag,
    output wire [  HEAVY_TABLES*`SRE_KEY_W-1:0] bucket_key,
    output wire [ HEAVY_TABLES*`SRE_VOTE_W-1:0] bucket_vote_plus,
    output wire [ HEAVY_TABLES*`SRE_VOTE_W-1:0] bucket_vote_minus,
    output wire [ HEAVY_TABLES*`SRE_VOTE_W-1:0] sum_plain,
    output wire [             HEAVY_TABLES-1:0] overflow_plain,
    output wire [ HEAVY_TABLES*`SRE_VOTE_W-1:0] sum_grow,
    output wire [             HEAVY_TABLES-1:0] overflow_grow,
    output wire [                 `SRE_INC_W:0] sum_fresh,
    output wire [ HEAVY_TABLES*`SRE_VOTE_W-1:0] minus_plain,
    output wire [ HEAVY_TABLES*`SRE_VOTE_W-1:0] minus_charge,
    output wire [             HEAVY_TABLES-1:0] evict_plain,
    output wire [             HEAVY_TABLES-1:0] evict_grow,
    output wire [             HEAVY_TABLES-1:0] evict_charge,
    output wire                                 evict_fresh,
    output wire [             HEAVY_TABLES-1:0] min_plain,
    output wire [HEAVY_TABLES*HEAVY_TABLES-1:0] min_grow,
    output wire [HEAVY_TABLES*HEAVY_TABLES-1:0] min_fresh,
    output wire [             HEAVY_TABLES-1:0] lower_flag_plain,
    output wire [HEAVY_TABLES*HEAVY_TABLES-1:0] lower_flag_except,
    output wire [             HEAVY_TABLES-1:0] shared,
    output wire                                 same_key,

    // light indices of each bucket
    output wire [HEAVY_TABLES*`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] bucket_lights
);

  localparam TABLES = HEAVY_TABLES;
  localparam IDX_W = `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam KEY_W = `SRE_KEY_W;
  localparam VOTE_W = `SRE_VOTE_W;
  localparam INC_W = `SRE_INC_W;
  localparam BUCKET_W = `SRE_BUCKET_W;
  localparam ROWS = `SRE_LIGHT_ROWS;
  localparam LIGHT_IDX_W = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam LIDX_W = ROWS * LIGHT_IDX_W;
  localparam FIELD_W = `SRE_BKT_LIDX1_LSB - `SRE_BKT_LIDX0_LSB;
  localparam MARGIN_W = `SRE_THRESH_W + 4;

  // ---------------------------------------------------------------------------
  // Write window forwarding
  // ---------------------------------------------------------------------------
  // The youngest write to the same bank and bucket replaces the RAM word. The
  // pending hit was compared against the op then in HD, whose table is known
  // only now from its registered outcome.
  wire [TABLES-1:0] hit_young;

  assign hit_young = hf_hit_pending & hw_table;

  // ---------------------------------------------------------------------------
  // Bucket fields and tests
  // ---------------------------------------------------------------------------
  genvar table_index;
  genvar row;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_bucket
      wire [BUCKET_W-1:0] word;
      wire                unused_reserved_bits;

      assign word = hit_young[table_index] ? hw_word :
          hf_hit_recent[table_index] ? win1_word :
          hf_hit_oldest[table_index] ? win2_word :
          ram_rd_data[table_index*BUCKET_W+:BUCKET_W];

      assign bucket_valid[table_index] = word[`SRE_BKT_VALID_BIT];
      assign bucket_flag[table_index] = word[`SRE_BKT_FLAG_BIT];
      assign bucket_key[table_index*KEY_W+:KEY_W] = word[`SRE_BKT_KEY_LSB+:KEY_W];
      assign bucket_vote_plus[table_index*VOTE_W+:VOTE_W] = word[`SRE_BKT_VPLUS_LSB+:VOTE_W];
      assign bucket_vote_minus[table_index*VOTE_W+:VOTE_W] = word[`SRE_BKT_VMINUS_LSB+:VOTE_W];
      for (row = 0; row < ROWS; row = row + 1) begin : g_light_index
        assign bucket_lights[table_index*LIDX_W+row*LIGHT_IDX_W+:LIGHT_IDX_W] =
            word[`SRE_BKT_LIDX0_LSB+row*FIELD_W+:LIGHT_IDX_W];
      end

      assign bucket_match[table_index] = word[`SRE_BKT_VALID_BIT] &&
          (word[`SRE_BKT_KEY_LSB+:KEY_W] == hf_key);

      // reserved bits and the index padding are written as zero
      assign unused_reserved_bits = ^word[BUCKET_W-1:`SRE_BKT_LIDX0_LSB];

      sre_heavy_tests u_tests (
          .vote_plus     (word[`SRE_BKT_VPLUS_LSB+:VOTE_W]),
          .vote_minus    (word[`SRE_BKT_VMINUS_LSB+:VOTE_W]),
          .increment     (hf_increment),
          .lambda_log2   (hf_lambda_log2),
          .lead_increment(hd_increment),
          .sum_plain     (sum_plain[table_index*VOTE_W+:VOTE_W]),
          .overflow_plain(overflow_plain[table_index]),
          .sum_grow      (sum_grow[table_index*VOTE_W+:VOTE_W]),
          .overflow_grow (overflow_grow[table_index]),
          .minus_plain   (minus_plain[table_index*VOTE_W+:VOTE_W]),
          .minus_charge  (minus_charge[table_index*VOTE_W+:VOTE_W]),
          .evict_plain   (evict_plain[table_index]),
          .evict_grow    (evict_grow[table_index]),
          .evict_charge  (evict_charge[table_index])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Order of the buckets
  // ---------------------------------------------------------------------------
  sre_heavy_order #(
      .HEAVY_TABLES(HEAVY_TABLES)
  ) u_order (
      .vote_plus     (bucket_vote_plus),
      .lead_increment(hd_increment),
      .min_plain     (min_plain),
      .min_grow      (min_grow),
      .min_fresh     (min_fresh)
  );

  // ---------------------------------------------------------------------------
  // Flags below each install target
  // ---------------------------------------------------------------------------
  // An install into sub-table e is flagged when a bucket below e is flagged.
  // The except form leaves out bucket s, so the decision can put in the flag
  // that the op ahead wrote there, at [T s + e].
  reg     [       TABLES-1:0] lower_plain;
  reg     [TABLES*TABLES-1:0] lower_except;

  integer                     target;
  integer                     below;
  integer                     left_out;

  always @(*) begin
    for (target = 0; target < TABLES; target = target + 1) begin
      lower_plain[target] = 1'b0;
      for (below = 0; below < target; below = below + 1) begin
        lower_plain[target] = lower_plain[target] | bucket_flag[below];
      end
    end

    for (left_out = 0; left_out < TABLES; left_out = left_out + 1) begin
      for (target = 0; target < TABLES; target = target + 1) begin
        lower_except[left_out*TABLES+target] = 1'b0;
        for (below = 0; below < target; below = below + 1) begin
          if (below != left_out) begin
            lower_except[left_out*TABLES+target] = lower_except[left_out*TABLES+target] |
                bucket_flag[below];
          end
        end
      end
    end
  end

  assign lower_flag_plain  = lower_plain;
  assign lower_flag_except = lower_except;

  // ---------------------------------------------------------------------------
  // Neighbour compares
  // ---------------------------------------------------------------------------
  // The op in HD is the one ahead of this op. Its bank, index and key compares
  // are registered from here, so the decision loop carries no wide compare.
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_shared
      assign shared[table_index] = hd_valid && !hd_query && (hd_bank == hf_bank) &&
          (hd_heavy_index[table_index*IDX_W+:IDX_W] == hf_heavy_index[table_index*IDX_W+:IDX_W]);
    end
  endgenerate

  assign same_key = (hd_key == hf_key);

  // ---------------------------------------------------------------------------
  // Bucket freshly filled by the op ahead
  // ---------------------------------------------------------------------------
  // It holds vote+ equal to the lead increment and vote- of zero
  wire [MARGIN_W-1:0] lead_threshold;
  wire [MARGIN_W-1:0] fresh_margin;

  assign sum_fresh = {1'b0, hd_increment} + {1'b0, hf_increment};
  assign lead_threshold = {{(MARGIN_W - INC_W) {1'b0}}, hd_increment} << hf_lambda_log2;
  assign fresh_margin = lead_threshold - {{(MARGIN_W - INC_W) {1'b0}}, hf_increment} - 1'b1;
  assign evict_fresh = fresh_margin[MARGIN_W-1];

endmodule
