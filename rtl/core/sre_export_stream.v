// =============================================================================
// sre_export_stream.v : export beat-pair buffer and burst addresses
// =============================================================================
`include "sre_defs.vh"

// Beats arrive in pairs and leave one per pop, even beat first. A pair slot
// is reserved when its read is issued and freed when its odd beat leaves, so
// a push never meets a full buffer. Each half holds DEPTH beats of 512 bits.
module sre_export_stream #(
    parameter DEPTH       = 8,
    parameter BURST_BEATS = 8,
    parameter BEAT_ADDR_W = `SRE_AXI_ADDR_W - 6,
    parameter COUNT_W     = $clog2(DEPTH) + 1,
    parameter PENDING_W   = $clog2(DEPTH) + 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         start,
    input  wire [      BEAT_ADDR_W-1:0] start_addr,
    input  wire                         reserve,
    output wire                         credit,
    output wire                         empty,
    input  wire                         push,
    input  wire [2*`SRE_AXI_DATA_W-1:0] push_data,
    output wire                         burst_ready,
    output wire [      BEAT_ADDR_W-1:0] burst_addr,
    input  wire                         burst_take,
    output wire                         beat_valid,
    output wire [  `SRE_AXI_DATA_W-1:0] beat_data,
    input  wire                         beat_pop
);

  localparam [COUNT_W-1:0] FULL_PAIRS = DEPTH[COUNT_W-1:0];
  localparam [PENDING_W-1:0] BURST_PENDING = BURST_BEATS[PENDING_W-1:0];
  localparam [PENDING_W-1:0] PAIR_BEATS = 2;
  localparam [BEAT_ADDR_W-1:0] BURST_STEP = {{(BEAT_ADDR_W - PENDING_W) {1'b0}}, BURST_PENDING};

  reg  [        COUNT_W-1:0] reserved_reg;
  reg  [      PENDING_W-1:0] pending_reg;
  reg  [    BEAT_ADDR_W-1:0] addr_reg;
  reg                        odd_reg;

  reg  [        COUNT_W-1:0] reserved_next;
  reg  [      PENDING_W-1:0] pending_next;
  reg  [    BEAT_ADDR_W-1:0] addr_next;

  wire                       even_valid;
  wire                       odd_valid;
  wire [`SRE_AXI_DATA_W-1:0] even_data;
  wire [`SRE_AXI_DATA_W-1:0] odd_data;
  wire                       pop_even;
  wire                       pop_odd;

  // Ready and fill level of the halves are covered by the reservation count
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       even_ready;
  wire                       odd_ready;
  wire [        COUNT_W-1:0] even_count;
  wire [        COUNT_W-1:0] odd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign credit      = reserved_reg != FULL_PAIRS;
  assign empty       = reserved_reg == {COUNT_W{1'b0}};
  assign burst_ready = pending_reg >= BURST_PENDING;
  assign burst_addr  = addr_reg;
  assign beat_valid  = odd_reg ? odd_valid : even_valid;
  assign beat_data   = odd_reg ? odd_data : even_data;

  assign pop_even    = beat_pop && !odd_reg;
  assign pop_odd     = beat_pop && odd_reg;

  // ---------------------------------------------------------------------------
  // Reservations, pending beats and burst address
  // ---------------------------------------------------------------------------
  always @(*) begin
    reserved_next = reserved_reg;
    pending_next  = pending_reg;
    addr_next     = addr_reg;

    if (reserve && !pop_odd) begin
      reserved_next = reserved_reg + 1'b1;
    end else if (pop_odd && !reserve) begin
      reserved_next = reserved_reg - 1'b1;
    end

    if (push && !burst_take) begin
      pending_next = pending_reg + PAIR_BEATS;
    end else if (push && burst_take) begin
      pending_next = pending_reg + PAIR_BEATS - BURST_PENDING;
    end else if (burst_take) begin
      pending_next = pending_reg - BURST_PENDING;
    end

    if (start) begin
      addr_next = start_addr;
    end else if (burst_take) begin
      addr_next = addr_reg + BURST_STEP;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {COUNT_W{1'b0}};
      pending_reg  <= {PENDING_W{1'b0}};
      addr_reg     <= {BEAT_ADDR_W{1'b0}};
      odd_reg      <= 1'b0;
    end else begin
      reserved_reg <= reserved_next;
      pending_reg  <= pending_next;
      addr_reg     <= addr_next;
      if (beat_pop) begin
        odd_reg <= !odd_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffers
  // ---------------------------------------------------------------------------
  sre_fifo #(
      .WIDTH(`SRE_AXI_DATA_W),
      .DEPTH(DEPTH)
  ) u_even (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(even_ready),
      .s_data (push_data[0+:`SRE_AXI_DATA_W]),
      .m_valid(even_valid),
      .m_ready(pop_even),
      .m_data (even_data),
      .count  (even_count)
  );

  sre_fifo #(
      .WIDTH(`SRE_AXI_DATA_W),
      .DEPTH(DEPTH)
  ) u_odd (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(odd_ready),
      .s_data (push_data[`SRE_AXI_DATA_W+:`SRE_AXI_DATA_W]),
      .m_valid(odd_valid),
      .m_ready(pop_odd),
      .m_data (odd_data),
      .count  (odd_count)
  );

endmodule
