// =============================================================================
// sre_fifo_base_checker.sv : handshake, count and order checks of both FIFOs
// =============================================================================

module sre_fifo_base_checker #(
    parameter string NAME         = "sre_fifo",
    parameter int    WIDTH        = 32,
    parameter int    DEPTH        = 4,
    parameter int    COUNT_W      = $clog2(DEPTH) + 1,
    parameter bit    HEAD_DELAYED = 1'b0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $fatal(1, "%s: DEPTH %0d is not a power of two of at least 2", NAME, DEPTH);
  end

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // ---------------------------------------------------------------------------
  // Output handshake
  // ---------------------------------------------------------------------------
  a_m_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid)
  else $error("%s: m_valid dropped before m_ready", NAME);

  a_m_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> $stable(m_data))
  else $error("%s: m_data changed while stalled", NAME);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_valid, m_ready}))
  else $error("%s: unknown s_valid or m_ready", NAME);

  // ---------------------------------------------------------------------------
  // Count bounds
  // ---------------------------------------------------------------------------
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("%s: count %0d above depth", NAME, count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("%s: count does not follow push and pop", NAME);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (count < COUNT_W'(DEPTH)))
  else $error("%s: s_ready disagrees with count %0d", NAME, count);

  // A FIFO over a RAM shows a held word only once its read returns.
  if (HEAD_DELAYED) begin : g_head_delayed
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> count != '0)
    else $error("%s: m_valid with count zero", NAME);
  end else begin : g_head_shown
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) m_valid == (count != '0))
    else $error("%s: m_valid disagrees with count %0d", NAME, count);
  end

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] expected_q    [$];
  logic [WIDTH-1:0] expected_head;
  logic             expected_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_q.delete();
    end else begin
      if (pop && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (push) begin
        expected_q.push_back(s_data);
      end
    end
  end

  always_comb begin
    expected_any  = expected_q.size() != 0;
    expected_head = expected_any ? expected_q[0] : '0;
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> expected_any && m_data == expected_head)
  else $error("%s: m_data %h out of order, expected %h", NAME, m_data, expected_head);

endmodule
