// =============================================================================
// sre_ram_1r1w_checker.sv : port checks for sre_ram_1r1w
// =============================================================================

module sre_ram_1r1w_checker #(
    parameter int DEPTH  = 128,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  // A tiled RAM fills whole tiles or sits in the low words of one row of tiles
  if (DEPTH * WIDTH > 4096 && DEPTH > 128 && DEPTH % 128 != 0) begin : g_depth_check
    $fatal(1, "sre_ram_1r1w: tiled DEPTH %0d is not a multiple of 128", DEPTH);
  end

  // The wrapper has no reset, so the checks wait for the first known enables
  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    if (!$isunknown({rd_en, wr_en})) begin
      started <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  a_enables_known :
  assert property (@(posedge clk) disable iff (!started) !$isunknown({rd_en, wr_en}))
  else $error("sre_ram_1r1w: unknown enable");

  a_read_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("sre_ram_1r1w: unknown read address");

  a_write_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("sre_ram_1r1w: unknown write address");

  a_read_addr_range :
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("sre_ram_1r1w: read address %0d beyond depth %0d", rd_addr, DEPTH);

  a_write_addr_range :
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("sre_ram_1r1w: write address %0d beyond depth %0d", wr_addr, DEPTH);

  // Same-address read and write returns undefined data and must be forwarded
  c_collision :
  cover property (@(posedge clk) rd_en && wr_en && rd_addr == wr_addr);

endmodule
