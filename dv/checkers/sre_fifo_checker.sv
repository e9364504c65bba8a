// =============================================================================
// sre_fifo_checker.sv : checks and full cover for sre_fifo
// =============================================================================

module sre_fifo_checker #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH) + 1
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

  sre_fifo_base_checker #(
      .NAME        ("sre_fifo"),
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .COUNT_W     (COUNT_W),
      .HEAD_DELAYED(1'b0)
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

  // The cover stays out of the shared checker, because coverage keys a cover
  // by its name and file and must count the waived one of the RAM FIFO apart.
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      count == COUNT_W'(DEPTH) && s_valid && m_valid && m_ready);

endmodule
