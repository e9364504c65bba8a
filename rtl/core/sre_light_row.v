// =============================================================================
// sre_light_row.v : one light row of both banks with forwarding
// =============================================================================
`include "sre_defs.vh"

module sre_light_row #(
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire clk,
    input wire rst_n,

    // operation at LR
    input wire                                        op_read,
    input wire                                        op_write,
    input wire                                        op_bank,
    input wire                                        op_count_mode,
    input wire [`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] op_index,
    input wire [                `SRE_LIGHT_MIN_W-1:0] op_units,

    // maintenance requests
    input  wire                                         maint_rd_en,
    input  wire                                         maint_rd_bank,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_rd_addr,
    input  wire [                       `SRE_BANKS-1:0] maint_wr_en,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_wr_addr,
    output wire [                `SRE_LIGHT_WORD_W-1:0] maint_rd_data,

    // counter before the update, at LW
    output wire [`SRE_LIGHT_MIN_W-1:0] old_counter
);

  localparam DEPTH = `SRE_LIGHT_DEPTH(LIGHT_COUNTERS);
  localparam ADDR_W = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS);
  localparam WORD_W = `SRE_LIGHT_WORD_W;
  localparam COUNTER_W = `SRE_LIGHT_MIN_W;
  localparam LANE_W = 3;
  localparam PACKET_LANES = 8;
  localparam BYTE_LANES = 4;
  localparam PACKET_W = 8;
  localparam BYTE_W = 16;
  localparam [WORD_W-1:0] BYTE_LANE_MASK = {{(WORD_W - BYTE_W) {1'b0}}, {BYTE_W{1'b1}}};
  localparam [WORD_W-1:0] PACKET_LANE_MASK = {{(WORD_W - PACKET_W) {1'b0}}, {PACKET_W{1'b1}}};

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  // LT
  reg                  lt_write_reg;
  reg                  lt_bank_reg;
  reg                  lt_count_mode_reg;
  reg  [   ADDR_W-1:0] lt_addr_reg;
  reg  [   LANE_W-1:0] lt_lane_reg;
  reg  [COUNTER_W-1:0] lt_units_reg;

  // LM
  reg                  lm_write_reg;
  reg                  lm_bank_reg;
  reg                  lm_count_mode_reg;
  reg  [   ADDR_W-1:0] lm_addr_reg;
  reg  [   LANE_W-1:0] lm_lane_reg;
  reg  [COUNTER_W-1:0] lm_units_reg;

  // LA
  reg                  la_write_reg;
  reg                  la_bank_reg;
  reg                  la_count_mode_reg;
  reg  [   ADDR_W-1:0] la_addr_reg;
  reg  [   LANE_W-1:0] la_lane_reg;
  reg  [COUNTER_W-1:0] la_units_reg;
  reg  [   WORD_W-1:0] la_lane_mask_reg;
  reg                  la_near_hit_reg;
  reg                  la_far_hit_reg;
  reg  [   WORD_W-1:0] la_far_word_reg;

  // LW, the youngest window entry
  reg                  lw_write_reg;
  reg                  lw_bank_reg;
  reg  [   ADDR_W-1:0] lw_addr_reg;
  reg  [   WORD_W-1:0] lw_word_reg;
  reg  [COUNTER_W-1:0] lw_old_reg;

  // W2
  reg                  w2_write_reg;
  reg                  w2_bank_reg;
  reg  [   ADDR_W-1:0] w2_addr_reg;
  reg  [   WORD_W-1:0] w2_word_reg;

  // W3, the oldest window entry
  reg                  w3_write_reg;
  reg                  w3_bank_reg;
  reg  [   ADDR_W-1:0] w3_addr_reg;
  reg  [   WORD_W-1:0] w3_word_reg;

  // maintenance read bank, aligned with the RAM data
  reg                  maint_bank_d1_reg;
  reg                  maint_bank_d2_reg;
  reg                  maint_bank_d3_reg;

  wire [   WORD_W-1:0] ram_rd_data       [0:`SRE_BANKS-1];

  assign old_counter = lw_old_reg;

  // ---------------------------------------------------------------------------
  // LR to LT to LM
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      lt_write_reg <= 1'b0;
      lm_write_reg <= 1'b0;
    end else begin
      lt_write_reg <= op_write;
      lm_write_reg <= lt_write_reg;
    end
  end

  always @(posedge clk) begin
    lt_bank_reg       <= op_bank;
    lt_count_mode_reg <= op_count_mode;
    lt_addr_reg       <= op_index[LANE_W+:ADDR_W];
    lt_lane_reg       <= op_index[LANE_W-1:0];
    lt_units_reg      <= op_units;

    lm_bank_reg       <= lt_bank_reg;
    lm_count_mode_reg <= lt_count_mode_reg;
    lm_addr_reg       <= lt_addr_reg;
    lm_lane_reg       <= lt_lane_reg;
    lm_units_reg      <= lt_units_reg;
  end

  // ---------------------------------------------------------------------------
  // LM: window compares and lane mask
  // ---------------------------------------------------------------------------
  // The operation one stage ahead is forwarded from LW in the next cycle. The
  // three older writes are selected here, youngest first, so LA sees a
  // three-way word mux. W3 met this read on one tile edge, where the RAM
  // returns undefined data.
  wire              near_hit;
  wire              lw_hit;
  wire              w2_hit;
  wire              w3_hit;
  wire [WORD_W-1:0] far_word;
  reg  [WORD_W-1:0] lane_mask;

  assign near_hit = la_write_reg && (la_bank_reg == lm_bank_reg) && (la_addr_reg == lm_addr_reg);
  assign lw_hit   = lw_write_reg && (lw_bank_reg == lm_bank_reg) && (lw_addr_reg == lm_addr_reg);
  assign w2_hit   = w2_write_reg && (w2_bank_reg == lm_bank_reg) && (w2_addr_reg == lm_addr_reg);
  assign w3_hit   = w3_write_reg && (w3_bank_reg == lm_bank_reg) && (w3_addr_reg == lm_addr_reg);
  assign far_word = lw_hit ? lw_word_reg : (w2_hit ? w2_word_reg : w3_word_reg);

  always @(*) begin
    if (lm_count_mode_reg == `SRE_COUNT_BYTES) begin
      lane_mask = BYTE_LANE_MASK << {lm_lane_reg[LANE_W-1:1], 4'b0000};
    end else begin
      lane_mask = PACKET_LANE_MASK << {lm_lane_reg, 3'b000};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      la_write_reg <= 1'b0;
    end else begin
      la_write_reg <= lm_write_reg;
    end
  end

  always @(posedge clk) begin
    la_bank_reg       <= lm_bank_reg;
    la_count_mode_reg <= lm_count_mode_reg;
    la_addr_reg       <= lm_addr_reg;
    la_lane_reg       <= lm_lane_reg;
    la_units_reg      <= lm_units_reg;
    la_lane_mask_reg  <= lane_mask;
    la_near_hit_reg   <= near_hit;
    la_far_hit_reg    <= lw_hit || w2_hit || w3_hit;
    la_far_word_reg   <= far_word;
  end

  // ---------------------------------------------------------------------------
  // LA: forwarding and saturating add
  // ---------------------------------------------------------------------------
  wire [WORD_W-1:0] ram_word;
  wire [WORD_W-1:0] base_word;
  wire [WORD_W-1:0] packet_word;
  wire [WORD_W-1:0] byte_word;
  wire [WORD_W-1:0] sum_word;
  wire [WORD_W-1:0] new_word;
  reg [COUNTER_W-1:0] base_counter;

  assign ram_word  = la_bank_reg ? ram_rd_data[1] : ram_rd_data[0];
  assign base_word = la_near_hit_reg ? lw_word_reg : (la_far_hit_reg ? la_far_word_reg : ram_word);

  // Every lane is added in both layouts, and the lane mask picks the result,
  // so the loop from LW back into LA holds no counter select.
  genvar lane;
  generate
    for (lane = 0; lane < PACKET_LANES; lane = lane + 1) begin : g_packet_lane
      wire [COUNTER_W:0] sum;

      assign sum = {{(COUNTER_W + 1 - PACKET_W) {1'b0}}, base_word[PACKET_W*lane+:PACKET_W]} +
          {1'b0, la_units_reg};
      assign packet_word[PACKET_W*lane+:PACKET_W] = (|sum[COUNTER_W:PACKET_W]) ? {PACKET_W{1'b1}} :
          sum[PACKET_W-1:0];
    end

    for (lane = 0; lane < BYTE_LANES; lane = lane + 1) begin : g_byte_lane
      wire [COUNTER_W:0] sum;

      assign sum = {1'b0, base_word[BYTE_W*lane+:BYTE_W]} + {1'b0, la_units_reg};
      assign byte_word[BYTE_W*lane+:BYTE_W] = sum[COUNTER_W] ? {BYTE_W{1'b1}} : sum[BYTE_W-1:0];
    end
  endgenerate

  assign sum_word = (la_count_mode_reg == `SRE_COUNT_BYTES) ? byte_word : packet_word;
  assign new_word = (sum_word & la_lane_mask_reg) | (base_word & ~la_lane_mask_reg);

  always @(*) begin
    if (la_count_mode_reg == `SRE_COUNT_BYTES) begin
      base_counter = base_word[{la_lane_reg[LANE_W-1:1], 4'b0000}+:BYTE_W];
    end else begin
      base_counter = {{(COUNTER_W - PACKET_W) {1'b0}}, base_word[{la_lane_reg, 3'b000}+:PACKET_W]};
    end
  end

  // ---------------------------------------------------------------------------
  // LW and write window
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      lw_write_reg <= 1'b0;
      w2_write_reg <= 1'b0;
      w3_write_reg <= 1'b0;
    end else begin
      lw_write_reg <= la_write_reg;
      w2_write_reg <= lw_write_reg;
      w3_write_reg <= w2_write_reg;
    end
  end

  always @(posedge clk) begin
    lw_bank_reg <= la_bank_reg;
    lw_addr_reg <= la_addr_reg;
    lw_word_reg <= new_word;
    lw_old_reg  <= base_counter;
    w2_bank_reg <= lw_bank_reg;
    w2_addr_reg <= lw_addr_reg;
    w2_word_reg <= lw_word_reg;
    w3_bank_reg <= w2_bank_reg;
    w3_addr_reg <= w2_addr_reg;
    w3_word_reg <= w2_word_reg;
  end

  // ---------------------------------------------------------------------------
  // Bank RAMs
  // ---------------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < `SRE_BANKS; bank = bank + 1) begin : g_bank
      localparam BANK_ID = bank;

      wire              maint_read;
      wire              pipe_read;
      wire              pipe_write;
      wire              rd_en;
      wire [ADDR_W-1:0] rd_addr;
      wire              wr_en;
      wire [ADDR_W-1:0] wr_addr;
      wire [WORD_W-1:0] wr_data;

      assign maint_read = maint_rd_en && (maint_rd_bank == BANK_ID[0]);
      assign pipe_read  = op_read && (op_bank == BANK_ID[0]);
      assign pipe_write = lw_write_reg && (lw_bank_reg == BANK_ID[0]);

      assign rd_en      = maint_read || pipe_read;
      assign rd_addr    = maint_read ? maint_rd_addr : op_index[LANE_W+:ADDR_W];
      assign wr_en      = maint_wr_en[bank] || pipe_write;
      assign wr_addr    = maint_wr_en[bank] ? maint_wr_addr : lw_addr_reg;
      assign wr_data    = maint_wr_en[bank] ? {WORD_W{1'b0}} : lw_word_reg;

      sre_ram_1r1w #(
          .DEPTH            (DEPTH),
          .WIDTH            (WORD_W),
          .REGISTERED_INPUTS(1)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(ram_rd_data[bank]),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Maintenance read data
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    maint_bank_d1_reg <= maint_rd_bank;
    maint_bank_d2_reg <= maint_bank_d1_reg;
    maint_bank_d3_reg <= maint_bank_d2_reg;
  end

  assign maint_rd_data = maint_bank_d3_reg ? ram_rd_data[1] : ram_rd_data[0];

endmodule
