// =============================================================================
// sre_heavy_order.v : smallest vote+ of the buckets per scenario
// =============================================================================
`include "sre_defs.vh"

module sre_heavy_order #(
    parameter HEAVY_TABLES = `SRE_HEAVY_TABLES
) (
    input wire [HEAVY_TABLES*`SRE_VOTE_W-1:0] vote_plus,
    input wire [              `SRE_INC_W-1:0] lead_increment,

    output reg [             HEAVY_TABLES-1:0] min_plain,
    output reg [HEAVY_TABLES*HEAVY_TABLES-1:0] min_grow,
    output reg [HEAVY_TABLES*HEAVY_TABLES-1:0] min_fresh
);

  localparam TABLES = HEAVY_TABLES;
  localparam VOTE_W = `SRE_VOTE_W;
  localparam INC_W = `SRE_INC_W;
  localparam DIFF_W = VOTE_W + 2;

  // ---------------------------------------------------------------------------
  // Pairwise compares
  // ---------------------------------------------------------------------------
  // Ties go to the lower sub-table. Each bit is one subtraction on one carry
  // chain, with lower_wins[T i + j] for i < j and grow_wins and fresh_wins
  // [T t + j] comparing the changed bucket t with bucket j.
  wire [TABLES*TABLES-1:0] lower_wins;
  wire [TABLES*TABLES-1:0] grow_wins;
  wire [TABLES*TABLES-1:0] fresh_wins;

  wire [DIFF_W-1:0] lead_w;

  assign lead_w = {{(DIFF_W - INC_W) {1'b0}}, lead_increment};

  genvar first;
  genvar second;
  generate
    for (first = 0; first < TABLES; first = first + 1) begin : g_first
      for (second = 0; second < TABLES; second = second + 1) begin : g_second
        if (first < second) begin : g_below
          // negative when second is smaller
          wire [DIFF_W-1:0] first_w;
          wire [DIFF_W-1:0] second_w;
          wire [DIFF_W-1:0] plain_diff;
          wire [DIFF_W-1:0] grow_diff;
          wire [DIFF_W-1:0] fresh_diff;

          assign first_w = {2'b00, vote_plus[first*VOTE_W+:VOTE_W]};
          assign second_w = {2'b00, vote_plus[second*VOTE_W+:VOTE_W]};
          assign plain_diff = second_w - first_w;
          assign grow_diff = second_w - first_w - lead_w;
          assign fresh_diff = second_w - lead_w;
          assign lower_wins[first*TABLES+second] = !plain_diff[DIFF_W-1];
          assign grow_wins[first*TABLES+second] = !grow_diff[DIFF_W-1];
          assign fresh_wins[first*TABLES+second] = !fresh_diff[DIFF_W-1];
        end else if (first > second) begin : g_above
          // negative when first is strictly smaller
          wire [DIFF_W-1:0] first_w;
          wire [DIFF_W-1:0] second_w;
          wire [DIFF_W-1:0] grow_diff;
          wire [DIFF_W-1:0] fresh_diff;

          assign first_w = {2'b00, vote_plus[first*VOTE_W+:VOTE_W]};
          assign second_w = {2'b00, vote_plus[second*VOTE_W+:VOTE_W]};
          assign grow_diff = first_w + lead_w - second_w;
          assign fresh_diff = lead_w - second_w;
          assign lower_wins[first*TABLES+second] = 1'b0;
          assign grow_wins[first*TABLES+second] = grow_diff[DIFF_W-1];
          assign fresh_wins[first*TABLES+second] = fresh_diff[DIFF_W-1];
        end else begin : g_same
          assign lower_wins[first*TABLES+second] = 1'b0;
          assign grow_wins[first*TABLES+second]  = 1'b0;
          assign fresh_wins[first*TABLES+second] = 1'b0;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Winners
  // ---------------------------------------------------------------------------
  reg     [TABLES*TABLES-1:0] plain_beats;
  reg                         win;

  integer                     row;
  integer                     column;
  integer                     changed;

  always @(*) begin
    // Pairwise order
    for (row = 0; row < TABLES; row = row + 1) begin
      for (column = 0; column < TABLES; column = column + 1) begin
        if (row < column) begin
          plain_beats[row*TABLES+column] = lower_wins[row*TABLES+column];
        end else if (row > column) begin
          plain_beats[row*TABLES+column] = !lower_wins[column*TABLES+row];
        end else begin
          plain_beats[row*TABLES+column] = 1'b1;
        end
      end
    end

    // Buckets as read
    for (row = 0; row < TABLES; row = row + 1) begin
      win = 1'b1;
      for (column = 0; column < TABLES; column = column + 1) begin
        win = win && plain_beats[row*TABLES+column];
      end
      min_plain[row] = win;
    end

    // The op one stage ahead may have grown bucket t by its increment (grow) or
    // filled it with its own key (fresh). Each case gets its own result at
    // [T t +: T] of min_grow and min_fresh.
    for (changed = 0; changed < TABLES; changed = changed + 1) begin
      for (row = 0; row < TABLES; row = row + 1) begin
        win = 1'b1;
        for (column = 0; column < TABLES; column = column + 1) begin
          if (row == changed) begin
            if (column != changed) begin
              win = win && grow_wins[changed*TABLES+column];
            end
          end else if (column == changed) begin
            win = win && !grow_wins[changed*TABLES+row];
          end else begin
            win = win && plain_beats[row*TABLES+column];
          end
        end
        min_grow[changed*TABLES+row] = win;
      end

      for (row = 0; row < TABLES; row = row + 1) begin
        win = 1'b1;
        for (column = 0; column < TABLES; column = column + 1) begin
          if (row == changed) begin
            if (column != changed) begin
              win = win && fresh_wins[changed*TABLES+column];
            end
          end else if (column == changed) begin
            win = win && !fresh_wins[changed*TABLES+row];
          end else begin
            win = win && plain_beats[row*TABLES+column];
          end
        end
        min_fresh[changed*TABLES+row] = win;
      end
    end
  end

endmodule
