// =============================================================================
// sre_export_stream_checker.sv : credit, burst and beat checks for sre_export_stream
// =============================================================================

module sre_export_stream_checker #(
    parameter int BUFFER_PAIRS = 8,
    parameter int BURST_BEATS  = 8,
    parameter int BEAT_ADDR_W  = 58
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic [BEAT_ADDR_W-1:0] start_addr,
    input logic                   reserve,
    input logic                   credit,
    input logic                   empty,
    input logic                   push,
    input logic [         1023:0] push_data,
    input logic                   burst_ready,
    input logic [BEAT_ADDR_W-1:0] burst_addr,
    input logic                   burst_take,
    input logic                   beat_valid,
    input logic [          511:0] beat_data,
    input logic                   beat_pop
);

  if (BUFFER_PAIRS != 0 && 2 * BUFFER_PAIRS < BURST_BEATS) begin : g_size_check
    $fatal(
        1,
        "sre_export_stream: %0d pairs cannot hold a burst of %0d beats",
        BUFFER_PAIRS,
        BURST_BEATS
    );
  end

  int                     reserved;
  int                     filled;
  int                     pending;
  int                     hidden_cycles;
  logic                   odd;
  logic [BEAT_ADDR_W-1:0] addr;
  logic [          511:0] beat_q        [$];
  logic [          511:0] expected_beat;
  logic                   expected_any;
  logic                   pop_odd;

  assign pop_odd = beat_pop && odd;

  // Reference counts and beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved      <= 0;
      filled        <= 0;
      pending       <= 0;
      hidden_cycles <= 0;
      odd           <= 1'b0;
      addr          <= '0;
      beat_q.delete();
    end else begin
      reserved <= reserved + int'(reserve) - int'(pop_odd);
      filled <= filled + int'(push) - int'(pop_odd);
      pending <= pending + (push ? 2 : 0) - (burst_take ? BURST_BEATS : 0);
      hidden_cycles <= (beat_q.size() != 0 && !beat_valid) ? hidden_cycles + 1 : 0;
      if (beat_pop) begin
        odd <= !odd;
        if (beat_q.size() != 0) begin
          void'(beat_q.pop_front());
        end
      end
      if (push) begin
        beat_q.push_back(push_data[511:0]);
        beat_q.push_back(push_data[1023:512]);
      end
      if (start) begin
        addr <= start_addr;
      end else if (burst_take) begin
        addr <= addr + BEAT_ADDR_W'(BURST_BEATS);
      end
    end
  end

  always_comb begin
    expected_any  = beat_q.size() != 0;
    expected_beat = expected_any ? beat_q[0] : '0;
  end

  // ---------------------------------------------------------------------------
  // Reservations
  // ---------------------------------------------------------------------------
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit == (reserved < BUFFER_PAIRS))
  else $error("sre_export_stream: credit %b with %0d pairs reserved", credit, reserved);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (reserved == 0))
  else $error("sre_export_stream: empty %b with %0d pairs reserved", empty, reserved);

  a_reserve_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> credit)
  else $error("sre_export_stream: pair reserved without credit");

  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> filled < reserved)
  else $error("sre_export_stream: push with %0d of %0d pairs filled", filled, reserved);

  a_push_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> !push)
  else $error("sre_export_stream: pushes in two adjacent cycles");

  // ---------------------------------------------------------------------------
  // Buffer room
  // ---------------------------------------------------------------------------
  // The beat FIFO and the staged odd beat exist only in a stream with a
  // buffer, so they are read by upward reference from the bound instance.
  int   held;
  logic room;

  if (BUFFER_PAIRS != 0) begin : g_room
    assign held = int'(g_buffer.buffer_count) + int'(g_buffer.staged_valid_reg);
    assign room = held <= 2 * BUFFER_PAIRS - 2;
  end else begin : g_no_room
    assign held = 0;
    assign room = 1'b0;
  end

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room)
  else $error("sre_export_stream: pair pushed with %0d of %0d beats held", held, 2 * BUFFER_PAIRS);

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  a_burst_ready :
  assert property (@(posedge clk) disable iff (!rst_n) burst_ready == (pending >= BURST_BEATS))
  else $error("sre_export_stream: burst_ready %b with %0d beats pending", burst_ready, pending);

  a_take_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) burst_take |-> burst_ready)
  else $error("sre_export_stream: burst taken while not ready");

  a_burst_addr :
  assert property (@(posedge clk) disable iff (!rst_n) burst_ready |-> burst_addr == addr)
  else $error("sre_export_stream: burst address %h, expected %h", burst_addr, addr);

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) beat_pop |-> beat_valid)
  else $error("sre_export_stream: beat popped while not valid");

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_pop |-> expected_any && beat_data == expected_beat)
  else $error("sre_export_stream: beat %h out of order, expected %h", beat_data, expected_beat);

  a_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hidden_cycles <= 2)
  else $error("sre_export_stream: a beat waited %0d cycles to reach the output", hidden_cycles);

  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) !credit && push);

endmodule

bind sre_export_stream sre_export_stream_checker #(
    .BUFFER_PAIRS(BUFFER_PAIRS),
    .BURST_BEATS (BURST_BEATS),
    .BEAT_ADDR_W (BEAT_ADDR_W)
) u_sre_export_stream_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .start_addr (start_addr),
    .reserve    (reserve),
    .credit     (credit),
    .empty      (empty),
    .push       (push),
    .push_data  (push_data),
    .burst_ready(burst_ready),
    .burst_addr (burst_addr),
    .burst_take (burst_take),
    .beat_valid (beat_valid),
    .beat_data  (beat_data),
    .beat_pop   (beat_pop)
);
