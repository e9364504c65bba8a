// =============================================================================
// sre_top_gate.v : sized shell around the synthesized netlist
// =============================================================================
`include "sre_defs.vh"

// The netlist is synthesized at one size and keeps no parameters. The shell
// takes the parameters of sre_top and stops the simulation when they differ
// from the size of the netlist (SRE_GATE_HEAVY_TABLES and the like).
module sre_top #(
    parameter HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire clk,
    input wire rst_n,

    input  wire                  s_axis_rec_tvalid,
    output wire                  s_axis_rec_tready,
    input  wire [`SRE_REC_W-1:0] s_axis_rec_tdata,

    input  wire                  s_axis_qry_tvalid,
    output wire                  s_axis_qry_tready,
    input  wire [`SRE_QRY_W-1:0] s_axis_qry_tdata,

    output wire                  m_axis_rsp_tvalid,
    input  wire                  m_axis_rsp_tready,
    output wire [`SRE_RSP_W-1:0] m_axis_rsp_tdata,

    input  wire [`SRE_CSR_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`SRE_CSR_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    output wire [  `SRE_AXI_ID_W-1:0] m_axi_awid,
    output wire [`SRE_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `SRE_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`SRE_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`SRE_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `SRE_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,

    output wire irq
);

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  initial begin
    if (HEAVY_TABLES != `SRE_GATE_HEAVY_TABLES || HEAVY_DEPTH !=
        `SRE_GATE_HEAVY_DEPTH
        || LIGHT_COUNTERS != `SRE_GATE_LIGHT_COUNTERS) begin
      $fatal(1, "netlist is %0d/%0d/%0d, testbench asks for %0d/%0d/%0d", `SRE_GATE_HEAVY_TABLES,
             `SRE_GATE_HEAVY_DEPTH, `SRE_GATE_LIGHT_COUNTERS, HEAVY_TABLES, HEAVY_DEPTH,
             LIGHT_COUNTERS);
    end
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  sre_top_netlist u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_rec_tvalid(s_axis_rec_tvalid),
      .s_axis_rec_tready(s_axis_rec_tready),
      .s_axis_rec_tdata (s_axis_rec_tdata),
      .s_axis_qry_tvalid(s_axis_qry_tvalid),
      .s_axis_qry_tready(s_axis_qry_tready),
      .s_axis_qry_tdata (s_axis_qry_tdata),
      .m_axis_rsp_tvalid(m_axis_rsp_tvalid),
      .m_axis_rsp_tready(m_axis_rsp_tready),
      .m_axis_rsp_tdata (m_axis_rsp_tdata),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .irq              (irq)
  );

endmodule
