// =============================================================================
// sre_skid_buffer_checker.sv : handshake and order checks for sre_skid_buffer
// =============================================================================

module sre_skid_buffer_checker #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  localparam int ENTRIES = 2;

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // ---------------------------------------------------------------------------
  // Output handshake
  // ---------------------------------------------------------------------------
  a_m_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid)
  else $error("sre_skid_buffer: m_valid dropped before m_ready");

  a_m_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> $stable(m_data))
  else $error("sre_skid_buffer: m_data changed while stalled");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_valid, m_ready}))
  else $error("sre_skid_buffer: unknown s_valid or m_ready");

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] expected_q    [$];
  logic [WIDTH-1:0] expected_head;
  int               occupancy;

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
    occupancy     = expected_q.size();
    expected_head = occupancy != 0 ? expected_q[0] : '0;
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= ENTRIES)
  else $error("sre_skid_buffer: %0d beats held", occupancy);

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (occupancy < ENTRIES))
  else $error("sre_skid_buffer: s_ready disagrees with %0d beats held", occupancy);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (occupancy != 0))
  else $error("sre_skid_buffer: m_valid disagrees with %0d beats held", occupancy);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> m_data == expected_head)
  else $error("sre_skid_buffer: m_data %h out of order, expected %h", m_data, expected_head);

  c_skid_used :
  cover property (@(posedge clk) disable iff (!rst_n) occupancy == ENTRIES && pop);

endmodule
