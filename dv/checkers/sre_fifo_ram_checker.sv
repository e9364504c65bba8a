// =============================================================================
// sre_fifo_ram_checker.sv : RAM, latency and cover checks for sre_fifo_ram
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

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  sre_fifo_base_checker #(
      .NAME        ("sre_fifo_ram"),
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .COUNT_W     (COUNT_W),
      .HEAD_DELAYED(1'b1)
  ) u_base (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  // A read and a write of one address in one cycle return undefined data
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue && push |-> read_addr != write_addr)
  else $error("sre_fifo_ram: read and write of word %0d in one cycle", read_addr);

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  // Each held word is kept with the cycle of its push. A word pushed at least
  // two cycles before its predecessor leaves must follow it in the next cycle,
  // and a word can wait at most two cycles for the output to show it.
  longint pushed_q      [$];
  logic   next_ready;
  longint cycle;
  int     hidden_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q.delete();
      cycle         <= 0;
      hidden_cycles <= 0;
    end else begin
      cycle <= cycle + 1;
      if (pop && pushed_q.size() != 0) begin
        void'(pushed_q.pop_front());
      end
      if (push) begin
        pushed_q.push_back(cycle);
      end
      hidden_cycles <= (count != '0 && !m_valid) ? hidden_cycles + 1 : 0;
    end
  end

  always_comb begin
    next_ready = pushed_q.size() > 1 && pushed_q[1] <= cycle - 2;
  end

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
