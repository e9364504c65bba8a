// =============================================================================
// tb_sre_export.sv : unit testbench of the export DMA
// =============================================================================
`timescale 1ns / 1ps

module tb_sre_export #(
    parameter int HEAVY_TABLES   = 4,
    parameter int HEAVY_DEPTH    = 2048,
    parameter int LIGHT_COUNTERS = 65536
);

  // ---------------------------------------------------------------------------
  // Layout constants of the specification
  // ---------------------------------------------------------------------------
  localparam int LIGHT_DEPTH = LIGHT_COUNTERS / 8;
  localparam int ADDR_W = $clog2(LIGHT_DEPTH);
  localparam int HEAVY_IDX_W = $clog2(HEAVY_DEPTH);
  localparam int HEAVY_W = 256 * HEAVY_TABLES;
  localparam int ZERO_W = $clog2(LIGHT_COUNTERS) + 1;
  localparam longint HEAVY_AREA = 32 * HEAVY_TABLES * HEAVY_DEPTH;
  localparam int HEAVY_BEATS = 32 * HEAVY_TABLES * HEAVY_DEPTH / 64;
  localparam int LIGHT_BEATS = 2 * LIGHT_COUNTERS / 64;
  localparam int RD_LATENCY = 3;
  localparam int TIMEOUT = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic               export_start;
  logic               export_bank;
  logic [       31:0] export_epoch;
  logic [       15:0] export_generation;
  logic [        1:0] export_key_mode;
  logic               export_count_mode;
  logic [        2:0] export_lambda_log2;
  logic [       31:0] export_records;
  logic [       31:0] export_filtered;
  logic [       47:0] export_bytes;
  logic [       31:0] export_evictions;
  logic               export_done;
  logic               export_enable;
  logic               light_enable;
  logic [       63:0] slot_base;
  logic [       31:0] slot_stride;
  logic [       15:0] ring_count;
  logic [       63:0] comp_base;
  logic [       15:0] consumer_index;
  logic               ring_reset;
  logic [       15:0] producer_index;
  logic               export_busy;
  logic               export_waiting;
  logic               exp_maint_bank;
  logic               exp_maint_heavy_rd_en;
  logic               exp_maint_light_rd_en;
  logic [ ADDR_W-1:0] exp_maint_rd_addr;
  logic               exp_maint_heavy_wr_en;
  logic               exp_maint_light_wr_en;
  logic [ ADDR_W-1:0] exp_maint_wr_addr;
  logic [HEAVY_W-1:0] heavy_maint_rd_data;
  logic [      127:0] light_maint_rd_data;
  logic [       95:0] light_lost0;
  logic [       95:0] light_lost1;
  logic [       95:0] light_rounding;
  logic [        1:0] tally_clear;
  logic [        3:0] m_axi_awid;
  logic [       63:0] m_axi_awaddr;
  logic [        7:0] m_axi_awlen;
  logic [        2:0] m_axi_awsize;
  logic [        1:0] m_axi_awburst;
  logic               m_axi_awlock;
  logic [        3:0] m_axi_awcache;
  logic [        2:0] m_axi_awprot;
  logic               m_axi_awvalid;
  logic               m_axi_awready;
  logic [      511:0] m_axi_wdata;
  logic [       63:0] m_axi_wstrb;
  logic               m_axi_wlast;
  logic               m_axi_wvalid;
  logic               m_axi_wready;
  logic [        3:0] m_axi_bid;
  logic [        1:0] m_axi_bresp;
  logic               m_axi_bvalid;
  logic               m_axi_bready;
  logic               ev_export_done;
  logic               ev_data_error;
  logic               ev_comp_error;
  logic [       31:0] fail_epoch;
  logic [       15:0] fail_slot;
  logic               stat_exported;
  logic               stat_dropped;
  logic               stat_export_error;

  sre_export #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .export_start         (export_start),
      .export_bank          (export_bank),
      .export_epoch         (export_epoch),
      .export_generation    (export_generation),
      .export_key_mode      (export_key_mode),
      .export_count_mode    (export_count_mode),
      .export_lambda_log2   (export_lambda_log2),
      .export_records       (export_records),
      .export_filtered      (export_filtered),
      .export_bytes         (export_bytes),
      .export_evictions     (export_evictions),
      .export_done          (export_done),
      .export_enable        (export_enable),
      .light_enable         (light_enable),
      .slot_base            (slot_base),
      .slot_stride          (slot_stride),
      .ring_count           (ring_count),
      .comp_base            (comp_base),
      .consumer_index       (consumer_index),
      .ring_reset           (ring_reset),
      .producer_index       (producer_index),
      .export_busy          (export_busy),
      .export_waiting       (export_waiting),
      .exp_maint_bank       (exp_maint_bank),
      .exp_maint_heavy_rd_en(exp_maint_heavy_rd_en),
      .exp_maint_light_rd_en(exp_maint_light_rd_en),
      .exp_maint_rd_addr    (exp_maint_rd_addr),
      .exp_maint_heavy_wr_en(exp_maint_heavy_wr_en),
      .exp_maint_light_wr_en(exp_maint_light_wr_en),
      .exp_maint_wr_addr    (exp_maint_wr_addr),
      .heavy_maint_rd_data  (heavy_maint_rd_data),
      .light_maint_rd_data  (light_maint_rd_data),
      .light_lost0          (light_lost0),
      .light_lost1          (light_lost1),
      .light_rounding       (light_rounding),
      .tally_clear          (tally_clear),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .ev_export_done       (ev_export_done),
      .ev_data_error        (ev_data_error),
      .ev_comp_error        (ev_comp_error),
      .fail_epoch           (fail_epoch),
      .fail_slot            (fail_slot),
      .stat_exported        (stat_exported),
      .stat_dropped         (stat_dropped),
      .stat_export_error    (stat_export_error)
  );

  // ---------------------------------------------------------------------------
  // Fake bank behind the maintenance channel
  // ---------------------------------------------------------------------------
  logic [      255:0] heavy_mem       [         2] [HEAVY_TABLES][HEAVY_DEPTH];
  logic [       63:0] light_mem       [         2] [           2][LIGHT_DEPTH];
  logic [       47:0] lost0_tally     [         2];
  logic [       47:0] lost1_tally     [         2];
  logic [       47:0] rounding_tally  [         2];

  logic [HEAVY_W-1:0] heavy_pipe      [RD_LATENCY];
  logic [      127:0] light_pipe      [RD_LATENCY];
  logic               heavy_pipe_valid[RD_LATENCY];
  logic               light_pipe_valid[RD_LATENCY];

  // Outside its one valid cycle the read data is noise, so a capture in the
  // wrong cycle shows up as a data mismatch.
  always @(posedge clk) begin
    logic [HEAVY_W-1:0] heavy_word;
    logic [      127:0] light_word;
    for (int t = 0; t < HEAVY_TABLES; t++) begin
      heavy_word[256*t+:256] = heavy_mem[exp_maint_bank][t][exp_maint_rd_addr[HEAVY_IDX_W-1:0]];
    end
    light_word = {
      light_mem[exp_maint_bank][1][exp_maint_rd_addr],
      light_mem[exp_maint_bank][0][exp_maint_rd_addr]
    };
    heavy_pipe[0] <= heavy_word;
    light_pipe[0] <= light_word;
    heavy_pipe_valid[0] <= rst_n && exp_maint_heavy_rd_en;
    light_pipe_valid[0] <= rst_n && exp_maint_light_rd_en;
    for (int s = 1; s < RD_LATENCY; s++) begin
      heavy_pipe[s] <= heavy_pipe[s-1];
      light_pipe[s] <= light_pipe[s-1];
      heavy_pipe_valid[s] <= heavy_pipe_valid[s-1];
      light_pipe_valid[s] <= light_pipe_valid[s-1];
    end
    if (rst_n && exp_maint_heavy_wr_en) begin
      for (int t = 0; t < HEAVY_TABLES; t++) begin
        heavy_mem[exp_maint_bank][t][exp_maint_wr_addr[HEAVY_IDX_W-1:0]] <= '0;
      end
    end
    if (rst_n && exp_maint_light_wr_en) begin
      light_mem[exp_maint_bank][0][exp_maint_wr_addr] <= '0;
      light_mem[exp_maint_bank][1][exp_maint_wr_addr] <= '0;
    end
    for (int b = 0; b < 2; b++) begin
      if (rst_n && tally_clear[b]) begin
        lost0_tally[b]    <= '0;
        lost1_tally[b]    <= '0;
        rounding_tally[b] <= '0;
      end
    end
  end

  always_comb begin
    heavy_maint_rd_data = heavy_pipe_valid[RD_LATENCY-1] ? heavy_pipe[RD_LATENCY-1] :
        {(HEAVY_W / 32) {$urandom()}};
    light_maint_rd_data = light_pipe_valid[RD_LATENCY-1] ? light_pipe[RD_LATENCY-1] :
        {4{$urandom()}};
  end

  assign light_lost0    = {lost0_tally[1], lost0_tally[0]};
  assign light_lost1    = {lost1_tally[1], lost1_tally[0]};
  assign light_rounding = {rounding_tally[1], rounding_tally[0]};

  // ---------------------------------------------------------------------------
  // AXI4 memory
  // ---------------------------------------------------------------------------
  int unsigned             aw_ready_pct = 100;
  int unsigned             w_ready_pct = 100;
  int unsigned             b_delay_max = 0;
  int unsigned             b_delay_min = 0;
  int unsigned             data_error_pct = 0;
  logic                    comp_error_next = 1'b0;
  logic                    ready_masks_on = 1'b0;
  logic            [ 15:0] aw_ready_mask = '1;
  logic            [ 15:0] w_ready_mask = '1;
  int unsigned             burst_faults;

  logic            [511:0] host_mem               [longint unsigned];
  int unsigned             host_writes            [longint unsigned];
  longint unsigned         error_beats            [$];
  int unsigned             data_errors_sent;
  int unsigned             errors_sent;
  int unsigned             beats_written;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
  } aw_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } b_t;

  aw_t            aw_q[$];
  logic   [512:0] w_q [$];
  b_t             b_q [$];
  longint         now;

  function automatic logic [1:0] error_resp();
    return ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      now           <= 0;
    end else begin
      now <= now + 1;
      if (ready_masks_on) begin
        m_axi_awready <= aw_ready_mask[4'(now % 15)];
        m_axi_wready  <= w_ready_mask[4'(now)];
      end else begin
        m_axi_awready <= $urandom_range(99) < aw_ready_pct;
        m_axi_wready  <= $urandom_range(99) < w_ready_pct;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_q.push_back('{addr: m_axi_awaddr, len: 32'(m_axi_awlen) + 1});
        if (m_axi_awaddr[5:0] != 0 || 32'(m_axi_awlen) + 1 > 64 ||
            32'(m_axi_awaddr[11:0]) + 64 * (32'(m_axi_awlen) + 1) > 4096) begin
          burst_faults++;
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_q.push_back({m_axi_wlast, m_axi_wdata});
      end

      // A burst completes once its address and all of its beats are in
      if (aw_q.size() != 0 && w_q.size() >= aw_q[0].len) begin
        aw_t burst;
        logic comp;
        logic [1:0] resp;
        burst = aw_q.pop_front();
        comp  = burst.addr >= (comp_base & ~64'h3F) && burst.addr < (comp_base & ~64'h3F) + 64 * 65536 &&
            burst.len == 1;
        resp = 2'b00;
        if (comp && comp_error_next) begin
          resp = error_resp();
          comp_error_next = 1'b0;
        end else if (!comp && $urandom_range(99) < data_error_pct) begin
          resp = error_resp();
          data_errors_sent++;
        end
        if (resp != 2'b00) begin
          errors_sent++;
        end
        for (int i = 0; i < burst.len; i++) begin
          logic [512:0] beat;
          longint unsigned addr;
          beat = w_q.pop_front();
          addr = burst.addr + 64 * i;
          if (resp == 2'b00) begin
            host_mem[addr] = beat[511:0];
          end else begin
            error_beats.push_back(addr);
          end
          host_writes[addr] = host_writes.exists(addr) ? host_writes[addr] + 1 : 1;
          beats_written++;
        end
        b_q.push_back('{resp: resp, due: now + longint'($urandom_range(b_delay_max, b_delay_min))
                      });
      end

      if (!m_axi_bvalid || m_axi_bready) begin
        if (b_q.size() != 0 && b_q[0].due <= now) begin
          b_t b;
          b = b_q.pop_front();
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= b.resp;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

  assign m_axi_bid = 4'd0;

  // ---------------------------------------------------------------------------
  // Writer skid buffers
  // ---------------------------------------------------------------------------
  int unsigned w_skid_drains = 0;
  int unsigned aw_skid_drains = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      w_skid_drains <= w_skid_drains +
          32'(u_dut.u_writer.u_w.skid_valid_reg && m_axi_wvalid && m_axi_wready);
      aw_skid_drains <= aw_skid_drains +
          32'(u_dut.u_writer.u_aw.skid_valid_reg && m_axi_awvalid && m_axi_awready);
    end
  end

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  int unsigned n_done;
  int unsigned n_ev_export_done;
  int unsigned n_ev_data_error;
  int unsigned n_ev_comp_error;
  int unsigned n_exported;
  int unsigned n_dropped;
  int unsigned n_export_error;
  int unsigned n_tally_clear[2];

  always @(posedge clk) begin
    if (rst_n) begin
      n_done           <= n_done + 32'(export_done);
      n_ev_export_done <= n_ev_export_done + 32'(ev_export_done);
      n_ev_data_error  <= n_ev_data_error + 32'(ev_data_error);
      n_ev_comp_error  <= n_ev_comp_error + 32'(ev_comp_error);
      n_exported       <= n_exported + 32'(stat_exported);
      n_dropped        <= n_dropped + 32'(stat_dropped);
      n_export_error   <= n_export_error + 32'(stat_export_error);
      n_tally_clear[0] <= n_tally_clear[0] + 32'(tally_clear[0]);
      n_tally_clear[1] <= n_tally_clear[1] + 32'(tally_clear[1]);
    end
  end

  task automatic clear_counts();
    n_done           = 0;
    n_ev_export_done = 0;
    n_ev_data_error  = 0;
    n_ev_comp_error  = 0;
    n_exported       = 0;
    n_dropped        = 0;
    n_export_error   = 0;
    n_tally_clear[0] = 0;
    n_tally_clear[1] = 0;
    data_errors_sent = 0;
    errors_sent      = 0;
    beats_written    = 0;
    burst_faults     = 0;
    error_beats.delete();
    host_writes.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Bank contents
  // ---------------------------------------------------------------------------
  logic [255:0] heavy_snap[HEAVY_TABLES][HEAVY_DEPTH];
  logic [63:0] light_snap[2][LIGHT_DEPTH];
  logic [255:0] other_heavy_snap[HEAVY_TABLES][HEAVY_DEPTH];
  logic [63:0] other_light_snap[2][LIGHT_DEPTH];
  logic [47:0] lost0_snap;
  logic [47:0] lost1_snap;
  logic [47:0] rounding_snap;

  function automatic logic [63:0] random_light_word(int zero_pct);
    logic [63:0] word;
    for (int i = 0; i < 8; i++) begin
      word[8*i+:8] = ($urandom_range(99) < zero_pct) ? 8'd0 : 8'($urandom_range(255, 1));
    end
    return word;
  endfunction

  task automatic fill_bank(input int bank, input int zero_pct);
    for (int b = 0; b < HEAVY_DEPTH; b++) begin
      for (int t = 0; t < HEAVY_TABLES; t++) begin
        heavy_mem[bank][t][b] = {8{$urandom()}};
        if ($urandom_range(9) == 0) begin
          heavy_mem[bank][t][b] = '0;
        end
      end
    end
    for (int a = 0; a < LIGHT_DEPTH; a++) begin
      light_mem[bank][0][a] = random_light_word(zero_pct);
      light_mem[bank][1][a] = random_light_word(zero_pct);
    end
    lost0_tally[bank]    = 48'({$urandom(), $urandom()});
    lost1_tally[bank]    = 48'({$urandom(), $urandom()});
    rounding_tally[bank] = 48'({$urandom(), $urandom()});
  endtask

  task automatic snapshot(input int bank);
    for (int b = 0; b < HEAVY_DEPTH; b++) begin
      for (int t = 0; t < HEAVY_TABLES; t++) begin
        heavy_snap[t][b]       = heavy_mem[bank][t][b];
        other_heavy_snap[t][b] = heavy_mem[1-bank][t][b];
      end
    end
    for (int a = 0; a < LIGHT_DEPTH; a++) begin
      for (int r = 0; r < 2; r++) begin
        light_snap[r][a]       = light_mem[bank][r][a];
        other_light_snap[r][a] = light_mem[1-bank][r][a];
      end
    end
    lost0_snap    = lost0_tally[bank];
    lost1_snap    = lost1_tally[bank];
    rounding_snap = rounding_tally[bank];
  endtask

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned checks;

  task automatic fail(input string what);
    errors++;
    if (errors < 20) begin
      $display("%0t ERROR %s", $time, what);
    end
  endtask

  function automatic logic is_error_beat(longint unsigned addr);
    foreach (error_beats[i]) begin
      if (error_beats[i] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_beat_half(input longint unsigned byte_addr, input logic [255:0] expected,
                                 input string what);
    longint unsigned beat_addr;
    logic [255:0] seen;
    beat_addr = byte_addr & ~64'h3F;
    checks++;
    if (is_error_beat(beat_addr)) return;
    if (!host_mem.exists(beat_addr)) begin
      fail($sformatf("%s: beat %h never written", what, beat_addr));
      return;
    end
    seen = byte_addr[5] ? host_mem[beat_addr][511:256] : host_mem[beat_addr][255:0];
    if (seen !== expected) begin
      fail($sformatf("%s at %h: got %h expected %h", what, byte_addr, seen, expected));
    end
  endtask

  function automatic int zero_counters(input logic [63:0] word, input logic count_bytes);
    int n = 0;
    if (count_bytes) begin
      for (int i = 0; i < 4; i++) n += (word[16*i+:16] == 16'd0);
    end else begin
      for (int i = 0; i < 8; i++) n += (word[8*i+:8] == 8'd0);
    end
    return n;
  endfunction

  typedef struct {
    logic        bank;
    logic [31:0] epoch;
    logic [15:0] generation;
    logic [1:0]  key_mode;
    logic        count_mode;
    logic [2:0]  lambda_log2;
    logic [31:0] records;
    logic [31:0] filtered;
    logic [47:0] bytes;
    logic [31:0] evictions;
  } handover_t;

  int unsigned model_producer;

  // Slot data and completion record, straight from the layout tables
  task automatic check_export(input handover_t h, input int slot, input logic light,
                              input logic expect_comp_error);
    longint unsigned slot_addr;
    longint unsigned comp_addr;
    logic [511:0] expected;
    int zero0;
    int zero1;
    int expected_beats;

    slot_addr = (slot_base & ~64'hFFF) + longint'(slot) * longint'({32'd0, slot_stride & 32'hFFFF_F000});
    comp_addr = (comp_base & ~64'h3F) + 64 * longint'(slot);

    for (int b = 0; b < HEAVY_DEPTH; b++) begin
      for (int t = 0; t < HEAVY_TABLES; t++) begin
        longint offset;
        offset = longint'(32 * HEAVY_TABLES * b) + longint'(32 * t);
        check_beat_half(slot_addr + offset, heavy_snap[t][b], $sformatf("heavy b%0d t%0d", b, t));
      end
    end
    if (light) begin
      for (int k = 0; k < LIGHT_DEPTH / 8; k++) begin
        for (int r = 0; r < 2; r++) begin
          logic [511:0] beat;
          longint offset;
          offset = HEAVY_AREA + longint'(128 * k) + longint'(64 * r);
          for (int i = 0; i < 8; i++) beat[64*i+:64] = light_snap[r][8*k+i];
          check_beat_half(slot_addr + offset, beat[255:0], $sformatf("light k%0d r%0d", k, r));
          check_beat_half(slot_addr + offset + 32, beat[511:256], $sformatf("light k%0d r%0d", k, r
                          ));
        end
      end
    end

    zero0 = 0;
    zero1 = 0;
    for (int a = 0; a < LIGHT_DEPTH; a++) begin
      zero0 += zero_counters(light_snap[0][a], h.count_mode);
      zero1 += zero_counters(light_snap[1][a], h.count_mode);
    end

    expected             = '0;
    expected[31:0]       = h.epoch;
    expected[47:32]      = h.generation;
    expected[49:48]      = h.key_mode;
    expected[50]         = h.count_mode;
    expected[53:51]      = h.lambda_log2;
    expected[56]         = light;
    expected[57]         = data_errors_sent != 0;
    expected[64+:ZERO_W] = ZERO_W'(zero0);
    expected[96+:ZERO_W] = ZERO_W'(zero1);
    expected[159:128]    = h.records;
    expected[191:160]    = h.filtered;
    expected[223:192]    = h.evictions;
    expected[303:256]    = h.bytes;
    expected[367:320]    = lost0_snap;
    expected[431:384]    = lost1_snap;
    expected[495:448]    = rounding_snap;
    checks++;
    if (expect_comp_error) begin
      if (host_mem.exists(comp_addr) && host_mem[comp_addr][31:0] == h.epoch) begin
        fail("completion record stored despite its error response");
      end
    end else if (!host_mem.exists(comp_addr)) begin
      fail($sformatf("completion record at %h never written", comp_addr));
    end else if (host_mem[comp_addr] !== expected) begin
      fail($sformatf(
           "completion record at %h\n  got      %h\n  expected %h",
           comp_addr,
           host_mem[comp_addr],
           expected
           ));
    end

    expected_beats = HEAVY_BEATS + (light ? LIGHT_BEATS : 0) + 1;
    checks++;
    if (beats_written != expected_beats) begin
      fail($sformatf("%0d beats written, expected %0d", beats_written, expected_beats));
    end
    if (burst_faults != 0) begin
      fail($sformatf("%0d bursts unaligned, over 64 beats or across 4 KiB", burst_faults));
    end
    foreach (host_writes[a]) begin
      if (host_writes[a] != 1) begin
        fail($sformatf("beat %h written %0d times", a, host_writes[a]));
      end
    end
    checks++;
    if (n_ev_data_error != data_errors_sent || n_export_error != errors_sent) begin
      fail($sformatf(
           "error events %0d/%0d, expected %0d/%0d",
           n_ev_data_error,
           n_export_error,
           data_errors_sent,
           errors_sent
           ));
    end
  endtask

  task automatic check_cleared(input handover_t h);
    int dirty = 0;
    int touched = 0;
    for (int b = 0; b < HEAVY_DEPTH; b++) begin
      for (int t = 0; t < HEAVY_TABLES; t++) begin
        dirty += (heavy_mem[h.bank][t][b] != '0);
        touched += (heavy_mem[1-h.bank][t][b] !== other_heavy_snap[t][b]);
      end
    end
    for (int a = 0; a < LIGHT_DEPTH; a++) begin
      for (int r = 0; r < 2; r++) begin
        dirty += (light_mem[h.bank][r][a] != '0);
        touched += (light_mem[1-h.bank][r][a] !== other_light_snap[r][a]);
      end
    end
    checks++;
    if (dirty != 0) fail($sformatf("%0d words of bank %0d not cleared", dirty, h.bank));
    if (touched != 0) fail($sformatf("%0d words of the other bank changed", touched));
    if (lost0_tally[h.bank] != 0 || lost1_tally[h.bank] != 0 || rounding_tally[h.bank] != 0)
      fail("tallies not cleared");
    if (n_tally_clear[h.bank] != 1 || n_tally_clear[1-h.bank] != 0)
      fail($sformatf("tally clears %0d/%0d", n_tally_clear[0], n_tally_clear[1]));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned epoch_counter;

  function automatic handover_t random_handover(input int bank);
    handover_t h;
    h.bank        = bank[0];
    h.epoch       = epoch_counter++;
    h.generation  = 16'($urandom());
    h.key_mode    = 2'($urandom());
    h.count_mode  = 1'($urandom());
    h.lambda_log2 = 3'($urandom_range(5, 1));
    h.records     = $urandom();
    h.filtered    = $urandom();
    h.bytes       = 48'({$urandom(), $urandom()});
    h.evictions   = $urandom();
    return h;
  endfunction

  task automatic pulse_start(input handover_t h);
    export_start       <= 1'b1;
    export_bank        <= h.bank;
    export_epoch       <= h.epoch;
    export_generation  <= h.generation;
    export_key_mode    <= h.key_mode;
    export_count_mode  <= h.count_mode;
    export_lambda_log2 <= h.lambda_log2;
    export_records     <= h.records;
    export_filtered    <= h.filtered;
    export_bytes       <= h.bytes;
    export_evictions   <= h.evictions;
    @(posedge clk);
    export_start      <= 1'b0;
    export_bank       <= 1'($urandom());
    export_epoch      <= $urandom();
    export_count_mode <= 1'($urandom());
    export_records    <= $urandom();
    export_bytes      <= 48'({$urandom(), $urandom()});
  endtask

  task automatic wait_done(output int cycles);
    cycles = 0;
    while (!export_done) begin
      @(posedge clk);
      cycles++;
      if (cycles > TIMEOUT) begin
        fail("export_done timeout");
        $fatal(1, "FAIL");
      end
    end
  endtask

  // One hand-over from start to done, then all checks
  task automatic run_export(input int bank, input logic light, input logic comp_err,
                            output int cycles);
    handover_t h;
    int slot;
    fill_bank(bank, 40);
    fill_bank(1 - bank, 40);
    snapshot(bank);
    clear_counts();
    h = random_handover(bank);
    light_enable <= light;
    comp_error_next = comp_err;
    slot            = model_producer;
    @(posedge clk);
    pulse_start(h);
    wait_done(cycles);
    light_enable <= 1'($urandom());
    repeat (4) @(posedge clk);
    check_export(h, slot, light, comp_err);
    check_cleared(h);
    if (comp_err) begin
      if (n_ev_comp_error != 1 || n_ev_export_done != 0) fail("completion error events");
      if (fail_epoch != h.epoch || fail_slot != 16'(slot)) fail("failed completion registers");
    end else begin
      model_producer = (model_producer + 1) % 32'(ring_count);
      if (n_ev_export_done != 1 || n_ev_comp_error != 0) fail("export done events");
    end
    if (producer_index != 16'(model_producer)) begin
      fail($sformatf("producer %0d, expected %0d", producer_index, model_producer));
    end
    if (n_exported != 1 || n_dropped != 0 || n_done != 1) begin
      fail($sformatf("stats exported %0d dropped %0d done %0d", n_exported, n_dropped, n_done));
    end
  endtask

  task automatic run_drop(input int bank, input logic via_wait, output int cycles);
    handover_t h;
    fill_bank(bank, 40);
    fill_bank(1 - bank, 40);
    snapshot(bank);
    clear_counts();
    h = random_handover(bank);
    @(posedge clk);
    if (via_wait) begin
      consumer_index <= 16'((model_producer + 1) % 32'(ring_count));
      export_enable  <= 1'b1;
      @(posedge clk);
      pulse_start(h);
      repeat (200) @(posedge clk);
      checks++;
      if (!export_waiting || !export_busy) fail("ring full did not hold the export");
      if (beats_written != 0 || m_axi_awvalid) fail("memory written while waiting");
      export_enable <= 1'b0;
    end else begin
      export_enable <= 1'b0;
      @(posedge clk);
      pulse_start(h);
    end
    wait_done(cycles);
    repeat (4) @(posedge clk);
    check_cleared(h);
    checks++;
    if (beats_written != 0) fail("a dropped epoch wrote memory");
    if (n_dropped != 1 || n_exported != 0 || n_done != 1) fail("drop statistics");
    if (producer_index != 16'(model_producer)) fail("producer moved on a drop");
    export_enable  <= 1'b1;
    consumer_index <= 16'((model_producer + 32'(ring_count) - 1) % 32'(ring_count));
  endtask

  task automatic configure_ring(input int count);
    slot_base <= {$urandom(), $urandom()} & ~64'hFFF & 64'h0000_FFFF_FFFF_FFFF;
    slot_stride <= 32'h0006_0000 + ($urandom_range(3) << 12) + 32'($urandom_range(4095));
    ring_count <= 16'(count);
    comp_base <= ({$urandom(), $urandom()} & 64'h0000_FFFF_FFFF_FFFF) | 64'h7FFF_0000_0000_0000;
    consumer_index <= 16'(count - 1);
    ring_reset <= 1'b1;
    @(posedge clk);
    ring_reset <= 1'b0;
    model_producer = 0;
    @(posedge clk);
  endtask

  task automatic free_all_slots();
    consumer_index <= 16'((model_producer + 32'(ring_count) - 1) % 32'(ring_count));
    @(posedge clk);
  endtask

  task automatic set_memory(input int aw_pct, input int w_pct, input int b_delay,
                            input int err_pct);
    aw_ready_pct   = aw_pct;
    w_ready_pct    = w_pct;
    b_delay_max    = b_delay;
    data_error_pct = err_pct;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int cycles;
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors         = 0;
    checks         = 0;
    epoch_counter  = 100;
    export_start   = 1'b0;
    export_enable  = 1'b1;
    light_enable   = 1'b1;
    ring_reset     = 1'b0;
    slot_base      = '0;
    slot_stride    = '0;
    ring_count     = '0;
    comp_base      = '0;
    consumer_index = '0;
    for (int b = 0; b < 2; b++) begin
      lost0_tally[b]    = '0;
      lost1_tally[b]    = '0;
      rounding_tally[b] = '0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    configure_ring(3);

    // Zero-latency memory, light area on, for the duration figure
    set_memory(100, 100, 0, 0);
    run_export(0, 1'b1, 1'b0, cycles);
    $display("export with light area, zero-latency memory: %0d cycles", cycles);
    free_all_slots();
    run_export(1, 1'b0, 1'b0, cycles);
    $display("export without light area, zero-latency memory: %0d cycles", cycles);
    free_all_slots();

    // Random ready and response delays, through a ring wrap
    set_memory(70, 80, 40, 0);
    for (int i = 0; i < 4; i++) begin
      run_export(i % 2, 1'($urandom()), 1'b0, cycles);
      $display("export %0d with backpressure: %0d cycles", i, cycles);
      free_all_slots();
    end

    // W accepted on two cycles in five, so the sweep must pause on credits
    set_memory(50, 40, 60, 0);
    run_export(0, 1'b1, 1'b0, cycles);
    $display("export with 40%% W acceptance: %0d cycles", cycles);
    free_all_slots();

    // W accepted on one cycle in ten, so every stream buffer fills up
    set_memory(100, 10, 0, 0);
    run_export(1, 1'b1, 1'b0, cycles);
    $display("export with 10%% W acceptance: %0d cycles", cycles);
    free_all_slots();

    // Every response 100 cycles after its burst, for the minimum epoch length
    set_memory(100, 100, 100, 0);
    b_delay_min = 100;
    run_export(1, 1'b1, 1'b0, cycles);
    $display("export with 100-cycle responses: %0d cycles", cycles);
    b_delay_min = 0;
    free_all_slots();

    // 800-cycle responses fill the outstanding-burst limit
    set_memory(100, 100, 800, 0);
    b_delay_min = 800;
    run_export(0, 1'b1, 1'b0, cycles);
    $display("export with 800-cycle responses: %0d cycles", cycles);
    b_delay_min = 0;
    free_all_slots();

    // Data burst errors still finish the export and advance the ring
    set_memory(80, 90, 10, 5);
    run_export(0, 1'b1, 1'b0, cycles);
    $display("export with data errors: %0d cycles", cycles);
    free_all_slots();

    // A failed completion write keeps the producer, the next export reuses it
    set_memory(90, 90, 5, 0);
    run_export(1, 1'b1, 1'b1, cycles);
    free_all_slots();
    run_export(0, 1'b1, 1'b0, cycles);
    free_all_slots();

    // Drops: export disabled, and disabled while waiting for a slot
    run_drop(1, 1'b0, cycles);
    $display("drop: %0d cycles", cycles);
    run_drop(0, 1'b1, cycles);

    // A full ring holds the export until a slot is freed
    begin
      handover_t h;
      int slot;
      fill_bank(0, 30);
      fill_bank(1, 30);
      snapshot(1);
      clear_counts();
      h = random_handover(1);
      consumer_index <= 16'((model_producer + 1) % 32'(ring_count));
      light_enable   <= 1'b1;
      @(posedge clk);
      pulse_start(h);
      repeat (300) @(posedge clk);
      checks++;
      if (!export_waiting || beats_written != 0) fail("full ring did not hold the export");
      slot = model_producer;
      free_all_slots();
      wait_done(cycles);
      repeat (4) @(posedge clk);
      check_export(h, slot, 1'b1, 1'b0);
      check_cleared(h);
      model_producer = (model_producer + 1) % 32'(ring_count);
      if (producer_index != 16'(model_producer)) fail("producer after waiting export");
      free_all_slots();
    end

    // Reset in the middle of an export, then a full export from a fresh ring
    begin
      handover_t h;
      fill_bank(0, 40);
      h = random_handover(0);
      set_memory(80, 80, 20, 0);
      pulse_start(h);
      repeat (LIGHT_DEPTH * 3 / 8 + $urandom_range(LIGHT_DEPTH / 16)) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      checks++;
      if (producer_index != 0 || export_busy || m_axi_awvalid || m_axi_wvalid)
        fail("state after reset");
      model_producer = 0;
      configure_ring(4);
      run_export(0, 1'b1, 1'b0, cycles);
      $display("export after mid-export reset: %0d cycles", cycles);
      free_all_slots();
    end

    // A new ring while the producer is not at zero, then one more wrap
    set_memory(100, 100, 0, 0);
    run_export(1, 1'b1, 1'b0, cycles);
    free_all_slots();
    checks++;
    if (producer_index == 0) fail("producer did not move before the ring reset");
    configure_ring(5);
    if (producer_index != 0) fail("ring reset did not clear the producer");
    for (int i = 0; i < 3; i++) begin
      run_export(i % 2, 1'b1, 1'b0, cycles);
      free_all_slots();
    end

    // One WREADY low cycle in four while W streams leaves the next beat in
    // the skid register, and it drains in the following cycle. AWREADY low
    // for seven cycles in fifteen does the same to the burst issued second.
    // The heavy bursts come every 16 cycles, so a 15-cycle pattern is used to
    // let its low phase drift across every burst phase.
    begin
      int unsigned w_before;
      int unsigned aw_before;
      w_before  = w_skid_drains;
      aw_before = aw_skid_drains;
      set_memory(100, 100, 0, 0);
      w_ready_mask   = 16'b0111_0111_0111_0111;
      aw_ready_mask  = 16'b0000_0000_1111_1111;
      ready_masks_on = 1'b1;
      run_export(0, 1'b1, 1'b0, cycles);
      ready_masks_on = 1'b0;
      $display(
          "export with patterned ready: %0d cycles, skid drained while full %0d times on W, %0d on AW",
          cycles, w_skid_drains - w_before, aw_skid_drains - aw_before);
      // A slot of a few beats can slip through the pattern unstalled
      if (HEAVY_BEATS >= 64) begin
        checks++;
        if (w_skid_drains == w_before) fail("W skid buffer never drained while full");
        if (aw_skid_drains == aw_before) fail("AW skid buffer never drained while full");
      end
      free_all_slots();
    end

    $display("writer skid buffers drained while full: %0d times on W, %0d on AW in the whole test",
             w_skid_drains, aw_skid_drains);
    $display("tb_sre_export: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
