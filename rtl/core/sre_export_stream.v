// =============================================================================
// sre_export_stream.v : export beat-pair buffer and burst addresses
// =============================================================================
`include "sre_defs.vh"

module sre_export_stream #(
    parameter DEPTH        = 8,
    parameter STREAM_BEATS = 4096,
    parameter BURST_BEATS  = 8,
    parameter BEAT_ADDR_W  = `SRE_AXI_ADDR_W - 6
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

  // ---------------------------------------------------------------------------
  // Buffer size
  // ---------------------------------------------------------------------------
  // A stream shorter than DEPTH pairs gets the largest power of two of pairs
  // that fits in it, and a stream without beats gets no buffer at all.
  localparam STREAM_PAIRS = STREAM_BEATS / 2;
  localparam FIT_PAIRS = (2 ** $clog2(STREAM_PAIRS + 1)) / 2;
  localparam BUFFER_PAIRS = (FIT_PAIRS > DEPTH) ? DEPTH : FIT_PAIRS;
  localparam BUFFER_BEATS = 2 * BUFFER_PAIRS;

  generate
    if (BUFFER_PAIRS == 0) begin : g_no_buffer

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_inputs;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_inputs = ^{
          clk, rst_n, start, start_addr, reserve, push, push_data, burst_take, beat_pop
      };

      // Idle outputs
      assign credit = 1'b0;
      assign empty = 1'b1;
      assign burst_ready = 1'b0;
      assign burst_addr = {BEAT_ADDR_W{1'b0}};
      assign beat_valid = 1'b0;
      assign beat_data = {`SRE_AXI_DATA_W{1'b0}};

    end else begin : g_buffer

      localparam COUNT_W = $clog2(BUFFER_PAIRS) + 1;
      localparam PENDING_W = $clog2(BUFFER_PAIRS) + 2;
      localparam BEAT_COUNT_W = $clog2(BUFFER_BEATS) + 1;
      localparam [COUNT_W-1:0] FULL_PAIRS = BUFFER_PAIRS[COUNT_W-1:0];
      localparam [PENDING_W-1:0] BURST_PENDING = BURST_BEATS[PENDING_W-1:0];
      localparam [PENDING_W-1:0] PAIR_BEATS = 2;
      localparam [BEAT_ADDR_W-1:0] BURST_STEP = {{(BEAT_ADDR_W - PENDING_W) {1'b0}}, BURST_PENDING};

      reg  [        COUNT_W-1:0] reserved_reg;
      reg  [      PENDING_W-1:0] pending_reg;
      reg  [    BEAT_ADDR_W-1:0] addr_reg;
      reg                        odd_reg;
      reg                        staged_valid_reg;
      reg  [`SRE_AXI_DATA_W-1:0] staged_data_reg;

      reg  [        COUNT_W-1:0] reserved_next;
      reg  [      PENDING_W-1:0] pending_next;
      reg  [    BEAT_ADDR_W-1:0] addr_next;

      wire                       pop_odd;
      wire                       buffer_valid;
      wire [`SRE_AXI_DATA_W-1:0] buffer_data;

      // A pair is reserved when its read is issued and released when its odd
      // beat leaves, so every push finds room and the FIFO ready and count are
      // not needed.
      /* verilator lint_off UNUSEDSIGNAL */
      wire                       buffer_ready;
      wire [   BEAT_COUNT_W-1:0] buffer_count;
      /* verilator lint_on UNUSEDSIGNAL */

      // Status outputs
      assign credit = reserved_reg != FULL_PAIRS;
      assign empty = reserved_reg == {COUNT_W{1'b0}};
      assign burst_ready = pending_reg >= BURST_PENDING;
      assign burst_addr = addr_reg;
      assign pop_odd = beat_pop && odd_reg;

      // -----------------------------------------------------------------------
      // Reservations, pending beats and burst address
      // -----------------------------------------------------------------------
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
          reserved_reg     <= {COUNT_W{1'b0}};
          pending_reg      <= {PENDING_W{1'b0}};
          addr_reg         <= {BEAT_ADDR_W{1'b0}};
          odd_reg          <= 1'b0;
          staged_valid_reg <= 1'b0;
        end else begin
          reserved_reg     <= reserved_next;
          pending_reg      <= pending_next;
          addr_reg         <= addr_next;
          staged_valid_reg <= push;
          if (beat_pop) begin
            odd_reg <= !odd_reg;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Beat buffer
      // -----------------------------------------------------------------------
      // The odd beat of a pair is written one cycle after the even beat, so
      // pushes must be at least two cycles apart.
      always @(posedge clk) begin
        if (push) begin
          staged_data_reg <= push_data[`SRE_AXI_DATA_W+:`SRE_AXI_DATA_W];
        end
      end

      assign buffer_valid = push || staged_valid_reg;
      assign buffer_data  = staged_valid_reg ? staged_data_reg : push_data[0+:`SRE_AXI_DATA_W];

      sre_fifo_ram #(
          .WIDTH(`SRE_AXI_DATA_W),
          .DEPTH(BUFFER_BEATS)
      ) u_buffer (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(buffer_valid),
          .s_ready(buffer_ready),
          .s_data (buffer_data),
          .m_valid(beat_valid),
          .m_ready(beat_pop),
          .m_data (beat_data),
          .count  (buffer_count)
      );

    end
  endgenerate

endmodule
