// =============================================================================
// tb_sre_epoch.sv : unit test of the epoch manager and CSR block
// =============================================================================
`include "sre_defs.vh"

module tb_sre_epoch;

  localparam int EXPORT_CYCLES = 120;
  localparam int RECORD_DELAY = 4;
  localparam int EVICTION_DELAY = 8;
  localparam int INIT_CYCLES = `SRE_LIGHT_DEPTH;

  // ---------------------------------------------------------------------------
  // Clock, reset and bus
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = !clk;

  logic [        `SRE_CSR_ADDR_W-1:0] s_axil_awaddr = '0;
  logic                               s_axil_awvalid = 1'b0;
  logic                               s_axil_awready;
  logic [                       31:0] s_axil_wdata = '0;
  logic                               s_axil_wvalid = 1'b0;
  logic                               s_axil_wready;
  logic [                        1:0] s_axil_bresp;
  logic                               s_axil_bvalid;
  logic                               s_axil_bready = 1'b0;
  logic [        `SRE_CSR_ADDR_W-1:0] s_axil_araddr = '0;
  logic                               s_axil_arvalid = 1'b0;
  logic                               s_axil_arready;
  logic [                       31:0] s_axil_rdata;
  logic [                        1:0] s_axil_rresp;
  logic                               s_axil_rvalid;
  logic                               s_axil_rready = 1'b0;

  // ---------------------------------------------------------------------------
  // Interconnect, named as at the top level
  // ---------------------------------------------------------------------------
  logic                               init_done;
  logic                               stamp_bank;
  logic [        `SRE_KEY_MODE_W-1:0] stamp_key_mode;
  logic                               stamp_count_mode;
  logic [          `SRE_LAMBDA_W-1:0] stamp_lambda_log2;
  logic                               matrix_load;
  logic                               config_hold;
  logic                               commit;
  logic                               arm_clear;
  logic [           `SRE_EPOCH_W-1:0] epoch_number;
  logic [             `SRE_GEN_W-1:0] generation;
  logic                               swap_pending;
  logic [                       31:0] active_epoch_length;
  logic [`SRE_BANKS*`SRE_EPOCH_W-1:0] bank_epoch;
  logic [  `SRE_BANKS*`SRE_GEN_W-1:0] bank_generation;
  logic [           `SRE_EPOCH_W-1:0] closed_epoch;
  logic [           `SRE_TOTAL_W-1:0] closed_records;
  logic [           `SRE_TOTAL_W-1:0] closed_filtered;
  logic [           `SRE_BYTES_W-1:0] closed_bytes;
  logic                               swap_cmd;
  logic                               armed;
  logic [        `SRE_KEY_MODE_W-1:0] shadow_key_mode;
  logic                               shadow_count_mode;
  logic [          `SRE_LAMBDA_W-1:0] shadow_lambda_log2;
  logic [                       31:0] shadow_epoch_length;
  logic [          `SRE_MATRIX_W-1:0] shadow_matrix;
  logic                               exp_maint_bank = 1'b0;
  logic                               exp_maint_heavy_rd_en = 1'b0;
  logic                               exp_maint_light_rd_en = 1'b0;
  logic [      `SRE_MAINT_ADDR_W-1:0] exp_maint_rd_addr = '0;
  logic                               exp_maint_heavy_wr_en = 1'b0;
  logic                               exp_maint_light_wr_en = 1'b0;
  logic [      `SRE_MAINT_ADDR_W-1:0] exp_maint_wr_addr = '0;
  logic                               maint_bank;
  logic                               maint_all_banks;
  logic                               maint_heavy_rd_en;
  logic                               maint_light_rd_en;
  logic [      `SRE_MAINT_ADDR_W-1:0] maint_rd_addr;
  logic                               maint_heavy_wr_en;
  logic                               maint_light_wr_en;
  logic [      `SRE_MAINT_ADDR_W-1:0] maint_wr_addr;
  logic                               export_start;
  logic                               export_bank;
  logic [           `SRE_EPOCH_W-1:0] export_epoch;
  logic [             `SRE_GEN_W-1:0] export_generation;
  logic [        `SRE_KEY_MODE_W-1:0] export_key_mode;
  logic                               export_count_mode;
  logic [          `SRE_LAMBDA_W-1:0] export_lambda_log2;
  logic [           `SRE_TOTAL_W-1:0] export_records;
  logic [           `SRE_TOTAL_W-1:0] export_filtered;
  logic [           `SRE_BYTES_W-1:0] export_bytes;
  logic [           `SRE_TOTAL_W-1:0] export_evictions;
  logic                               export_done = 1'b0;
  logic                               export_enable;
  logic                               light_enable;
  logic [        `SRE_AXI_ADDR_W-1:0] slot_base;
  logic [                       31:0] slot_stride;
  logic [        `SRE_RING_IDX_W-1:0] ring_count;
  logic [        `SRE_AXI_ADDR_W-1:0] comp_base;
  logic [        `SRE_RING_IDX_W-1:0] consumer_index;
  logic                               ring_reset;
  logic [        `SRE_RING_IDX_W-1:0] producer_index = 16'h0003;
  logic                               export_busy;
  logic                               export_running = 1'b0;
  logic                               busy_override = 1'b0;
  logic                               export_waiting = 1'b0;
  logic                               ev_export_done = 1'b0;
  logic                               ev_data_error = 1'b0;
  logic                               ev_comp_error = 1'b0;
  logic [           `SRE_EPOCH_W-1:0] fail_epoch = 32'h0000_0BAD;
  logic [        `SRE_RING_IDX_W-1:0] fail_slot = 16'h0005;
  logic                               stat_record = 1'b0;
  logic                               stat_filtered = 1'b0;
  logic                               stat_query = 1'b0;
  logic                               stat_bank = 1'b0;
  logic [             `SRE_LEN_W-1:0] stat_length = '0;
  logic                               stat_eviction = 1'b0;
  logic                               stat_vplus_sat = 1'b0;
  logic                               stat_heavy_bank = 1'b0;
  logic                               stat_light_sat = 1'b0;
  logic                               stat_deferred;
  logic                               stat_exported = 1'b0;
  logic                               stat_dropped = 1'b0;
  logic                               stat_export_error = 1'b0;
  logic                               irq;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  sre_epoch u_epoch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .swap_cmd             (swap_cmd),
      .armed                (armed),
      .shadow_key_mode      (shadow_key_mode),
      .shadow_count_mode    (shadow_count_mode),
      .shadow_lambda_log2   (shadow_lambda_log2),
      .shadow_epoch_length  (shadow_epoch_length),
      .init_done            (init_done),
      .stamp_bank           (stamp_bank),
      .stamp_key_mode       (stamp_key_mode),
      .stamp_count_mode     (stamp_count_mode),
      .stamp_lambda_log2    (stamp_lambda_log2),
      .matrix_load          (matrix_load),
      .config_hold          (config_hold),
      .commit               (commit),
      .arm_clear            (arm_clear),
      .epoch_number         (epoch_number),
      .generation           (generation),
      .swap_pending         (swap_pending),
      .active_epoch_length  (active_epoch_length),
      .bank_epoch           (bank_epoch),
      .bank_generation      (bank_generation),
      .stat_record          (stat_record),
      .stat_filtered        (stat_filtered),
      .stat_bank            (stat_bank),
      .stat_length          (stat_length),
      .stat_eviction        (stat_eviction),
      .stat_heavy_bank      (stat_heavy_bank),
      .closed_epoch         (closed_epoch),
      .closed_records       (closed_records),
      .closed_filtered      (closed_filtered),
      .closed_bytes         (closed_bytes),
      .stat_deferred        (stat_deferred),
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
      .exp_maint_bank       (exp_maint_bank),
      .exp_maint_heavy_rd_en(exp_maint_heavy_rd_en),
      .exp_maint_light_rd_en(exp_maint_light_rd_en),
      .exp_maint_rd_addr    (exp_maint_rd_addr),
      .exp_maint_heavy_wr_en(exp_maint_heavy_wr_en),
      .exp_maint_light_wr_en(exp_maint_light_wr_en),
      .exp_maint_wr_addr    (exp_maint_wr_addr),
      .maint_bank           (maint_bank),
      .maint_all_banks      (maint_all_banks),
      .maint_heavy_rd_en    (maint_heavy_rd_en),
      .maint_light_rd_en    (maint_light_rd_en),
      .maint_rd_addr        (maint_rd_addr),
      .maint_heavy_wr_en    (maint_heavy_wr_en),
      .maint_light_wr_en    (maint_light_wr_en),
      .maint_wr_addr        (maint_wr_addr)
  );

  sre_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (3'b000),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (4'hF),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (3'b000),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .swap_cmd           (swap_cmd),
      .armed              (armed),
      .shadow_key_mode    (shadow_key_mode),
      .shadow_count_mode  (shadow_count_mode),
      .shadow_lambda_log2 (shadow_lambda_log2),
      .shadow_epoch_length(shadow_epoch_length),
      .shadow_matrix      (shadow_matrix),
      .config_hold        (config_hold),
      .commit             (commit),
      .arm_clear          (arm_clear),
      .init_done          (init_done),
      .active_bank        (stamp_bank),
      .active_key_mode    (stamp_key_mode),
      .active_count_mode  (stamp_count_mode),
      .active_lambda_log2 (stamp_lambda_log2),
      .active_epoch_length(active_epoch_length),
      .epoch_number       (epoch_number),
      .generation         (generation),
      .swap_pending       (swap_pending),
      .closed_epoch       (closed_epoch),
      .closed_records     (closed_records),
      .closed_filtered    (closed_filtered),
      .closed_bytes       (closed_bytes),
      .export_enable      (export_enable),
      .light_enable       (light_enable),
      .slot_base          (slot_base),
      .slot_stride        (slot_stride),
      .ring_count         (ring_count),
      .comp_base          (comp_base),
      .consumer_index     (consumer_index),
      .ring_reset         (ring_reset),
      .producer_index     (producer_index),
      .export_busy        (export_busy),
      .export_waiting     (export_waiting),
      .ev_export_done     (ev_export_done),
      .ev_data_error      (ev_data_error),
      .ev_comp_error      (ev_comp_error),
      .fail_epoch         (fail_epoch),
      .fail_slot          (fail_slot),
      .stat_record        (stat_record),
      .stat_filtered      (stat_filtered),
      .stat_query         (stat_query),
      .stat_eviction      (stat_eviction),
      .stat_vplus_sat     (stat_vplus_sat),
      .stat_light_sat     (stat_light_sat),
      .stat_deferred      (stat_deferred),
      .stat_exported      (stat_exported),
      .stat_dropped       (stat_dropped),
      .stat_export_error  (stat_export_error),
      .irq                (irq)
  );

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  task automatic expect_eq(string what, longint unsigned got, longint unsigned want);
    checks++;
    if (got !== want) begin
      errors++;
      $display("FAIL %s: got 0x%0h, expected 0x%0h (t=%0t)", what, got, want, $time);
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    s_axil_awaddr  <= addr;
    s_axil_wdata   <= data;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    do @(posedge clk); while (!s_axil_awready);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    expect_eq($sformatf("bresp of write 0x%03h", addr), resp, `SRE_RESP_OKAY);
  endtask

  task automatic write_err(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    expect_eq($sformatf("SLVERR on write 0x%03h", addr), resp, `SRE_RESP_SLVERR);
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    expect_eq($sformatf("rresp of read 0x%03h", addr), resp, `SRE_RESP_OKAY);
    expect_eq($sformatf("read 0x%03h", addr), data, want);
  endtask

  task automatic read_err(input logic [11:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    expect_eq($sformatf("SLVERR on read 0x%03h", addr), resp, `SRE_RESP_SLVERR);
  endtask

  task automatic read_value(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    expect_eq($sformatf("rresp of read 0x%03h", addr), resp, `SRE_RESP_OKAY);
  endtask

  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Export unit model
  // ---------------------------------------------------------------------------
  // Holds the bank for EXPORT_CYCLES, sweeps a few maintenance writes of it,
  // and reports export_done with the export-done cause.
  assign export_busy = export_running || busy_override;

  int export_timer = 0;
  int exports_started = 0;
  int export_delay = EXPORT_CYCLES;
  int drops = 0;
  int exports_finished = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      export_timer          <= 0;
      export_running        <= 1'b0;
      export_done           <= 1'b0;
      ev_export_done        <= 1'b0;
      stat_exported         <= 1'b0;
      stat_dropped          <= 1'b0;
      exp_maint_light_wr_en <= 1'b0;
      exp_maint_heavy_wr_en <= 1'b0;
      exp_maint_light_rd_en <= 1'b0;
    end else begin
      export_done           <= 1'b0;
      ev_export_done        <= 1'b0;
      stat_exported         <= 1'b0;
      stat_dropped          <= 1'b0;
      exp_maint_light_wr_en <= 1'b0;
      exp_maint_heavy_wr_en <= 1'b0;
      exp_maint_light_rd_en <= 1'b0;
      if (export_start) begin
        export_running  <= 1'b1;
        export_timer    <= export_delay;
        exp_maint_bank  <= export_bank;
        exports_started <= exports_started + 1;
        stat_exported   <= export_enable;
        stat_dropped    <= !export_enable;
        drops           <= drops + int'(!export_enable);
      end else if (export_running) begin
        exp_maint_light_rd_en <= 1'b1;
        exp_maint_light_wr_en <= 1'b1;
        exp_maint_heavy_wr_en <= (export_timer % 2) == 0;
        exp_maint_rd_addr     <= 13'(export_timer);
        exp_maint_wr_addr     <= 13'(export_timer + 3);
        if (export_timer == 1) begin
          export_running   <= 1'b0;
          export_done      <= 1'b1;
          exports_finished <= exports_finished + 1;
          ev_export_done   <= export_enable;
        end
        export_timer <= export_timer - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics source and per-epoch totals
  // ---------------------------------------------------------------------------
  // Record pulses name the bank stamped RECORD_DELAY cycles earlier and
  // evictions the bank stamped EVICTION_DELAY cycles earlier, so pulses of the
  // closed epoch still arrive after its commit.
  bit                     traffic = 1'b0;
  logic                   stamp_history     [EVICTION_DELAY:1];
  logic            [31:0] epoch_history     [EVICTION_DELAY:1];
  longint unsigned        total_records                  [int];
  longint unsigned        total_filtered                 [int];
  longint unsigned        total_bytes                    [int];
  longint unsigned        total_evictions                [int];
  longint unsigned        all_records = 0;
  longint unsigned        all_filtered = 0;
  longint unsigned        all_evictions = 0;
  int                     record_epoch;
  int                     eviction_epoch;

  always @(posedge clk) begin
    stamp_history[1] <= stamp_bank;
    epoch_history[1] <= epoch_number;
    for (int i = 2; i <= EVICTION_DELAY; i++) begin
      stamp_history[i] <= stamp_history[i-1];
      epoch_history[i] <= epoch_history[i-1];
    end
  end

  always @(posedge clk) begin
    stat_record   <= 1'b0;
    stat_filtered <= 1'b0;
    stat_eviction <= 1'b0;
    if (rst_n && traffic && init_done) begin
      if ($urandom_range(3) != 0) begin
        automatic bit filtered = ($urandom_range(7) == 0);
        automatic logic [15:0] length = 16'($urandom_range(1500, 40));
        record_epoch = int'(epoch_history[RECORD_DELAY]);
        stat_record   <= 1'b1;
        stat_filtered <= filtered;
        stat_bank     <= stamp_history[RECORD_DELAY];
        stat_length   <= length;
        total_records[record_epoch]++;
        all_records++;
        if (filtered) begin
          total_filtered[record_epoch]++;
          all_filtered++;
        end else begin
          total_bytes[record_epoch] += length;
        end
      end
      if ($urandom_range(5) == 0) begin
        eviction_epoch = int'(epoch_history[EVICTION_DELAY]);
        stat_eviction   <= 1'b1;
        stat_heavy_bank <= stamp_history[EVICTION_DELAY];
        total_evictions[eviction_epoch]++;
        all_evictions++;
      end
    end
  end

  // export hand-over checked against the totals of its epoch
  always @(posedge clk) begin
    if (rst_n && export_start) begin
      automatic int e = int'(export_epoch);
      expect_eq($sformatf("export_records of epoch %0d", e), export_records, total_records[e]);
      expect_eq($sformatf("export_filtered of epoch %0d", e), export_filtered, total_filtered[e]);
      expect_eq($sformatf("export_bytes of epoch %0d", e), export_bytes, total_bytes[e]);
      expect_eq($sformatf("export_evictions of epoch %0d", e), export_evictions,
                total_evictions[e]);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int   commits = 0;
  int   last_commit_cycle = 0;
  int   commit_interval = 0;
  int   cycle = 0;
  int   reset_release_cycle = 0;
  int   init_done_cycle = 0;
  int   matrix_loads = 0;
  int   hold_shadow_accepts = 0;
  int   ring_resets = 0;
  int   hold_shadow_waits = 0;
  int   arm_meets_clear = 0;
  logic init_done_seen = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_release_cycle <= cycle + 1;
      init_done_seen      <= 1'b0;
    end else begin
      if (init_done && !init_done_seen) begin
        init_done_seen  <= 1'b1;
        init_done_cycle <= cycle;
      end
      if (commit) begin
        commits           <= commits + 1;
        commit_interval   <= cycle - last_commit_cycle;
        last_commit_cycle <= cycle;
      end
      if (matrix_load) begin
        matrix_loads <= matrix_loads + 1;
      end
      if (arm_clear && s_axil_awvalid && s_axil_awready && s_axil_awaddr == `SRE_REG_CTRL &&
          s_axil_wdata[`SRE_CTRL_ARM_BIT]) begin
        arm_meets_clear <= arm_meets_clear + 1;
      end
      if (ring_reset) begin
        ring_resets <= ring_resets + 1;
      end
      if (config_hold && s_axil_awvalid && s_axil_awready &&
          (s_axil_awaddr == `SRE_REG_CFG_MODE || s_axil_awaddr == `SRE_REG_CFG_EPOCH_LEN ||
           s_axil_awaddr >= `SRE_REG_MATRIX_BASE)) begin
        hold_shadow_accepts <= hold_shadow_accepts + 1;
      end
      if (config_hold && s_axil_awvalid && s_axil_wvalid && !s_axil_awready &&
          s_axil_awaddr == `SRE_REG_CFG_EPOCH_LEN) begin
        hold_shadow_waits <= hold_shadow_waits + 1;
      end
    end
  end

  task automatic wait_commit();
    int start_count = commits;
    while (commits == start_count) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (export_busy || swap_pending || config_hold || exports_finished < commits) begin
      @(posedge clk);
    end
    cycles(4);
  endtask

  task automatic check_closed(input int e);
    logic [31:0] records;
    // expected totals are taken after the response, once the epoch's last
    // pulses have been counted
    read_value(`SRE_REG_CLOSED_RECORDS, records);
    expect_eq($sformatf("CLOSED_RECORDS of epoch %0d", e), records, 32'(total_records[e]));
    read_expect(`SRE_REG_CLOSED_EPOCH, 32'(e));
    read_expect(`SRE_REG_CLOSED_FILTERED, 32'(total_filtered[e]));
    read_expect(`SRE_REG_CLOSED_BYTES_LO, total_bytes[e][31:0]);
    read_expect(`SRE_REG_CLOSED_BYTES_HI, {16'h0, total_bytes[e][47:32]});
  endtask

  task automatic reset_block();
    rst_n <= 1'b0;
    cycles(4);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  logic [31:0] value;
  logic [31:0] counter_low;
  logic [ 1:0] resp;
  int          deferred_before;
  int          epoch_before;

  initial begin
    // read presented during reset and accepted in the first cycle after it
    s_axil_araddr  <= `SRE_REG_ID;
    s_axil_arvalid <= 1'b1;
    cycles(4);
    expect_eq("arready during reset", s_axil_arready, 1'b0);
    rst_n <= 1'b1;
    @(posedge clk);
    expect_eq("arready in the first cycle after reset", s_axil_arready, 1'b1);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    expect_eq("ID read in the first cycle after reset", s_axil_rdata, `SRE_ID_VALUE);
    s_axil_rready <= 1'b0;

    // reset values
    read_expect(`SRE_REG_VERSION, `SRE_VERSION_VALUE);
    read_expect(`SRE_REG_CTRL, 32'h0);
    read_expect(`SRE_REG_STATUS, 32'h0);
    read_expect(`SRE_REG_EPOCH, 32'h0);
    read_expect(`SRE_REG_CFG_MODE, 32'h30);
    read_expect(`SRE_REG_ACT_MODE, 32'h30);
    read_expect(`SRE_REG_CFG_EPOCH_LEN, 32'h0);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h0);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_RECORDS, 32'h0);
    read_expect(`SRE_REG_MATRIX_LAST, 32'h0);
    read_expect(`SRE_REG_SLOT_BASE_LO, 32'h0);
    read_expect(`SRE_REG_SLOT_BASE_HI, 32'h0);
    read_expect(`SRE_REG_SLOT_STRIDE, 32'h0);
    read_expect(`SRE_REG_RING_COUNT, 32'h0);
    read_expect(`SRE_REG_COMP_BASE_LO, 32'h0);
    read_expect(`SRE_REG_COMP_BASE_HI, 32'h0);
    read_expect(`SRE_REG_CONSUMER, 32'h0);
    read_expect(`SRE_REG_IRQ_ENABLE, 32'h0);
    read_expect(`SRE_REG_PRODUCER, 32'h3);
    read_expect(`SRE_REG_FAIL_EPOCH, 32'hBAD);
    read_expect(`SRE_REG_FAIL_SLOT, 32'h5);

    // unmapped and read-only addresses
    read_err(12'h030);
    read_err(12'h001);
    read_err(12'h084);
    read_err(12'h150);
    read_err(12'h8C0);
    read_err(12'hFFC);
    write_err(`SRE_REG_ID, 32'h1);
    write_err(`SRE_REG_STATUS, 32'h1);
    write_err(`SRE_REG_EPOCH, 32'h1);
    write_err(`SRE_REG_PRODUCER, 32'h1);
    write_err(`SRE_REG_CNT_BASE, 32'h1);
    write_err(`SRE_REG_CLOSED_RECORDS, 32'h1);
    write_err(12'h3FC, 32'h1);
    write_err(12'h402, 32'h1);
    read_expect(`SRE_REG_STATUS, 32'h0);

    // lambda clamp and mode layout
    write_ok(`SRE_REG_CFG_MODE, 32'h0000_0000);
    read_expect(`SRE_REG_CFG_MODE, 32'h10);
    write_ok(`SRE_REG_CFG_MODE, 32'hFFFF_FF77);
    read_expect(`SRE_REG_CFG_MODE, 32'h57);
    write_ok(`SRE_REG_CFG_MODE, 32'h0000_0036);
    read_expect(`SRE_REG_CFG_MODE, 32'h36);

    // matrix words land at column c, word w
    write_ok(`SRE_REG_MATRIX_BASE, 32'hA5A5_0001);
    write_ok(`SRE_REG_MATRIX_BASE + 16 * 44 + 4 * 2, 32'h1234_5678);
    write_ok(`SRE_REG_MATRIX_LAST, 32'hDEAD_BEEF);
    read_expect(`SRE_REG_MATRIX_BASE, 32'hA5A5_0001);
    read_expect(`SRE_REG_MATRIX_BASE + 16 * 44 + 4 * 2, 32'h1234_5678);
    read_expect(`SRE_REG_MATRIX_LAST, 32'hDEAD_BEEF);
    expect_eq("shadow_matrix column 0 word 0", shadow_matrix[31:0], 32'hA5A5_0001);
    expect_eq("shadow_matrix column 44 word 2", shadow_matrix[128*44+64+:32], 32'h1234_5678);
    expect_eq("shadow_matrix column 75 word 3", shadow_matrix[128*75+96+:32], 32'hDEAD_BEEF);

    // swap command during initialization waits and is counted once
    expect_eq("init_done before the sweep", init_done, 1'b0);
    write_ok(`SRE_REG_CTRL, 32'h1);
    cycles(2);
    read_expect(`SRE_REG_STATUS, 32'h4);
    write_ok(`SRE_REG_CTRL, 32'h1);
    wait_commit();
    expect_eq("init_done cycle after reset", init_done_cycle - reset_release_cycle, INIT_CYCLES);
    expect_eq("commit right after initialization", last_commit_cycle - init_done_cycle, 2);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, 32'h1);
    read_expect(`SRE_REG_EPOCH, 32'h1);
    while (!export_busy) @(posedge clk);
    read_expect(`SRE_REG_STATUS, 32'h0000_000B);
    wait_idle();
    read_expect(`SRE_REG_STATUS, 32'h0000_0003);

    // arming: a shadow write clears the bit, an armed commit loads the set
    write_ok(`SRE_REG_CTRL, 32'h2);
    read_expect(`SRE_REG_STATUS, 32'h13);
    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd0);
    read_expect(`SRE_REG_STATUS, 32'h03);
    read_expect(`SRE_REG_CTRL, 32'h0);
    write_ok(`SRE_REG_CFG_MODE, 32'h0000_0025);
    write_ok(`SRE_REG_CTRL, 32'h2);
    read_expect(`SRE_REG_CTRL, 32'h2);
    traffic = 1'b1;
    write_ok(`SRE_REG_CTRL, 32'h1);
    wait_commit();
    expect_eq("matrix loads after armed commit", matrix_loads, 1);
    expect_eq("hash matrix word after armed commit", shadow_matrix[128*75+96+:32], 32'hDEAD_BEEF);
    check_closed(1);
    read_expect(`SRE_REG_ACT_MODE, 32'h25);
    read_expect(`SRE_REG_STATUS, 32'h0001_0009);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h1);
    wait_idle();

    // deferral: requests behind a busy bank wait, and only the first counts
    export_delay = 400;
    write_ok(`SRE_REG_CTRL, 32'h1);
    wait_commit();
    read_value(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, value);
    deferred_before = int'(value);
    read_value(`SRE_REG_EPOCH, value);
    epoch_before = int'(value);
    cycles(20);
    write_ok(`SRE_REG_CTRL, 32'h1);
    read_expect(`SRE_REG_STATUS, 32'h0001_000F);
    write_ok(`SRE_REG_CTRL, 32'h1);
    write_ok(`SRE_REG_CTRL, 32'h1);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, 32'(deferred_before + 1));
    read_expect(`SRE_REG_EPOCH, 32'(epoch_before));
    wait_commit();
    expect_eq("deferred swap commits once the bank is free", export_busy, 1'b0);
    check_closed(epoch_before);
    wait_idle();
    read_expect(`SRE_REG_EPOCH, 32'(epoch_before + 1));
    export_delay = EXPORT_CYCLES;

    // timer swaps every L + 2 cycles while the export keeps up
    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd300);
    write_ok(`SRE_REG_CTRL, 32'h2);
    write_ok(`SRE_REG_CTRL, 32'h1);
    wait_commit();
    read_expect(`SRE_REG_ACT_EPOCH_LEN, 32'd300);
    wait_commit();
    wait_commit();
    expect_eq("timer commit interval", commit_interval, 302);
    read_value(`SRE_REG_EPOCH, value);
    check_closed(int'(value) - 1);

    // a shadow write aimed at the commit cycle waits for config_hold to fall
    while ((cycle - last_commit_cycle) != 300) @(posedge clk);
    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd0);
    expect_eq("shadow writes accepted during config_hold", hold_shadow_accepts, 0);
    expect_eq("shadow write held back by config_hold", hold_shadow_waits, 2);
    write_ok(`SRE_REG_CTRL, 32'h2);

    // a command swap decided in the cycle of the timer request absorbs it
    read_value(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, value);
    deferred_before = int'(value);
    epoch_before = commits;
    while ((cycle - last_commit_cycle) != 297) @(posedge clk);
    write_ok(`SRE_REG_CTRL, 32'h1);
    wait_commit();
    expect_eq("commit of the command swap", commit_interval, 301);
    wait_idle();
    expect_eq("commits for the command and timer request", commits, epoch_before + 1);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, 32'(deferred_before));
    read_expect(`SRE_REG_ACT_EPOCH_LEN, 32'd0);
    epoch_before = commits;
    cycles(700);
    expect_eq("no timer commit after the timer is off", commits, epoch_before);

    // interrupt: enable, raise, clear
    write_ok(`SRE_REG_IRQ_STATUS, 32'hF);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h0);
    write_ok(`SRE_REG_IRQ_ENABLE, 32'h3);
    expect_eq("irq low with nothing pending", irq, 1'b0);
    write_ok(`SRE_REG_CTRL, 32'h4);
    write_ok(`SRE_REG_CTRL, 32'h5);
    wait_commit();
    cycles(3);
    expect_eq("irq after epoch_closed", irq, 1'b1);
    read_expect(`SRE_REG_IRQ_PENDING, 32'h1);
    wait_idle();
    read_expect(`SRE_REG_IRQ_STATUS, 32'h3);
    write_ok(`SRE_REG_IRQ_STATUS, 32'h1);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h2);
    write_ok(`SRE_REG_IRQ_STATUS, 32'h2);
    cycles(2);
    expect_eq("irq after clearing", irq, 1'b0);
    write_ok(`SRE_REG_IRQ_ENABLE, 32'h0);
    write_ok(`SRE_REG_CTRL, 32'h0);

    // an arm write in the commit cycle of an armed swap keeps the bit set
    write_ok(`SRE_REG_CTRL, 32'h2);
    read_value(`SRE_REG_STATUS, value);
    epoch_before = int'(value[31:16]);
    write_ok(`SRE_REG_CTRL, 32'h1);
    cycles(1);
    write_ok(`SRE_REG_CTRL, 32'h2);
    expect_eq("arm write met arm_clear", arm_meets_clear, 1);
    read_value(`SRE_REG_STATUS, value);
    expect_eq("generation after armed commit", value[31:16], epoch_before + 1);
    expect_eq("arm bit kept by a write in the commit cycle", value[4], 1'b1);
    wait_idle();

    // ring registers: writable only while export is off and idle
    write_ok(`SRE_REG_SLOT_BASE_LO, 32'h1234_5FFF);
    read_expect(`SRE_REG_SLOT_BASE_LO, 32'h1234_5000);
    write_ok(`SRE_REG_SLOT_BASE_HI, 32'h0000_0001);
    write_ok(`SRE_REG_SLOT_STRIDE, 32'h0006_1234);
    read_expect(`SRE_REG_SLOT_STRIDE, 32'h0006_1000);
    write_ok(`SRE_REG_COMP_BASE_LO, 32'h8000_007F);
    read_expect(`SRE_REG_COMP_BASE_LO, 32'h8000_0040);
    expect_eq("slot_base", slot_base, 64'h0000_0001_1234_5000);
    expect_eq("comp_base", comp_base, 64'h0000_0000_8000_0040);
    write_ok(`SRE_REG_RING_COUNT, 32'h0000_0004);
    cycles(1);
    expect_eq("ring_reset pulses", ring_resets, 2);
    write_ok(`SRE_REG_CONSUMER, 32'h3);
    read_expect(`SRE_REG_CONSUMER, 32'h3);
    write_err(`SRE_REG_CONSUMER, 32'h4);
    write_err(`SRE_REG_CONSUMER, 32'h1_0001);
    read_expect(`SRE_REG_CONSUMER, 32'h3);
    write_ok(`SRE_REG_RING_COUNT, 32'h0000_0008);
    read_expect(`SRE_REG_CONSUMER, 32'h0);
    write_ok(`SRE_REG_CTRL, 32'hC);
    read_expect(`SRE_REG_CTRL, 32'hE);
    write_err(`SRE_REG_RING_COUNT, 32'h0000_0002);
    write_err(`SRE_REG_SLOT_BASE_LO, 32'h0);
    read_expect(`SRE_REG_RING_COUNT, 32'h8);
    read_expect(`SRE_REG_SLOT_BASE_LO, 32'h1234_5000);
    write_ok(`SRE_REG_CONSUMER, 32'h7);
    write_ok(`SRE_REG_CTRL, 32'h0);
    busy_override <= 1'b1;
    cycles(1);
    write_err(`SRE_REG_COMP_BASE_HI, 32'h5);
    busy_override <= 1'b0;
    cycles(1);
    write_ok(`SRE_REG_COMP_BASE_HI, 32'h5);
    read_expect(`SRE_REG_COMP_BASE_HI, 32'h5);

    // counters: the low word read latches the high word of the same counter
    traffic = 1'b0;
    cycles(4);
    @(negedge clk);
    u_csr.counter_reg[`SRE_CNT_QUERIES*48+:48] = 48'h0002_FFFF_FFF0;
    u_csr.counter_reg[`SRE_CNT_DROPPED*48+32+:16] = 16'h0007;
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_QUERIES, 32'hFFFF_FFF0);
    repeat (32) begin
      stat_query <= 1'b1;
      @(posedge clk);
    end
    stat_query <= 1'b0;
    cycles(2);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DROPPED + 4, 32'h0);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_QUERIES + 4, 32'h2);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_QUERIES, 32'h0000_0010);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_QUERIES + 4, 32'h3);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_RECORDS, 32'(all_records));
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_FILTERED, 32'(all_filtered));
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_EVICTIONS, 32'(all_evictions));
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DROPPED, 32'(drops));
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DROPPED + 4, 32'h7);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_EXPORTED, 32'(exports_started - drops));
    expect_eq("one epoch exported", exports_started - drops, 1);

    // reset in mid-traffic with an export running, then a swap written in the
    // first cycle after reset waits for the new initialization
    traffic = 1'b1;
    write_ok(`SRE_REG_CTRL, 32'h1);
    wait_commit();
    cycles(30);
    rst_n <= 1'b0;
    cycles(3);
    s_axil_awaddr  <= `SRE_REG_CTRL;
    s_axil_wdata   <= 32'h1;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    @(posedge clk);
    expect_eq("awready during reset", s_axil_awready, 1'b0);
    rst_n <= 1'b1;
    @(posedge clk);
    expect_eq("awready in the first cycle after reset", s_axil_awready, 1'b1);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    expect_eq("bresp of the first write after reset", s_axil_bresp, `SRE_RESP_OKAY);
    s_axil_bready <= 1'b0;
    read_expect(`SRE_REG_STATUS, 32'h4);
    read_expect(`SRE_REG_EPOCH, 32'h0);
    read_expect(`SRE_REG_CFG_MODE, 32'h30);
    read_expect(`SRE_REG_MATRIX_LAST, 32'h0);
    read_expect(`SRE_REG_CLOSED_RECORDS, 32'h0);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, 32'h1);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_RECORDS, 32'h0);
    total_records.delete();
    total_filtered.delete();
    total_bytes.delete();
    total_evictions.delete();
    wait_commit();
    expect_eq("init_done cycle after the second reset", init_done_cycle - reset_release_cycle,
              INIT_CYCLES);
    traffic = 1'b0;
    cycles(40);
    check_closed(0);

    $display("tb_sre_epoch: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks < 100) begin
      $fatal(1, "tb_sre_epoch FAILED");
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "tb_sre_epoch: time-out");
  end

endmodule
