// =============================================================================
// sre_tcpm_tb_if.sv : TCP monitor testbench bus interfaces
// =============================================================================
// Signals are driven and read through virtual interfaces, which the linter
// does not follow, and the file holds every bus interface of the testbench.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

// -----------------------------------------------------------------------------
// Clock, reset and cycle count
// -----------------------------------------------------------------------------
// cycle follows the clock counter of the block: 0 in the first cycle with
// rst_n high. ticks counts every edge since the start of the run.
interface sre_tcpm_tb_ctl_if (
    input logic clk
);
  logic   rst_n;
  longint cycle;
  longint ticks;
endinterface

// -----------------------------------------------------------------------------
// Record stream
// -----------------------------------------------------------------------------
interface sre_tcpm_tb_rec_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [383:0] tdata;
  logic [ 95:0] tuser;
endinterface

// -----------------------------------------------------------------------------
// Event stream
// -----------------------------------------------------------------------------
interface sre_tcpm_tb_evt_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [511:0] tdata;
endinterface

// -----------------------------------------------------------------------------
// AXI4-Lite
// -----------------------------------------------------------------------------
interface sre_tcpm_tb_axil_if (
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

/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
