// =============================================================================
// sre_heavy_decide.v : heavy HD stage, bypass select and rule priority
// =============================================================================
`include "sre_defs.vh"

module sre_heavy_decide #(
    parameter HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire                                                        hd_valid,
    input wire                                                        hd_query,
    input wire [                                      `SRE_KEY_W-1:0] hd_key,
    input wire [                                      `SRE_INC_W-1:0] hd_increment,
    input wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] hd_light_index,
    input wire [                                    HEAVY_TABLES-1:0] hd_bucket_valid,
    input wire [                                    HEAVY_TABLES-1:0] hd_bucket_match,
    input wire [                                    HEAVY_TABLES-1:0] hd_bucket_flag,
    input wire [                         HEAVY_TABLES*`SRE_KEY_W-1:0] hd_bucket_key,
    input wire [                        HEAVY_TABLES*`SRE_VOTE_W-1:0] hd_bucket_vote_plus,
    input wire [                        HEAVY_TABLES*`SRE_VOTE_W-1:0] hd_bucket_vote_minus,
    input wire [                        HEAVY_TABLES*`SRE_VOTE_W-1:0] hd_sum_plain,
    input wire [                                    HEAVY_TABLES-1:0] hd_overflow_plain,
    input wire [                        HEAVY_TABLES*`SRE_VOTE_W-1:0] hd_sum_grow,
    input wire [                                    HEAVY_TABLES-1:0] hd_overflow_grow,
    input wire [                                        `SRE_INC_W:0] hd_sum_fresh,
    input wire [                        HEAVY_TABLES*`SRE_VOTE_W-1:0] hd_minus_plain,
    input wire [                        HEAVY_TABLES*`SRE_VOTE_W-1:0] hd_minus_charge,
    input wire [                                    HEAVY_TABLES-1:0] hd_evict_plain,
    input wire [                                    HEAVY_TABLES-1:0] hd_evict_grow,
    input wire [                                    HEAVY_TABLES-1:0] hd_evict_charge,
    input wire                                                        hd_evict_fresh,
    input wire [                                    HEAVY_TABLES-1:0] hd_min_plain,
    input wire [                       HEAVY_TABLES*HEAVY_TABLES-1:0] hd_min_grow,
    input wire [                       HEAVY_TABLES*HEAVY_TABLES-1:0] hd_min_fresh,
    input wire [                                    HEAVY_TABLES-1:0] hd_lower_flag_plain,
    input wire [                       HEAVY_TABLES*HEAVY_TABLES-1:0] hd_lower_flag_except,
    input wire [                                    HEAVY_TABLES-1:0] hd_shared,
    input wire                                                        hd_same_key,

    // light indices of each bucket
    input wire [HEAVY_TABLES*`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] hd_bucket_lights,

    input wire [ HEAVY_TABLES-1:0] hw_table,
    input wire                     hw_grow,
    input wire                     hw_fresh,
    input wire                     hw_charge,
    input wire [`SRE_BUCKET_W-1:0] hw_word,

    output wire [                                    HEAVY_TABLES-1:0] table_next,
    output wire                                                        grow_next,
    output wire                                                        fresh_next,
    output wire                                                        charge_next,
    output wire [                                   `SRE_BUCKET_W-1:0] word_next,
    output wire                                                        update_next,
    output wire                                                        evict_next,
    output wire                                                        overflow_next,
    output wire                                                        found_next,
    output wire [                                     `SRE_VOTE_W-1:0] vote_plus_next,
    output wire                                                        flag_next,
    output wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] light_index_next
);

  localparam TABLES = HEAVY_TABLES;
  localparam KEY_W = `SRE_KEY_W;
  localparam VOTE_W = `SRE_VOTE_W;
  localparam INC_W = `SRE_INC_W;
  localparam BUCKET_W = `SRE_BUCKET_W;
  localparam ROWS = `SRE_LIGHT_ROWS;
  localparam LIGHT_IDX_W = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam LIDX_W = ROWS * LIGHT_IDX_W;
  localparam FIELD_W = `SRE_BKT_LIDX1_LSB - `SRE_BKT_LIDX0_LSB;
  localparam UPPER_W = BUCKET_W - `SRE_BKT_LIDX0_LSB;

  // ---------------------------------------------------------------------------
  // Bypass select per bucket
  // ---------------------------------------------------------------------------
  // The outcome of the op ahead returns from HW within one cycle, so only
  // selection may sit on that path. A bucket that the op ahead wrote reads as
  // its HW word, and its sums and tests come precomputed from HF in the variant
  // that matches how that op changed it.
  wire [       TABLES-1:0] touch;
  wire [       TABLES-1:0] match;
  wire [       TABLES-1:0] touch_grow;
  wire [       TABLES-1:0] touch_fresh;
  wire [       TABLES-1:0] touch_charge;
  wire [       TABLES-1:0] occupied;
  wire [       TABLES-1:0] overflow;
  wire [       TABLES-1:0] evict;
  wire [ TABLES*KEY_W-1:0] current_key;
  wire [TABLES*VOTE_W-1:0] current_vote_plus;
  wire [TABLES*VOTE_W-1:0] current_vote_minus;
  wire [       TABLES-1:0] current_flag;
  wire [TABLES*LIDX_W-1:0] current_light_index;
  wire [TABLES*VOTE_W-1:0] grown_vote_plus;
  wire [TABLES*VOTE_W-1:0] charged_vote_minus;

  // valid, reserved and index padding bits of a written word are constant
  wire                     unused_word_bits;
  wire [       LIDX_W-1:0] hw_light_index;

  assign unused_word_bits = ^{hw_word[BUCKET_W-1:`SRE_BKT_LIDX0_LSB], hw_word[`SRE_BKT_VALID_BIT]};

  assign touch            = hd_shared & hw_table;
  assign touch_grow       = touch & {TABLES{hw_grow}};
  assign touch_fresh      = touch & {TABLES{hw_fresh}};
  assign touch_charge     = touch & {TABLES{hw_charge}};

  genvar table_index;
  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_hw_light_index
      assign hw_light_index[row*LIGHT_IDX_W+:LIGHT_IDX_W] =
          hw_word[`SRE_BKT_LIDX0_LSB+row*FIELD_W+:LIGHT_IDX_W];
    end

    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_bucket
      localparam K = table_index * KEY_W;
      localparam V = table_index * VOTE_W;
      localparam L = table_index * LIDX_W;

      assign occupied[table_index] = hd_bucket_valid[table_index] || touch_fresh[table_index];
      assign match[table_index] = touch_fresh[table_index] ? hd_same_key : hd_bucket_match[table_index];
      assign overflow[table_index] = touch_grow[table_index] ? hd_overflow_grow[table_index] :
          (hd_overflow_plain[table_index] && !touch_fresh[table_index]);
      assign evict[table_index] = touch_grow[table_index] ? hd_evict_grow[table_index] :
          touch_fresh[table_index] ? hd_evict_fresh :
          touch_charge[table_index] ? hd_evict_charge[table_index] :
          hd_evict_plain[table_index];

      assign current_key[K+:KEY_W] = touch[table_index] ?
          hw_word[`SRE_BKT_KEY_LSB+:KEY_W] : hd_bucket_key[K+:KEY_W];
      assign current_vote_plus[V+:VOTE_W] = touch[table_index] ?
          hw_word[`SRE_BKT_VPLUS_LSB+:VOTE_W] : hd_bucket_vote_plus[V+:VOTE_W];
      assign current_vote_minus[V+:VOTE_W] = touch[table_index] ?
          hw_word[`SRE_BKT_VMINUS_LSB+:VOTE_W] : hd_bucket_vote_minus[V+:VOTE_W];
      assign current_flag[table_index] = touch[table_index] ?
          hw_word[`SRE_BKT_FLAG_BIT] : hd_bucket_flag[table_index];
      assign current_light_index[L+:LIDX_W] = touch[table_index] ?
          hw_light_index : hd_bucket_lights[L+:LIDX_W];

      assign grown_vote_plus[V+:VOTE_W] = touch_grow[table_index] ? hd_sum_grow[V+:VOTE_W] :
          touch_fresh[table_index] ? {{(VOTE_W - INC_W - 1) {1'b0}}, hd_sum_fresh} :
          hd_sum_plain[V+:VOTE_W];
      assign charged_vote_minus[V+:VOTE_W] = touch_charge[table_index] ? hd_minus_charge[V+:VOTE_W] :
          touch_fresh[table_index] ? {{(VOTE_W - INC_W) {1'b0}}, hd_increment} :
          hd_minus_plain[V+:VOTE_W];
    end
  endgenerate

  // Smallest vote+
  wire [TABLES-1:0] smallest;
  reg [TABLES-1:0] smallest_changed;

  integer scenario;

  // The op ahead writes at most one bucket, so at most one scenario applies.
  always @(*) begin
    smallest_changed = {TABLES{1'b0}};
    for (scenario = 0; scenario < TABLES; scenario = scenario + 1) begin
      smallest_changed = smallest_changed |
          ({TABLES{touch_grow[scenario]}} & hd_min_grow[scenario*TABLES+:TABLES]) |
          ({TABLES{touch_fresh[scenario]}} & hd_min_fresh[scenario*TABLES+:TABLES]);
    end
  end

  assign smallest = (|(touch_grow | touch_fresh)) ? smallest_changed : hd_min_plain;

  // ---------------------------------------------------------------------------
  // Flag of an install
  // ---------------------------------------------------------------------------
  // The op ahead may have set the flag of the bucket it wrote, by an eviction,
  // an overflow or a flagged install. That bucket then counts with the flag of
  // the HW word, and the others with their HF flags.
  wire [TABLES-1:0] lower_flag;
  reg [TABLES-1:0] lower_flag_touched;

  integer touched;
  integer above;

  always @(*) begin
    lower_flag_touched = {TABLES{1'b0}};
    for (touched = 0; touched < TABLES; touched = touched + 1) begin
      for (above = 0; above < TABLES; above = above + 1) begin
        lower_flag_touched[above] = lower_flag_touched[above] | (touch[touched] &&
            (hd_lower_flag_except[touched*TABLES+above] ||
             (hw_word[`SRE_BKT_FLAG_BIT] && (touched < above))));
      end
    end
  end

  assign lower_flag = (|touch) ? lower_flag_touched : hd_lower_flag_plain;

  // ---------------------------------------------------------------------------
  // Rule priority
  // ---------------------------------------------------------------------------
  wire    [TABLES-1:0] empty;
  reg     [TABLES-1:0] lowest_match;
  reg     [TABLES-1:0] lowest_empty;
  reg                  match_seen;
  reg                  empty_seen;
  wire    [TABLES-1:0] target;
  wire                 any_match;
  wire                 any_empty;
  wire                 record;
  wire                 rule_charge;
  wire                 evicts;
  wire                 overflows;

  integer              position;

  assign empty = ~occupied;

  // Lowest match and lowest empty
  always @(*) begin
    match_seen = 1'b0;
    empty_seen = 1'b0;
    for (position = 0; position < TABLES; position = position + 1) begin
      lowest_match[position] = match[position] && !match_seen;
      lowest_empty[position] = empty[position] && !empty_seen;
      match_seen = match_seen || match[position];
      empty_seen = empty_seen || empty[position];
    end
  end

  assign any_match = |match;
  assign any_empty = |empty;
  assign target = any_match ? lowest_match : any_empty ? lowest_empty : smallest;

  assign record = hd_valid && !hd_query;
  assign rule_charge = !any_match && !any_empty;
  assign evicts = rule_charge && (|(smallest & evict));
  assign overflows = any_match && (|(lowest_match & overflow));

  // ---------------------------------------------------------------------------
  // Target bucket
  // ---------------------------------------------------------------------------
  reg     [ KEY_W-1:0] target_key;
  reg     [VOTE_W-1:0] target_vote_plus;
  reg     [VOTE_W-1:0] target_vote_minus;
  reg                  target_flag;
  reg     [LIDX_W-1:0] target_light_index;
  reg     [VOTE_W-1:0] target_grown;
  reg     [VOTE_W-1:0] target_charged;

  integer              select;

  always @(*) begin
    target_key         = {KEY_W{1'b0}};
    target_vote_plus   = {VOTE_W{1'b0}};
    target_vote_minus  = {VOTE_W{1'b0}};
    target_flag        = 1'b0;
    target_light_index = {LIDX_W{1'b0}};
    target_grown       = {VOTE_W{1'b0}};
    target_charged     = {VOTE_W{1'b0}};
    for (select = 0; select < TABLES; select = select + 1) begin
      target_key = target_key | ({KEY_W{target[select]}} & current_key[select*KEY_W+:KEY_W]);
      target_vote_plus = target_vote_plus |
          ({VOTE_W{target[select]}} & current_vote_plus[select*VOTE_W+:VOTE_W]);
      target_vote_minus = target_vote_minus |
          ({VOTE_W{target[select]}} & current_vote_minus[select*VOTE_W+:VOTE_W]);
      target_flag = target_flag | (target[select] & current_flag[select]);
      target_light_index = target_light_index |
          ({LIDX_W{target[select]}} & current_light_index[select*LIDX_W+:LIDX_W]);
      target_grown = target_grown |
          ({VOTE_W{target[select]}} & grown_vote_plus[select*VOTE_W+:VOTE_W]);
      target_charged = target_charged |
          ({VOTE_W{target[select]}} & charged_vote_minus[select*VOTE_W+:VOTE_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // New bucket word
  // ---------------------------------------------------------------------------
  wire                  fresh;
  wire                  grow;
  wire                  charge;
  wire                  install_flag;
  wire    [ LIDX_W-1:0] light_index_written;
  reg     [UPPER_W-1:0] index_fields;

  integer               field;

  assign fresh = !any_match && (any_empty || evicts);
  assign grow = any_match && !overflows;
  assign charge = rule_charge && !evicts;
  assign install_flag = |(lowest_empty & lower_flag);
  assign light_index_written = fresh ? hd_light_index : target_light_index;

  // Each light index sits zero-extended in its 16-bit field
  always @(*) begin
    index_fields = {UPPER_W{1'b0}};
    for (field = 0; field < ROWS; field = field + 1) begin
      index_fields[field*FIELD_W+:LIGHT_IDX_W] = light_index_written[field*LIGHT_IDX_W+:LIGHT_IDX_W];
    end
  end

  assign word_next[`SRE_BKT_KEY_LSB+:KEY_W] = fresh ? hd_key : target_key;
  assign word_next[`SRE_BKT_VPLUS_LSB+:VOTE_W] = fresh ? {{(VOTE_W - INC_W) {1'b0}}, hd_increment} :
      grow ? target_grown : target_vote_plus;
  assign word_next[`SRE_BKT_VMINUS_LSB+:VOTE_W] = fresh ? {VOTE_W{1'b0}} :
      charge ? target_charged : target_vote_minus;
  assign word_next[`SRE_BKT_FLAG_BIT] = fresh ? (evicts || install_flag) : (overflows || target_flag);
  assign word_next[`SRE_BKT_VALID_BIT] = 1'b1;
  assign word_next[BUCKET_W-1:`SRE_BKT_LIDX0_LSB] = index_fields;

  // ---------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------
  assign table_next = {TABLES{record}} & target;
  assign grow_next = grow;
  assign fresh_next = fresh;
  assign charge_next = charge;
  assign update_next = record && (overflows || rule_charge);
  assign evict_next = record && evicts;
  assign overflow_next = record && overflows;
  assign found_next = any_match;
  assign vote_plus_next = target_vote_plus;
  assign flag_next = target_flag;
  assign light_index_next = target_light_index;

endmodule
