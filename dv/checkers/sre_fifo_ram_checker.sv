// =============================================================================
// sre_fifo_ram_checker.sv : handshake, order and latency checks for sre_fifo_ram
// =============================================================================

module sre_fifo_ram_checker #(
    parameter int WIDTH   = 512,
    parameter int DEPTH   = 16,
    parameter int PTR_W   = $clog2(DEPTH),
    parameter int COUNT_W = PTR_W + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count,
    input logic               read_issue,
    input logic [  PTR_W-1:0] read_addr,
    input logic [  PTR_W-1:0] write_addr
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $fatal(1, "sre_fifo_ram: DEPTH %0d is not a power of two of at least 2", DEPTH);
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
  else $error("sre_fifo_ram: m_valid dropped before m_ready");

  a_m_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> $stable(m_data))
  else $error("sre_fifo_ram: m_data changed while stalled");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_valid, m_ready}))
  else $error("sre_fifo_ram: unknown s_valid or m_ready");

  // ---------------------------------------------------------------------------
  // Count bounds
  // ---------------------------------------------------------------------------
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("sre_fifo_ram: count %0d above depth", count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("sre_fifo_ram: count does not follow push and pop");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (count < COUNT_W'(DEPTH)))
  else $error("sre_fifo_ram: s_ready disagrees with count %0d", count);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> count != '0)
  else $error("sre_fifo_ram: m_valid with count zero");

  // A read and a write of one address in one cycle return undefined data
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue && push |-> read_addr != write_addr)
  else $error("sre_fifo_ram: read and write of word %0d in one cycle", read_addr);

  // ---------------------------------------------------------------------------
  // Order and latency
  // ---------------------------------------------------------------------------
  // Each word is kept with the cycle of its push. A word pushed at least two
  // cycles before its predecessor leaves must follow it in the next cycle,
  // and a word can wait at most two cycles for the output to show it.
  logic   [WIDTH-1:0] expected_q    [$];
  longint             pushed_q      [$];
  logic   [WIDTH-1:0] expected_head;
  logic               expected_any;
  logic               next_ready;
  longint             cycle;
  int                 hidden_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_q.delete();
      pushed_q.delete();
      cycle         <= 0;
      hidden_cycles <= 0;
    end else begin
      cycle <= cycle + 1;
      if (pop && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
        void'(pushed_q.pop_front());
      end
      if (push) begin
        expected_q.push_back(s_data);
        pushed_q.push_back(cycle);
      end
      hidden_cycles <= (count != '0 && !m_valid) ? hidden_cycles + 1 : 0;
    end
  end

  always_comb begin
    expected_any  = expected_q.size() != 0;
    expected_head = expected_any ? expected_q[0] : '0;
    next_ready    = expected_q.size() > 1 && pushed_q[1] <= cycle - 2;
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> expected_any && m_data == expected_head)
  else $error("sre_fifo_ram: m_data %h out of order, expected %h", m_data, expected_head);

  a_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) pop && next_ready |=> m_valid)
  else $error("sre_fifo_ram: next word not shown in the cycle after a pop");

  a_head_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hidden_cycles <= 2)
  else $error("sre_fifo_ram: a word waited %0d cycles to reach the output", hidden_cycles);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) && s_valid && pop);

  c_stream :
  cover property (@(posedge clk) disable iff (!rst_n) pop ##1 pop ##1 pop ##1 pop);

  c_stall_behind_read :
  cover property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready && read_issue);

endmodule
