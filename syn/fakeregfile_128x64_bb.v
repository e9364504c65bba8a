// =============================================================================
// fakeregfile_128x64_bb.v : black box of the ASAP7 1R1W macro
// =============================================================================

(* blackbox *)
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        ren_in,
    input  wire        wen_in,
    output wire [63:0] rdata_out
);
endmodule
