// =============================================================================
// tb_sre_common.sv : unit test of the FIFO, skid buffer and RAM wrapper
// =============================================================================
`include "sre_defs.vh"

module tb_sre_common;

  localparam int PHASE_CYCLES = 3000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MIN_TRANSFERS = 8000;
  localparam int STREAMS = 4;
  localparam int RAMS = 5;

  // Valid and ready percentages of each traffic phase
  localparam int PHASES = 8;
  localparam int VALID_PCT[PHASES] = '{50, 90, 20, 100, 100, 0, 100, 70};
  localparam int READY_PCT[PHASES] = '{50, 20, 90, 100, 0, 100, 60, 70};

  logic clk;
  logic rst_n;
  int   valid_pct;
  int   ready_pct;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Stream modules
  // ---------------------------------------------------------------------------
  int transfers[STREAMS];
  int full_hits[STREAMS];

  tb_sre_stream_harness #(
      .IS_FIFO(1'b1),
      .WIDTH  (16),
      .DEPTH  (8),
      .SEED   (11)
  ) u_fifo_depth8 (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_pct(valid_pct),
      .ready_pct(ready_pct),
      .transfers(transfers[0]),
      .full_hits(full_hits[0])
  );

  tb_sre_stream_harness #(
      .IS_FIFO(1'b1),
      .WIDTH  (5),
      .DEPTH  (2),
      .SEED   (12)
  ) u_fifo_depth2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_pct(valid_pct),
      .ready_pct(ready_pct),
      .transfers(transfers[1]),
      .full_hits(full_hits[1])
  );

  tb_sre_stream_harness #(
      .IS_FIFO(1'b1),
      .WIDTH  (70),
      .DEPTH  (32),
      .SEED   (13)
  ) u_fifo_depth32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_pct(valid_pct),
      .ready_pct(ready_pct),
      .transfers(transfers[2]),
      .full_hits(full_hits[2])
  );

  tb_sre_stream_harness #(
      .IS_FIFO(1'b0),
      .WIDTH  (`SRE_REC_W),
      .DEPTH  (2),
      .SEED   (14)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_pct(valid_pct),
      .ready_pct(ready_pct),
      .transfers(transfers[3]),
      .full_hits(full_hits[3])
  );

  // ---------------------------------------------------------------------------
  // RAM configurations
  // ---------------------------------------------------------------------------
  logic ram_done[RAMS];
  int reads_checked[RAMS];
  int rows_missed[RAMS];
  int quick_reads[RAMS];

  tb_sre_ram_harness #(
      .DEPTH(16),
      .WIDTH(32),
      .SEED (21)
  ) u_ram_flops (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[0]),
      .reads_checked(reads_checked[0]),
      .rows_missed  (rows_missed[0]),
      .quick_reads  (quick_reads[0])
  );

  tb_sre_ram_harness #(
      .DEPTH(256),
      .WIDTH(100),
      .SEED (22)
  ) u_ram_256x100 (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[1]),
      .reads_checked(reads_checked[1]),
      .rows_missed  (rows_missed[1]),
      .quick_reads  (quick_reads[1])
  );

  tb_sre_ram_harness #(
      .DEPTH(`SRE_LIGHT_DEPTH(`SRE_LIGHT_COUNTERS)),
      .WIDTH(`SRE_LIGHT_WORD_W),
      .SEED (23)
  ) u_ram_light (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[2]),
      .reads_checked(reads_checked[2]),
      .rows_missed  (rows_missed[2]),
      .quick_reads  (quick_reads[2])
  );

  tb_sre_ram_harness #(
      .DEPTH(`SRE_HEAVY_DEPTH),
      .WIDTH(`SRE_BUCKET_W),
      .SEED (24)
  ) u_ram_heavy (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[3]),
      .reads_checked(reads_checked[3]),
      .rows_missed  (rows_missed[3]),
      .quick_reads  (quick_reads[3])
  );

  // a reduced heavy sub-table, tiled but shallower than one tile
  tb_sre_ram_harness #(
      .DEPTH(32),
      .WIDTH(`SRE_BUCKET_W),
      .SEED (25)
  ) u_ram_heavy_short (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[4]),
      .reads_checked(reads_checked[4]),
      .rows_missed  (rows_missed[4]),
      .quick_reads  (quick_reads[4])
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", WATCHDOG_CYCLES);
  end

  // ---------------------------------------------------------------------------
  // Sequence and final checks
  // ---------------------------------------------------------------------------
  initial begin
    int failures;

    rst_n     = 1'b0;
    valid_pct = 0;
    ready_pct = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      valid_pct <= VALID_PCT[phase];
      ready_pct <= READY_PCT[phase];
      repeat (PHASE_CYCLES) @(posedge clk);

      // Reset in mid-traffic, with both stream modules part full
      if (phase == 1) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    for (int ram = 0; ram < RAMS; ram++) begin
      wait (ram_done[ram] === 1'b1);
    end
    repeat (4) @(posedge clk);

    failures = 0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      $display("stream %0d: %0d transfers, %0d cycles full", stream, transfers[stream],
               full_hits[stream]);
      if (transfers[stream] < MIN_TRANSFERS || full_hits[stream] == 0) failures++;
    end
    for (int ram = 0; ram < RAMS; ram++) begin
      $display("ram %0d: %0d reads checked, %0d read after write, %0d rows unread", ram,
               reads_checked[ram], quick_reads[ram], rows_missed[ram]);
      if (reads_checked[ram] < 10000 || quick_reads[ram] == 0 || rows_missed[ram] != 0) begin
        failures++;
      end
    end
    if (failures != 0) begin
      $fatal(1, "%0d coverage goals missed", failures);
    end

    $display("PASS");
    $finish;
  end

endmodule
