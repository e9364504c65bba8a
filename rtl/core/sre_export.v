// =============================================================================
// sre_export.v : export DMA, bank sweep and descriptor ring
// =============================================================================
`include "sre_defs.vh"

module sre_export #(
    parameter HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire clk,
    input wire rst_n,

    // hand-over
    input  wire                       export_start,
    input  wire                       export_bank,
    input  wire [   `SRE_EPOCH_W-1:0] export_epoch,
    input  wire [     `SRE_GEN_W-1:0] export_generation,
    input  wire [`SRE_KEY_MODE_W-1:0] export_key_mode,
    input  wire                       export_count_mode,
    input  wire [  `SRE_LAMBDA_W-1:0] export_lambda_log2,
    input  wire [   `SRE_TOTAL_W-1:0] export_records,
    input  wire [   `SRE_TOTAL_W-1:0] export_filtered,
    input  wire [   `SRE_BYTES_W-1:0] export_bytes,
    input  wire [   `SRE_TOTAL_W-1:0] export_evictions,
    output wire                       export_done,

    // ring and control
    input  wire                       export_enable,
    input  wire                       light_enable,
    input  wire [`SRE_AXI_ADDR_W-1:0] slot_base,
    input  wire [               31:0] slot_stride,
    input  wire [`SRE_RING_IDX_W-1:0] ring_count,
    input  wire [`SRE_AXI_ADDR_W-1:0] comp_base,
    input  wire [`SRE_RING_IDX_W-1:0] consumer_index,
    input  wire                       ring_reset,
    output wire [`SRE_RING_IDX_W-1:0] producer_index,
    output wire                       export_busy,
    output wire                       export_waiting,

    // maintenance channel
    output wire                                         exp_maint_bank,
    output wire                                         exp_maint_heavy_rd_en,
    output wire                                         exp_maint_light_rd_en,
    output wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] exp_maint_rd_addr,
    output wire                                         exp_maint_heavy_wr_en,
    output wire                                         exp_maint_light_wr_en,
    output wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] exp_maint_wr_addr,
    input  wire [       HEAVY_TABLES*`SRE_BUCKET_W-1:0] heavy_maint_rd_data,
    input  wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_WORD_W-1:0] light_maint_rd_data,

    // light tallies
    input  wire [`SRE_BANKS*`SRE_TALLY_W-1:0] light_lost0,
    input  wire [`SRE_BANKS*`SRE_TALLY_W-1:0] light_lost1,
    input  wire [`SRE_BANKS*`SRE_TALLY_W-1:0] light_rounding,
    output wire [             `SRE_BANKS-1:0] tally_clear,

    // AXI4 write master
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

    // events
    output wire                       ev_export_done,
    output wire                       ev_data_error,
    output wire                       ev_comp_error,
    output wire [   `SRE_EPOCH_W-1:0] fail_epoch,
    output wire [`SRE_RING_IDX_W-1:0] fail_slot,
    output wire                       stat_exported,
    output wire                       stat_dropped,
    output wire                       stat_export_error
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam BEAT_OFFSET_W = $clog2(`SRE_AXI_STRB_W);
  localparam PAGE_OFFSET_W = 12;
  localparam PAGE_BEAT_W = PAGE_OFFSET_W - BEAT_OFFSET_W;
  localparam BEAT_ADDR_W = `SRE_AXI_ADDR_W - BEAT_OFFSET_W;
  localparam PAGE_ADDR_W = `SRE_AXI_ADDR_W - PAGE_OFFSET_W;
  localparam PAGE_BEATS = 1 << PAGE_BEAT_W;
  localparam STRIDE_W = 20;
  localparam OFFSET_W = STRIDE_W + `SRE_RING_IDX_W;
  localparam ZERO_COUNT_W = `SRE_ZERO_COUNT_W(LIGHT_COUNTERS);
  localparam BLOCK_WORDS = 8;
  localparam BLOCK_BEATS = 2;
  localparam MAX_BURST_BEATS = 8;
  localparam STREAM_PAIRS = 8;
  localparam OUTSTANDING_BURSTS = 64;
  localparam [`SRE_RING_IDX_W-1:0] MIN_RING_COUNT = 2;
  localparam STREAMS = 3;
  localparam STREAM_HEAVY = 0;
  localparam STREAM_LIGHT_LOW = 1;
  localparam STREAM_LIGHT_HIGH = 2;

  // The light words at the heavy addresses are read with the heavy buckets
  // and form the low part of the light area. The words above them are read
  // alone and form the rest. A heavy depth below one block of eight words
  // leaves every light word to the light-only visits.
  localparam LIGHT_LOW_WORDS = (HEAVY_DEPTH >= BLOCK_WORDS) ? HEAVY_DEPTH : 0;

  // Slot layout in beats
  localparam HEAVY_BEATS = `SRE_HEAVY_AREA_BYTES(HEAVY_TABLES, HEAVY_DEPTH) / 64;
  localparam LIGHT_BEATS = `SRE_LIGHT_AREA_BYTES(LIGHT_COUNTERS) / 64;
  localparam LIGHT_LOW_BEATS = LIGHT_LOW_WORDS / BLOCK_WORDS * BLOCK_BEATS;
  localparam LIGHT_HIGH_BEATS = LIGHT_BEATS - LIGHT_LOW_BEATS;
  localparam LIGHT_LOW_OFFSET = HEAVY_BEATS;
  localparam LIGHT_HIGH_OFFSET = HEAVY_BEATS + LIGHT_LOW_BEATS;
  localparam LIGHT_LOW_PAGES = LIGHT_LOW_OFFSET / PAGE_BEATS;
  localparam LIGHT_LOW_BEAT_IN_PAGE = LIGHT_LOW_OFFSET % PAGE_BEATS;
  localparam LIGHT_HIGH_PAGES = LIGHT_HIGH_OFFSET / PAGE_BEATS;
  localparam LIGHT_HIGH_BEAT_IN_PAGE = LIGHT_HIGH_OFFSET % PAGE_BEATS;
  localparam [PAGE_ADDR_W-1:0] LIGHT_LOW_PAGE = {
    {(PAGE_ADDR_W - 32) {1'b0}}, LIGHT_LOW_PAGES[31:0]
  };
  localparam [PAGE_BEAT_W-1:0] LIGHT_LOW_PAGE_BEAT = LIGHT_LOW_BEAT_IN_PAGE[PAGE_BEAT_W-1:0];
  localparam [PAGE_ADDR_W-1:0] LIGHT_HIGH_PAGE = {
    {(PAGE_ADDR_W - 32) {1'b0}}, LIGHT_HIGH_PAGES[31:0]
  };
  localparam [PAGE_BEAT_W-1:0] LIGHT_HIGH_PAGE_BEAT = LIGHT_HIGH_BEAT_IN_PAGE[PAGE_BEAT_W-1:0];

  // Every stream starts and ends on a burst boundary, and a burst is at most
  // 512 bytes, so no burst crosses a 4 KiB page.
  function integer burst_fit;
    input integer length;
    input integer beats;
    begin
      burst_fit = length;
      while (beats % burst_fit != 0) begin
        burst_fit = burst_fit / 2;
      end
    end
  endfunction

  localparam BURST_BEATS = burst_fit(
      burst_fit(
          burst_fit(burst_fit(MAX_BURST_BEATS, HEAVY_BEATS), LIGHT_LOW_BEATS), LIGHT_HIGH_BEATS
      ),
      LIGHT_HIGH_OFFSET
  );

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  localparam SIZE_SUPPORTED = `SRE_SIZES_SUPPORTED(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);

  generate
    if (!SIZE_SUPPORTED) begin : g_unsupported_size
      sre_export_size_not_supported u_size_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_WAIT = 3'd1;
  localparam [STATE_W-1:0] ST_SETUP = 3'd2;
  localparam [STATE_W-1:0] ST_SWEEP = 3'd3;
  localparam [STATE_W-1:0] ST_FLUSH = 3'd4;
  localparam [STATE_W-1:0] ST_COMP = 3'd5;
  localparam [STATE_W-1:0] ST_COMP_WAIT = 3'd6;
  localparam [STATE_W-1:0] ST_DROP = 3'd7;

  reg [        STATE_W-1:0] state_reg;
  reg [        STATE_W-1:0] state_next;

  // ---------------------------------------------------------------------------
  // Hand-over fields
  // ---------------------------------------------------------------------------
  reg                       bank_reg;
  reg [   `SRE_EPOCH_W-1:0] epoch_reg;
  reg [     `SRE_GEN_W-1:0] generation_reg;
  reg [`SRE_KEY_MODE_W-1:0] key_mode_reg;
  reg                       count_mode_reg;
  reg [  `SRE_LAMBDA_W-1:0] lambda_log2_reg;
  reg [   `SRE_TOTAL_W-1:0] records_reg;
  reg [   `SRE_TOTAL_W-1:0] filtered_reg;
  reg [   `SRE_BYTES_W-1:0] bytes_reg;
  reg [   `SRE_TOTAL_W-1:0] evictions_reg;
  reg [   `SRE_TALLY_W-1:0] lost0_reg;
  reg [   `SRE_TALLY_W-1:0] lost1_reg;
  reg [   `SRE_TALLY_W-1:0] rounding_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg <= 1'b0;
    end else if (export_start && state_reg == ST_IDLE) begin
      bank_reg <= export_bank;
    end
  end

  always @(posedge clk) begin
    if (export_start && state_reg == ST_IDLE) begin
      epoch_reg       <= export_epoch;
      generation_reg  <= export_generation;
      key_mode_reg    <= export_key_mode;
      count_mode_reg  <= export_count_mode;
      lambda_log2_reg <= export_lambda_log2;
      records_reg     <= export_records;
      filtered_reg    <= export_filtered;
      bytes_reg       <= export_bytes;
      evictions_reg   <= export_evictions;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring
  // ---------------------------------------------------------------------------
  reg  [`SRE_RING_IDX_W-1:0] producer_reg;
  reg  [       OFFSET_W-1:0] slot_offset_reg;
  reg  [       STRIDE_W-1:0] stride_reg;
  reg  [`SRE_RING_IDX_W-1:0] slot_count_reg;
  reg                        light_enable_reg;
  reg  [    PAGE_ADDR_W-1:0] slot_page_reg;

  // Slot addresses are 4 KiB aligned and completion records 64-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  PAGE_OFFSET_W-1:0] unused_slot_base_low;
  wire [  PAGE_OFFSET_W-1:0] unused_slot_stride_low;
  wire [  BEAT_OFFSET_W-1:0] unused_comp_base_low;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_slot_base_low   = slot_base[PAGE_OFFSET_W-1:0];
  assign unused_slot_stride_low = slot_stride[PAGE_OFFSET_W-1:0];
  assign unused_comp_base_low   = comp_base[BEAT_OFFSET_W-1:0];

  reg  [    BEAT_ADDR_W-1:0] comp_addr_reg;

  wire [`SRE_RING_IDX_W-1:0] producer_inc;
  wire [`SRE_RING_IDX_W-1:0] producer_follow;
  wire                       ring_full;
  wire                       claim;
  wire                       drop;
  wire                       deciding;
  wire                       comp_ok;
  wire                       comp_error;
  wire                       advance_wrap;

  assign producer_inc    = producer_reg + 1'b1;
  assign producer_follow = (producer_inc == ring_count) ? {`SRE_RING_IDX_W{1'b0}} : producer_inc;
  assign ring_full       = (ring_count < MIN_RING_COUNT) || (producer_follow == consumer_index);

  assign deciding        = (state_reg == ST_IDLE && export_start) || state_reg == ST_WAIT;
  assign drop            = deciding && !export_enable;
  assign claim           = deciding && export_enable && !ring_full;
  assign advance_wrap    = producer_inc == slot_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      producer_reg    <= {`SRE_RING_IDX_W{1'b0}};
      slot_offset_reg <= {OFFSET_W{1'b0}};
    end else if (ring_reset) begin
      producer_reg    <= {`SRE_RING_IDX_W{1'b0}};
      slot_offset_reg <= {OFFSET_W{1'b0}};
    end else if (comp_ok) begin
      if (advance_wrap) begin
        producer_reg    <= {`SRE_RING_IDX_W{1'b0}};
        slot_offset_reg <= {OFFSET_W{1'b0}};
      end else begin
        producer_reg    <= producer_inc;
        slot_offset_reg <= slot_offset_reg + {{`SRE_RING_IDX_W{1'b0}}, stride_reg};
      end
    end
  end

  // Settings latched at the claim
  always @(posedge clk) begin
    if (!rst_n) begin
      stride_reg       <= {STRIDE_W{1'b0}};
      slot_count_reg   <= {`SRE_RING_IDX_W{1'b0}};
      light_enable_reg <= 1'b0;
    end else if (claim) begin
      stride_reg       <= slot_stride[PAGE_OFFSET_W+:STRIDE_W];
      slot_count_reg   <= ring_count;
      light_enable_reg <= light_enable;
    end
  end

  always @(posedge clk) begin
    if (claim) begin
      slot_page_reg <= slot_base[`SRE_AXI_ADDR_W-1:PAGE_OFFSET_W] + {{(PAGE_ADDR_W - OFFSET_W) {1'b0}}, slot_offset_reg};
      comp_addr_reg <= comp_base[`SRE_AXI_ADDR_W-1:BEAT_OFFSET_W] + {{(BEAT_ADDR_W - `SRE_RING_IDX_W) {1'b0}}, producer_reg};
    end
  end

  // ---------------------------------------------------------------------------
  // Bank sweep
  // ---------------------------------------------------------------------------
  wire                         sweep_setup;
  wire                         sweeping;
  wire                         dropping;
  wire                         heavy_credit;
  wire                         light_low_credit;
  wire                         light_high_credit;
  wire                         heavy_reserve;
  wire                         heavy_push;
  wire [2*`SRE_AXI_DATA_W-1:0] heavy_pair;
  wire                         light_low_reserve;
  wire                         light_low_push;
  wire [2*`SRE_AXI_DATA_W-1:0] light_low_pair;
  wire                         light_high_reserve;
  wire                         light_high_push;
  wire [2*`SRE_AXI_DATA_W-1:0] light_high_pair;
  wire [     ZERO_COUNT_W-1:0] zero0;
  wire [     ZERO_COUNT_W-1:0] zero1;
  wire                         sweep_end;
  wire                         drop_end;

  assign sweep_setup = state_reg == ST_SETUP;
  assign sweeping    = state_reg == ST_SWEEP;
  assign dropping    = state_reg == ST_DROP;

  sre_export_sweep #(
      .HEAVY_TABLES   (HEAVY_TABLES),
      .HEAVY_DEPTH    (HEAVY_DEPTH),
      .LIGHT_COUNTERS (LIGHT_COUNTERS),
      .LIGHT_LOW_WORDS(LIGHT_LOW_WORDS)
  ) u_sweep (
      .clk               (clk),
      .rst_n             (rst_n),
      .sweep_setup       (sweep_setup),
      .sweeping          (sweeping),
      .drop_start        (drop),
      .dropping          (dropping),
      .count_mode        (count_mode_reg),
      .light_enable      (light_enable_reg),
      .heavy_rd_en       (exp_maint_heavy_rd_en),
      .light_rd_en       (exp_maint_light_rd_en),
      .rd_addr           (exp_maint_rd_addr),
      .heavy_wr_en       (exp_maint_heavy_wr_en),
      .light_wr_en       (exp_maint_light_wr_en),
      .wr_addr           (exp_maint_wr_addr),
      .heavy_rd_data     (heavy_maint_rd_data),
      .light_rd_data     (light_maint_rd_data),
      .heavy_credit      (heavy_credit),
      .heavy_reserve     (heavy_reserve),
      .heavy_push        (heavy_push),
      .heavy_pair        (heavy_pair),
      .light_low_credit  (light_low_credit),
      .light_low_reserve (light_low_reserve),
      .light_low_push    (light_low_push),
      .light_low_pair    (light_low_pair),
      .light_high_credit (light_high_credit),
      .light_high_reserve(light_high_reserve),
      .light_high_push   (light_high_push),
      .light_high_pair   (light_high_pair),
      .zero0             (zero0),
      .zero1             (zero1),
      .sweep_end         (sweep_end),
      .drop_end          (drop_end)
  );

  assign exp_maint_bank = bank_reg;

  // ---------------------------------------------------------------------------
  // Beat streams
  // ---------------------------------------------------------------------------
  wire [                STREAMS-1:0] stream_reserve;
  wire [                STREAMS-1:0] stream_credit;
  wire [                STREAMS-1:0] stream_empty;
  wire [                STREAMS-1:0] stream_push;
  wire [                STREAMS-1:0] stream_start;
  wire [    STREAMS*BEAT_ADDR_W-1:0] stream_start_addr;
  wire [                STREAMS-1:0] burst_ready;
  wire [    STREAMS*BEAT_ADDR_W-1:0] burst_addr;
  wire [                STREAMS-1:0] burst_take;
  wire [                STREAMS-1:0] beat_valid;
  wire [STREAMS*`SRE_AXI_DATA_W-1:0] beat_data;
  wire [                STREAMS-1:0] beat_pop;

  assign stream_reserve[STREAM_HEAVY] = heavy_reserve;
  assign stream_reserve[STREAM_LIGHT_LOW] = light_low_reserve;
  assign stream_reserve[STREAM_LIGHT_HIGH] = light_high_reserve;

  assign stream_push[STREAM_HEAVY] = heavy_push;
  assign stream_push[STREAM_LIGHT_LOW] = light_low_push;
  assign stream_push[STREAM_LIGHT_HIGH] = light_high_push;

  assign stream_start = {STREAMS{state_reg == ST_SETUP}};
  assign stream_start_addr[STREAM_HEAVY*BEAT_ADDR_W+:BEAT_ADDR_W] = {
    slot_page_reg, {PAGE_BEAT_W{1'b0}}
  };
  assign stream_start_addr[STREAM_LIGHT_LOW*BEAT_ADDR_W+:BEAT_ADDR_W] = {
    slot_page_reg + LIGHT_LOW_PAGE, LIGHT_LOW_PAGE_BEAT
  };
  assign stream_start_addr[STREAM_LIGHT_HIGH*BEAT_ADDR_W+:BEAT_ADDR_W] = {
    slot_page_reg + LIGHT_HIGH_PAGE, LIGHT_HIGH_PAGE_BEAT
  };

  assign heavy_credit = stream_credit[STREAM_HEAVY];
  assign light_low_credit = stream_credit[STREAM_LIGHT_LOW];
  assign light_high_credit = stream_credit[STREAM_LIGHT_HIGH];

  sre_export_stream #(
      .DEPTH       (STREAM_PAIRS),
      .STREAM_BEATS(HEAVY_BEATS),
      .BURST_BEATS (BURST_BEATS)
  ) u_heavy_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (stream_start[STREAM_HEAVY]),
      .start_addr (stream_start_addr[STREAM_HEAVY*BEAT_ADDR_W+:BEAT_ADDR_W]),
      .reserve    (stream_reserve[STREAM_HEAVY]),
      .credit     (stream_credit[STREAM_HEAVY]),
      .empty      (stream_empty[STREAM_HEAVY]),
      .push       (stream_push[STREAM_HEAVY]),
      .push_data  (heavy_pair),
      .burst_ready(burst_ready[STREAM_HEAVY]),
      .burst_addr (burst_addr[STREAM_HEAVY*BEAT_ADDR_W+:BEAT_ADDR_W]),
      .burst_take (burst_take[STREAM_HEAVY]),
      .beat_valid (beat_valid[STREAM_HEAVY]),
      .beat_data  (beat_data[STREAM_HEAVY*`SRE_AXI_DATA_W+:`SRE_AXI_DATA_W]),
      .beat_pop   (beat_pop[STREAM_HEAVY])
  );

  sre_export_stream #(
      .DEPTH       (STREAM_PAIRS),
      .STREAM_BEATS(LIGHT_LOW_BEATS),
      .BURST_BEATS (BURST_BEATS)
  ) u_light_low_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (stream_start[STREAM_LIGHT_LOW]),
      .start_addr (stream_start_addr[STREAM_LIGHT_LOW*BEAT_ADDR_W+:BEAT_ADDR_W]),
      .reserve    (stream_reserve[STREAM_LIGHT_LOW]),
      .credit     (stream_credit[STREAM_LIGHT_LOW]),
      .empty      (stream_empty[STREAM_LIGHT_LOW]),
      .push       (stream_push[STREAM_LIGHT_LOW]),
      .push_data  (light_low_pair),
      .burst_ready(burst_ready[STREAM_LIGHT_LOW]),
      .burst_addr (burst_addr[STREAM_LIGHT_LOW*BEAT_ADDR_W+:BEAT_ADDR_W]),
      .burst_take (burst_take[STREAM_LIGHT_LOW]),
      .beat_valid (beat_valid[STREAM_LIGHT_LOW]),
      .beat_data  (beat_data[STREAM_LIGHT_LOW*`SRE_AXI_DATA_W+:`SRE_AXI_DATA_W]),
      .beat_pop   (beat_pop[STREAM_LIGHT_LOW])
  );

  sre_export_stream #(
      .DEPTH       (STREAM_PAIRS),
      .STREAM_BEATS(LIGHT_HIGH_BEATS),
      .BURST_BEATS (BURST_BEATS)
  ) u_light_high_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (stream_start[STREAM_LIGHT_HIGH]),
      .start_addr (stream_start_addr[STREAM_LIGHT_HIGH*BEAT_ADDR_W+:BEAT_ADDR_W]),
      .reserve    (stream_reserve[STREAM_LIGHT_HIGH]),
      .credit     (stream_credit[STREAM_LIGHT_HIGH]),
      .empty      (stream_empty[STREAM_LIGHT_HIGH]),
      .push       (stream_push[STREAM_LIGHT_HIGH]),
      .push_data  (light_high_pair),
      .burst_ready(burst_ready[STREAM_LIGHT_HIGH]),
      .burst_addr (burst_addr[STREAM_LIGHT_HIGH*BEAT_ADDR_W+:BEAT_ADDR_W]),
      .burst_take (burst_take[STREAM_LIGHT_HIGH]),
      .beat_valid (beat_valid[STREAM_LIGHT_HIGH]),
      .beat_data  (beat_data[STREAM_LIGHT_HIGH*`SRE_AXI_DATA_W+:`SRE_AXI_DATA_W]),
      .beat_pop   (beat_pop[STREAM_LIGHT_HIGH])
  );

  // ---------------------------------------------------------------------------
  // Completion record
  // ---------------------------------------------------------------------------
  reg                       data_error_reg;
  reg [`SRE_AXI_DATA_W-1:0] comp_data;

  always @(*) begin
    comp_data = {`SRE_AXI_DATA_W{1'b0}};
    comp_data[`SRE_CMP_EPOCH_LSB+:`SRE_EPOCH_W] = epoch_reg;
    comp_data[`SRE_CMP_GEN_LSB+:`SRE_GEN_W] = generation_reg;
    comp_data[`SRE_CMP_KEY_MODE_LSB+:`SRE_KEY_MODE_W] = key_mode_reg;
    comp_data[`SRE_CMP_COUNT_MODE_BIT] = count_mode_reg;
    comp_data[`SRE_CMP_LAMBDA_LSB+:`SRE_LAMBDA_W] = lambda_log2_reg;
    comp_data[`SRE_CMP_LIGHT_BIT] = light_enable_reg;
    comp_data[`SRE_CMP_ERROR_BIT] = data_error_reg;
    comp_data[`SRE_CMP_ZERO0_LSB+:ZERO_COUNT_W] = zero0;
    comp_data[`SRE_CMP_ZERO1_LSB+:ZERO_COUNT_W] = zero1;
    comp_data[`SRE_CMP_RECORDS_LSB+:`SRE_TOTAL_W] = records_reg;
    comp_data[`SRE_CMP_FILTERED_LSB+:`SRE_TOTAL_W] = filtered_reg;
    comp_data[`SRE_CMP_EVICTIONS_LSB+:`SRE_TOTAL_W] = evictions_reg;
    comp_data[`SRE_CMP_BYTES_LSB+:`SRE_BYTES_W] = bytes_reg;
    comp_data[`SRE_CMP_LOST0_LSB+:`SRE_TALLY_W] = lost0_reg;
    comp_data[`SRE_CMP_LOST1_LSB+:`SRE_TALLY_W] = lost1_reg;
    comp_data[`SRE_CMP_ROUND_LSB+:`SRE_TALLY_W] = rounding_reg;
  end

  // ---------------------------------------------------------------------------
  // AXI4 write master
  // ---------------------------------------------------------------------------
  wire comp_take;
  wire resp_valid;
  wire resp_error;
  wire writer_idle;
  wire writer_aw_valid;
  wire writer_w_last;
  wire writer_w_valid;
  wire writer_b_ready;

  sre_export_writer #(
      .STREAMS        (STREAMS),
      .BURST_BEATS    (BURST_BEATS),
      .MAX_OUTSTANDING(OUTSTANDING_BURSTS)
  ) u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_ready  (burst_ready),
      .burst_addr   (burst_addr),
      .burst_take   (burst_take),
      .beat_valid   (beat_valid),
      .beat_data    (beat_data),
      .beat_pop     (beat_pop),
      .comp_request (state_reg == ST_COMP),
      .comp_addr    (comp_addr_reg),
      .comp_data    (comp_data),
      .comp_take    (comp_take),
      .resp_valid   (resp_valid),
      .resp_error   (resp_error),
      .idle         (writer_idle),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(writer_aw_valid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (writer_w_last),
      .m_axi_wvalid (writer_w_valid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (writer_b_ready)
  );

  // The reset is synchronous, so a valid flop still holds its old value in the
  // first cycle of a reset. The gate keeps each handshake low through the
  // whole reset, as AXI requires.
  assign m_axi_awvalid = rst_n && writer_aw_valid;
  assign m_axi_wlast   = rst_n && writer_w_last;
  assign m_axi_wvalid  = rst_n && writer_w_valid;
  assign m_axi_bready  = rst_n && writer_b_ready;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  wire flush_end;
  wire data_resp_error;

  assign flush_end = state_reg == ST_FLUSH && (&stream_empty) && writer_idle;
  assign comp_ok = state_reg == ST_COMP_WAIT && resp_valid && !resp_error;
  assign comp_error = state_reg == ST_COMP_WAIT && resp_valid && resp_error;
  assign data_resp_error = state_reg != ST_COMP_WAIT && resp_valid && resp_error;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE, ST_WAIT: begin
        if (drop) begin
          state_next = ST_DROP;
        end else if (claim) begin
          state_next = ST_SETUP;
        end else if (deciding) begin
          state_next = ST_WAIT;
        end
      end
      ST_SETUP: state_next = ST_SWEEP;
      ST_SWEEP: begin
        if (sweep_end) begin
          state_next = ST_FLUSH;
        end
      end
      ST_FLUSH: begin
        if (flush_end) begin
          state_next = ST_COMP;
        end
      end
      ST_COMP: begin
        if (comp_take) begin
          state_next = ST_COMP_WAIT;
        end
      end
      ST_COMP_WAIT: begin
        if (resp_valid) begin
          state_next = ST_IDLE;
        end
      end
      ST_DROP: begin
        if (drop_end) begin
          state_next = ST_IDLE;
        end
      end
      default:  state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Tallies are final once the bank is handed over and are taken with the
  // sweep end, when the bank is clear and the tally clear goes out.
  always @(posedge clk) begin
    if (sweep_end) begin
      lost0_reg    <= bank_reg ? light_lost0[`SRE_TALLY_W+:`SRE_TALLY_W] : light_lost0[0+:`SRE_TALLY_W];
      lost1_reg    <= bank_reg ? light_lost1[`SRE_TALLY_W+:`SRE_TALLY_W] : light_lost1[0+:`SRE_TALLY_W];
      rounding_reg <= bank_reg ? light_rounding[`SRE_TALLY_W+:`SRE_TALLY_W] : light_rounding[0+:`SRE_TALLY_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Status, events and statistics
  // ---------------------------------------------------------------------------
  reg                   export_done_reg;
  reg  [`SRE_BANKS-1:0] tally_clear_reg;
  wire [`SRE_BANKS-1:0] bank_select;

  assign bank_select = {{(`SRE_BANKS - 1) {1'b0}}, 1'b1} << bank_reg;

  reg                       ev_export_done_reg;
  reg                       ev_data_error_reg;
  reg                       ev_comp_error_reg;
  reg [   `SRE_EPOCH_W-1:0] fail_epoch_reg;
  reg [`SRE_RING_IDX_W-1:0] fail_slot_reg;
  reg                       stat_exported_reg;
  reg                       stat_dropped_reg;
  reg                       stat_export_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_error_reg        <= 1'b0;
      export_done_reg       <= 1'b0;
      tally_clear_reg       <= {`SRE_BANKS{1'b0}};
      ev_export_done_reg    <= 1'b0;
      ev_data_error_reg     <= 1'b0;
      ev_comp_error_reg     <= 1'b0;
      fail_epoch_reg        <= {`SRE_EPOCH_W{1'b0}};
      fail_slot_reg         <= {`SRE_RING_IDX_W{1'b0}};
      stat_exported_reg     <= 1'b0;
      stat_dropped_reg      <= 1'b0;
      stat_export_error_reg <= 1'b0;
    end else begin
      if (claim) begin
        data_error_reg <= 1'b0;
      end else if (data_resp_error) begin
        data_error_reg <= 1'b1;
      end
      if (comp_error) begin
        fail_epoch_reg <= epoch_reg;
        fail_slot_reg  <= producer_reg;
      end
      export_done_reg       <= comp_ok || comp_error || drop_end;
      tally_clear_reg       <= (sweep_end || drop_end) ? bank_select : {`SRE_BANKS{1'b0}};
      ev_export_done_reg    <= comp_ok;
      ev_data_error_reg     <= data_resp_error;
      ev_comp_error_reg     <= comp_error;
      stat_exported_reg     <= claim;
      stat_dropped_reg      <= drop;
      stat_export_error_reg <= resp_valid && resp_error;
    end
  end

  assign export_done       = export_done_reg;
  assign tally_clear       = tally_clear_reg;
  assign producer_index    = producer_reg;
  assign export_busy       = state_reg != ST_IDLE;
  assign export_waiting    = state_reg == ST_WAIT;
  assign ev_export_done    = ev_export_done_reg;
  assign ev_data_error     = ev_data_error_reg;
  assign ev_comp_error     = ev_comp_error_reg;
  assign fail_epoch        = fail_epoch_reg;
  assign fail_slot         = fail_slot_reg;
  assign stat_exported     = stat_exported_reg;
  assign stat_dropped      = stat_dropped_reg;
  assign stat_export_error = stat_export_error_reg;

endmodule
