// =============================================================================
// sre_fifo_ram.v : first-word-fall-through FIFO over a 1R1W RAM
// =============================================================================

module sre_fifo_ram #(
    parameter WIDTH   = 512,
    // DEPTH must be a power of two of at least 2, because the pointers wrap by
    // overflow.
    parameter DEPTH   = 16,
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

  reg  [  PTR_W-1:0] write_ptr_reg;
  reg  [  PTR_W-1:0] read_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] unread_reg;
  reg                full_reg;
  reg                unread_any_reg;
  reg                flight_reg;
  reg                head_valid_reg;
  reg                spare_valid_reg;
  reg  [  WIDTH-1:0] spare_data_reg;

  reg  [COUNT_W-1:0] count_next;
  reg  [COUNT_W-1:0] unread_next;

  wire               push;
  wire               pop;
  wire               pop_head;
  wire               two_held;
  wire               issue;
  wire               park;
  wire [  WIDTH-1:0] ram_data;

  // Outputs
  assign s_ready = !full_reg;
  assign m_valid = spare_valid_reg || head_valid_reg;
  assign m_data = spare_valid_reg ? spare_data_reg : ram_data;
  assign count = count_reg;

  // Transfers
  assign push = s_valid && !full_reg;
  assign pop = m_ready && m_valid;
  assign pop_head = pop && !spare_valid_reg;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  // At most two words are held at the output or in flight. A read can still be
  // issued on m_ready of the same cycle, so a word leaves every cycle.
  assign two_held = (spare_valid_reg && head_valid_reg) || (spare_valid_reg && flight_reg) ||
      (head_valid_reg && flight_reg);
  assign issue = unread_any_reg && (!two_held || pop);

  // A read issued last cycle lands in the RAM output register at the end of
  // this one, so a head word that is still waiting moves to the spare.
  assign park = flight_reg && head_valid_reg && !pop_head;

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------
  always @(*) begin
    count_next  = count_reg;
    unread_next = unread_reg;

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end

    if (push && !issue) begin
      unread_next = unread_reg + 1'b1;
    end else if (issue && !push) begin
      unread_next = unread_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg   <= {PTR_W{1'b0}};
      read_ptr_reg    <= {PTR_W{1'b0}};
      count_reg       <= {COUNT_W{1'b0}};
      unread_reg      <= {COUNT_W{1'b0}};
      full_reg        <= 1'b0;
      unread_any_reg  <= 1'b0;
      flight_reg      <= 1'b0;
      head_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (issue) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg      <= count_next;
      unread_reg     <= unread_next;
      full_reg       <= count_next == FULL_COUNT;
      unread_any_reg <= unread_next != {COUNT_W{1'b0}};
      flight_reg     <= issue;

      // Head and spare words
      if (flight_reg) begin
        head_valid_reg <= 1'b1;
      end else if (pop_head) begin
        head_valid_reg <= 1'b0;
      end

      if (park) begin
        spare_valid_reg <= 1'b1;
      end else if (pop) begin
        spare_valid_reg <= 1'b0;
      end
    end
  end

  // Spare word
  always @(posedge clk) begin
    if (park) begin
      spare_data_reg <= ram_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // A read only takes a word written in an earlier cycle, and a write never
  // lands on an unread word, so the two never meet on one address.
  sre_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (issue),
      .rd_addr(read_ptr_reg),
      .rd_data(ram_data),
      .wr_en  (push),
      .wr_addr(write_ptr_reg),
      .wr_data(s_data)
  );

endmodule
