// =============================================================================
// sre_export_sweep.v : export bank sweep, clear and zero counts
// =============================================================================
`include "sre_defs.vh"

module sre_export_sweep #(
    parameter HEAVY_TABLES    = `SRE_HEAVY_TABLES,
    parameter HEAVY_DEPTH     = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS  = `SRE_LIGHT_COUNTERS,
    parameter LIGHT_LOW_WORDS = `SRE_HEAVY_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // control
    input wire sweep_setup,
    input wire sweeping,
    input wire drop_start,
    input wire dropping,
    input wire count_mode,
    input wire light_enable,

    // maintenance channel
    output wire                                         heavy_rd_en,
    output wire                                         light_rd_en,
    output wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] rd_addr,
    output wire                                         heavy_wr_en,
    output wire                                         light_wr_en,
    output wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] wr_addr,
    input  wire [       HEAVY_TABLES*`SRE_BUCKET_W-1:0] heavy_rd_data,
    input  wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_WORD_W-1:0] light_rd_data,

    // beat streams
    input  wire                         heavy_credit,
    output wire                         heavy_reserve,
    output wire                         heavy_push,
    output wire [2*`SRE_AXI_DATA_W-1:0] heavy_pair,
    input  wire                         light_low_credit,
    output wire                         light_low_reserve,
    output wire                         light_low_push,
    output wire [2*`SRE_AXI_DATA_W-1:0] light_low_pair,
    input  wire                         light_high_credit,
    output wire                         light_high_reserve,
    output wire                         light_high_push,
    output wire [2*`SRE_AXI_DATA_W-1:0] light_high_pair,

    // zero counts and ends
    output wire [`SRE_ZERO_COUNT_W(LIGHT_COUNTERS)-1:0] zero0,
    output wire [`SRE_ZERO_COUNT_W(LIGHT_COUNTERS)-1:0] zero1,
    output wire                                         sweep_end,
    output wire                                         drop_end
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam HEAVY_ADDR_W = `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam ADDR_W = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS);
  localparam LIGHT_WORDS = `SRE_LIGHT_DEPTH(LIGHT_COUNTERS);
  localparam ZERO_COUNT_W = `SRE_ZERO_COUNT_W(LIGHT_COUNTERS);
  localparam WORD_ZERO_W = 4;
  localparam WORD_BYTES = `SRE_LIGHT_WORD_W / 8;
  localparam BLOCK_WORDS = 8;
  localparam BLOCK_SELECT_W = $clog2(BLOCK_WORDS);
  localparam [0:0] PAIR_PER_INDEX = HEAVY_TABLES != 2;

  localparam LIGHT_HIGH_WORDS = LIGHT_WORDS - LIGHT_LOW_WORDS;
  localparam [0:0] LIGHT_WITH_HEAVY = LIGHT_LOW_WORDS != 0;
  localparam [0:0] LIGHT_HIGH_EMPTY = LIGHT_HIGH_WORDS == 0;
  localparam LIGHT_HIGH_FIRST_WORD = LIGHT_LOW_WORDS % LIGHT_WORDS;
  localparam HEAVY_RATIO_VALUE = LIGHT_HIGH_WORDS / HEAVY_DEPTH;
  localparam BLOCK_LAST_WORD = BLOCK_WORDS - 1;
  localparam [ADDR_W-1:0] LIGHT_HIGH_FIRST = LIGHT_HIGH_FIRST_WORD[ADDR_W-1:0];
  localparam [ADDR_W:0] HEAVY_END = HEAVY_DEPTH[ADDR_W:0];
  localparam [ADDR_W-1:0] HEAVY_RATIO = HEAVY_RATIO_VALUE[ADDR_W-1:0];
  localparam [BLOCK_SELECT_W-1:0] BLOCK_LAST = BLOCK_LAST_WORD[BLOCK_SELECT_W-1:0];

  // ---------------------------------------------------------------------------
  // Sweep issue
  // ---------------------------------------------------------------------------
  reg  [HEAVY_ADDR_W-1:0] heavy_addr_reg;
  reg                     heavy_done_reg;
  reg  [      ADDR_W-1:0] light_addr_reg;
  reg                     light_done_reg;

  reg                     rd_heavy_reg;
  reg                     rd_light_reg;
  reg  [      ADDR_W-1:0] rd_addr_reg;

  wire                    heavy_block_end;
  wire                    light_block_end;
  wire                    heavy_can;
  wire                    light_can;
  wire                    heavy_behind;
  wire                    pick_heavy;
  wire                    pick_light;
  wire                    heavy_spaced;
  wire [      ADDR_W-1:0] heavy_addr_wide;

  generate
    if (LIGHT_WITH_HEAVY) begin : g_light_with_heavy
      assign heavy_block_end = heavy_addr_reg[BLOCK_SELECT_W-1:0] == BLOCK_LAST;
    end else begin : g_heavy_alone
      assign heavy_block_end = 1'b0;
    end

    if (ADDR_W > HEAVY_ADDR_W) begin : g_heavy_addr_pad
      assign heavy_addr_wide = {{(ADDR_W - HEAVY_ADDR_W) {1'b0}}, heavy_addr_reg};
    end else begin : g_heavy_addr_full
      assign heavy_addr_wide = heavy_addr_reg;
    end
  endgenerate

  assign light_block_end = light_addr_reg[BLOCK_SELECT_W-1:0] == BLOCK_LAST;

  // A stream buffer writes a pair over two cycles, so with four sub-tables,
  // where every bucket index fills a pair, heavy reads are two cycles apart.
  assign heavy_spaced = !(PAIR_PER_INDEX && rd_heavy_reg);

  assign heavy_can = sweeping && !heavy_done_reg && heavy_credit && heavy_spaced &&
      (!light_enable || !heavy_block_end || light_low_credit);
  assign light_can = sweeping && !light_done_reg &&
      (!light_enable || !light_block_end || light_high_credit);

  // Light-only visits are spread evenly between the heavy visits, three per
  // heavy visit at the default size, which keeps W near three quarters busy.
  // A heavy visit held back by credits takes priority until it has caught up.
  generate
    if (LIGHT_HIGH_EMPTY) begin : g_heavy_only
      assign heavy_behind = 1'b1;
    end else begin : g_heavy_paced
      wire [ADDR_W-1:0] heavy_visits_scaled;
      wire [ADDR_W-1:0] light_visits;

      assign heavy_visits_scaled = heavy_addr_wide * HEAVY_RATIO;
      assign light_visits = light_addr_reg - LIGHT_HIGH_FIRST;
      assign heavy_behind = heavy_visits_scaled <= light_visits;
    end
  endgenerate

  assign pick_heavy = heavy_can && (heavy_behind || !light_can);
  assign pick_light = light_can && !pick_heavy;

  always @(posedge clk) begin
    if (!rst_n) begin
      heavy_addr_reg <= {HEAVY_ADDR_W{1'b0}};
      heavy_done_reg <= 1'b0;
      light_addr_reg <= {ADDR_W{1'b0}};
      light_done_reg <= 1'b0;
    end else if (sweep_setup) begin
      heavy_addr_reg <= {HEAVY_ADDR_W{1'b0}};
      heavy_done_reg <= 1'b0;
      light_addr_reg <= LIGHT_HIGH_FIRST;
      light_done_reg <= LIGHT_HIGH_EMPTY;
    end else if (drop_start) begin
      light_addr_reg <= {ADDR_W{1'b0}};
      light_done_reg <= 1'b0;
    end else begin
      if (pick_heavy) begin
        heavy_addr_reg <= heavy_addr_reg + 1'b1;
        heavy_done_reg <= heavy_addr_reg == {HEAVY_ADDR_W{1'b1}};
      end
      if (pick_light || (dropping && !light_done_reg)) begin
        light_addr_reg <= light_addr_reg + 1'b1;
        light_done_reg <= light_addr_reg == {ADDR_W{1'b1}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_heavy_reg <= 1'b0;
      rd_light_reg <= 1'b0;
    end else begin
      rd_heavy_reg <= pick_heavy;
      rd_light_reg <= (pick_heavy && LIGHT_WITH_HEAVY) || pick_light;
    end
  end

  always @(posedge clk) begin
    if (pick_heavy) begin
      rd_addr_reg <= heavy_addr_wide;
    end else if (pick_light) begin
      rd_addr_reg <= light_addr_reg;
    end
  end

  assign heavy_rd_en = rd_heavy_reg;
  assign light_rd_en = rd_light_reg;
  assign rd_addr     = rd_addr_reg;

  // ---------------------------------------------------------------------------
  // Read pipeline and clear behind it
  // ---------------------------------------------------------------------------
  // Stage 3 lines up with the read data. The clear is issued one cycle later,
  // once the data has been captured, so a read never meets its own clear.
  reg               p1_valid_reg;
  reg               p2_valid_reg;
  reg               p3_valid_reg;
  reg               p1_heavy_reg;
  reg               p2_heavy_reg;
  reg               p3_heavy_reg;
  reg  [ADDR_W-1:0] p1_addr_reg;
  reg  [ADDR_W-1:0] p2_addr_reg;
  reg  [ADDR_W-1:0] p3_addr_reg;

  reg               wr_heavy_reg;
  reg               wr_light_reg;
  reg  [ADDR_W-1:0] wr_addr_reg;

  wire              p3_light;
  wire              drop_write;
  wire              drop_heavy;

  assign p3_light   = p3_valid_reg && (!p3_heavy_reg || LIGHT_WITH_HEAVY);
  assign drop_write = dropping && !light_done_reg;
  assign drop_heavy = {1'b0, light_addr_reg} < HEAVY_END;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
      wr_heavy_reg <= 1'b0;
      wr_light_reg <= 1'b0;
    end else begin
      p1_valid_reg <= rd_heavy_reg || rd_light_reg;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
      wr_heavy_reg <= (p3_valid_reg && p3_heavy_reg) || (drop_write && drop_heavy);
      wr_light_reg <= p3_light || drop_write;
    end
  end

  always @(posedge clk) begin
    p1_heavy_reg <= rd_heavy_reg;
    p2_heavy_reg <= p1_heavy_reg;
    p3_heavy_reg <= p2_heavy_reg;
    p1_addr_reg  <= rd_addr_reg;
    p2_addr_reg  <= p1_addr_reg;
    p3_addr_reg  <= p2_addr_reg;
    wr_addr_reg  <= drop_write ? light_addr_reg : p3_addr_reg;
  end

  assign heavy_wr_en = wr_heavy_reg;
  assign light_wr_en = wr_light_reg;
  assign wr_addr     = wr_addr_reg;

  // ---------------------------------------------------------------------------
  // Light blocks
  // ---------------------------------------------------------------------------
  reg  [  `SRE_AXI_DATA_W-1:0] low_row0_reg;
  reg  [  `SRE_AXI_DATA_W-1:0] low_row1_reg;
  reg  [  `SRE_AXI_DATA_W-1:0] high_row0_reg;
  reg  [  `SRE_AXI_DATA_W-1:0] high_row1_reg;
  reg                          low_push_reg;
  reg                          high_push_reg;

  wire [`SRE_LIGHT_WORD_W-1:0] row0_word;
  wire [`SRE_LIGHT_WORD_W-1:0] row1_word;
  wire                         word_block_end;

  assign row0_word      = light_rd_data[0+:`SRE_LIGHT_WORD_W];
  assign row1_word      = light_rd_data[`SRE_LIGHT_WORD_W+:`SRE_LIGHT_WORD_W];
  assign word_block_end = p3_addr_reg[BLOCK_SELECT_W-1:0] == BLOCK_LAST;

  // Words shift in from the top, so word 8k sits in the low bits at the end
  always @(posedge clk) begin
    if (p3_light && p3_heavy_reg) begin
      low_row0_reg <= {row0_word, low_row0_reg[`SRE_AXI_DATA_W-1:`SRE_LIGHT_WORD_W]};
      low_row1_reg <= {row1_word, low_row1_reg[`SRE_AXI_DATA_W-1:`SRE_LIGHT_WORD_W]};
    end
    if (p3_light && !p3_heavy_reg) begin
      high_row0_reg <= {row0_word, high_row0_reg[`SRE_AXI_DATA_W-1:`SRE_LIGHT_WORD_W]};
      high_row1_reg <= {row1_word, high_row1_reg[`SRE_AXI_DATA_W-1:`SRE_LIGHT_WORD_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      low_push_reg  <= 1'b0;
      high_push_reg <= 1'b0;
    end else begin
      low_push_reg  <= p3_light && p3_heavy_reg && word_block_end && light_enable;
      high_push_reg <= p3_light && !p3_heavy_reg && word_block_end && light_enable;
    end
  end

  assign light_low_reserve  = pick_heavy && heavy_block_end && light_enable;
  assign light_low_push     = low_push_reg;
  assign light_low_pair     = {low_row1_reg, low_row0_reg};
  assign light_high_reserve = pick_light && light_block_end && light_enable;
  assign light_high_push    = high_push_reg;
  assign light_high_pair    = {high_row1_reg, high_row0_reg};

  // ---------------------------------------------------------------------------
  // Zero counters
  // ---------------------------------------------------------------------------
  reg  [ WORD_ZERO_W-1:0] word_zero0_reg;
  reg  [ WORD_ZERO_W-1:0] word_zero1_reg;
  reg                     word_zero_valid_reg;
  reg  [ZERO_COUNT_W-1:0] zero0_reg;
  reg  [ZERO_COUNT_W-1:0] zero1_reg;

  wire [ WORD_ZERO_W-1:0] word_zero0;
  wire [ WORD_ZERO_W-1:0] word_zero1;

  // Zero counters in one light word, eight 8-bit or four 16-bit
  function [WORD_ZERO_W-1:0] word_zeros;
    input count_bytes;
    input [`SRE_LIGHT_WORD_W-1:0] word;
    reg [WORD_BYTES-1:0] byte_zero;
    integer index;
    begin
      for (index = 0; index < WORD_BYTES; index = index + 1) begin
        byte_zero[index] = word[8*index+:8] == 8'd0;
      end
      word_zeros = {WORD_ZERO_W{1'b0}};
      for (index = 0; index < WORD_BYTES; index = index + 2) begin
        if (count_bytes) begin
          word_zeros = word_zeros + {{(WORD_ZERO_W - 1) {1'b0}}, byte_zero[index] && byte_zero[index+1]};
        end else begin
          word_zeros = word_zeros + {{(WORD_ZERO_W - 1) {1'b0}}, byte_zero[index]} +
              {{(WORD_ZERO_W - 1) {1'b0}}, byte_zero[index+1]};
        end
      end
    end
  endfunction

  assign word_zero0 = word_zeros(count_mode, row0_word);
  assign word_zero1 = word_zeros(count_mode, row1_word);

  always @(posedge clk) begin
    if (!rst_n) begin
      word_zero_valid_reg <= 1'b0;
    end else begin
      word_zero_valid_reg <= p3_light;
    end
  end

  always @(posedge clk) begin
    word_zero0_reg <= word_zero0;
    word_zero1_reg <= word_zero1;
    if (sweep_setup) begin
      zero0_reg <= {ZERO_COUNT_W{1'b0}};
      zero1_reg <= {ZERO_COUNT_W{1'b0}};
    end else if (word_zero_valid_reg) begin
      zero0_reg <= zero0_reg + {{(ZERO_COUNT_W - WORD_ZERO_W) {1'b0}}, word_zero0_reg};
      zero1_reg <= zero1_reg + {{(ZERO_COUNT_W - WORD_ZERO_W) {1'b0}}, word_zero1_reg};
    end
  end

  assign zero0 = zero0_reg;
  assign zero1 = zero1_reg;

  // ---------------------------------------------------------------------------
  // Heavy beats
  // ---------------------------------------------------------------------------
  // With two sub-tables one bucket index fills one beat, so the beats of an
  // even and the next odd index are pushed together as one pair.
  generate
    if (HEAVY_TABLES == 2) begin : g_heavy_index_pair
      reg [`SRE_AXI_DATA_W-1:0] heavy_even_reg;

      always @(posedge clk) begin
        if (p3_valid_reg && p3_heavy_reg && !p3_addr_reg[0]) begin
          heavy_even_reg <= heavy_rd_data;
        end
      end

      assign heavy_reserve = pick_heavy && heavy_addr_reg[0];
      assign heavy_push    = p3_valid_reg && p3_heavy_reg && p3_addr_reg[0];
      assign heavy_pair    = {heavy_rd_data, heavy_even_reg};
    end else begin : g_heavy_index_beats
      assign heavy_reserve = pick_heavy;
      assign heavy_push    = p3_valid_reg && p3_heavy_reg;
      assign heavy_pair    = heavy_rd_data;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Ends
  // ---------------------------------------------------------------------------
  assign sweep_end = sweeping && heavy_done_reg && light_done_reg && !rd_light_reg &&
      !rd_heavy_reg && !p1_valid_reg && !p2_valid_reg && !p3_valid_reg && !wr_light_reg &&
      !wr_heavy_reg && !low_push_reg && !high_push_reg && !word_zero_valid_reg;
  assign drop_end = dropping && light_done_reg && !wr_light_reg;

endmodule
