// =============================================================================
// sre_export_writer.v : export AXI4 write master
// =============================================================================
`include "sre_defs.vh"

module sre_export_writer #(
    parameter STREAMS         = 3,
    parameter BURST_BEATS     = 8,
    parameter MAX_OUTSTANDING = 32,
    parameter BEAT_ADDR_W     = `SRE_AXI_ADDR_W - 6,
    parameter OUTSTANDING_W   = $clog2(MAX_OUTSTANDING + 1)
) (
    input wire clk,
    input wire rst_n,

    input  wire [                STREAMS-1:0] burst_ready,
    input  wire [    STREAMS*BEAT_ADDR_W-1:0] burst_addr,
    output wire [                STREAMS-1:0] burst_take,
    input  wire [                STREAMS-1:0] beat_valid,
    input  wire [STREAMS*`SRE_AXI_DATA_W-1:0] beat_data,
    output wire [                STREAMS-1:0] beat_pop,

    input  wire                       comp_request,
    input  wire [    BEAT_ADDR_W-1:0] comp_addr,
    input  wire [`SRE_AXI_DATA_W-1:0] comp_data,
    output wire                       comp_take,

    output wire resp_valid,
    output wire resp_error,
    output wire idle,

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
    output wire                       m_axi_bready
);

  localparam SOURCE_W = 2;
  localparam [SOURCE_W-1:0] SOURCE_COMP = 2'd3;
  localparam LAST_STREAM_INDEX = STREAMS - 1;
  localparam [SOURCE_W-1:0] LAST_STREAM = LAST_STREAM_INDEX[SOURCE_W-1:0];
  localparam ORDER_DEPTH = 8;
  localparam BEAT_COUNT_W = $clog2(BURST_BEATS);
  localparam AW_W = BEAT_ADDR_W + `SRE_AXI_LEN_W;
  localparam W_W = `SRE_AXI_DATA_W + 1;
  localparam LAST_BEAT_INDEX = BURST_BEATS - 1;
  localparam [`SRE_AXI_LEN_W-1:0] BURST_LEN = LAST_BEAT_INDEX[`SRE_AXI_LEN_W-1:0];
  localparam [BEAT_COUNT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_COUNT_W-1:0];
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_LIMIT = MAX_OUTSTANDING;
  localparam BEAT_OFFSET_W = $clog2(`SRE_AXI_STRB_W);
  localparam [2:0] SIZE_64_BYTES = 3'd6;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_BUFFERABLE_MODIFIABLE = 4'b0011;

  // ---------------------------------------------------------------------------
  // Fixed burst attributes
  // ---------------------------------------------------------------------------
  assign m_axi_awid    = {`SRE_AXI_ID_W{1'b0}};
  assign m_axi_awsize  = SIZE_64_BYTES;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CACHE_BUFFERABLE_MODIFIABLE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wstrb   = {`SRE_AXI_STRB_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Burst arbitration
  // ---------------------------------------------------------------------------
  reg     [      SOURCE_W-1:0] last_grant_reg;
  reg     [ OUTSTANDING_W-1:0] outstanding_reg;
  reg     [       STREAMS-1:0] grant;
  reg     [      SOURCE_W-1:0] grant_source;
  reg     [   BEAT_ADDR_W-1:0] grant_addr;

  wire                         aw_ready;
  wire                         order_ready;
  wire                         issue_room;
  wire                         issue;
  wire    [      SOURCE_W-1:0] issue_source;
  wire    [   BEAT_ADDR_W-1:0] issue_addr;
  wire    [`SRE_AXI_LEN_W-1:0] issue_len;
  wire                         b_fire;

  reg     [      SOURCE_W-1:0] candidate;
  integer                      step;
  integer                      addr_step;

  // Round robin after the last grant
  always @(*) begin
    grant        = {STREAMS{1'b0}};
    grant_source = {SOURCE_W{1'b0}};
    candidate    = last_grant_reg;
    for (step = 0; step < STREAMS; step = step + 1) begin
      if (candidate == LAST_STREAM) begin
        candidate = {SOURCE_W{1'b0}};
      end else begin
        candidate = candidate + 1'b1;
      end
      if (grant == {STREAMS{1'b0}} && burst_ready[candidate]) begin
        grant[candidate] = 1'b1;
        grant_source     = candidate;
      end
    end
  end

  always @(*) begin
    grant_addr = {BEAT_ADDR_W{1'b0}};
    for (addr_step = 0; addr_step < STREAMS; addr_step = addr_step + 1) begin
      if (grant[addr_step]) begin
        grant_addr = burst_addr[addr_step*BEAT_ADDR_W+:BEAT_ADDR_W];
      end
    end
  end

  // Completion record first
  assign issue_room   = aw_ready && order_ready && (outstanding_reg != OUTSTANDING_LIMIT);
  assign comp_take    = comp_request && issue_room;
  assign burst_take   = (comp_request || !issue_room) ? {STREAMS{1'b0}} : grant;
  assign issue        = comp_take || (burst_take != {STREAMS{1'b0}});
  assign issue_source = comp_request ? SOURCE_COMP : grant_source;
  assign issue_addr   = comp_request ? comp_addr : grant_addr;
  assign issue_len    = comp_request ? {`SRE_AXI_LEN_W{1'b0}} : BURST_LEN;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_grant_reg  <= {SOURCE_W{1'b0}};
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      if (burst_take != {STREAMS{1'b0}}) begin
        last_grant_reg <= grant_source;
      end
      if (issue && !b_fire) begin
        outstanding_reg <= outstanding_reg + 1'b1;
      end else if (b_fire && !issue) begin
        outstanding_reg <= outstanding_reg - 1'b1;
      end
    end
  end

  assign idle = outstanding_reg == {OUTSTANDING_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Write address channel
  // ---------------------------------------------------------------------------
  wire [AW_W-1:0] aw_data;

  sre_skid_buffer #(
      .WIDTH(AW_W)
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue),
      .s_ready(aw_ready),
      .s_data ({issue_addr, issue_len}),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data (aw_data)
  );

  assign m_axi_awaddr = {aw_data[`SRE_AXI_LEN_W+:BEAT_ADDR_W], {BEAT_OFFSET_W{1'b0}}};
  assign m_axi_awlen  = aw_data[0+:`SRE_AXI_LEN_W];

  // ---------------------------------------------------------------------------
  // Burst order
  // ---------------------------------------------------------------------------
  wire                         order_valid;
  wire [         SOURCE_W-1:0] order_source;
  wire                         order_pop;

  // Fill level unused, order_ready gates every issue
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ORDER_DEPTH):0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sre_fifo #(
      .WIDTH(SOURCE_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue),
      .s_ready(order_ready),
      .s_data (issue_source),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_source),
      .count  (order_count)
  );

  // ---------------------------------------------------------------------------
  // Write data channel
  // ---------------------------------------------------------------------------
  // A stream offers a burst only once all of its beats are in its buffer, so W
  // never waits on the sweep inside a burst and one stream cannot hold W for
  // the others.
  reg     [   BEAT_COUNT_W-1:0] beat_count_reg;
  reg                           source_valid;
  reg     [`SRE_AXI_DATA_W-1:0] source_data;
  reg     [        STREAMS-1:0] source_pop;
  reg     [       SOURCE_W-1:0] source_index;

  integer                       source_step;

  wire                          w_ready;
  wire                          w_fire;
  wire                          source_comp;
  wire                          source_last;
  wire    [            W_W-1:0] w_data;

  assign source_comp = order_source == SOURCE_COMP;
  assign source_last = source_comp || (beat_count_reg == LAST_BEAT);

  // Beat of the oldest burst
  always @(*) begin
    source_valid = source_comp;
    source_data  = source_comp ? comp_data : {`SRE_AXI_DATA_W{1'b0}};
    source_index = {SOURCE_W{1'b0}};
    for (source_step = 0; source_step < STREAMS; source_step = source_step + 1) begin
      if (order_source == source_index) begin
        source_valid = beat_valid[source_step];
        source_data  = beat_data[source_step*`SRE_AXI_DATA_W+:`SRE_AXI_DATA_W];
      end
      source_index = source_index + 1'b1;
    end
  end

  assign w_fire = order_valid && source_valid && w_ready;
  assign order_pop = w_fire && source_last;

  always @(*) begin
    source_pop = {STREAMS{1'b0}};
    if (w_fire && !source_comp) begin
      source_pop[order_source] = 1'b1;
    end
  end

  assign beat_pop = source_pop;

  // Beat count within the burst
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count_reg <= {BEAT_COUNT_W{1'b0}};
    end else if (w_fire) begin
      if (source_last) begin
        beat_count_reg <= {BEAT_COUNT_W{1'b0}};
      end else begin
        beat_count_reg <= beat_count_reg + 1'b1;
      end
    end
  end

  sre_skid_buffer #(
      .WIDTH(W_W)
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(order_valid && source_valid),
      .s_ready(w_ready),
      .s_data ({source_last, source_data}),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data (w_data)
  );

  // The skid data registers have no reset, so WLAST is gated with WVALID to
  // keep the port known from reset on.
  assign m_axi_wdata = w_data[0+:`SRE_AXI_DATA_W];
  assign m_axi_wlast = m_axi_wvalid && w_data[`SRE_AXI_DATA_W];

  // ---------------------------------------------------------------------------
  // Write response channel
  // ---------------------------------------------------------------------------
  reg bready_reg;
  reg resp_valid_reg;
  reg resp_error_reg;

  // Responses are counted, not matched, because every burst uses one ID
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SRE_AXI_ID_W-1:0] unused_bid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_bid   = m_axi_bid;
  assign m_axi_bready = bready_reg;
  assign b_fire       = m_axi_bvalid && bready_reg;
  assign resp_valid   = resp_valid_reg;
  assign resp_error   = resp_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg     <= 1'b0;
      resp_valid_reg <= 1'b0;
      resp_error_reg <= 1'b0;
    end else begin
      bready_reg     <= 1'b1;
      resp_valid_reg <= b_fire;
      resp_error_reg <= b_fire && (m_axi_bresp != `SRE_RESP_OKAY);
    end
  end

endmodule
