// =============================================================================
// tb_sre_stream_harness.sv : random traffic and queue model for stream modules
// =============================================================================

module tb_sre_stream_harness #(
    parameter bit          IS_FIFO = 1'b1,
    parameter int          WIDTH   = 16,
    parameter int          DEPTH   = 8,
    parameter int unsigned SEED    = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  int   valid_pct,
    input  int   ready_pct,
    output int   transfers,
    output int   full_hits
);

  localparam int CAPACITY = IS_FIFO ? DEPTH : 2;
  localparam int COUNT_W = $clog2(DEPTH) + 1;
  localparam int WORDS = (WIDTH + 31) / 32;

  logic               s_valid;
  logic               s_ready;
  logic [  WIDTH-1:0] s_data;
  logic               m_valid;
  logic               m_ready;
  logic [  WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  if (IS_FIFO) begin : g_fifo
    sre_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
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
  end else begin : g_skid
    sre_skid_buffer #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data)
    );
    assign count = '0;
  end

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (next_random() % 100) < percent;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] wide;
    for (int i = 0; i < WORDS; i++) begin
      wide[i*32+:32] = next_random();
    end
    return wide[WIDTH-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Queue model, checks and driver
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] model_q[$];

  initial begin
    int unsigned seed_offset;
    seed_offset = 0;
    void'($value$plusargs("seed=%d", seed_offset));
    rng_state = SEED * 32'h9E37_79B9 + seed_offset;
    if (rng_state == 0) rng_state = 32'h1234_5678;
    s_valid   = 1'b0;
    s_data    = '0;
    m_ready   = 1'b0;
    transfers = 0;
    full_hits = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
      s_valid <= 1'b0;
    end else begin
      if (m_valid !== (model_q.size() != 0)) begin
        $fatal(1, "%m: m_valid %b with %0d beats held", m_valid, model_q.size());
      end
      if (s_ready !== (model_q.size() < CAPACITY)) begin
        $fatal(1, "%m: s_ready %b with %0d beats held", s_ready, model_q.size());
      end
      if (IS_FIFO && count !== COUNT_W'(model_q.size())) begin
        $fatal(1, "%m: count %0d with %0d beats held", count, model_q.size());
      end

      if (m_valid && m_ready) begin
        if (m_data !== model_q[0]) begin
          $fatal(1, "%m: m_data %h, expected %h", m_data, model_q[0]);
        end
        void'(model_q.pop_front());
        transfers++;
      end
      if (s_valid && s_ready) begin
        model_q.push_back(s_data);
      end
      if (model_q.size() == CAPACITY) begin
        full_hits++;
      end

      if (!s_valid || s_ready) begin
        s_valid <= chance(valid_pct);
        s_data  <= random_word();
      end
    end
    m_ready <= chance(ready_pct);
  end

endmodule
