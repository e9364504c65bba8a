// =============================================================================
// sre_hash.v : H3 indices with shadow and active matrices
// =============================================================================
`include "sre_defs.vh"

module sre_hash #(
    parameter HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire clk,
    input wire rst_n,

    input  wire                           matrix_write,
    input  wire [`SRE_MATRIX_INDEX_W-1:0] matrix_write_index,
    input  wire [                   31:0] matrix_write_data,
    input  wire [`SRE_MATRIX_INDEX_W-1:0] matrix_read_index,
    output wire [                   31:0] matrix_read_data,
    input  wire                           matrix_load,

    input wire                     op_valid,
    input wire                     op_query,
    input wire                     op_bank,
    input wire [   `SRE_KEY_W-1:0] op_key,
    input wire                     op_count_mode,
    input wire [`SRE_LAMBDA_W-1:0] op_lambda_log2,
    input wire [   `SRE_INC_W-1:0] op_increment,
    input wire [ `SRE_UNITS_W-1:0] op_units,
    input wire [   `SRE_TAG_W-1:0] op_tag,

    output wire                                                        hs_valid,
    output wire                                                        hs_query,
    output wire                                                        hs_bank,
    output wire [                                      `SRE_KEY_W-1:0] hs_key,
    output wire                                                        hs_count_mode,
    output wire [                                   `SRE_LAMBDA_W-1:0] hs_lambda_log2,
    output wire [                                      `SRE_INC_W-1:0] hs_increment,
    output wire [                                    `SRE_UNITS_W-1:0] hs_units,
    output wire [                                      `SRE_TAG_W-1:0] hs_tag,
    output wire [      HEAVY_TABLES*`SRE_HEAVY_IDX_W(HEAVY_DEPTH)-1:0] hs_heavy_index,
    output wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] hs_light_index
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam HEAVY_BITS = HEAVY_TABLES * `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam LIGHT_BITS = `SRE_LIGHT_ROWS * `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam COLUMNS = `SRE_HASH_COLS(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);
  localparam MATRIX_W = `SRE_MATRIX_W(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);
  localparam WORDS = `SRE_MATRIX_WORDS(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);
  localparam WORD_SELECT_W = $clog2(WORDS);
  localparam WORD_W = 32;
  localparam WORD_LSB_W = 5;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  localparam SIZE_SUPPORTED = `SRE_SIZES_SUPPORTED(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);

  generate
    if (!SIZE_SUPPORTED) begin : g_unsupported_size
      sre_hash_size_not_supported u_size_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  reg                      hs_valid_reg;
  reg                      hs_query_reg;
  reg                      hs_bank_reg;
  reg  [   `SRE_KEY_W-1:0] hs_key_reg;
  reg                      hs_count_mode_reg;
  reg  [`SRE_LAMBDA_W-1:0] hs_lambda_log2_reg;
  reg  [   `SRE_INC_W-1:0] hs_increment_reg;
  reg  [ `SRE_UNITS_W-1:0] hs_units_reg;
  reg  [   `SRE_TAG_W-1:0] hs_tag_reg;
  reg  [      COLUMNS-1:0] hash_bits_reg;
  reg  [     MATRIX_W-1:0] shadow_reg;
  reg  [       WORD_W-1:0] read_data_reg;

  wire [      COLUMNS-1:0] hash_bits;
  wire [WORD_SELECT_W-1:0] read_select;
  wire                     read_forward;
  wire [       WORD_W-1:0] read_word;

  // ---------------------------------------------------------------------------
  // Shadow matrices
  // ---------------------------------------------------------------------------
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_reg[word*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (matrix_write && (matrix_write_index == word)) begin
          shadow_reg[word*WORD_W+:WORD_W] <= matrix_write_data;
        end
      end
    end
  endgenerate

  // read-back word
  // A write reaches the shadow register only at the end of its cycle, so a
  // read of the same word in that cycle is given the write data. The CSR
  // block relies on this to return a write to a read carried out one cycle
  // later.
  assign read_select = matrix_read_index[WORD_SELECT_W-1:0];
  assign read_forward = matrix_write && (matrix_write_index == matrix_read_index);
  assign read_word = read_forward ? matrix_write_data :
      shadow_reg[{read_select, {WORD_LSB_W{1'b0}}}+:WORD_W];

  always @(posedge clk) begin
    read_data_reg <= read_word;
  end

  // ---------------------------------------------------------------------------
  // Active matrices and index bits
  // ---------------------------------------------------------------------------
  // A load takes effect at the end of the matrix_load cycle, so the operation
  // presented in that cycle, stamped before the commit, still sees the old
  // columns.
  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      reg [`SRE_KEY_W-1:0] column_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          column_reg <= {`SRE_KEY_W{1'b0}};
        end else if (matrix_load) begin
          column_reg <= shadow_reg[column*`SRE_KEY_W+:`SRE_KEY_W];
        end
      end

      assign hash_bits[column] = ^(op_key & column_reg);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Operation register
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      hs_valid_reg <= 1'b0;
    end else begin
      hs_valid_reg <= op_valid;
    end
  end

  always @(posedge clk) begin
    hs_query_reg       <= op_query;
    hs_bank_reg        <= op_bank;
    hs_key_reg         <= op_key;
    hs_count_mode_reg  <= op_count_mode;
    hs_lambda_log2_reg <= op_lambda_log2;
    hs_increment_reg   <= op_increment;
    hs_units_reg       <= op_units;
    hs_tag_reg         <= op_tag;
    hash_bits_reg      <= hash_bits;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign matrix_read_data = read_data_reg;
  assign hs_valid         = hs_valid_reg;
  assign hs_query         = hs_query_reg;
  assign hs_bank          = hs_bank_reg;
  assign hs_key           = hs_key_reg;
  assign hs_count_mode    = hs_count_mode_reg;
  assign hs_lambda_log2   = hs_lambda_log2_reg;
  assign hs_increment     = hs_increment_reg;
  assign hs_units         = hs_units_reg;
  assign hs_tag           = hs_tag_reg;
  assign hs_heavy_index   = hash_bits_reg[0+:HEAVY_BITS];
  assign hs_light_index   = hash_bits_reg[HEAVY_BITS+:LIGHT_BITS];

endmodule
