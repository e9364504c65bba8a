// =============================================================================
// sre_fifo.v : synchronous first-word-fall-through FIFO of flops
// =============================================================================

// DEPTH must be a power of two and at least 2. A write into a full FIFO waits
// for s_ready even when the same cycle pops, to keep s_ready off the m_ready path.
module sre_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter PTR_W   = $clog2(DEPTH),
    parameter COUNT_W = PTR_W + 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg  [  WIDTH-1:0] mem_reg        [0:DEPTH-1];
  reg  [  PTR_W-1:0] write_ptr_reg;
  reg  [  PTR_W-1:0] read_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                full_reg;
  reg                empty_reg;

  reg  [  PTR_W-1:0] write_ptr_next;
  reg  [  PTR_W-1:0] read_ptr_next;
  reg  [COUNT_W-1:0] count_next;

  wire               push;
  wire               pop;

  assign s_ready = !full_reg;
  assign m_valid = !empty_reg;
  assign m_data  = mem_reg[read_ptr_reg];
  assign count   = count_reg;

  assign push    = s_valid && !full_reg;
  assign pop     = m_ready && !empty_reg;

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  always @(*) begin
    write_ptr_next = write_ptr_reg;
    read_ptr_next  = read_ptr_reg;
    count_next     = count_reg;

    if (push) begin
      write_ptr_next = write_ptr_reg + 1'b1;
    end

    if (pop) begin
      read_ptr_next = read_ptr_reg + 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      full_reg      <= 1'b0;
      empty_reg     <= 1'b1;
    end else begin
      write_ptr_reg <= write_ptr_next;
      read_ptr_reg  <= read_ptr_next;
      count_reg     <= count_next;
      full_reg      <= (count_next == FULL_COUNT);
      empty_reg     <= (count_next == {COUNT_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (push) begin
      mem_reg[write_ptr_reg] <= s_data;
    end
  end

endmodule
