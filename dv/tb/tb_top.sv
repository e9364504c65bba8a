// =============================================================================
// tb_top.sv : Sunrise-ES top-level testbench
// =============================================================================
`timescale 1ns / 1ps
`include "sre_defs.vh"

module tb_top #(
    parameter int HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter int HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter int LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
);
  import sre_tb_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #1.302 clk = ~clk;

  sre_tb_ctl_if ctl (.clk(clk));
  sre_tb_stream_if #(.WIDTH(384)) rec_if (.clk(clk));
  sre_tb_stream_if #(.WIDTH(144)) qry_if (.clk(clk));
  sre_tb_stream_if #(.WIDTH(128)) rsp_if (.clk(clk));
  sre_tb_axil_if axil_if (.clk(clk));
  sre_tb_axi_if axi_if (.clk(clk));

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  sre_top #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (ctl.rst_n),
      .s_axis_rec_tvalid(rec_if.tvalid),
      .s_axis_rec_tready(rec_if.tready),
      .s_axis_rec_tdata (rec_if.tdata),
      .s_axis_qry_tvalid(qry_if.tvalid),
      .s_axis_qry_tready(qry_if.tready),
      .s_axis_qry_tdata (qry_if.tdata),
      .m_axis_rsp_tvalid(rsp_if.tvalid),
      .m_axis_rsp_tready(rsp_if.tready),
      .m_axis_rsp_tdata (rsp_if.tdata),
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
      .s_axil_rready    (axil_if.rready),
      .m_axi_awid       (axi_if.awid),
      .m_axi_awaddr     (axi_if.awaddr),
      .m_axi_awlen      (axi_if.awlen),
      .m_axi_awsize     (axi_if.awsize),
      .m_axi_awburst    (axi_if.awburst),
      .m_axi_awlock     (axi_if.awlock),
      .m_axi_awcache    (axi_if.awcache),
      .m_axi_awprot     (axi_if.awprot),
      .m_axi_awvalid    (axi_if.awvalid),
      .m_axi_awready    (axi_if.awready),
      .m_axi_wdata      (axi_if.wdata),
      .m_axi_wstrb      (axi_if.wstrb),
      .m_axi_wlast      (axi_if.wlast),
      .m_axi_wvalid     (axi_if.wvalid),
      .m_axi_wready     (axi_if.wready),
      .m_axi_bid        (axi_if.bid),
      .m_axi_bresp      (axi_if.bresp),
      .m_axi_bvalid     (axi_if.bvalid),
      .m_axi_bready     (axi_if.bready),
      .irq              (ctl.irq)
  );

  // ---------------------------------------------------------------------------
  // Heavy bucket back door
  // ---------------------------------------------------------------------------
  // Bucket i of a sub-table sits in tile row i / 128 at address i % 128, and
  // tile column c holds bits 64c + 63 to 64c. The word is written at the
  // falling edge, away from the design's own writes.
  initial ctl.preload_valid = 1'b0;

`ifndef SRE_GATE_NETLIST
  localparam int TILE_DEPTH = 128;
  localparam int TILE_ROWS = (HEAVY_DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int TILE_COLUMNS = 4;

  // the bound heavy checker mirrors every bucket write at the RAM ports, so
  // it takes the preloaded word as well
  always @(negedge clk)
    if (ctl.preload_valid)
      u_dut.u_heavy.u_sre_heavy_checker.mirror[ctl.preload_bank][ctl.preload_table]
          [ctl.preload_index] = ctl.preload_word;

  for (genvar bank = 0; bank < 2; bank++) begin : g_preload_bank
    for (genvar table_number = 0; table_number < HEAVY_TABLES; table_number++) begin : g_preload_table
      for (genvar row = 0; row < TILE_ROWS; row++) begin : g_preload_row
        for (genvar column = 0; column < TILE_COLUMNS; column++) begin : g_preload_column
          always @(negedge clk)
            if (ctl.preload_valid && ctl.preload_bank == bank &&
                ctl.preload_table == table_number && ctl.preload_index / TILE_DEPTH == row)
              u_dut.u_heavy.u_store.g_bank[bank].g_table[table_number].u_ram.g_tiles.g_row[row]
                  .g_col[column].u_tile.mem[ctl.preload_index % TILE_DEPTH] =
                  ctl.preload_word[64*column+:64];
        end
      end
    end
  end
`else
  always @(negedge clk)
    if (ctl.preload_valid) $fatal(1, "the bucket back door needs the RTL hierarchy");
