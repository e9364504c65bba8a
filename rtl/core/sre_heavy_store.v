// =============================================================================
// sre_heavy_store.v : heavy sub-table RAMs and port multiplexers
// =============================================================================
`include "sre_defs.vh"

module sre_heavy_store #(
    parameter HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire clk,
    input wire rst_n,

    input  wire                                                  pipe_rd_en,
    input  wire                                                  pipe_rd_bank,
    input  wire [HEAVY_TABLES*`SRE_HEAVY_IDX_W(HEAVY_DEPTH)-1:0] pipe_rd_index,
    input  wire                                                  pipe_data_bank,
    output wire [                HEAVY_TABLES*`SRE_BUCKET_W-1:0] pipe_rd_data,

    input wire [                              HEAVY_TABLES-1:0] pipe_wr_table,
    input wire                                                  pipe_wr_bank,
    input wire [HEAVY_TABLES*`SRE_HEAVY_IDX_W(HEAVY_DEPTH)-1:0] pipe_wr_index,
    input wire [                             `SRE_BUCKET_W-1:0] pipe_wr_data,

    input  wire                                         maint_bank,
    input  wire                                         maint_all_banks,
    input  wire                                         maint_heavy_rd_en,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_rd_addr,
    input  wire                                         maint_heavy_wr_en,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_wr_addr,
    output wire [       HEAVY_TABLES*`SRE_BUCKET_W-1:0] heavy_maint_rd_data
);

  localparam BANKS = `SRE_BANKS;
  localparam TABLES = HEAVY_TABLES;
  localparam IDX_W = `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam DEPTH = HEAVY_DEPTH;
  localparam MAINT_W = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS);
  localparam BUCKET_W = `SRE_BUCKET_W;
  localparam SET_W = TABLES * BUCKET_W;

  // ---------------------------------------------------------------------------
  // Maintenance requests
  // ---------------------------------------------------------------------------
  // Reads and writes are both registered once, so they reach the RAM ports in
  // the order they were issued and a clear behind a read never collides.
  reg             maint_rd_en_reg;
  reg             maint_rd_bank_reg;
  reg [IDX_W-1:0] maint_rd_addr_reg;
  reg             maint_data_bank_d1_reg;
  reg             maint_data_bank_d2_reg;
  reg             maint_wr_en_reg;
  reg             maint_wr_bank_reg;
  reg             maint_wr_all_reg;
  reg [IDX_W-1:0] maint_wr_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_rd_en_reg        <= 1'b0;
      maint_rd_bank_reg      <= 1'b0;
      maint_data_bank_d1_reg <= 1'b0;
      maint_data_bank_d2_reg <= 1'b0;
      maint_wr_en_reg        <= 1'b0;
      maint_wr_bank_reg      <= 1'b0;
      maint_wr_all_reg       <= 1'b0;
    end else begin
      maint_rd_en_reg        <= maint_heavy_rd_en;
      maint_rd_bank_reg      <= maint_bank;
      maint_data_bank_d1_reg <= maint_rd_bank_reg;
      maint_data_bank_d2_reg <= maint_data_bank_d1_reg;
      maint_wr_en_reg        <= maint_heavy_wr_en;
      maint_wr_bank_reg      <= maint_bank;
      maint_wr_all_reg       <= maint_all_banks;
    end
  end

  always @(posedge clk) begin
    maint_rd_addr_reg <= maint_rd_addr[IDX_W-1:0];
    maint_wr_addr_reg <= maint_wr_addr[IDX_W-1:0];
  end

  // Heavy accesses only use the low HEAVY_DEPTH maintenance addresses
  generate
    if (MAINT_W > IDX_W) begin : g_maint_high
      wire unused_maint_addr_bits;

      assign unused_maint_addr_bits = ^{maint_rd_addr[MAINT_W-1:IDX_W], maint_wr_addr[MAINT_W-1:IDX_W]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sub-table RAMs
  // ---------------------------------------------------------------------------
  wire [BANKS*SET_W-1:0] bank_rd_data;

  genvar bank;
  genvar table_index;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam BANK_ID = bank;

      wire maint_rd_hit;
      wire maint_wr_hit;
      wire pipe_rd_hit;

      assign maint_rd_hit = maint_rd_en_reg && (maint_rd_bank_reg == BANK_ID[0]);
      assign maint_wr_hit = maint_wr_en_reg && (maint_wr_all_reg || (maint_wr_bank_reg == BANK_ID[0]));
      assign pipe_rd_hit = pipe_rd_en && (pipe_rd_bank == BANK_ID[0]);

      for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
        wire                pipe_wr_hit;
        wire                ram_rd_en;
        wire [   IDX_W-1:0] ram_rd_addr;
        wire                ram_wr_en;
        wire [   IDX_W-1:0] ram_wr_addr;
        wire [BUCKET_W-1:0] ram_wr_data;

        assign pipe_wr_hit = pipe_wr_table[table_index] && (pipe_wr_bank == BANK_ID[0]);
        assign ram_rd_en = maint_rd_hit || pipe_rd_hit;
        assign ram_rd_addr = maint_rd_hit ? maint_rd_addr_reg : pipe_rd_index[table_index*IDX_W+:IDX_W];
        assign ram_wr_en = maint_wr_hit || pipe_wr_hit;
        assign ram_wr_addr = maint_wr_hit ? maint_wr_addr_reg : pipe_wr_index[table_index*IDX_W+:IDX_W];
        assign ram_wr_data = maint_wr_hit ? {BUCKET_W{1'b0}} : pipe_wr_data;

        sre_ram_1r1w #(
            .DEPTH(DEPTH),
            .WIDTH(BUCKET_W)
        ) u_ram (
            .clk    (clk),
            .rst_n  (rst_n),
            .rd_en  (ram_rd_en),
            .rd_addr(ram_rd_addr),
            .rd_data(bank_rd_data[bank*SET_W+table_index*BUCKET_W+:BUCKET_W]),
            .wr_en  (ram_wr_en),
            .wr_addr(ram_wr_addr),
            .wr_data(ram_wr_data)
        );
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // Each RAM holds its last read word, so the bank of the access selects it
  assign pipe_rd_data = pipe_data_bank ? bank_rd_data[SET_W+:SET_W] : bank_rd_data[0+:SET_W];
  assign heavy_maint_rd_data = maint_data_bank_d2_reg ? bank_rd_data[SET_W+:SET_W] : bank_rd_data[0+:SET_W];

endmodule
