// =============================================================================
// tb_sre_ram_harness.sv : random reads and writes against an array model
// =============================================================================
`include "sre_defs.vh"

module tb_sre_ram_harness #(
    parameter int          DEPTH         = 16,
    parameter int          WIDTH         = 32,
    parameter int          RANDOM_CYCLES = 20000,
    parameter int unsigned SEED          = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   reads_checked,
    output int   rows_missed,
    output int   quick_reads
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ROWS = (DEPTH + 127) / 128;
  localparam int WORDS = (WIDTH + 31) / 32;
  localparam int LATENCY = `SRE_RAM_RD_LATENCY;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  sre_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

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

  function automatic logic [ADDR_W-1:0] random_addr(int limit);
    return ADDR_W'(next_random() % limit);
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] wide;
    for (int i = 0; i < WORDS; i++) begin
      wide[i*32+:32] = next_random();
    end
    return wide[WIDTH-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Array model and read pipeline
  // ---------------------------------------------------------------------------
  logic [ WIDTH-1:0] model_mem        [int];
  logic              pipe_valid       [LATENCY];
  logic [ WIDTH-1:0] pipe_data        [LATENCY];
  logic              last_valid;
  logic [ WIDTH-1:0] last_data;
  bit                row_seen         [   ROWS];
  int                fill_addr;
  int                random_count;
  logic [ADDR_W-1:0] previous_wr_addr;
  logic              previous_wr_en;
  int                reset_edges;

  initial begin
    int unsigned seed_offset;
    seed_offset = 0;
    void'($value$plusargs("seed=%d", seed_offset));
    rng_state = SEED * 32'h85EB_CA6B + seed_offset;
    if (rng_state == 0) rng_state = 32'h8765_4321;
    rd_en            = 1'b0;
    rd_addr          = '0;
    wr_en            = 1'b0;
    wr_addr          = '0;
    wr_data          = '0;
    done             = 1'b0;
    reads_checked    = 0;
    quick_reads      = 0;
    rows_missed      = ROWS;
    last_valid       = 1'b0;
    last_data        = '0;
    fill_addr        = 0;
    random_count     = 0;
    previous_wr_addr = '0;
    previous_wr_en   = 1'b0;
    reset_edges      = 0;
    for (int i = 0; i < LATENCY; i++) begin
      pipe_valid[i] = 1'b0;
      pipe_data[i]  = '0;
    end
  end

  always @(posedge clk) begin
    logic              next_rd_en;
    logic [ADDR_W-1:0] next_rd_addr;
    logic              next_wr_en;
    logic [ADDR_W-1:0] next_wr_addr;

    // A read sampled before reset still lands at the first reset edge. Any
    // later read is dropped, so rd_data must hold from the second reset edge
    // until the next read result, which needs the read-valid flop reset.
    if (!rst_n) begin
      if (reset_edges < 2) begin
        last_valid = 1'b1;
        last_data  = rd_data;
      end else if (rd_data !== last_data) begin
        $fatal(1, "%m: rd_data %h changed in reset from %h", rd_data, last_data);
      end
      reset_edges++;
      for (int i = 0; i < LATENCY; i++) begin
        pipe_valid[i] = 1'b0;
      end
      if (wr_en) begin
        model_mem[int'(wr_addr)] = wr_data;
      end
      rd_en <= 1'b0;
      wr_en <= 1'b0;
    end else begin
      reset_edges = 0;

      // Result due from the read sampled LATENCY edges ago, else held data
      if (pipe_valid[LATENCY-1]) begin
        if (rd_data !== pipe_data[LATENCY-1]) begin
          $fatal(1, "%m: rd_data %h, expected %h", rd_data, pipe_data[LATENCY-1]);
        end
        reads_checked++;
        last_valid = 1'b1;
        last_data  = pipe_data[LATENCY-1];
      end else if (last_valid && rd_data !== last_data) begin
        $fatal(1, "%m: rd_data %h not held at %h", rd_data, last_data);
      end

      for (int i = LATENCY - 1; i > 0; i--) begin
        pipe_valid[i] = pipe_valid[i-1];
        pipe_data[i]  = pipe_data[i-1];
      end
      pipe_valid[0] = rd_en;
      pipe_data[0]  = '0;

      // Reads of this edge see every earlier write
      if (rd_en) begin
        if (!model_mem.exists(int'(rd_addr))) begin
          $fatal(1, "%m: read of unwritten address %0d", rd_addr);
        end
        pipe_data[0] = model_mem[int'(rd_addr)];
        row_seen[int'(rd_addr)/128] = 1'b1;
        if (previous_wr_en && rd_addr == previous_wr_addr) begin
          quick_reads++;
        end
      end
      if (wr_en) begin
        model_mem[int'(wr_addr)] = wr_data;
      end
      previous_wr_en = wr_en;
      previous_wr_addr = wr_addr;

      // Next request
      next_rd_en = 1'b0;
      next_rd_addr = rd_addr;
      next_wr_en = 1'b0;
      next_wr_addr = wr_addr;
      if (fill_addr < DEPTH) begin
        next_wr_en   = 1'b1;
        next_wr_addr = ADDR_W'(fill_addr);
        if (fill_addr > 0) begin
          next_rd_en   = chance(50);
          next_rd_addr = random_addr(fill_addr);
        end
        fill_addr++;
      end else if (random_count < RANDOM_CYCLES) begin
        next_rd_en   = chance(70);
        next_wr_en   = chance(60);
        next_rd_addr = (wr_en && chance(25)) ? wr_addr : random_addr(DEPTH);
        next_wr_addr = chance(20) ? rd_addr : random_addr(DEPTH);
        if (next_rd_en && next_wr_en && next_rd_addr == next_wr_addr) begin
          next_wr_addr = ADDR_W'((int'(next_wr_addr) + 1) % DEPTH);
        end
        random_count++;
      end else if (!pipe_valid[0] && !pipe_valid[LATENCY-1] && !done) begin
        rows_missed = 0;
        for (int row = 0; row < ROWS; row++) begin
          if (!row_seen[row]) rows_missed++;
        end
        done <= 1'b1;
      end

      rd_en   <= next_rd_en;
      rd_addr <= next_rd_addr;
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
    end
  end

endmodule
