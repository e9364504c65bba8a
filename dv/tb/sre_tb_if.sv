// =============================================================================
// sre_tb_if.sv : testbench bus interfaces
// =============================================================================
// Signals are driven and read through virtual interfaces, which the linter
// does not follow, and the file holds every bus interface of the testbench.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

// -----------------------------------------------------------------------------
// Clock, reset and interrupt
// -----------------------------------------------------------------------------
interface sre_tb_ctl_if (
    input logic clk
);
  logic                rst_n;
  logic                irq;
  longint              cycle;

  // heavy bucket back door
  logic                preload_valid;
  int unsigned         preload_bank;
  int unsigned         preload_table;
  int unsigned         preload_index;
  logic        [255:0] preload_word;
endinterface

// -----------------------------------------------------------------------------
// AXI4-Stream
// -----------------------------------------------------------------------------
interface sre_tb_stream_if #(
    parameter int WIDTH = 32
) (
    input logic clk
);
  logic             tvalid;
  logic             tready;
  logic [WIDTH-1:0] tdata;
endinterface

// -----------------------------------------------------------------------------
// AXI4-Lite
// -----------------------------------------------------------------------------
interface sre_tb_axil_if (
    input logic clk
);
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface

// -----------------------------------------------------------------------------
// AXI4 write channels
// -----------------------------------------------------------------------------
interface sre_tb_axi_if (
    input logic clk
);
  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
endinterface

/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
