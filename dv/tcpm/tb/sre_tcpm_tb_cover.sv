// =============================================================================
// sre_tcpm_tb_cover.sv : cover points of the TCP monitor test plan
// =============================================================================
// Signals are read through interface ports the linter cannot follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
`include "sre_tcpm_defs.vh"

module sre_tcpm_tb_cover
  import sre_tcpm_tb_pkg::*;
(
          sre_tcpm_tb_ctl_if          ctl,
    input logic                       rec_tvalid,
    input logic                       rec_tready,
    input logic                       evt_tvalid,
    input logic                       evt_tready,
    input logic               [511:0] evt_tdata,
          sre_tcpm_tb_axil_if         axil_if
);

  localparam int IN_FLIGHT = 16;

  logic clk;
  assign clk = ctl.clk;

  // ---------------------------------------------------------------------------
  // Port trackers
  // ---------------------------------------------------------------------------
  logic               rst_n_last;
  int unsigned        records_recent;
  logic               evt_taken;
  logic               evt_retx;
  logic               evt_sample_bit;
  logic        [47:0] evt_rtt_field;

  assign evt_taken      = ctl.rst_n === 1'b1 && evt_tvalid && evt_tready;
  assign evt_retx       = evt_tdata[`SRE_TCPM_EVT_RETX_BIT];
  assign evt_sample_bit = evt_tdata[`SRE_TCPM_EVT_SAMPLE_BIT];
  assign evt_rtt_field  = evt_tdata[`SRE_TCPM_EVT_RTT_LSB+:48];

  initial begin
    rst_n_last     = 1'b0;
    records_recent = 0;
  end

  always @(posedge clk) begin
    rst_n_last <= ctl.rst_n;
    if (ctl.rst_n !== 1'b1) records_recent <= 0;
    else if (rec_tvalid && rec_tready) records_recent <= IN_FLIGHT;
    else if (records_recent != 0) records_recent <= records_recent - 1;
  end

  // ---------------------------------------------------------------------------
  // Records that meet on one entry or slot
  // ---------------------------------------------------------------------------
  // A sample of round-trip time n is a data segment and its acknowledgment
  // accepted n cycles apart.
  c_tcpm_rtt_1 :
  cover property (@(posedge clk) evt_taken && evt_sample_bit && evt_rtt_field == 48'd1);

  c_tcpm_rtt_2 :
  cover property (@(posedge clk) evt_taken && evt_sample_bit && evt_rtt_field == 48'd2);

  c_tcpm_rtt_3 :
  cover property (@(posedge clk) evt_taken && evt_sample_bit && evt_rtt_field == 48'd3);

  c_tcpm_rtt_4 :
  cover property (@(posedge clk) evt_taken && evt_sample_bit && evt_rtt_field == 48'd4);

  c_tcpm_rtt_5 :
  cover property (@(posedge clk) evt_taken && evt_sample_bit && evt_rtt_field == 48'd5);

  c_tcpm_rtt_6 :
  cover property (@(posedge clk) evt_taken && evt_sample_bit && evt_rtt_field == 48'd6);

  c_tcpm_retx_and_sample :
  cover property (@(posedge clk) evt_taken && evt_retx && evt_sample_bit);

  // ---------------------------------------------------------------------------
  // Connection and tracker outcomes
  // ---------------------------------------------------------------------------
  c_tcpm_restart :
  cover property (@(posedge clk) cover_strobe[COVER_RESTART]);

  c_tcpm_replace :
  cover property (@(posedge clk) cover_strobe[COVER_REPLACE]);

  c_tcpm_untracked :
  cover property (@(posedge clk) cover_strobe[COVER_UNTRACKED]);

  c_tcpm_dup_ack :
  cover property (@(posedge clk) cover_strobe[COVER_DUP_ACK]);

  c_tcpm_collision :
  cover property (@(posedge clk) cover_strobe[COVER_COLLISION]);

  c_tcpm_disabled_tcp :
  cover property (@(posedge clk) cover_strobe[COVER_DISABLED_TCP]);

  // ---------------------------------------------------------------------------
  // Event FIFO
  // ---------------------------------------------------------------------------
  c_tcpm_fifo_full :
  cover property (@(posedge clk) cover_strobe[COVER_FIFO_FULL]);

  c_tcpm_event_drop :
  cover property (@(posedge clk) cover_strobe[COVER_DROP]);

  c_tcpm_latency_checked :
  cover property (@(posedge clk) cover_strobe[COVER_LATENCY]);

  // ---------------------------------------------------------------------------
  // Register writes, initialization and reset
  // ---------------------------------------------------------------------------
  c_tcpm_write_under_traffic :
  cover property (@(posedge clk) cover_strobe[COVER_WRITE_TRAFFIC]);

  c_tcpm_record_at_init :
  cover property (@(posedge clk) cover_strobe[COVER_RECORD_AT_INIT]);

  c_tcpm_axil_first_cycle :
  cover property (@(posedge clk) ctl.rst_n === 1'b1 && !rst_n_last &&
      (axil_if.awvalid && axil_if.awready || axil_if.arvalid && axil_if.arready));

  c_tcpm_reset_records :
  cover property (@(posedge clk) rst_n_last && ctl.rst_n !== 1'b1 && records_recent != 0);

  c_tcpm_reset_traffic :
  cover property (@(posedge clk) cover_strobe[COVER_RESET_TRAFFIC]);

endmodule

/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
