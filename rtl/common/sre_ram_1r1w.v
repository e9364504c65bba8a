// =============================================================================
// sre_ram_1r1w.v : 1R1W RAM wrapper, macro tiles or flops
// =============================================================================
`include "sre_defs.vh"

// A read and a write to one address in one cycle return undefined data, and
// the caller must forward around it.
module sre_ram_1r1w #(
    parameter DEPTH             = 128,
    parameter WIDTH             = 64,
    parameter ADDR_W            = $clog2(DEPTH),
    parameter REGISTERED_INPUTS = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // ---------------------------------------------------------------------------
  // Implementation choice
  // ---------------------------------------------------------------------------
  localparam FLOP_MAX_BITS = 4096;
  localparam TILE_DEPTH = 128;
  localparam TILE_WIDTH = 64;
  localparam TILE_ADDR_W = 7;
  localparam USE_TILES = (DEPTH * WIDTH) > FLOP_MAX_BITS;
  localparam TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam PAD_WIDTH = TILE_COLS * TILE_WIDTH;
  localparam ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

  reg [WIDTH-1:0] rd_data_reg;

  assign rd_data = rd_data_reg;

  generate
    if (USE_TILES) begin : g_tiles

      // -----------------------------------------------------------------------
      // Tile select
      // -----------------------------------------------------------------------
      wire [  TILE_ROWS-1:0] read_row_hit;
      wire [  TILE_ROWS-1:0] write_row_hit;
      wire [TILE_ADDR_W-1:0] read_tile_addr;
      wire [TILE_ADDR_W-1:0] write_tile_addr;

      // A RAM shallower than one tile uses the low tile words only
      if (ADDR_W < TILE_ADDR_W) begin : g_short_addr
        assign read_tile_addr  = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign write_tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      end else begin : g_tile_addr
        assign read_tile_addr  = rd_addr[TILE_ADDR_W-1:0];
        assign write_tile_addr = wr_addr[TILE_ADDR_W-1:0];
      end

      if (TILE_ROWS == 1) begin : g_single_row
        assign read_row_hit  = rd_en;
        assign write_row_hit = wr_en;
      end else begin : g_multi_row
        wire [ROW_W-1:0] read_row;
        wire [ROW_W-1:0] write_row;

        assign read_row  = rd_addr[ADDR_W-1:TILE_ADDR_W];
        assign write_row = wr_addr[ADDR_W-1:TILE_ADDR_W];

        genvar row;
        for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row_hit
          localparam [ROW_W-1:0] ROW_INDEX = row;

          assign read_row_hit[row]  = rd_en && (read_row == ROW_INDEX);
          assign write_row_hit[row] = wr_en && (write_row == ROW_INDEX);
        end
      end

      // -----------------------------------------------------------------------
      // Tile pins
      // -----------------------------------------------------------------------
      wire                   pin_read_en;
      wire [  TILE_ROWS-1:0] pin_read_row_en;
      wire [TILE_ADDR_W-1:0] pin_read_addr;
      wire [  TILE_ROWS-1:0] pin_write_row_en;
      wire [TILE_ADDR_W-1:0] pin_write_addr;
      wire [      WIDTH-1:0] pin_write_data;
      wire [  PAD_WIDTH-1:0] write_data_padded;
      wire [  PAD_WIDTH-1:0] write_mask_padded;

      // The decoded request is flopped right at the pins, which are wired
      // straight to the tile rows with no gate in between, so the fan-out to
      // every row gets a whole cycle.
      if (REGISTERED_INPUTS != 0) begin : g_pin_regs
        reg                   read_en_reg;
        reg [  TILE_ROWS-1:0] read_row_en_reg;
        reg [TILE_ADDR_W-1:0] read_addr_reg;
        reg [  TILE_ROWS-1:0] write_row_en_reg;
        reg [TILE_ADDR_W-1:0] write_addr_reg;
        reg [      WIDTH-1:0] write_data_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            read_en_reg      <= 1'b0;
            read_row_en_reg  <= {TILE_ROWS{1'b0}};
            write_row_en_reg <= {TILE_ROWS{1'b0}};
          end else begin
            read_en_reg      <= rd_en;
            read_row_en_reg  <= read_row_hit;
            write_row_en_reg <= write_row_hit;
          end
        end

        always @(posedge clk) begin
          read_addr_reg  <= read_tile_addr;
          write_addr_reg <= write_tile_addr;
          write_data_reg <= wr_data;
        end

        assign pin_read_en      = read_en_reg;
        assign pin_read_row_en  = read_row_en_reg;
        assign pin_read_addr    = read_addr_reg;
        assign pin_write_row_en = write_row_en_reg;
        assign pin_write_addr   = write_addr_reg;
        assign pin_write_data   = write_data_reg;
      end else begin : g_pin_wires
        assign pin_read_en      = rd_en;
        assign pin_read_row_en  = read_row_hit;
        assign pin_read_addr    = read_tile_addr;
        assign pin_write_row_en = write_row_hit;
        assign pin_write_addr   = write_tile_addr;
        assign pin_write_data   = wr_data;
      end

      if (PAD_WIDTH > WIDTH) begin : g_pad
        assign write_data_padded = {{(PAD_WIDTH - WIDTH) {1'b0}}, pin_write_data};
        assign write_mask_padded = {{(PAD_WIDTH - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
      end else begin : g_no_pad
        assign write_data_padded = pin_write_data;
        assign write_mask_padded = {PAD_WIDTH{1'b1}};
      end

      // The select is registered one-hot, so the output mux is a flat AND-OR
      // behind the macro clock-to-out with no decode in the path.
      reg [TILE_ROWS-1:0] read_select_reg;
      reg                 read_valid_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          read_select_reg <= {TILE_ROWS{1'b0}};
          read_valid_reg  <= 1'b0;
        end else begin
          read_select_reg <= pin_read_row_en;
          read_valid_reg  <= pin_read_en;
        end
      end

      // -----------------------------------------------------------------------
      // Macro array
      // -----------------------------------------------------------------------
      wire [TILE_ROWS*PAD_WIDTH-1:0] tile_rdata;

      genvar tile_row;
      genvar tile_col;
      for (tile_row = 0; tile_row < TILE_ROWS; tile_row = tile_row + 1) begin : g_row
        for (tile_col = 0; tile_col < TILE_COLS; tile_col = tile_col + 1) begin : g_col
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .raddr_in (pin_read_addr),
              .waddr_in (pin_write_addr),
              .wdata_in (write_data_padded[tile_col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (write_mask_padded[tile_col*TILE_WIDTH+:TILE_WIDTH]),
              .ren_in   (pin_read_row_en[tile_row]),
              .wen_in   (pin_write_row_en[tile_row]),
              .rdata_out(tile_rdata[tile_row*PAD_WIDTH+tile_col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // -----------------------------------------------------------------------
      // Tile output mux
      // -----------------------------------------------------------------------
      wire [WIDTH-1:0] read_mux;

      genvar bit_index;
      genvar mux_row;
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_mux_bit
        wire [TILE_ROWS-1:0] bit_column;

        for (mux_row = 0; mux_row < TILE_ROWS; mux_row = mux_row + 1) begin : g_mux_row
          assign bit_column[mux_row] = tile_rdata[mux_row*PAD_WIDTH+bit_index];
        end

        assign read_mux[bit_index] = |(bit_column & read_select_reg);
      end

      always @(posedge clk) begin
        if (read_valid_reg) begin
          rd_data_reg <= read_mux;
        end
      end

      // Padding bits of the last tile column are masked off and never read
      if (PAD_WIDTH > WIDTH) begin : g_pad_unused
        wire [TILE_ROWS-1:0] unused_pad_bits;

        for (mux_row = 0; mux_row < TILE_ROWS; mux_row = mux_row + 1) begin : g_pad_row
          assign unused_pad_bits[mux_row] = ^tile_rdata[mux_row*PAD_WIDTH+WIDTH+:PAD_WIDTH-WIDTH];
        end
      end

    end else begin : g_flops

      // -----------------------------------------------------------------------
      // Input registers
      // -----------------------------------------------------------------------
      wire              array_rd_en;
      wire [ADDR_W-1:0] array_rd_addr;
      wire              array_wr_en;
      wire [ADDR_W-1:0] array_wr_addr;
      wire [ WIDTH-1:0] array_wr_data;

      if (REGISTERED_INPUTS != 0) begin : g_input_regs
        reg              rd_en_reg;
        reg [ADDR_W-1:0] rd_addr_reg;
        reg              wr_en_reg;
        reg [ADDR_W-1:0] wr_addr_reg;
        reg [ WIDTH-1:0] wr_data_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            rd_en_reg <= 1'b0;
            wr_en_reg <= 1'b0;
          end else begin
            rd_en_reg <= rd_en;
            wr_en_reg <= wr_en;
          end
        end

        always @(posedge clk) begin
          rd_addr_reg <= rd_addr;
          wr_addr_reg <= wr_addr;
          wr_data_reg <= wr_data;
        end

        assign array_rd_en   = rd_en_reg;
        assign array_rd_addr = rd_addr_reg;
        assign array_wr_en   = wr_en_reg;
        assign array_wr_addr = wr_addr_reg;
        assign array_wr_data = wr_data_reg;
      end else begin : g_input_wires
        assign array_rd_en   = rd_en;
        assign array_rd_addr = rd_addr;
        assign array_wr_en   = wr_en;
        assign array_wr_addr = wr_addr;
        assign array_wr_data = wr_data;
      end

      // -----------------------------------------------------------------------
      // Flop array
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] mem_reg        [0:DEPTH-1];
      reg [WIDTH-1:0] read_word_reg;
      reg             read_valid_reg;

      always @(posedge clk) begin
        if (array_wr_en) begin
          mem_reg[array_wr_addr] <= array_wr_data;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          read_valid_reg <= 1'b0;
        end else begin
          read_valid_reg <= array_rd_en;
        end
      end

      always @(posedge clk) begin
        if (array_rd_en) begin
          read_word_reg <= mem_reg[array_rd_addr];
        end
        if (read_valid_reg) begin
          rd_data_reg <= read_word_reg;
        end
      end

    end
  endgenerate

endmodule