`endif

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  sre_tb_cover u_cover (
      .ctl       (ctl),
      .rec_tvalid(rec_if.tvalid),
      .rec_tready(rec_if.tready),
      .qry_tvalid(qry_if.tvalid),
      .qry_tready(qry_if.tready),
      .rsp_tvalid(rsp_if.tvalid),
      .rsp_tready(rsp_if.tready),
      .axil_if   (axil_if),
      .axi_if    (axi_if)
  );

  // ---------------------------------------------------------------------------
  // Cycle count and watchdog
  // ---------------------------------------------------------------------------
  longint max_cycles;

  initial ctl.cycle = 0;
  always @(posedge clk) begin
    ctl.cycle <= ctl.cycle + 1;
    if (ctl.cycle > max_cycles)
      $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
  end

  // bus valids stay low once reset has been sampled
  sre_tb_env env;
  logic      in_reset;

  initial in_reset = 1'b0;

  always @(posedge clk) begin
    if (!ctl.rst_n && in_reset && env != null) begin
      if (axi_if.awvalid !== 1'b0 || axi_if.wvalid !== 1'b0)
        env.fail("m_axi write channel valid during reset");
      if (axil_if.bvalid !== 1'b0 || axil_if.rvalid !== 1'b0)
        env.fail("s_axil response valid during reset");
      if (ctl.irq !== 1'b0) env.fail("irq high during reset");
    end
    in_reset <= !ctl.rst_n;
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    string           name;
    string           body;
    longint unsigned seed;
    sre_tb_tests     groups[$];
    sre_tb_tests     tests;
    sre_tb_tests_hazard   hazard;
    sre_tb_tests_epoch    epochs;
    sre_tb_tests_export   exports;
    sre_tb_tests_accuracy accuracy;
    sre_tb_tests_axil     axil;
    sre_tb_tests_audit    audit;
    sre_tb_tests_ring     ring;
    sre_tb_tests_gaps     gaps;
    sre_tb_tests_soak     soak;
    sre_tb_tests_matrix   matrix;
    sre_tb_tests_window   window;

    ctl.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "+TEST=<name> is required");
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "+SEED=<n> is required");
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    $display("test %s seed %0d", name, seed);

    regs_load();
    env   = new(ctl, rec_if, qry_if, rsp_if, axil_if, axi_if, seed);
    env.set_sizes(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);
    env.set_test_name(name);
    tests    = new(env, seed);
    hazard   = new(env, seed);
    epochs   = new(env, seed);
    exports  = new(env, seed);
    accuracy = new(env, seed);
    axil     = new(env, seed);
    audit    = new(env, seed);
    ring     = new(env, seed);
    gaps     = new(env, seed);
    soak     = new(env, seed);
    matrix   = new(env, seed);
    window   = new(env, seed);
    groups   = '{tests, hazard, epochs, exports, accuracy, axil, audit, ring, gaps, soak, matrix,
                 window};
    tests    = null;
    body = small_body(name);
    if (body != name && env.default_size())
      $fatal(1, "%s runs at a reduced size, and this build has the default size", name);
    foreach (groups[i]) if (tests == null && groups[i].has(body)) tests = groups[i];
    if (tests == null) $fatal(1, "unknown test %s", name);
    env.start_components();
    tests.run(body);
    $finish;
  end

  // Reduced-size tests run the body of a default-size test, named after the
  // prefix small_, apart from two shorter names.
  function automatic string small_body(string name);
    string rest;
    if (name.len() <= 6 || name.substr(0, 5) != "small_") return name;
    rest = name.substr(6, name.len() - 1);
    case (rest)
      "random": return "random_100k";
      "export": return "export_errors";
      default:  return rest;
    endcase
  endfunction
endmodule
