// =============================================================================
// sre_light.v : light part, counter rows, tallies and query minimum
// =============================================================================
`include "sre_defs.vh"

module sre_light #(
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire clk,
    input wire rst_n,

    // light operation from the heavy part
    input wire                                                        lop_valid,
    input wire                                                        lop_query,
    input wire                                                        lop_update,
    input wire                                                        lop_bank,
    input wire                                                        lop_count_mode,
    input wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] lop_index,
    input wire [                                     `SRE_VOTE_W-1:0] lop_units,
    input wire [                                    `SRE_ROUND_W-1:0] lop_rounding,
    input wire [                                      `SRE_TAG_W-1:0] lop_tag,
    input wire                                                        lop_found,
    input wire                                                        lop_flag,
    input wire [                                     `SRE_VOTE_W-1:0] lop_vote_plus,

    // maintenance channel
    input  wire                                         maint_bank,
    input  wire                                         maint_all_banks,
    input  wire                                         maint_light_rd_en,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_rd_addr,
    input  wire                                         maint_light_wr_en,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_wr_addr,
    output wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_WORD_W-1:0] light_maint_rd_data,

    // tallies
    input  wire [             `SRE_BANKS-1:0] tally_clear,
    output wire [`SRE_BANKS*`SRE_TALLY_W-1:0] light_lost0,
    output wire [`SRE_BANKS*`SRE_TALLY_W-1:0] light_lost1,
    output wire [`SRE_BANKS*`SRE_TALLY_W-1:0] light_rounding,

    // query result
    output wire                        qres_valid,
    output wire                        qres_bank,
    output wire                        qres_count_mode,
    output wire [      `SRE_TAG_W-1:0] qres_tag,
    output wire                        qres_found,
    output wire                        qres_flag,
    output wire [     `SRE_VOTE_W-1:0] qres_vote_plus,
    output wire [`SRE_LIGHT_MIN_W-1:0] qres_light_min,

    output wire stat_light_sat
);

  localparam ROWS = `SRE_LIGHT_ROWS;
  localparam IDX_W = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam COUNTER_W = `SRE_LIGHT_MIN_W;
  localparam UNITS_W = `SRE_VOTE_W;
  localparam TALLY_W = `SRE_TALLY_W;
  localparam ROUND_W = `SRE_ROUND_W;
  localparam TAG_W = `SRE_TAG_W;
  localparam PACKET_W = 8;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  localparam SIZE_SUPPORTED = `SRE_COUNTERS_SUPPORTED(LIGHT_COUNTERS);

  generate
    if (!SIZE_SUPPORTED) begin : g_unsupported_size
      sre_light_size_not_supported u_size_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // LR: operation decode
  // ---------------------------------------------------------------------------
  // A zero-unit update neither reads nor writes, because it changes nothing.
  // Units at or above 2^16 saturate any counter, so the rows add a clamped
  // 16-bit value and the lost units are taken from the full value at LW.
  wire                 lr_query;
  wire                 lr_write;
  wire                 lr_read;
  wire [COUNTER_W-1:0] lr_units_clamped;

  assign lr_query = lop_valid && lop_query;
  assign lr_write = lop_valid && !lop_query && lop_update && (|lop_units);
  assign lr_read = lr_query || lr_write;
  assign lr_units_clamped = (|lop_units[UNITS_W-1:COUNTER_W]) ? {COUNTER_W{1'b1}} :
      lop_units[COUNTER_W-1:0];

  // ---------------------------------------------------------------------------
  // Maintenance bank decode
  // ---------------------------------------------------------------------------
  // The requests go to the RAM ports unregistered, because the input registers
  // of the RAMs take the place of a request register here.
  wire [`SRE_BANKS-1:0] maint_wr_en;

  assign maint_wr_en[0] = maint_light_wr_en && (maint_all_banks || !maint_bank);
  assign maint_wr_en[1] = maint_light_wr_en && (maint_all_banks || maint_bank);

  // ---------------------------------------------------------------------------
  // Counter rows
  // ---------------------------------------------------------------------------
  wire [COUNTER_W-1:0] old_counter[0:ROWS-1];

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      sre_light_row #(
          .LIGHT_COUNTERS(LIGHT_COUNTERS)
      ) u_row (
          .clk          (clk),
          .rst_n        (rst_n),
          .op_read      (lr_read),
          .op_write     (lr_write),
          .op_bank      (lop_bank),
          .op_count_mode(lop_count_mode),
          .op_index     (lop_index[IDX_W*row+:IDX_W]),
          .op_units     (lr_units_clamped),
          .maint_rd_en  (maint_light_rd_en),
          .maint_rd_bank(maint_bank),
          .maint_rd_addr(maint_rd_addr),
          .maint_wr_en  (maint_wr_en),
          .maint_wr_addr(maint_wr_addr),
          .maint_rd_data(light_maint_rd_data[`SRE_LIGHT_WORD_W*row+:`SRE_LIGHT_WORD_W]),
          .old_counter  (old_counter[row])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Operation pipeline, LR to LW
  // ---------------------------------------------------------------------------
  reg               lt_query_reg;
  reg               lt_write_reg;
  reg               lm_query_reg;
  reg               lm_write_reg;
  reg               la_query_reg;
  reg               la_write_reg;
  reg               lw_query_reg;
  reg               lw_write_reg;

  reg               lt_bank_reg;
  reg               lt_count_mode_reg;
  reg [UNITS_W-1:0] lt_units_reg;
  reg [ROUND_W-1:0] lt_rounding_reg;
  reg [  TAG_W-1:0] lt_tag_reg;
  reg               lt_found_reg;
  reg               lt_flag_reg;
  reg [UNITS_W-1:0] lt_vote_plus_reg;

  reg               lm_bank_reg;
  reg               lm_count_mode_reg;
  reg [UNITS_W-1:0] lm_units_reg;
  reg [ROUND_W-1:0] lm_rounding_reg;
  reg [  TAG_W-1:0] lm_tag_reg;
  reg               lm_found_reg;
  reg               lm_flag_reg;
  reg [UNITS_W-1:0] lm_vote_plus_reg;

  reg               la_bank_reg;
  reg               la_count_mode_reg;
  reg [UNITS_W-1:0] la_units_reg;
  reg [ROUND_W-1:0] la_rounding_reg;
  reg [  TAG_W-1:0] la_tag_reg;
  reg               la_found_reg;
  reg               la_flag_reg;
  reg [UNITS_W-1:0] la_vote_plus_reg;

  reg               lw_bank_reg;
  reg               lw_count_mode_reg;
  reg [UNITS_W-1:0] lw_units_reg;
  reg [ROUND_W-1:0] lw_rounding_reg;
  reg [  TAG_W-1:0] lw_tag_reg;
  reg               lw_found_reg;
  reg               lw_flag_reg;
  reg [UNITS_W-1:0] lw_vote_plus_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lt_query_reg <= 1'b0;
      lt_write_reg <= 1'b0;
      lm_query_reg <= 1'b0;
      lm_write_reg <= 1'b0;
      la_query_reg <= 1'b0;
      la_write_reg <= 1'b0;
      lw_query_reg <= 1'b0;
      lw_write_reg <= 1'b0;
    end else begin
      lt_query_reg <= lr_query;
      lt_write_reg <= lr_write;
      lm_query_reg <= lt_query_reg;
      lm_write_reg <= lt_write_reg;
      la_query_reg <= lm_query_reg;
      la_write_reg <= lm_write_reg;
      lw_query_reg <= la_query_reg;
      lw_write_reg <= la_write_reg;
    end
  end

  always @(posedge clk) begin
    lt_bank_reg       <= lop_bank;
    lt_count_mode_reg <= lop_count_mode;
    lt_units_reg      <= lop_units;
    lt_rounding_reg   <= lop_rounding;
    lt_tag_reg        <= lop_tag;
    lt_found_reg      <= lop_found;
    lt_flag_reg       <= lop_flag;
    lt_vote_plus_reg  <= lop_vote_plus;

    lm_bank_reg       <= lt_bank_reg;
    lm_count_mode_reg <= lt_count_mode_reg;
    lm_units_reg      <= lt_units_reg;
    lm_rounding_reg   <= lt_rounding_reg;
    lm_tag_reg        <= lt_tag_reg;
    lm_found_reg      <= lt_found_reg;
    lm_flag_reg       <= lt_flag_reg;
    lm_vote_plus_reg  <= lt_vote_plus_reg;

    la_bank_reg       <= lm_bank_reg;
    la_count_mode_reg <= lm_count_mode_reg;
    la_units_reg      <= lm_units_reg;
    la_rounding_reg   <= lm_rounding_reg;
    la_tag_reg        <= lm_tag_reg;
    la_found_reg      <= lm_found_reg;
    la_flag_reg       <= lm_flag_reg;
    la_vote_plus_reg  <= lm_vote_plus_reg;

    lw_bank_reg       <= la_bank_reg;
    lw_count_mode_reg <= la_count_mode_reg;
    lw_units_reg      <= la_units_reg;
    lw_rounding_reg   <= la_rounding_reg;
    lw_tag_reg        <= la_tag_reg;
    lw_found_reg      <= la_found_reg;
    lw_flag_reg       <= la_flag_reg;
    lw_vote_plus_reg  <= la_vote_plus_reg;
  end

  // ---------------------------------------------------------------------------
  // LW: lost units and light minimum
  // ---------------------------------------------------------------------------
  // The headroom of a counter is its bitwise complement within the counter
  // width, so the lost units are one subtract from the full 36-bit units.
  wire [COUNTER_W-1:0] headroom  [0:ROWS-1];
  wire [    UNITS_W:0] excess    [0:ROWS-1];
  wire [     ROWS-1:0] row_lost;
  wire [COUNTER_W-1:0] light_min;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_lost
      assign headroom[row] = (lw_count_mode_reg == `SRE_COUNT_BYTES) ? ~old_counter[row] :
          {{(COUNTER_W - PACKET_W) {1'b0}}, ~old_counter[row][PACKET_W-1:0]};
      assign excess[row] = {1'b0, lw_units_reg} -
          {{(UNITS_W + 1 - COUNTER_W) {1'b0}}, headroom[row]};
      assign row_lost[row] = !excess[row][UNITS_W] && (|excess[row][UNITS_W-1:0]);
    end
  endgenerate

  assign light_min = (old_counter[1] < old_counter[0]) ? old_counter[1] : old_counter[0];

  // ---------------------------------------------------------------------------
  // Query result
  // ---------------------------------------------------------------------------
  reg                 qres_valid_reg;
  reg                 qres_bank_reg;
  reg                 qres_count_mode_reg;
  reg [    TAG_W-1:0] qres_tag_reg;
  reg                 qres_found_reg;
  reg                 qres_flag_reg;
  reg [  UNITS_W-1:0] qres_vote_plus_reg;
  reg [COUNTER_W-1:0] qres_light_min_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qres_valid_reg <= 1'b0;
    end else begin
      qres_valid_reg <= lw_query_reg;
    end
  end

  always @(posedge clk) begin
    qres_bank_reg       <= lw_bank_reg;
    qres_count_mode_reg <= lw_count_mode_reg;
    qres_tag_reg        <= lw_tag_reg;
    qres_found_reg      <= lw_found_reg;
    qres_flag_reg       <= lw_flag_reg;
    qres_vote_plus_reg  <= lw_vote_plus_reg;
    qres_light_min_reg  <= light_min;
  end

  assign qres_valid      = qres_valid_reg;
  assign qres_bank       = qres_bank_reg;
  assign qres_count_mode = qres_count_mode_reg;
  assign qres_tag        = qres_tag_reg;
  assign qres_found      = qres_found_reg;
  assign qres_flag       = qres_flag_reg;
  assign qres_vote_plus  = qres_vote_plus_reg;
  assign qres_light_min  = qres_light_min_reg;

  // ---------------------------------------------------------------------------
  // Tally stage
  // ---------------------------------------------------------------------------
  reg               tally_valid_reg;
  reg               tally_bank_reg;
  reg [UNITS_W-1:0] tally_lost0_reg;
  reg [UNITS_W-1:0] tally_lost1_reg;
  reg [ROUND_W-1:0] tally_rounding_reg;
  reg               stat_light_sat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tally_valid_reg    <= 1'b0;
      stat_light_sat_reg <= 1'b0;
    end else begin
      tally_valid_reg    <= lw_write_reg;
      stat_light_sat_reg <= lw_write_reg && (|row_lost);
    end
  end

  always @(posedge clk) begin
    tally_bank_reg <= lw_bank_reg;
    tally_lost0_reg <= row_lost[0] ? excess[0][UNITS_W-1:0] : {UNITS_W{1'b0}};
    tally_lost1_reg <= row_lost[1] ? excess[1][UNITS_W-1:0] : {UNITS_W{1'b0}};
    tally_rounding_reg <= (lw_count_mode_reg == `SRE_COUNT_BYTES) ? lw_rounding_reg :
        {ROUND_W{1'b0}};
  end

  assign stat_light_sat = stat_light_sat_reg;

  // ---------------------------------------------------------------------------
  // Per-bank tallies
  // ---------------------------------------------------------------------------
  // A clear and an add in one cycle keep the add, so no unit is lost.
  genvar bank;
  generate
    for (bank = 0; bank < `SRE_BANKS; bank = bank + 1) begin : g_tally
      localparam BANK_ID = bank;

      reg  [TALLY_W-1:0] lost0_reg;
      reg  [TALLY_W-1:0] lost1_reg;
      reg  [TALLY_W-1:0] rounding_reg;
      wire               add;
      wire [TALLY_W-1:0] lost0_base;
      wire [TALLY_W-1:0] lost1_base;
      wire [TALLY_W-1:0] rounding_base;

      assign add           = tally_valid_reg && (tally_bank_reg == BANK_ID[0]);
      assign lost0_base    = tally_clear[bank] ? {TALLY_W{1'b0}} : lost0_reg;
      assign lost1_base    = tally_clear[bank] ? {TALLY_W{1'b0}} : lost1_reg;
      assign rounding_base = tally_clear[bank] ? {TALLY_W{1'b0}} : rounding_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          lost0_reg    <= {TALLY_W{1'b0}};
          lost1_reg    <= {TALLY_W{1'b0}};
          rounding_reg <= {TALLY_W{1'b0}};
        end else if (add) begin
          lost0_reg    <= lost0_base + {{(TALLY_W - UNITS_W) {1'b0}}, tally_lost0_reg};
          lost1_reg    <= lost1_base + {{(TALLY_W - UNITS_W) {1'b0}}, tally_lost1_reg};
          rounding_reg <= rounding_base + {{(TALLY_W - ROUND_W) {1'b0}}, tally_rounding_reg};
        end else begin
          lost0_reg    <= lost0_base;
          lost1_reg    <= lost1_base;
          rounding_reg <= rounding_base;
        end
      end

      assign light_lost0[TALLY_W*bank+:TALLY_W]    = lost0_reg;
      assign light_lost1[TALLY_W*bank+:TALLY_W]    = lost1_reg;
      assign light_rounding[TALLY_W*bank+:TALLY_W] = rounding_reg;
    end
  endgenerate

endmodule
