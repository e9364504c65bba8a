// =============================================================================
// fakeregfile_128x64.v : simulation model of the ASAP7 1R1W macro
// =============================================================================

// A read and a write of one address on the same edge return all X, so that
// simulation with --x-assign unique returns random data for the collision.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        ren_in,
    input  wire        wen_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[0:127];

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Synchronous read
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
