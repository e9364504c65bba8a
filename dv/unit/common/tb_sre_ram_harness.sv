// =============================================================================
// tb_sre_ram_harness.sv : random reads and writes against an array model
// =============================================================================
`include "sre_defs.vh"

module tb_sre_ram_harness #(
    parameter int          DEPTH             = 16,
    parameter int          WIDTH             = 32,
    parameter int          REGISTERED_INPUTS = 0,
    parameter int          RANDOM_CYCLES     = 20000,
    parameter int unsigned SEED              = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   reads_checked,
    output int   rows_missed,
    output int   raw_distance1,
    output int   raw_distance2,
    output int   collisions
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ROWS = (DEPTH + 127) / 128;
  localparam int WORDS = (WIDTH + 31) / 32;
  localparam int LATENCY =
      (REGISTERED_INPUTS != 0) ? `SRE_RAM_RD_LATENCY_REGISTERED : `SRE_RAM_RD_LATENCY;

  // Traffic mix in percent
  localparam int READ_PCT = 70;
  localparam int WRITE_PCT = 60;
  localparam int DISTANCE1_PCT = 20;
  localparam int DISTANCE2_PCT = 15;
  localparam int COLLISION_PCT = 5;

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
      .DEPTH            (DEPTH),
      .WIDTH            (WIDTH),
      .REGISTERED_INPUTS(REGISTERED_INPUTS)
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
  // A write that meets a reset edge is dropped by the registered variant. The
  // plain variant may or may not perform it, so its data is kept as a second
  // value that a read of the address may also return.
  logic [ WIDTH-1:0] model_mem         [int];
  logic [ WIDTH-1:0] model_alt         [int];
  logic              pipe_valid        [LATENCY];
  logic              pipe_check        [LATENCY];
  logic [ WIDTH-1:0] pipe_data         [LATENCY];
  logic              pipe_alt_valid    [LATENCY];
  logic [ WIDTH-1:0] pipe_alt_data     [LATENCY];
  logic              last_valid;
  logic [ WIDTH-1:0] last_data;
  bit                row_seen          [   ROWS];
  int                fill_addr;
  int                random_count;
  int                reset_edges;

  // Writes of the last two edges, newest first
  logic              history_wr_en     [      2];
  logic [ADDR_W-1:0] history_wr_addr   [      2];
  logic              history_wr_changed[      2];

  // Addresses written at a reset edge, read back first after the reset
  logic [ADDR_W-1:0] probe_addr        [      $];

  initial begin
    int unsigned seed_offset;
    seed_offset = 0;
    void'($value$plusargs("seed=%d", seed_offset));
    rng_state = SEED * 32'h85EB_CA6B + seed_offset;
    if (rng_state == 0) rng_state = 32'h8765_4321;
    rd_en         = 1'b0;
    rd_addr       = '0;
    wr_en         = 1'b0;
    wr_addr       = '0;
    wr_data       = '0;
    done          = 1'b0;
    reads_checked = 0;
    raw_distance1 = 0;
    raw_distance2 = 0;
    collisions    = 0;
    rows_missed   = ROWS;
    last_valid    = 1'b0;
    last_data     = '0;
    fill_addr     = 0;
    random_count  = 0;
    reset_edges   = 0;
    for (int i = 0; i < LATENCY; i++) begin
      pipe_valid[i]     = 1'b0;
      pipe_check[i]     = 1'b0;
      pipe_data[i]      = '0;
      pipe_alt_valid[i] = 1'b0;
      pipe_alt_data[i]  = '0;
    end
    for (int i = 0; i < 2; i++) begin
      history_wr_en[i]      = 1'b0;
      history_wr_addr[i]    = '0;
      history_wr_changed[i] = 1'b0;
    end
  end

  function automatic bit pipe_empty();
    for (int i = 0; i < LATENCY; i++) begin
      if (pipe_valid[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    logic              next_rd_en;
    logic [ADDR_W-1:0] next_rd_addr;
    logic              next_wr_en;
    logic [ADDR_W-1:0] next_wr_addr;
    logic              wr_changed;
    int                pick;

    // A read sampled before reset can still land at the first reset edge, so
    // rd_data is taken as the reference at the second. Reads presented in
    // reset are dropped, and rd_data must hold until the next read result.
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
      for (int i = 0; i < 2; i++) begin
        history_wr_en[i] = 1'b0;
      end

      // Write sampled at a reset edge
      if (wr_en) begin
        if (!model_mem.exists(int'(wr_addr))) begin
          // the fill write of this address is repeated after the reset
          fill_addr = int'(wr_addr);
        end else begin
          if (REGISTERED_INPUTS == 0) begin
            if (model_alt.exists(int'(wr_addr))) begin
              $fatal(1, "%m: second write at a reset edge to address %0d", wr_addr);
            end
            model_alt[int'(wr_addr)] = wr_data;
          end
          probe_addr.push_back(wr_addr);
        end
      end

      // Keep presenting traffic, so the first cycle after reset has an access
      next_rd_en   = 1'b0;
      next_rd_addr = rd_addr;
      next_wr_en   = 1'b0;
      next_wr_addr = wr_addr;
      if (fill_addr > 0 && !done) begin
        next_rd_en   = 1'b1;
        next_rd_addr = random_addr(fill_addr);
        next_wr_addr = random_addr(fill_addr);
        next_wr_en   = !model_alt.exists(int'(next_wr_addr)) && next_wr_addr != next_rd_addr;
      end
      rd_en   <= next_rd_en;
      rd_addr <= next_rd_addr;
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
    end else begin
      reset_edges = 0;

      // Result due from the read sampled LATENCY edges ago, else held data
      if (pipe_valid[LATENCY-1]) begin
        if (pipe_check[LATENCY-1] && rd_data !== pipe_data[LATENCY-1] &&
            !(pipe_alt_valid[LATENCY-1] && rd_data === pipe_alt_data[LATENCY-1])) begin
          $fatal(1, "%m: rd_data %h, expected %h", rd_data, pipe_data[LATENCY-1]);
        end
        if (pipe_check[LATENCY-1]) reads_checked++;
        last_valid = 1'b1;
        last_data  = rd_data;
      end else if (last_valid && rd_data !== last_data) begin
        $fatal(1, "%m: rd_data %h not held at %h", rd_data, last_data);
      end

      for (int i = LATENCY - 1; i > 0; i--) begin
        pipe_valid[i]     = pipe_valid[i-1];
        pipe_check[i]     = pipe_check[i-1];
        pipe_data[i]      = pipe_data[i-1];
        pipe_alt_valid[i] = pipe_alt_valid[i-1];
        pipe_alt_data[i]  = pipe_alt_data[i-1];
      end
      pipe_valid[0]     = rd_en;
      pipe_check[0]     = 1'b0;
      pipe_data[0]      = '0;
      pipe_alt_valid[0] = 1'b0;
      pipe_alt_data[0]  = '0;

      // A read sees every write of an earlier edge. Its result is undefined
      // when a write of the same address is sampled with it.
      if (rd_en && wr_en && rd_addr == wr_addr) begin
        collisions++;
      end else if (rd_en) begin
        if (!model_mem.exists(int'(rd_addr))) begin
          $fatal(1, "%m: read of unwritten address %0d", rd_addr);
        end
        pipe_check[0] = 1'b1;
        pipe_data[0]  = model_mem[int'(rd_addr)];
        if (model_alt.exists(int'(rd_addr))) begin
          pipe_alt_valid[0] = 1'b1;
          pipe_alt_data[0]  = model_alt[int'(rd_addr)];
        end
        row_seen[int'(rd_addr)/128] = 1'b1;
        if (history_wr_en[0] && history_wr_addr[0] == rd_addr) begin
          if (history_wr_changed[0]) raw_distance1++;
        end else if (history_wr_en[1] && history_wr_addr[1] == rd_addr) begin
          if (history_wr_changed[1]) raw_distance2++;
        end
      end

      wr_changed = 1'b0;
      if (wr_en) begin
        wr_changed = !model_mem.exists(int'(wr_addr)) || model_mem[int'(wr_addr)] !== wr_data;
        model_mem[int'(wr_addr)] = wr_data;
        model_alt.delete(int'(wr_addr));
      end
      history_wr_en[1]      = history_wr_en[0];
      history_wr_addr[1]    = history_wr_addr[0];
      history_wr_changed[1] = history_wr_changed[0];
      history_wr_en[0]      = wr_en;
      history_wr_addr[0]    = wr_addr;
      history_wr_changed[0] = wr_changed;

      // Next request
      next_rd_en            = 1'b0;
      next_rd_addr          = rd_addr;
      next_wr_en            = 1'b0;
      next_wr_addr          = wr_addr;
      if (fill_addr < DEPTH) begin
        next_wr_en   = 1'b1;
        next_wr_addr = ADDR_W'(fill_addr);
        if (fill_addr > 0) begin
          next_rd_en   = chance(50);
          next_rd_addr = random_addr(fill_addr);
        end
        fill_addr++;
      end else if (random_count < RANDOM_CYCLES) begin
        next_rd_en = chance(READ_PCT);
        next_wr_en = chance(WRITE_PCT);
        pick       = int'(next_random() % 100);
        if (pick < DISTANCE1_PCT && history_wr_en[0]) begin
          next_rd_addr = history_wr_addr[0];
        end else if (pick < DISTANCE1_PCT + DISTANCE2_PCT && history_wr_en[1]) begin
          next_rd_addr = history_wr_addr[1];
        end else begin
          next_rd_addr = random_addr(DEPTH);
        end
        next_wr_addr = chance(20) ? rd_addr : random_addr(DEPTH);
        if (next_rd_en && next_wr_en && chance(COLLISION_PCT)) begin
          next_wr_addr = next_rd_addr;
        end else if (next_rd_en && next_wr_en && next_rd_addr == next_wr_addr) begin
          next_wr_addr = ADDR_W'((int'(next_wr_addr) + 1) % DEPTH);
        end
        random_count++;
      end else if (pipe_empty() && probe_addr.size() == 0 && !done) begin
        rows_missed = 0;
        for (int row = 0; row < ROWS; row++) begin
          if (!row_seen[row]) rows_missed++;
        end
        done <= 1'b1;
      end

      // Read back what met the reset, clear of any write in the same cycle
      if (probe_addr.size() != 0) begin
        next_rd_en   = 1'b1;
        next_rd_addr = probe_addr.pop_front();
        if (next_wr_en && next_wr_addr == next_rd_addr) begin
          next_wr_addr = ADDR_W'((int'(next_wr_addr) + 1) % DEPTH);
        end
      end

      rd_en   <= next_rd_en;
      rd_addr <= next_rd_addr;
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
    end
  end

endmodule
