// =============================================================================
// sre_hash_checker.sv : matrix port, stage timing and index checks
// =============================================================================

module sre_hash_checker #(
    parameter int HEAVY_TABLES   = 4,
    parameter int HEAVY_DEPTH    = 2048,
    parameter int LIGHT_COUNTERS = 65536,

    localparam int KEY_W             = 128,
    localparam int HEAVY_IDX_W       = $clog2(HEAVY_DEPTH),
    localparam int LIGHT_ROWS        = 2,
    localparam int LIGHT_IDX_W       = $clog2(LIGHT_COUNTERS),
    localparam int COLUMNS           = HEAVY_TABLES * HEAVY_IDX_W + LIGHT_ROWS * LIGHT_IDX_W,
    localparam int LIGHT_COLUMN_BASE = HEAVY_TABLES * HEAVY_IDX_W,
    localparam int WORDS             = COLUMNS * KEY_W / 32,
    localparam int INDEX_W           = 9
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                matrix_write,
    input logic [                 INDEX_W-1:0] matrix_write_index,
    input logic [                        31:0] matrix_write_data,
    input logic [                 INDEX_W-1:0] matrix_read_index,
    input logic [                        31:0] matrix_read_data,
    input logic                                matrix_load,
    input logic                                op_valid,
    input logic                                op_query,
    input logic                                op_bank,
    input logic [                   KEY_W-1:0] op_key,
    input logic                                op_count_mode,
    input logic [                         2:0] op_lambda_log2,
    input logic [                        15:0] op_increment,
    input logic [                        10:0] op_units,
    input logic [                        15:0] op_tag,
    input logic                                hs_valid,
    input logic                                hs_query,
    input logic                                hs_bank,
    input logic [                   KEY_W-1:0] hs_key,
    input logic                                hs_count_mode,
    input logic [                         2:0] hs_lambda_log2,
    input logic [                        15:0] hs_increment,
    input logic [                        10:0] hs_units,
    input logic [                        15:0] hs_tag,
    input logic [HEAVY_TABLES*HEAVY_IDX_W-1:0] hs_heavy_index,
    input logic [  LIGHT_ROWS*LIGHT_IDX_W-1:0] hs_light_index
);

  // ---------------------------------------------------------------------------
  // Reference matrices and indices
  // ---------------------------------------------------------------------------
  // The model loads at the end of a matrix_load cycle, so the operation of
  // that cycle is hashed with the columns that were active before the commit.
  // A read returns the word as it stands after the write of its own cycle.
  logic [                        31:0] model_word     [  WORDS];
  logic [                        31:0] written_word   [  WORDS];
  logic [                   KEY_W-1:0] model_column   [COLUMNS];
  logic [HEAVY_TABLES*HEAVY_IDX_W-1:0] expected_heavy;
  logic [  LIGHT_ROWS*LIGHT_IDX_W-1:0] expected_light;
  logic [                        31:0] expected_read;
  logic                                read_in_range;
  logic                                past_rst_n;

  always_comb begin
    written_word = model_word;
    if (matrix_write && 32'(matrix_write_index) < WORDS) begin
      written_word[int'(matrix_write_index)] = matrix_write_data;
    end
  end

  function automatic logic column_parity(input logic [KEY_W-1:0] key,
                                         input logic [KEY_W-1:0] column);
    logic parity;
    parity = 1'b0;
    for (int bit_index = 0; bit_index < KEY_W; bit_index++) begin
      parity ^= key[bit_index] & column[bit_index];
    end
    return parity;
  endfunction

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
    if (op_valid) begin
      for (int t = 0; t < HEAVY_TABLES; t++) begin
        for (int j = 0; j < HEAVY_IDX_W; j++) begin
          expected_heavy[HEAVY_IDX_W*t+j] <= column_parity(op_key, model_column[HEAVY_IDX_W*t+j]);
        end
      end
      for (int r = 0; r < LIGHT_ROWS; r++) begin
        for (int j = 0; j < LIGHT_IDX_W; j++) begin
          expected_light[LIGHT_IDX_W*r+j] <=
              column_parity(op_key, model_column[LIGHT_COLUMN_BASE+LIGHT_IDX_W*r+j]);
        end
      end
    end
    for (int c = 0; c < COLUMNS; c++) begin
      if (!rst_n) begin
        model_column[c] <= '0;
      end else if (matrix_load) begin
        model_column[c] <= {
          model_word[4*c+3], model_word[4*c+2], model_word[4*c+1], model_word[4*c]
        };
      end
    end
    for (int w = 0; w < WORDS; w++) begin
      model_word[w] <= rst_n ? written_word[w] : '0;
    end
    read_in_range <= 32'(matrix_read_index) < WORDS;
    if (32'(matrix_read_index) < WORDS) begin
      expected_read <= written_word[int'(matrix_read_index)];
    end
  end

  // ---------------------------------------------------------------------------
  // Matrix port
  // ---------------------------------------------------------------------------
  a_write_index :
  assert property (@(posedge clk) disable iff (!rst_n) matrix_write |-> 32'(matrix_write_index) < WORDS)
  else $error("sre_hash: matrix write to word %0d of %0d", matrix_write_index, WORDS);

  a_write_outside_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(matrix_write && matrix_load))
  else $error("sre_hash: matrix write in the cycle of a matrix load");

  a_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && read_in_range |-> matrix_read_data == expected_read)
  else $error("sre_hash: read-back word %h, expected %h", matrix_read_data, expected_read);

  c_matrix_write :
  cover property (@(posedge clk) disable iff (!rst_n) matrix_write);

  c_read_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      matrix_write && matrix_write_index == matrix_read_index);

  c_write_before_load :
  cover property (@(posedge clk) disable iff (!rst_n) matrix_write ##1 matrix_load);

  // ---------------------------------------------------------------------------
  // Stage timing
  // ---------------------------------------------------------------------------
  m_controls_known :
  assume property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {op_valid, matrix_load, matrix_write}
  ))
  else $error("sre_hash: unknown op_valid, matrix_load or matrix_write");

  a_valid_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> hs_valid == $past(op_valid))
  else $error("sre_hash: hs_valid is not op_valid delayed by one cycle");

  a_fields_carried :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && hs_valid |-> hs_query == $past(
      op_query
  ) && hs_bank == $past(
      op_bank
  ) && hs_key == $past(
      op_key
  ) && hs_count_mode == $past(
      op_count_mode
  ) && hs_lambda_log2 == $past(
      op_lambda_log2
  ) && hs_increment == $past(
      op_increment
  ) && hs_units == $past(
      op_units
  ) && hs_tag == $past(
      op_tag
  ))
  else $error("sre_hash: operation fields changed in the hash stage");

  // ---------------------------------------------------------------------------
  // Indices
  // ---------------------------------------------------------------------------
  a_heavy_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && hs_valid |-> hs_heavy_index == expected_heavy)
  else $error("sre_hash: heavy indices %h, expected %h", hs_heavy_index, expected_heavy);

  a_light_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && hs_valid |-> hs_light_index == expected_light)
  else $error("sre_hash: light indices %h, expected %h", hs_light_index, expected_light);

  c_load_with_op :
  cover property (@(posedge clk) disable iff (!rst_n) matrix_load && op_valid);

