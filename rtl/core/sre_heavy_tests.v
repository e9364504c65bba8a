// =============================================================================
// sre_heavy_tests.v : bucket sums and eviction tests of one op
// =============================================================================
`include "sre_defs.vh"

module sre_heavy_tests (
    input wire [  `SRE_VOTE_W-1:0] vote_plus,
    input wire [  `SRE_VOTE_W-1:0] vote_minus,
    input wire [   `SRE_INC_W-1:0] increment,
    input wire [`SRE_LAMBDA_W-1:0] lambda_log2,
    input wire [   `SRE_INC_W-1:0] lead_increment,

    output wire [`SRE_VOTE_W-1:0] sum_plain,
    output wire                   overflow_plain,
    output wire [`SRE_VOTE_W-1:0] sum_grow,
    output wire                   overflow_grow,
    output wire [`SRE_VOTE_W-1:0] minus_plain,
    output wire [`SRE_VOTE_W-1:0] minus_charge,
    output wire                   evict_plain,
    output wire                   evict_grow,
    output wire                   evict_charge
);

  localparam VOTE_W = `SRE_VOTE_W;
  localparam INC_W = `SRE_INC_W;
  localparam SUM_W = VOTE_W + 2;
  localparam MARGIN_W = `SRE_THRESH_W + 4;
  localparam [VOTE_W-1:0] VOTE_MAX = `SRE_VOTE_MAX;

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  wire [SUM_W-1:0] plus_sum_w;
  wire [SUM_W-1:0] minus_sum_w;
  wire [SUM_W-1:0] increment_sum_w;
  wire [SUM_W-1:0] lead_sum_w;
  wire [MARGIN_W-1:0] plus_margin_w;
  wire [MARGIN_W-1:0] minus_margin_w;
  wire [MARGIN_W-1:0] increment_margin_w;
  wire [MARGIN_W-1:0] lead_margin_w;
  wire [MARGIN_W-1:0] saturated_margin_w;
  wire [MARGIN_W-1:0] threshold;
  wire [MARGIN_W-1:0] lead_threshold;

  assign plus_sum_w         = {{(SUM_W - VOTE_W) {1'b0}}, vote_plus};
  assign minus_sum_w        = {{(SUM_W - VOTE_W) {1'b0}}, vote_minus};
  assign increment_sum_w    = {{(SUM_W - INC_W) {1'b0}}, increment};
  assign lead_sum_w         = {{(SUM_W - INC_W) {1'b0}}, lead_increment};
  assign plus_margin_w      = {{(MARGIN_W - VOTE_W) {1'b0}}, vote_plus};
  assign minus_margin_w     = {{(MARGIN_W - VOTE_W) {1'b0}}, vote_minus};
  assign increment_margin_w = {{(MARGIN_W - INC_W) {1'b0}}, increment};
  assign lead_margin_w      = {{(MARGIN_W - INC_W) {1'b0}}, lead_increment};
  assign saturated_margin_w = {{(MARGIN_W - VOTE_W) {1'b0}}, VOTE_MAX};
  assign threshold          = plus_margin_w << lambda_log2;
  assign lead_threshold     = lead_margin_w << lambda_log2;

  // ---------------------------------------------------------------------------
  // Vote+ sums
  // ---------------------------------------------------------------------------
  // Every result is given for the bucket as read (plain) and as the op one
  // stage ahead leaves it after growing vote+ (grow) or charging vote-
  // (charge), so the decision stage only has to select.
  wire [SUM_W-1:0] plus_plain;
  wire [SUM_W-1:0] plus_grow;

  assign plus_plain     = plus_sum_w + increment_sum_w;
  assign plus_grow      = plus_sum_w + lead_sum_w + increment_sum_w;
  assign sum_plain      = plus_plain[VOTE_W-1:0];
  assign overflow_plain = |plus_plain[SUM_W-1:VOTE_W];
  assign sum_grow       = plus_grow[VOTE_W-1:0];
  assign overflow_grow  = |plus_grow[SUM_W-1:VOTE_W];

  // ---------------------------------------------------------------------------
  // Vote- sums, saturating
  // ---------------------------------------------------------------------------
  wire [SUM_W-1:0] minus_sum;
  wire [SUM_W-1:0] minus_both;
  wire             minus_lead_saturated;

  assign minus_sum            = minus_sum_w + increment_sum_w;
  assign minus_both           = minus_sum_w + lead_sum_w + increment_sum_w;
  assign minus_lead_saturated = ({{(VOTE_W - INC_W) {1'b0}}, lead_increment} > ~vote_minus);
  assign minus_plain          = (|minus_sum[SUM_W-1:VOTE_W]) ? VOTE_MAX : minus_sum[VOTE_W-1:0];
  assign minus_charge         = (|minus_both[SUM_W-1:VOTE_W]) ? VOTE_MAX : minus_both[VOTE_W-1:0];

  // ---------------------------------------------------------------------------
  // Eviction margins
  // ---------------------------------------------------------------------------
  // Each margin is lambda * vote+ - vote- - increment - 1 on one carry chain at
  // full width, so its sign bit is set exactly when the entry is evicted.
  wire [MARGIN_W-1:0] margin_plain;
  wire [MARGIN_W-1:0] margin_grow;
  wire [MARGIN_W-1:0] margin_charge;
  wire [MARGIN_W-1:0] margin_saturated;

  assign margin_plain = threshold - minus_margin_w - increment_margin_w - 1'b1;
  assign margin_grow = threshold + lead_threshold - minus_margin_w - increment_margin_w - 1'b1;
  assign margin_charge = threshold - minus_margin_w - lead_margin_w - increment_margin_w - 1'b1;
  assign margin_saturated = threshold - saturated_margin_w - increment_margin_w - 1'b1;

  // Eviction tests
  assign evict_plain = margin_plain[MARGIN_W-1];
  assign evict_grow = margin_grow[MARGIN_W-1];
  assign evict_charge = minus_lead_saturated ? margin_saturated[MARGIN_W-1] : margin_charge[MARGIN_W-1];

endmodule
