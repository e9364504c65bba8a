// =============================================================================
// tb_gate_x.v : netlist control outputs known after reset from X
// =============================================================================
`timescale 1ns / 1ps
`include "sre_defs.vh"

module tb_gate_x;

  // ---------------------------------------------------------------------------
  // Run length
  // ---------------------------------------------------------------------------
  localparam RESET_CYCLES = 16;
  localparam RUN_CYCLES = 4000;

  reg clk;
  reg rst_n;

  initial clk = 1'b0;
  always #1.302 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  wire                       s_axis_rec_tready;
  wire                       s_axis_qry_tready;
  wire                       m_axis_rsp_tvalid;
  wire [     `SRE_RSP_W-1:0] m_axis_rsp_tdata;
  wire                       s_axil_awready;
  wire                       s_axil_wready;
  wire [                1:0] s_axil_bresp;
  wire                       s_axil_bvalid;
  wire                       s_axil_arready;
  wire [               31:0] s_axil_rdata;
  wire [                1:0] s_axil_rresp;
  wire                       s_axil_rvalid;
  wire [  `SRE_AXI_ID_W-1:0] m_axi_awid;
  wire [`SRE_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [ `SRE_AXI_LEN_W-1:0] m_axi_awlen;
  wire [                2:0] m_axi_awsize;
  wire [                1:0] m_axi_awburst;
  wire                       m_axi_awlock;
  wire [                3:0] m_axi_awcache;
  wire [                2:0] m_axi_awprot;
  wire                       m_axi_awvalid;
  wire [`SRE_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`SRE_AXI_STRB_W-1:0] m_axi_wstrb;
  wire                       m_axi_wlast;
  wire                       m_axi_wvalid;
  wire                       m_axi_bready;
  wire                       irq;

  // Every input is idle and every sink is ready, from time zero
  sre_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_rec_tvalid(1'b0),
      .s_axis_rec_tready(s_axis_rec_tready),
      .s_axis_rec_tdata ({`SRE_REC_W{1'b0}}),
      .s_axis_qry_tvalid(1'b0),
      .s_axis_qry_tready(s_axis_qry_tready),
      .s_axis_qry_tdata ({`SRE_QRY_W{1'b0}}),
      .m_axis_rsp_tvalid(m_axis_rsp_tvalid),
      .m_axis_rsp_tready(1'b1),
      .m_axis_rsp_tdata (m_axis_rsp_tdata),
      .s_axil_awaddr    ({`SRE_CSR_ADDR_W{1'b0}}),
      .s_axil_awprot    (3'b000),
      .s_axil_awvalid   (1'b0),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (32'd0),
      .s_axil_wstrb     (4'd0),
      .s_axil_wvalid    (1'b0),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_araddr    ({`SRE_CSR_ADDR_W{1'b0}}),
      .s_axil_arprot    (3'b000),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (1'b1),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (1'b1),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (1'b1),
      .m_axi_bid        ({`SRE_AXI_ID_W{1'b0}}),
      .m_axi_bresp      (2'b00),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (m_axi_bready),
      .irq              (irq)
  );

  // ---------------------------------------------------------------------------
  // Control output check
  // ---------------------------------------------------------------------------
  localparam OUTPUTS = 15;

  integer            cycle;
  integer            failures;
  integer            index;
  integer            unknown_count[0:OUTPUTS-1];
  reg     [8*20-1:0] output_name  [0:OUTPUTS-1];

  // A one-bit output is passed with a zero above it. The first cycle of each
  // unknown output is printed, and the rest only counted.
  task check_known;
    input integer number;
    input [8*20-1:0] name;
    input [1:0] value;
    begin
      output_name[number] = name;
      if (^value === 1'bx) begin
        failures = failures + 1;
        if (unknown_count[number] == 0) begin
          $display("ERROR cycle %0d: %0s is %b", cycle - RESET_CYCLES, name, value);
        end
        unknown_count[number] = unknown_count[number] + 1;
      end
    end
  endtask

  // Outputs are sampled at the falling edge, half a cycle after they settle
  always @(negedge clk) begin
    if (cycle >= RESET_CYCLES - 1) begin
      check_known(0, "s_axis_rec_tready", {1'b0, s_axis_rec_tready});
      check_known(1, "s_axis_qry_tready", {1'b0, s_axis_qry_tready});
      check_known(2, "m_axis_rsp_tvalid", {1'b0, m_axis_rsp_tvalid});
      check_known(3, "s_axil_awready", {1'b0, s_axil_awready});
      check_known(4, "s_axil_wready", {1'b0, s_axil_wready});
      check_known(5, "s_axil_bvalid", {1'b0, s_axil_bvalid});
      check_known(6, "s_axil_bresp", s_axil_bresp);
      check_known(7, "s_axil_arready", {1'b0, s_axil_arready});
      check_known(8, "s_axil_rvalid", {1'b0, s_axil_rvalid});
      check_known(9, "s_axil_rresp", s_axil_rresp);
      check_known(10, "m_axi_awvalid", {1'b0, m_axi_awvalid});
      check_known(11, "m_axi_wvalid", {1'b0, m_axi_wvalid});
      check_known(12, "m_axi_wlast", {1'b0, m_axi_wlast});
      check_known(13, "m_axi_bready", {1'b0, m_axi_bready});
      check_known(14, "irq", {1'b0, irq});
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and run
  // ---------------------------------------------------------------------------
  // rst_n is low at the first RESET_CYCLES rising edges and rises shortly
  // after the last of them, as an input launched by that edge would.
  initial begin
    cycle    = 0;
    failures = 0;
    rst_n    = 1'b0;
    for (index = 0; index < OUTPUTS; index = index + 1) begin
      unknown_count[index] = 0;
    end
    while (cycle < RESET_CYCLES + RUN_CYCLES) begin
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle == RESET_CYCLES) begin
        #0.3 rst_n = 1'b1;
      end
    end
    $display("checked %0d control outputs in the last reset cycle and %0d cycles after it",
             OUTPUTS, RUN_CYCLES);
    for (index = 0; index < OUTPUTS; index = index + 1) begin
      if (unknown_count[index] != 0) begin
        $display("ERROR %0s unknown in %0d cycles", output_name[index], unknown_count[index]);
      end
    end
    if (failures == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d unknown control output samples", failures);
    end
    $finish;
  end

endmodule
