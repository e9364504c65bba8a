// =============================================================================
// sre_ram_1r1w_checker.sv : port checks for sre_ram_1r1w
// =============================================================================

`include "sre_defs.vh"

module sre_ram_1r1w_checker #(
    parameter int DEPTH             = 128,
    parameter int WIDTH             = 64,
    parameter int ADDR_W            = $clog2(DEPTH),
    parameter int REGISTERED_INPUTS = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  localparam int LATENCY =
      (REGISTERED_INPUTS != 0) ? `SRE_RAM_RD_LATENCY_REGISTERED : `SRE_RAM_RD_LATENCY;

  // A tiled RAM fills whole tiles or sits in the low words of one row of tiles
  if (DEPTH * WIDTH > 4096 && DEPTH > 128 && DEPTH % 128 != 0) begin : g_depth_check
    $fatal(1, "sre_ram_1r1w: tiled DEPTH %0d is not a multiple of 128", DEPTH);
  end

  // The caller's enables may be unknown before its reset, so the checks wait
  // for the first known enables, and the read data check for LATENCY more.
  logic started;
  int   known_cycles;

  initial begin
    started      = 1'b0;
    known_cycles = 0;
  end

  always @(posedge clk) begin
    if (!$isunknown({rd_en, wr_en})) begin
      started <= 1'b1;
      if (known_cycles <= LATENCY) known_cycles <= known_cycles + 1;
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

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // rd_data moves only with the result of a read presented LATENCY cycles
  // earlier. A move in the cycle after a reset edge is let through, so the
  // wrapper may clear rd_data in reset.
  logic               checking;
  logic [LATENCY-1:0] read_history;
  logic               reset_history;
  logic [  WIDTH-1:0] rd_data_previous;
  logic               rd_data_moved;
  logic               move_allowed;

  always @(posedge clk) begin
    read_history     <= {read_history[LATENCY-2:0], rd_en};
    reset_history    <= !rst_n;
    rd_data_previous <= rd_data;
  end

  assign checking      = rst_n && known_cycles > LATENCY;
  assign rd_data_moved = rd_data !== rd_data_previous;
  assign move_allowed  = read_history[LATENCY-1] || reset_history;

  a_read_data_held :
  assert property (@(posedge clk) disable iff (!checking) rd_data_moved |-> move_allowed)
  else $error("sre_ram_1r1w: rd_data changed without a read result due");

  // ---------------------------------------------------------------------------
  // Read after write
  // ---------------------------------------------------------------------------
  // Same-address read and write returns undefined data and must be forwarded
  c_collision :
  cover property (@(posedge clk) rd_en && wr_en && rd_addr == wr_addr);

  // The first read that must return the new word. The write must lie after
  // the last reset edge, so a one-cycle reset cannot stand in for a hit.
  c_read_after_write :
  cover property (@(posedge clk) disable iff (!rst_n)
                  !reset_history && rd_en && $past(wr_en) && rd_addr == $past(wr_addr));

endmodule