endmodule

bind sre_hash sre_hash_checker #(
    .HEAVY_TABLES  (HEAVY_TABLES),
    .HEAVY_DEPTH   (HEAVY_DEPTH),
    .LIGHT_COUNTERS(LIGHT_COUNTERS)
) u_sre_hash_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .matrix_write      (matrix_write),
    .matrix_write_index(matrix_write_index),
    .matrix_write_data (matrix_write_data),
    .matrix_read_index (matrix_read_index),
    .matrix_read_data  (matrix_read_data),
    .matrix_load       (matrix_load),
    .op_valid          (op_valid),
    .op_query          (op_query),
    .op_bank           (op_bank),
    .op_key            (op_key),
    .op_count_mode     (op_count_mode),
    .op_lambda_log2    (op_lambda_log2),
    .op_increment      (op_increment),
    .op_units          (op_units),
    .op_tag            (op_tag),
    .hs_valid          (hs_valid),
    .hs_query          (hs_query),
    .hs_bank           (hs_bank),
    .hs_key            (hs_key),
    .hs_count_mode     (hs_count_mode),
    .hs_lambda_log2    (hs_lambda_log2),
    .hs_increment      (hs_increment),
    .hs_units          (hs_units),
    .hs_tag            (hs_tag),
    .hs_heavy_index    (hs_heavy_index),
    .hs_light_index    (hs_light_index)
);
