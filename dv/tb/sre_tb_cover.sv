// =============================================================================
// sre_tb_cover.sv : cover points of the top-level test plan
// =============================================================================

module sre_tb_cover
  import sre_tb_pkg::*;
(
          sre_tb_ctl_if  ctl,
    input logic          rec_tvalid,
    input logic          rec_tready,
    input logic          qry_tvalid,
    input logic          qry_tready,
    input logic          rsp_tvalid,
    input logic          rsp_tready,
          sre_tb_axil_if axil_if,
          sre_tb_axi_if  axi_if
);

  localparam int IN_FLIGHT = 16;

  logic clk;
  assign clk = ctl.clk;

  // ---------------------------------------------------------------------------
  // Port trackers
  // ---------------------------------------------------------------------------
  logic               rst_n_last;
  int unsigned        records_recent;
  longint             queries_open;
  logic               burst_open;
  bit                 completion_flags     [$];
  logic        [63:0] comp_base;
  int unsigned        ring_count;
  logic        [11:0] csr_write_address;
  logic        [31:0] csr_write_data;
  logic        [11:0] csr_read_address;

  logic               rec_taken;
  logic               qry_taken;
  logic               rsp_taken;
  logic               mem_b_taken;
  logic               mem_b_completion;
  logic               status_full_deferred;

  assign rec_taken = rec_tvalid && rec_tready;
  assign qry_taken = qry_tvalid && qry_tready;
  assign rsp_taken = rsp_tvalid && rsp_tready;
  assign mem_b_taken = axi_if.bvalid && axi_if.bready;
  assign status_full_deferred = axil_if.rvalid && axil_if.rready && axil_if.rresp == 2'b00 &&
      csr_read_address == 12'(reg_status) && (axil_if.rdata & status_pending) != 0 &&
      (axil_if.rdata & status_waiting) != 0;

  // a queue element can be read in procedural code only
  always_comb mem_b_completion = completion_flags.size() > 0 && completion_flags[0];

  // the first edge of a run sees rst_n fall from a known state
  initial begin
    rst_n_last     = 1'b0;
    records_recent = 0;
    queries_open   = 0;
    burst_open     = 1'b0;
  end

  function automatic bit completion_address(logic [63:0] address);
    return address >= comp_base && address < comp_base + 64 * 64'(ring_count);
  endfunction

  always @(posedge clk) begin
    rst_n_last <= ctl.rst_n;
    if (ctl.rst_n !== 1'b1) begin
      records_recent <= 0;
      queries_open   <= 0;
      burst_open     <= 1'b0;
      comp_base      <= '0;
      ring_count     <= 0;
      completion_flags.delete();
    end else begin
      // records still in the pipeline, queries not answered, burst data open
      if (rec_taken) records_recent <= IN_FLIGHT;
      else if (records_recent != 0) records_recent <= records_recent - 1;
      queries_open <= queries_open + longint'(qry_taken) - longint'(rsp_taken);
      if (axi_if.wvalid && axi_if.wready) burst_open <= !axi_if.wlast;

      // write bursts answered in address order
      if (axi_if.awvalid && axi_if.awready)
        completion_flags.push_back(axi_if.awlen == 8'd0 && completion_address(axi_if.awaddr));
      if (mem_b_taken && completion_flags.size() > 0) void'(completion_flags.pop_front());

      // completion ring as software writes it
      if (axil_if.awvalid && axil_if.awready) csr_write_address <= axil_if.awaddr;
      if (axil_if.wvalid && axil_if.wready) csr_write_data <= axil_if.wdata;
      if (axil_if.arvalid && axil_if.arready) csr_read_address <= axil_if.araddr;
      if (axil_if.bvalid && axil_if.bready && axil_if.bresp == 2'b00) begin
        if (csr_write_address == 12'(reg_comp_base_lo))
          comp_base[31:0] <= {csr_write_data[31:6], 6'd0};
        if (csr_write_address == 12'(reg_comp_base_hi)) comp_base[63:32] <= csr_write_data;
        if (csr_write_address == 12'(reg_ring_count)) ring_count <= {16'd0, csr_write_data[15:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Model probe
  // ---------------------------------------------------------------------------
  // Events known only to the reference model come from the probe in the
  // testbench package as strobes, each held for one rising edge.
  initial cover_probe_run();

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // hazards inside the read-to-write window
  c_same_key_1 :
  cover property (@(posedge clk) cover_strobe[COVER_SAME_KEY_1]);

  c_same_key_2 :
  cover property (@(posedge clk) cover_strobe[COVER_SAME_KEY_2]);

  c_same_key_3 :
  cover property (@(posedge clk) cover_strobe[COVER_SAME_KEY_3]);

  c_same_key_4 :
  cover property (@(posedge clk) cover_strobe[COVER_SAME_KEY_4]);

  c_same_key_5 :
  cover property (@(posedge clk) cover_strobe[COVER_SAME_KEY_5]);

  c_evicted_key_back :
  cover property (@(posedge clk) cover_strobe[COVER_EVICTED_KEY_BACK]);

  c_one_bucket_lambda2 :
  cover property (@(posedge clk) cover_strobe[COVER_ONE_BUCKET]);

  c_query_evicted_key :
  cover property (@(posedge clk) cover_strobe[COVER_QUERY_EVICTED]);

  // epochs
  c_swap_in_flight_to_bytes :
  cover property (@(posedge clk) cover_strobe[COVER_SWAP_TO_BYTES]);

  c_ring_full_deferred :
  cover property (@(posedge clk) status_full_deferred);

  // saturation by count mode
  c_vplus_sat_packets :
  cover property (@(posedge clk) cover_strobe[COVER_VPLUS_SAT_PACKETS]);

  c_vplus_sat_bytes :
  cover property (@(posedge clk) cover_strobe[COVER_VPLUS_SAT_BYTES]);

  c_light_sat_packets :
  cover property (@(posedge clk) cover_strobe[COVER_LIGHT_SAT_PACKETS]);

  c_light_sat_bytes :
  cover property (@(posedge clk) cover_strobe[COVER_LIGHT_SAT_BYTES]);

  // error responses of the AXI4 master
  c_data_slverr :
  cover property (@(posedge clk)
    ctl.rst_n && mem_b_taken && axi_if.bresp == 2'b10 && !mem_b_completion);

  c_data_decerr :
  cover property (@(posedge clk)
    ctl.rst_n && mem_b_taken && axi_if.bresp == 2'b11 && !mem_b_completion);

  c_comp_slverr :
  cover property (@(posedge clk)
    ctl.rst_n && mem_b_taken && axi_if.bresp == 2'b10 && mem_b_completion);

  c_comp_decerr :
  cover property (@(posedge clk)
    ctl.rst_n && mem_b_taken && axi_if.bresp == 2'b11 && mem_b_completion);

  // reset in mid-operation
  c_reset_records :
  cover property (@(posedge clk) rst_n_last && !ctl.rst_n && records_recent != 0);

  c_reset_queries :
  cover property (@(posedge clk) rst_n_last && !ctl.rst_n && queries_open != 0);

  c_reset_export :
  cover property (@(posedge clk) rst_n_last && !ctl.rst_n && burst_open);

endmodule
