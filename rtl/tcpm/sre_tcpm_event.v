// =============================================================================
// sre_tcpm_event.v : event build, event FIFO and drop on full
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_event #(
    parameter EVT_DEPTH = `SRE_TCPM_EVT_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // record at the hash output
    input wire                           hs_valid,
    input wire                           hs_v6,
    input wire                           hs_dir,
    input wire [        `SRE_ADDR_W-1:0] hs_lo_addr,
    input wire [        `SRE_PORT_W-1:0] hs_lo_port,
    input wire [        `SRE_ADDR_W-1:0] hs_hi_addr,
    input wire [        `SRE_PORT_W-1:0] hs_hi_port,
    input wire [   `SRE_TCPM_TIME_W-1:0] hs_time,
    input wire [    `SRE_TCPM_SEQ_W-1:0] hs_seq,
    input wire [`SRE_TCPM_PAYLOAD_W-1:0] hs_payload,
    input wire [    `SRE_TCPM_SEQ_W-1:0] hs_ack,

    // results
    input wire                         cd_retrans,
    input wire                         kd_sample,
    input wire [`SRE_TCPM_STAMP_W-1:0] kd_rtt,

    // event stream
    output wire                       m_axis_evt_tvalid,
    input  wire                       m_axis_evt_tready,
    output wire [`SRE_TCPM_EVT_W-1:0] m_axis_evt_tdata,

    output wire evt_dropped
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam EVT_W = `SRE_TCPM_EVT_W;
  localparam ADDR_W = `SRE_ADDR_W;
  localparam PORT_W = `SRE_PORT_W;
  localparam VER_W = `SRE_VER_W;
  localparam TIME_W = `SRE_TCPM_TIME_W;
  localparam SEQ_W = `SRE_TCPM_SEQ_W;
  localparam PAYLOAD_W = `SRE_TCPM_PAYLOAD_W;
  localparam STAMP_W = `SRE_TCPM_STAMP_W;
  localparam RTT_W = `SRE_TCPM_RTT_FIELD_W;
  localparam COUNT_W = $clog2(EVT_DEPTH) + 1;

  // record stages from the hash output to the tracker decision
  localparam DELAY = `SRE_TCPM_HS_TO_KD;

  localparam [VER_W-1:0] VERSION_4 = 4'd4;
  localparam [VER_W-1:0] VERSION_6 = 4'd6;

  // delay line word, with the endpoints already in record order
  localparam RECORD_ACK_LSB = 0;
  localparam RECORD_PAYLOAD_LSB = RECORD_ACK_LSB + SEQ_W;
  localparam RECORD_SEQ_LSB = RECORD_PAYLOAD_LSB + PAYLOAD_W;
  localparam RECORD_TIME_LSB = RECORD_SEQ_LSB + SEQ_W;
  localparam RECORD_DPORT_LSB = RECORD_TIME_LSB + TIME_W;
  localparam RECORD_SPORT_LSB = RECORD_DPORT_LSB + PORT_W;
  localparam RECORD_DST_LSB = RECORD_SPORT_LSB + PORT_W;
  localparam RECORD_SRC_LSB = RECORD_DST_LSB + ADDR_W;
  localparam RECORD_DIR_BIT = RECORD_SRC_LSB + ADDR_W;
  localparam RECORD_V6_BIT = RECORD_DIR_BIT + 1;
  localparam RECORD_W = RECORD_V6_BIT + 1;

  // ---------------------------------------------------------------------------
  // Record delay
  // ---------------------------------------------------------------------------
  wire [      RECORD_W-1:0] record_word;
  wire [      RECORD_W-1:0] delayed_word;
  reg  [         DELAY-2:0] stage_valid_reg;
  reg  [DELAY*RECORD_W-1:0] stage_word_reg;

  // Direction 0 means the source is the lower endpoint
  assign record_word = {
    hs_v6,
    hs_dir,
    hs_dir ? hs_hi_addr : hs_lo_addr,
    hs_dir ? hs_lo_addr : hs_hi_addr,
    hs_dir ? hs_hi_port : hs_lo_port,
    hs_dir ? hs_lo_port : hs_hi_port,
    hs_time,
    hs_seq,
    hs_payload,
    hs_ack
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {(DELAY - 1) {1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[DELAY-3:0], hs_valid};
    end
  end

  // Bubbles leave the words in place to save toggling
  always @(posedge clk) begin
    if (hs_valid) begin
      stage_word_reg[0+:RECORD_W] <= record_word;
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage < DELAY; stage = stage + 1) begin : g_stage
      always @(posedge clk) begin
        if (stage_valid_reg[stage-1]) begin
          stage_word_reg[stage*RECORD_W+:RECORD_W] <= stage_word_reg[(stage-1)*RECORD_W+:RECORD_W];
        end
      end
    end
  endgenerate

  assign delayed_word = stage_word_reg[(DELAY-1)*RECORD_W+:RECORD_W];

  // ---------------------------------------------------------------------------
  // Result alignment
  // ---------------------------------------------------------------------------
  // The retransmission flag leaves the connection decision one cycle ahead
  // of the tracker decision.
  reg retransmit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retransmit_reg <= 1'b0;
    end else begin
      retransmit_reg <= cd_retrans;
    end
  end

  // ---------------------------------------------------------------------------
  // Event build
  // ---------------------------------------------------------------------------
  wire             offer;
  reg  [EVT_W-1:0] event_word;

  assign offer = retransmit_reg || kd_sample;

  always @(*) begin
    event_word = {EVT_W{1'b0}};

    event_word[`SRE_TCPM_EVT_SRC_LSB+:ADDR_W] = delayed_word[RECORD_SRC_LSB+:ADDR_W];
    event_word[`SRE_TCPM_EVT_DST_LSB+:ADDR_W] = delayed_word[RECORD_DST_LSB+:ADDR_W];
    event_word[`SRE_TCPM_EVT_SPORT_LSB+:PORT_W] = delayed_word[RECORD_SPORT_LSB+:PORT_W];
    event_word[`SRE_TCPM_EVT_DPORT_LSB+:PORT_W] = delayed_word[RECORD_DPORT_LSB+:PORT_W];
    event_word[`SRE_TCPM_EVT_VER_LSB+:VER_W] = delayed_word[RECORD_V6_BIT] ? VERSION_6 : VERSION_4;
    event_word[`SRE_TCPM_EVT_DIR_BIT] = delayed_word[RECORD_DIR_BIT];
    event_word[`SRE_TCPM_EVT_RETX_BIT] = retransmit_reg;
    event_word[`SRE_TCPM_EVT_SAMPLE_BIT] = kd_sample;
    event_word[`SRE_TCPM_EVT_TIME_LSB+:TIME_W] = delayed_word[RECORD_TIME_LSB+:TIME_W];

    if (retransmit_reg) begin
      event_word[`SRE_TCPM_EVT_LEN_LSB+:PAYLOAD_W] = delayed_word[RECORD_PAYLOAD_LSB+:PAYLOAD_W];
      event_word[`SRE_TCPM_EVT_SEQ_LSB+:SEQ_W]     = delayed_word[RECORD_SEQ_LSB+:SEQ_W];
    end

    if (kd_sample) begin
      event_word[`SRE_TCPM_EVT_ACKED_LSB+:SEQ_W] = delayed_word[RECORD_ACK_LSB+:SEQ_W];
      event_word[`SRE_TCPM_EVT_RTT_LSB+:RTT_W]   = {{(RTT_W - STAMP_W) {1'b0}}, kd_rtt};
    end
  end

  // ---------------------------------------------------------------------------
  // Event FIFO
  // ---------------------------------------------------------------------------
  wire               fifo_ready;
  wire               fifo_valid;
  reg                dropped_reg;

  // The drop decision uses s_ready alone, which is the registered full flag,
  // and leaves the fill level unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sre_fifo_ram #(
      .WIDTH(EVT_W),
      .DEPTH(EVT_DEPTH)
  ) u_evt_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(offer),
      .s_ready(fifo_ready),
      .s_data (event_word),
      .m_valid(fifo_valid),
      .m_ready(m_axis_evt_tready),
      .m_data (m_axis_evt_tdata),
      .count  (fifo_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped_reg <= 1'b0;
    end else begin
      dropped_reg <= offer && !fifo_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // tvalid is gated with rst_n because the FIFO flops clear only at the first
  // reset edge.
  assign m_axis_evt_tvalid = rst_n && fifo_valid;
  assign evt_dropped = dropped_reg;

endmodule
