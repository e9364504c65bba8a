// =============================================================================
// tb_sre_common.sv : unit test of the FIFO, skid buffer and RAM wrapper
// =============================================================================
`include "sre_defs.vh"

module tb_sre_common;

  localparam int PHASE_CYCLES = 3000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MIN_TRANSFERS = 8000;
  localparam int STREAMS = 4;
  localparam int RAMS = 11;
  localparam int MIN_RAM_READS = 10000;
  localparam int MIN_RAW_READS = 100;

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
  int raw_distance1[RAMS];
  int raw_distance2[RAMS];
  int collisions[RAMS];

  tb_sre_ram_harness #(
      .DEPTH            (16),
      .WIDTH            (32),
      .REGISTERED_INPUTS(0),
      .SEED             (21)
  ) u_ram_flops (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[0]),
      .reads_checked(reads_checked[0]),
      .rows_missed  (rows_missed[0]),
      .raw_distance1(raw_distance1[0]),
      .raw_distance2(raw_distance2[0]),
      .collisions   (collisions[0])
  );

  tb_sre_ram_harness #(
      .DEPTH            (256),
      .WIDTH            (100),
      .REGISTERED_INPUTS(0),
      .SEED             (22)
  ) u_ram_256x100 (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[1]),
      .reads_checked(reads_checked[1]),
      .rows_missed  (rows_missed[1]),
      .raw_distance1(raw_distance1[1]),
      .raw_distance2(raw_distance2[1]),
      .collisions   (collisions[1])
  );

  tb_sre_ram_harness #(
      .DEPTH            (`SRE_LIGHT_DEPTH(`SRE_LIGHT_COUNTERS)),
      .WIDTH            (`SRE_LIGHT_WORD_W),
      .REGISTERED_INPUTS(0),
      .SEED             (23)
  ) u_ram_light (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[2]),
      .reads_checked(reads_checked[2]),
      .rows_missed  (rows_missed[2]),
      .raw_distance1(raw_distance1[2]),
      .raw_distance2(raw_distance2[2]),
      .collisions   (collisions[2])
  );

  tb_sre_ram_harness #(
      .DEPTH            (`SRE_HEAVY_DEPTH),
      .WIDTH            (`SRE_BUCKET_W),
      .REGISTERED_INPUTS(0),
      .SEED             (24)
  ) u_ram_heavy (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[3]),
      .reads_checked(reads_checked[3]),
      .rows_missed  (rows_missed[3]),
      .raw_distance1(raw_distance1[3]),
      .raw_distance2(raw_distance2[3]),
      .collisions   (collisions[3])
  );

  // a reduced heavy sub-table, tiled but shallower than one tile
  tb_sre_ram_harness #(
      .DEPTH            (32),
      .WIDTH            (`SRE_BUCKET_W),
      .REGISTERED_INPUTS(0),
      .SEED             (25)
  ) u_ram_heavy_short (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[4]),
      .reads_checked(reads_checked[4]),
      .rows_missed  (rows_missed[4]),
      .raw_distance1(raw_distance1[4]),
      .raw_distance2(raw_distance2[4]),
      .collisions   (collisions[4])
  );

  // ---------------------------------------------------------------------------
  // Registered RAM configurations
  // ---------------------------------------------------------------------------
  tb_sre_ram_harness #(
      .DEPTH            (16),
      .WIDTH            (32),
      .REGISTERED_INPUTS(1),
      .SEED             (31)
  ) u_ram_flops_registered (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[5]),
      .reads_checked(reads_checked[5]),
      .rows_missed  (rows_missed[5]),
      .raw_distance1(raw_distance1[5]),
      .raw_distance2(raw_distance2[5]),
      .collisions   (collisions[5])
  );

  tb_sre_ram_harness #(
      .DEPTH            (128),
      .WIDTH            (64),
      .REGISTERED_INPUTS(1),
      .SEED             (32)
  ) u_ram_128x64_registered (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[6]),
      .reads_checked(reads_checked[6]),
      .rows_missed  (rows_missed[6]),
      .raw_distance1(raw_distance1[6]),
      .raw_distance2(raw_distance2[6]),
      .collisions   (collisions[6])
  );

  tb_sre_ram_harness #(
      .DEPTH            (512),
      .WIDTH            (64),
      .REGISTERED_INPUTS(1),
      .SEED             (33)
  ) u_ram_512x64_registered (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[7]),
      .reads_checked(reads_checked[7]),
      .rows_missed  (rows_missed[7]),
      .raw_distance1(raw_distance1[7]),
      .raw_distance2(raw_distance2[7]),
      .collisions   (collisions[7])
  );

  tb_sre_ram_harness #(
      .DEPTH            (512),
      .WIDTH            (100),
      .REGISTERED_INPUTS(1),
      .SEED             (34)
  ) u_ram_512x100_registered (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[8]),
      .reads_checked(reads_checked[8]),
      .rows_missed  (rows_missed[8]),
      .raw_distance1(raw_distance1[8]),
      .raw_distance2(raw_distance2[8]),
      .collisions   (collisions[8])
  );

  tb_sre_ram_harness #(
      .DEPTH            (`SRE_LIGHT_DEPTH(`SRE_LIGHT_COUNTERS)),
      .WIDTH            (`SRE_LIGHT_WORD_W),
      .REGISTERED_INPUTS(1),
      .SEED             (35)
  ) u_ram_light_registered (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[9]),
      .reads_checked(reads_checked[9]),
      .rows_missed  (rows_missed[9]),
      .raw_distance1(raw_distance1[9]),
      .raw_distance2(raw_distance2[9]),
      .collisions   (collisions[9])
  );

  tb_sre_ram_harness #(
      .DEPTH            (32),
      .WIDTH            (`SRE_BUCKET_W),
      .REGISTERED_INPUTS(1),
      .SEED             (36)
  ) u_ram_short_registered (
      .clk          (clk),
      .rst_n        (rst_n),
      .done         (ram_done[10]),
      .reads_checked(reads_checked[10]),
      .rows_missed  (rows_missed[10]),
      .raw_distance1(raw_distance1[10]),
      .raw_distance2(raw_distance2[10]),
      .collisions   (collisions[10])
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
      $display("ram %0d: %0d reads checked, %0d rows unread", ram, reads_checked[ram],
               rows_missed[ram]);
      $display("ram %0d: %0d reads after write at distance 1, %0d at distance 2, %0d collisions",
               ram, raw_distance1[ram], raw_distance2[ram], collisions[ram]);
      if (reads_checked[ram] < MIN_RAM_READS || raw_distance1[ram] < MIN_RAW_READS ||
          raw_distance2[ram] < MIN_RAW_READS || collisions[ram] == 0 || rows_missed[ram] != 0) begin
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
