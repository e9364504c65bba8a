// =============================================================================
// sre_query.v : query estimate, response FIFO and credit return
// =============================================================================
`include "sre_defs.vh"

module sre_query (
    input wire clk,
    input wire rst_n,

    // query result from the light part
    input wire                        qres_valid,
    input wire                        qres_bank,
    input wire                        qres_count_mode,
    input wire [      `SRE_TAG_W-1:0] qres_tag,
    input wire                        qres_found,
    input wire                        qres_flag,
    input wire [     `SRE_VOTE_W-1:0] qres_vote_plus,
    input wire [`SRE_LIGHT_MIN_W-1:0] qres_light_min,

    // epoch state of each bank
    input wire [`SRE_BANKS*`SRE_EPOCH_W-1:0] bank_epoch,
    input wire [  `SRE_BANKS*`SRE_GEN_W-1:0] bank_generation,

    // response stream
    output wire                  m_axis_rsp_tvalid,
    input  wire                  m_axis_rsp_tready,
    output wire [`SRE_RSP_W-1:0] m_axis_rsp_tdata,

    output wire rsp_credit_return
);

  localparam TAG_W = `SRE_TAG_W;
  localparam EST_W = `SRE_EST_W;
  localparam VOTE_W = `SRE_VOTE_W;
  localparam MIN_W = `SRE_LIGHT_MIN_W;
  localparam EPOCH_W = `SRE_EPOCH_W;
  localparam GEN_W = `SRE_GEN_W;
  localparam BYTE_SHIFT = 6;
  localparam RSP_FIFO_DEPTH = 4;

  // FIFO payload, the response without its reserved bits
  localparam PL_TAG_LSB = 0;
  localparam PL_EST_LSB = PL_TAG_LSB + TAG_W;
  localparam PL_FOUND_BIT = PL_EST_LSB + EST_W;
  localparam PL_FLAG_BIT = PL_FOUND_BIT + 1;
  localparam PL_MODE_BIT = PL_FLAG_BIT + 1;
  localparam PL_EPOCH_LSB = PL_MODE_BIT + 1;
  localparam PL_GEN_LSB = PL_EPOCH_LSB + EPOCH_W;
  localparam PAYLOAD_W = PL_GEN_LSB + GEN_W;

  // ---------------------------------------------------------------------------
  // QE: estimate
  // ---------------------------------------------------------------------------
  wire [EST_W-1:0] light_estimate;
  wire [EST_W-1:0] heavy_estimate;
  wire [EST_W-1:0] estimate;
  wire             flag;

  assign light_estimate = (qres_count_mode == `SRE_COUNT_BYTES) ?
      {{(EST_W - MIN_W - BYTE_SHIFT) {1'b0}}, qres_light_min, {BYTE_SHIFT{1'b0}}} :
      {{(EST_W - MIN_W) {1'b0}}, qres_light_min};
  assign heavy_estimate = {{(EST_W - VOTE_W) {1'b0}}, qres_vote_plus};
  assign flag = qres_found && qres_flag;

  assign estimate = !qres_found ? light_estimate :
      (flag ? heavy_estimate + light_estimate : heavy_estimate);

  // ---------------------------------------------------------------------------
  // Response FIFO
  // ---------------------------------------------------------------------------
  wire [PAYLOAD_W-1:0] push_payload;
  wire [PAYLOAD_W-1:0] pop_payload;
  wire [    GEN_W-1:0] query_generation;
  wire [  EPOCH_W-1:0] query_epoch;

  assign query_generation = qres_bank ? bank_generation[GEN_W+:GEN_W] : bank_generation[0+:GEN_W];
  assign query_epoch = qres_bank ? bank_epoch[EPOCH_W+:EPOCH_W] : bank_epoch[0+:EPOCH_W];

  assign push_payload = {
    query_generation, query_epoch, qres_count_mode, flag, qres_found, estimate, qres_tag
  };

  // The ingress admits a query only against one of four credits, so a
  // result always finds room and the FIFO ready and count are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                            fifo_ready;
  wire [$clog2(RSP_FIFO_DEPTH):0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                            rsp_valid;

  sre_fifo #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(RSP_FIFO_DEPTH)
  ) u_rsp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(qres_valid),
      .s_ready(fifo_ready),
      .s_data (push_payload),
      .m_valid(rsp_valid),
      .m_ready(m_axis_rsp_tready),
      .m_data (pop_payload),
      .count  (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Response beat
  // ---------------------------------------------------------------------------
  assign m_axis_rsp_tdata = {
    {(`SRE_RSP_W - `SRE_RSP_GEN_LSB - GEN_W) {1'b0}},
    pop_payload[PL_GEN_LSB+:GEN_W],
    pop_payload[PL_EPOCH_LSB+:EPOCH_W],
    {(`SRE_RSP_EPOCH_LSB - `SRE_RSP_MODE_BIT - 1) {1'b0}},
    pop_payload[PL_MODE_BIT],
    pop_payload[PL_FLAG_BIT],
    pop_payload[PL_FOUND_BIT],
    pop_payload[PL_EST_LSB+:EST_W],
    pop_payload[PL_TAG_LSB+:TAG_W]
  };

  // low from the first cycle of a reset
  assign m_axis_rsp_tvalid = rst_n && rsp_valid;
  assign rsp_credit_return = m_axis_rsp_tvalid && m_axis_rsp_tready;

endmodule
