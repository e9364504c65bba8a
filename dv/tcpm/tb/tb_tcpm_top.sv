// =============================================================================
// tb_tcpm_top.sv : TCP monitor top-level testbench
// =============================================================================
`timescale 1ns / 1ps
`include "sre_tcpm_defs.vh"

module tb_tcpm_top #(
    parameter int CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES,
    parameter int TRACK_SLOTS  = `SRE_TCPM_TRACK_SLOTS,
    parameter int EVT_DEPTH    = `SRE_TCPM_EVT_DEPTH
);
  import sre_tcpm_tb_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #1.302 clk = ~clk;

  sre_tcpm_tb_ctl_if ctl (.clk(clk));
  sre_tcpm_tb_rec_if rec_if (.clk(clk));
  sre_tcpm_tb_evt_if evt_if (.clk(clk));
  sre_tcpm_tb_axil_if axil_if (.clk(clk));

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  sre_tcpm_top #(
      .CONN_ENTRIES(CONN_ENTRIES),
      .TRACK_SLOTS (TRACK_SLOTS),
      .EVT_DEPTH   (EVT_DEPTH)
  ) dut (
      .clk              (clk),
      .rst_n            (ctl.rst_n),
      .s_axis_rec_tvalid(rec_if.tvalid),
      .s_axis_rec_tready(rec_if.tready),
      .s_axis_rec_tdata (rec_if.tdata),
      .s_axis_rec_tuser (rec_if.tuser),
      .m_axis_evt_tvalid(evt_if.tvalid),
      .m_axis_evt_tready(evt_if.tready),
      .m_axis_evt_tdata (evt_if.tdata),
      .s_axil_awaddr    (axil_if.awaddr),
      .s_axil_awprot    (axil_if.awprot),
      .s_axil_awvalid   (axil_if.awvalid),
      .s_axil_awready   (axil_if.awready),
      .s_axil_wdata     (axil_if.wdata),
      .s_axil_wstrb     (axil_if.wstrb),
      .s_axil_wvalid    (axil_if.wvalid),
      .s_axil_wready    (axil_if.wready),
      .s_axil_bresp     (axil_if.bresp),
      .s_axil_bvalid    (axil_if.bvalid),
      .s_axil_bready    (axil_if.bready),
      .s_axil_araddr    (axil_if.araddr),
      .s_axil_arprot    (axil_if.arprot),
      .s_axil_arvalid   (axil_if.arvalid),
      .s_axil_arready   (axil_if.arready),
      .s_axil_rdata     (axil_if.rdata),
      .s_axil_rresp     (axil_if.rresp),
      .s_axil_rvalid    (axil_if.rvalid),
      .s_axil_rready    (axil_if.rready)
  );

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  sre_tcpm_tb_cover u_cover (
      .ctl       (ctl),
      .rec_tvalid(rec_if.tvalid),
      .rec_tready(rec_if.tready),
      .evt_tvalid(evt_if.tvalid),
      .evt_tready(evt_if.tready),
      .evt_tdata (evt_if.tdata),
      .axil_if   (axil_if)
  );

  // ---------------------------------------------------------------------------
  // Clock counter and watchdog
  // ---------------------------------------------------------------------------
  longint max_cycles;

  initial begin
    ctl.cycle = 0;
    ctl.ticks = 0;
  end

  always @(posedge clk) begin
    ctl.ticks <= ctl.ticks + 1;
    ctl.cycle <= ctl.rst_n === 1'b1 ? ctl.cycle + 1 : 0;
    if (ctl.ticks > max_cycles)
      $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    string           name;
    longint unsigned seed;
    sre_tcpm_tb_env  env;

    ctl.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "+TEST=<name> is required");
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "+SEED=<n> is required");
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    $display("test %s seed %0d, %0d entries, %0d slots, %0d events", name, seed, CONN_ENTRIES,
             TRACK_SLOTS, EVT_DEPTH);

    env = new(ctl, rec_if, evt_if, axil_if, seed, CONN_ENTRIES, TRACK_SLOTS, EVT_DEPTH);
    env.test_name = name;
    env.start();
    run_test(env, name, seed);
    $finish;
  end
endmodule
