// =============================================================================
// tb_sre_epoch.sv : unit test of the epoch manager, CSR and matrices
// =============================================================================
`include "sre_defs.vh"

module tb_sre_epoch #(
    parameter int HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter int HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter int LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
);

  // ---------------------------------------------------------------------------
  // Sizes and timing constants
  // ---------------------------------------------------------------------------
  localparam int EXPORT_CYCLES = 120;
  localparam int RECORD_DELAY = 4;
  localparam int EVICTION_DELAY = 8;
  localparam int DRAIN = 16;
  localparam int INIT_CYCLES = LIGHT_COUNTERS / 8;
  localparam int MAINT_W = $clog2(LIGHT_COUNTERS / 8);
  localparam int HASH_COLUMNS = HEAVY_TABLES * $clog2(HEAVY_DEPTH) + 2 * $clog2(LIGHT_COUNTERS);
  localparam int MATRIX_WORDS = 4 * HASH_COLUMNS;
  localparam int MATRIX_W = 32 * MATRIX_WORDS;
  localparam logic [11:0] MATRIX_FIRST = 12'h400;
  localparam logic [11:0] MATRIX_LAST = 12'(32'h400 + 4 * (MATRIX_WORDS - 1));
  localparam logic [31:0] GEOMETRY = {
    8'h00, 8'($clog2(LIGHT_COUNTERS)), 8'($clog2(HEAVY_DEPTH)), 8'(HEAVY_TABLES)
  };
  localparam bit DEFAULT_SIZE = HEAVY_TABLES == 4 && HEAVY_DEPTH == 2048 && LIGHT_COUNTERS == 65536;
  localparam bit SMALL_SIZE = HEAVY_TABLES == 2 && HEAVY_DEPTH == 128 && LIGHT_COUNTERS == 1024;

  localparam logic [31:0] CTRL_SWAP = 32'h1;
  localparam logic [31:0] CTRL_ARM = 32'h2;

  // ---------------------------------------------------------------------------
  // Clock, reset and bus
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1.302 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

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
  logic                               matrix_write;
  logic [    `SRE_MATRIX_INDEX_W-1:0] matrix_write_index;
  logic [                       31:0] matrix_write_data;
  logic [    `SRE_MATRIX_INDEX_W-1:0] matrix_read_index;
  logic [                       31:0] matrix_read_data;
  logic                               exp_maint_bank = 1'b0;
  logic                               exp_maint_heavy_rd_en = 1'b0;
  logic                               exp_maint_light_rd_en = 1'b0;
  logic [                MAINT_W-1:0] exp_maint_rd_addr = '0;
  logic                               exp_maint_heavy_wr_en = 1'b0;
  logic                               exp_maint_light_wr_en = 1'b0;
  logic [                MAINT_W-1:0] exp_maint_wr_addr = '0;
  logic                               maint_bank;
  logic                               maint_all_banks;
  logic                               maint_heavy_rd_en;
  logic                               maint_light_rd_en;
  logic [                MAINT_W-1:0] maint_rd_addr;
  logic                               maint_heavy_wr_en;
  logic                               maint_light_wr_en;
  logic [                MAINT_W-1:0] maint_wr_addr;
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
  sre_epoch #(
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_epoch (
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

  sre_csr #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_csr (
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
      .matrix_write       (matrix_write),
      .matrix_write_index (matrix_write_index),
      .matrix_write_data  (matrix_write_data),
      .matrix_read_index  (matrix_read_index),
      .matrix_read_data   (matrix_read_data),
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

  // The hash unit holds the matrices. No operations are sent to it here.
  sre_hash #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_hash (
      .clk               (clk),
      .rst_n             (rst_n),
      .matrix_write      (matrix_write),
      .matrix_write_index(matrix_write_index),
      .matrix_write_data (matrix_write_data),
      .matrix_read_index (matrix_read_index),
      .matrix_read_data  (matrix_read_data),
      .matrix_load       (matrix_load),
      .op_valid          (1'b0),
      .op_query          (1'b0),
      .op_bank           (1'b0),
      .op_key            ('0),
      .op_count_mode     (1'b0),
      .op_lambda_log2    ('0),
      .op_increment      ('0),
      .op_units          ('0),
      .op_tag            ('0),
      .hs_valid          (),
      .hs_query          (),
      .hs_bank           (),
      .hs_key            (),
      .hs_count_mode     (),
      .hs_lambda_log2    (),
      .hs_increment      (),
      .hs_units          (),
      .hs_tag            (),
      .hs_heavy_index    (),
      .hs_light_index    ()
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
      if (errors <= 40) begin
        $display("FAIL %s: got 0x%0h, expected 0x%0h (cycle %0d)", what, got, want, cycle);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register map, as specified
  // ---------------------------------------------------------------------------
  function automatic bit is_matrix(logic [11:0] addr);
    return addr[1:0] == 2'b00 && addr >= MATRIX_FIRST && addr <= MATRIX_LAST;
  endfunction

  function automatic bit is_shadow(logic [11:0] addr);
    return addr == `SRE_REG_CFG_MODE || addr == `SRE_REG_CFG_EPOCH_LEN || is_matrix(addr);
  endfunction

  function automatic bit is_closed(logic [11:0] addr);
    return addr inside {12'h070, 12'h074, 12'h078, 12'h07C, 12'h080};
  endfunction

  function automatic bit is_counter(logic [11:0] addr);
    return addr[1:0] == 2'b00 && addr >= 12'h100 && addr < 12'h100 + 8 * 10;
  endfunction

  function automatic bit is_ring(logic [11:0] addr);
    return addr inside {12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054};
  endfunction

  function automatic bit is_writable(logic [11:0] addr);
    return addr inside {12'h008, 12'h014, 12'h018, 12'h05C} || is_shadow(addr) || is_ring(addr);
  endfunction

  function automatic bit is_readable(logic [11:0] addr);
    return addr inside {12'h000, 12'h004, 12'h00C, 12'h010, 12'h01C, 12'h028, 12'h02C, 12'h030,
                        12'h058, 12'h060, 12'h064} || is_closed(addr) || is_writable(addr) ||
        is_counter(addr);
  endfunction

  function automatic logic [31:0] mode_value(logic [31:0] data);
    logic [2:0] lambda_log2 = data[6:4];
    if (lambda_log2 < 3'd1) lambda_log2 = 3'd1;
    if (lambda_log2 > 3'd5) lambda_log2 = 3'd5;
    return {25'h0, lambda_log2, 1'b0, data[2:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Access timing and register reference
  // ---------------------------------------------------------------------------
  // Follows the access table of the register specification cycle by cycle.
  // Both halves held from cycle t: the write is carried out in t + 1, unless
  // it is a shadow write and t + 1 is the decide or commit cycle of a swap,
  // and BVALID rises in the cycle after. An address taken in cycle t is read
  // in t + 1 unless it is a CLOSED register within 16 cycles of a commit,
  // and RVALID rises in the cycle after, or two cycles after for a matrix
  // word. A matrix write reaches the hash unit in the cycle after it is
  // carried out and its shadow copy one cycle later.
  // Readies are low in reset and in the first cycle after it, and otherwise
  // high while nothing of their kind is held. Evaluated at the falling edge,
  // once the values of the cycle are stable. Whether a cycle is a decide
  // cycle is known one cycle later, so a write is settled then.
  bit          ref_rst_before = 1'b0;
  bit          ref_aw_held;
  bit          ref_w_held;
  bit          ref_ar_held;
  bit          ref_both_before;
  bit          ref_write_done;
  bit          ref_read_done;
  bit          ref_due_before;
  bit          ref_shadow_before;
  bit          ref_commit_before;
  bit          ref_bvalid;
  bit          ref_rvalid;
  bit          ref_bfire_before;
  bit          ref_rfire_before;
  bit          ref_read_before;
  bit          ref_matrix_wait;
  bit          ref_wait_before;
  int          ref_last_commit;
  logic [11:0] ref_write_addr;
  logic [31:0] ref_write_data;
  logic [11:0] ref_read_addr;
  logic [11:0] ref_read_addr_before;
  logic [31:0] ref_rdata;
  bit          ref_rdata_known;

  logic [ 2:0] readies;
  logic [31:0] shadow_mode;

  assign readies = {s_axil_awready, s_axil_wready, s_axil_arready};
  assign shadow_mode = {25'h0, shadow_lambda_log2, 1'b0, shadow_count_mode, shadow_key_mode};

  // registers that the reference follows
  logic [31:0] model_cfg_mode;
  logic [31:0] model_cfg_length;
  logic [31:0] model_irq_enable;
  logic [31:0] model_matrix            [MATRIX_WORDS];

  // observed cycles of the last access
  int          aw_cycle;
  int          w_cycle;
  int          ar_cycle;
  int          b_cycle;
  int          r_cycle;
  int          bvalid_rise_cycle;
  int          rvalid_rise_cycle;
  int          write_carry_cycle;
  int          read_carry_cycle;

  // scenarios seen
  int          aw_before_w = 0;
  int          w_before_aw = 0;
  int          aw_with_w = 0;
  int          bready_low_run = 0;
  int          rready_low_run = 0;
  int          longest_bready_low = 0;
  int          longest_rready_low = 0;
  int          held_shadow_writes = 0;
  int          read_meets_write = 0;
  int          closed_reads_waited = 0;
  int          reads_checked = 0;
  int          writes_carried = 0;

  function automatic bit tracked(logic [11:0] addr);
    return addr inside {`SRE_REG_ID, `SRE_REG_VERSION, `SRE_REG_GEOMETRY, `SRE_REG_CFG_MODE,
                        `SRE_REG_CFG_EPOCH_LEN, `SRE_REG_IRQ_ENABLE} || is_matrix(addr);
  endfunction

  function automatic logic [31:0] model_value(logic [11:0] addr);
    case (addr)
      `SRE_REG_ID: return `SRE_ID_VALUE;
      `SRE_REG_VERSION: return `SRE_VERSION_VALUE;
      `SRE_REG_GEOMETRY: return GEOMETRY;
      `SRE_REG_CFG_MODE: return model_cfg_mode;
      `SRE_REG_CFG_EPOCH_LEN: return model_cfg_length;
      `SRE_REG_IRQ_ENABLE: return model_irq_enable;
      default: return model_matrix[(addr-MATRIX_FIRST)/4];
    endcase
  endfunction

  function automatic logic [MATRIX_W-1:0] model_matrix_bits();
    logic [MATRIX_W-1:0] bits;
    for (int w = 0; w < MATRIX_WORDS; w++) bits[32*w+:32] = model_matrix[w];
    return bits;
  endfunction

  task automatic reference_reset();
    ref_aw_held       = 1'b0;
    ref_w_held        = 1'b0;
    ref_ar_held       = 1'b0;
    ref_both_before   = 1'b0;
    ref_write_done    = 1'b0;
    ref_read_done     = 1'b0;
    ref_due_before    = 1'b0;
    ref_shadow_before = 1'b0;
    ref_commit_before = 1'b0;
    ref_bvalid        = 1'b0;
    ref_rvalid        = 1'b0;
    ref_bfire_before  = 1'b0;
    ref_rfire_before  = 1'b0;
    ref_read_before   = 1'b0;
    ref_matrix_wait   = 1'b0;
    ref_wait_before   = 1'b0;
    ref_last_commit   = -1000;
    ref_rdata_known   = 1'b0;
    model_cfg_mode    = 32'h30;
    model_cfg_length  = 32'h0;
    model_irq_enable  = 32'h0;
    for (int w = 0; w < MATRIX_WORDS; w++) model_matrix[w] = 32'h0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      reference_reset();
      if (ref_rst_before) begin
        expect_eq("readies low in the first reset cycle", readies, 3'b000);
      end else begin
        expect_eq("readies low during reset", readies, 3'b000);
      end
    end else begin
      automatic bit first = !ref_rst_before;
      automatic logic [1:0] expected_rresp;
      automatic bit write_carried;
      automatic bit both;
      automatic bit due;
      automatic bit closed_wait;
      automatic bit read_now;
      automatic bit aw_fire = s_axil_awvalid && s_axil_awready;
      automatic bit w_fire = s_axil_wvalid && s_axil_wready;
      automatic bit ar_fire = s_axil_arvalid && s_axil_arready;
      automatic bit b_fire = s_axil_bvalid && s_axil_bready;
      automatic bit r_fire = s_axil_rvalid && s_axil_rready;

      automatic bit answer_now;

      if (commit) ref_last_commit = cycle;

      // the hash unit holds every matrix write carried out two cycles ago
      checks++;
      if (u_hash.shadow_reg !== model_matrix_bits()) begin
        errors++;
        if (errors <= 40)
          $display("FAIL shadow matrices differ from the reference (cycle %0d)", cycle);
      end

      // write of the previous cycle, now that its neighbours are known
      write_carried = ref_due_before && !(ref_shadow_before && (ref_commit_before || commit));
      if (ref_due_before && !write_carried) held_shadow_writes++;
      expect_eq("matrix_write", matrix_write, write_carried && is_matrix(ref_write_addr));
      if (write_carried && is_matrix(ref_write_addr)) begin
        expect_eq("matrix_write_index", matrix_write_index, (ref_write_addr - MATRIX_FIRST) / 4);
        expect_eq("matrix_write_data", matrix_write_data, ref_write_data);
      end
      if (write_carried) begin
        ref_write_done    = 1'b1;
        write_carry_cycle = cycle - 1;
        writes_carried++;
        if (ref_read_before && ref_read_addr_before == ref_write_addr) read_meets_write++;
        case (ref_write_addr)
          `SRE_REG_CFG_MODE: model_cfg_mode = mode_value(ref_write_data);
          `SRE_REG_CFG_EPOCH_LEN: model_cfg_length = ref_write_data;
          `SRE_REG_IRQ_ENABLE: model_irq_enable = {28'h0, ref_write_data[3:0]};
          default: begin
            if (is_matrix(ref_write_addr)) begin
              model_matrix[(ref_write_addr-MATRIX_FIRST)/4] = ref_write_data;
            end
          end
        endcase
      end

      // responses and readies of this cycle
      ref_bvalid = (ref_bvalid && !ref_bfire_before) || write_carried;
      answer_now = (ref_read_before && !is_matrix(ref_read_addr)) || ref_matrix_wait;
      ref_matrix_wait = ref_read_before && is_matrix(ref_read_addr);
      ref_rvalid = (ref_rvalid && !ref_rfire_before) || answer_now;
      expect_eq("awready", s_axil_awready, !first && !ref_aw_held);
      expect_eq("wready", s_axil_wready, !first && !ref_w_held);
      expect_eq("arready", s_axil_arready, !first && !ref_ar_held);
      expect_eq("bvalid", s_axil_bvalid, ref_bvalid);
      expect_eq("rvalid", s_axil_rvalid, ref_rvalid);
      if (write_carried) begin
        bvalid_rise_cycle = cycle;
        if (!is_writable(ref_write_addr)) begin
          expect_eq($sformatf("bresp of unwritable 0x%03h", ref_write_addr), s_axil_bresp,
                    `SRE_RESP_SLVERR);
        end else if (!is_ring(ref_write_addr) && ref_write_addr != `SRE_REG_CONSUMER) begin
          expect_eq($sformatf("bresp of 0x%03h", ref_write_addr), s_axil_bresp, `SRE_RESP_OKAY);
        end
      end
      if (answer_now) begin
        expected_rresp    = is_readable(ref_read_addr) ? `SRE_RESP_OKAY : `SRE_RESP_SLVERR;
        rvalid_rise_cycle = cycle;
        expect_eq($sformatf("rresp of 0x%03h", ref_read_addr), s_axil_rresp, expected_rresp);
        if (ref_rdata_known) begin
          reads_checked++;
          expect_eq($sformatf("read of 0x%03h", ref_read_addr), s_axil_rdata, ref_rdata);
        end
      end

      // shadow outputs hold every carried-out write from the next cycle on
      expect_eq("shadow_epoch_length", shadow_epoch_length, model_cfg_length);
      expect_eq("shadow mode", shadow_mode, model_cfg_mode);

      // write due in this cycle and read carried out in this cycle
      both = ref_aw_held && ref_w_held;
      due = both && ref_both_before && !ref_write_done;
      closed_wait = is_closed(ref_read_addr) && (cycle - ref_last_commit <= DRAIN);
      read_now = ref_ar_held && !ref_read_done && !closed_wait;
      if (ref_ar_held && !ref_read_done && closed_wait && !ref_wait_before) closed_reads_waited++;
      ref_wait_before = ref_ar_held && !ref_read_done && closed_wait;
      if (read_now && is_matrix(ref_read_addr)) begin
        expect_eq("matrix_read_index", matrix_read_index, (ref_read_addr - MATRIX_FIRST) / 4);
      end
      if (read_now) begin
        ref_read_done    = 1'b1;
        read_carry_cycle = cycle;
        ref_rdata_known  = tracked(ref_read_addr);
        ref_rdata        = tracked(ref_read_addr) ? model_value(ref_read_addr) : 32'h0;
      end
      ref_read_before      = read_now;
      ref_read_addr_before = ref_read_addr;

      // handshakes of this cycle, visible from the next
      if (aw_fire && !w_fire && !ref_w_held) aw_before_w++;
      if (w_fire && !aw_fire && !ref_aw_held) w_before_aw++;
      if (aw_fire && w_fire) aw_with_w++;
      bready_low_run = (s_axil_bvalid && !s_axil_bready) ? bready_low_run + 1 : 0;
      rready_low_run = (s_axil_rvalid && !s_axil_rready) ? rready_low_run + 1 : 0;
      if (bready_low_run > longest_bready_low) longest_bready_low = bready_low_run;
      if (rready_low_run > longest_rready_low) longest_rready_low = rready_low_run;

      ref_both_before   = both;
      ref_due_before    = due;
      ref_shadow_before = is_shadow(ref_write_addr);
      ref_commit_before = commit;
      ref_bfire_before  = b_fire;
      ref_rfire_before  = r_fire;
      if (aw_fire) begin
        ref_aw_held    = 1'b1;
        ref_write_addr = s_axil_awaddr;
        aw_cycle       = cycle;
      end
      if (w_fire) begin
        ref_w_held     = 1'b1;
        ref_write_data = s_axil_wdata;
        w_cycle        = cycle;
      end
      if (ar_fire) begin
        ref_ar_held   = 1'b1;
        ref_read_addr = s_axil_araddr;
        ar_cycle      = cycle;
      end
      if (b_fire) begin
        ref_aw_held     = 1'b0;
        ref_w_held      = 1'b0;
        ref_write_done  = 1'b0;
        ref_both_before = 1'b0;
        b_cycle         = cycle;
      end
      if (r_fire) begin
        ref_ar_held   = 1'b0;
        ref_read_done = 1'b0;
        r_cycle       = cycle;
      end
    end
    ref_rst_before = rst_n;
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------
  // Every task starts and ends just after a rising edge. Valids are driven
  // for the cycle that follows, and readies are sampled at the falling edge.
  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // returns just after the rising edge that starts cycle k
  task automatic until_cycle(input int k);
    @(negedge clk);
    if (cycle >= k) begin
      errors++;
      $display("FAIL schedule: cycle %0d already passed at %0d", k, cycle);
    end
    while (cycle < k - 1) @(negedge clk);
    @(posedge clk);
  endtask

  task automatic send_aw(input logic [11:0] addr);
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    do @(negedge clk); while (!s_axil_awready);
    @(posedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_awaddr  <= 12'($urandom);
  endtask

  task automatic send_w(input logic [31:0] data);
    s_axil_wdata  <= data;
    s_axil_wvalid <= 1'b1;
    do @(negedge clk); while (!s_axil_wready);
    @(posedge clk);
    s_axil_wvalid <= 1'b0;
    s_axil_wdata  <= $urandom;
  endtask

  task automatic send_ar(input logic [11:0] addr);
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    do @(negedge clk); while (!s_axil_arready);
    @(posedge clk);
    s_axil_arvalid <= 1'b0;
    s_axil_araddr  <= 12'($urandom);
  endtask

  // BREADY is high from the start with delay 0, or rises in the delay-th
  // cycle after BVALID. It is left as it is after the handshake, so the next
  // access sets it in a later step than this one.
  task automatic take_b(input int delay, output logic [1:0] resp);
    s_axil_bready <= (delay == 0);
    do @(negedge clk); while (!s_axil_bvalid);
    for (int waited = 1; waited <= delay; waited++) begin
      @(posedge clk);
      if (waited == delay) s_axil_bready <= 1'b1;
      @(negedge clk);
    end
    resp = s_axil_bresp;
    @(posedge clk);
  endtask

  task automatic take_r(input int delay, output logic [31:0] data, output logic [1:0] resp);
    s_axil_rready <= (delay == 0);
    do @(negedge clk); while (!s_axil_rvalid);
    for (int waited = 1; waited <= delay; waited++) begin
      @(posedge clk);
      if (waited == delay) s_axil_rready <= 1'b1;
      @(negedge clk);
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(posedge clk);
  endtask

  task automatic write_access(input logic [11:0] addr, input logic [31:0] data, input int aw_delay,
                              input int w_delay, input int b_delay, output logic [1:0] resp);
    logic [1:0] b_resp;
    fork
      begin
        cycles(aw_delay);
        send_aw(addr);
      end
      begin
        cycles(w_delay);
        send_w(data);
      end
      take_b(b_delay, b_resp);
    join
    resp = b_resp;
  endtask

  task automatic read_access(input logic [11:0] addr, input int ar_delay, input int r_delay,
                             output logic [31:0] data, output logic [1:0] resp);
    logic [31:0] r_data;
    logic [ 1:0] r_resp;
    fork
      begin
        cycles(ar_delay);
        send_ar(addr);
      end
      take_r(r_delay, r_data, r_resp);
    join
    data = r_data;
    resp = r_resp;
  endtask

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    write_access(addr, data, 0, 0, 0, resp);
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    read_access(addr, 0, 0, data, resp);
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
    expect_eq($sformatf("data of SLVERR read 0x%03h", addr), data, 32'h0);
  endtask

  task automatic read_value(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    expect_eq($sformatf("rresp of read 0x%03h", addr), resp, `SRE_RESP_OKAY);
  endtask

  // ---------------------------------------------------------------------------
  // Export unit model
  // ---------------------------------------------------------------------------
  // Holds the bank for export_delay cycles, sweeps a few maintenance writes of
  // it, and reports export_done with the export-done cause.
  assign export_busy = export_running || busy_override;

  int export_timer = 0;
  int exports_started = 0;
  int export_delay = EXPORT_CYCLES;
  int drops = 0;
  int exports_finished = 0;
  int export_commit = 0;
  int done_of_commit[int];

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
        export_commit   <= cycle - DRAIN;
        exp_maint_bank  <= export_bank;
        exports_started <= exports_started + 1;
        stat_exported   <= export_enable;
        stat_dropped    <= !export_enable;
        drops           <= drops + int'(!export_enable);
      end else if (export_running) begin
        exp_maint_light_rd_en <= 1'b1;
        exp_maint_light_wr_en <= 1'b1;
        exp_maint_heavy_wr_en <= (export_timer % 2) == 0;
        exp_maint_rd_addr     <= MAINT_W'(export_timer);
        exp_maint_wr_addr     <= MAINT_W'(export_timer + 3);
        if (export_timer == 1) begin
          export_running   <= 1'b0;
          export_done      <= 1'b1;
          exports_finished <= exports_finished + 1;
          ev_export_done   <= export_enable;
          done_of_commit[export_commit] = cycle + 1;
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
  int                  commits = 0;
  int                  last_commit_cycle = 0;
  int                  commit_interval = 0;
  int                  reset_release_cycle = 0;
  int                  init_done_cycle = 0;
  int                  matrix_loads = 0;
  int                  ring_resets = 0;
  int                  deferrals = 0;
  logic                init_done_seen = 1'b0;
  logic [        31:0] loaded_word_first;
  logic [        31:0] loaded_word_last;
  logic [MATRIX_W-1:0] loaded_matrix;
  bit                  load_before = 1'b0;
  int                  active_mismatches = 0;

  always @(posedge clk) begin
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
        matrix_loads      <= matrix_loads + 1;
        loaded_word_first <= u_hash.shadow_reg[31:0];
        loaded_word_last  <= u_hash.shadow_reg[MATRIX_W-32+:32];
        loaded_matrix     <= u_hash.shadow_reg;
      end
      if (ring_reset) begin
        ring_resets <= ring_resets + 1;
      end
      if (stat_deferred) begin
        deferrals <= deferrals + 1;
      end
    end
  end

  // the active copy holds the loaded shadow words from the cycle after a load
  always @(posedge clk) load_before <= rst_n && matrix_load;

  for (genvar c = 0; c < HASH_COLUMNS; c++) begin : g_active
    always @(negedge clk) begin
      if (rst_n && load_before) begin
        checks++;
        if (u_hash.g_column[c].column_reg !== loaded_matrix[128*c+:128]) begin
          errors++;
          active_mismatches++;
          $display("FAIL active column %0d not loaded (cycle %0d)", c, cycle);
        end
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

  // ---------------------------------------------------------------------------
  // Access timing tests
  // ---------------------------------------------------------------------------
  // One write with the given channel delays, checked against the access table
  task automatic timed_write(input logic [11:0] addr, input logic [31:0] data, input int aw_delay,
                             input int w_delay, input int b_delay);
    logic [1:0] resp;
    int later;
    write_access(addr, data, aw_delay, w_delay, b_delay, resp);
    later = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
    expect_eq($sformatf("bresp of timed write %0d/%0d/%0d", aw_delay, w_delay, b_delay), resp,
              `SRE_RESP_OKAY);
    expect_eq($sformatf("AW to W distance %0d/%0d", aw_delay, w_delay), w_cycle - aw_cycle,
              w_delay - aw_delay);
    expect_eq($sformatf("carried out after both halves %0d/%0d", aw_delay, w_delay),
              write_carry_cycle, later + 2);
    expect_eq($sformatf("BVALID rise %0d/%0d", aw_delay, w_delay), bvalid_rise_cycle, later + 3);
    expect_eq($sformatf("B handshake after %0d cycles of BREADY low", b_delay), b_cycle,
              later + 3 + b_delay);
  endtask

  task automatic timed_read(input logic [11:0] addr, input logic [31:0] want, input int ar_delay,
                            input int r_delay);
    logic [31:0] data;
    logic [ 1:0] resp;
    int          answer;
    answer = is_matrix(addr) ? 3 : 2;
    read_access(addr, ar_delay, r_delay, data, resp);
    expect_eq($sformatf("timed read of 0x%03h", addr), data, want);
    expect_eq("read carried out after AR", read_carry_cycle, ar_cycle + 1);
    expect_eq("RVALID rise after AR", rvalid_rise_cycle, ar_cycle + answer);
    expect_eq($sformatf("R handshake after %0d cycles of RREADY low", r_delay), r_cycle,
              ar_cycle + answer + r_delay);
  endtask

  // A write presented in cycle base and a read of the same register presented
  // in cycle base + offset. The write is carried out in base + 2 and the read
  // in base + offset + 1.
  task automatic write_meets_read(input logic [11:0] addr, input logic [31:0] old_value,
                                  input logic [31:0] new_value, input int offset);
    logic [31:0] data;
    logic [ 1:0] read_resp;
    logic [ 1:0] write_resp;
    int          base;
    @(negedge clk);
    base = cycle + 3;
    @(posedge clk);
    fork
      begin
        until_cycle(base);
        axil_write(addr, new_value, write_resp);
      end
      begin
        until_cycle(base + offset);
        axil_read(addr, data, read_resp);
      end
    join
    expect_eq($sformatf("write carried out, read offset %0d", offset), write_carry_cycle, base + 2);
    expect_eq($sformatf("read carried out, read offset %0d", offset), read_carry_cycle,
              base + offset + 1);
    expect_eq($sformatf("read of 0x%03h with read offset %0d", addr, offset), data,
              (offset + 1 <= 2) ? old_value : new_value);
  endtask

  // ---------------------------------------------------------------------------
  // Timer epochs
  // ---------------------------------------------------------------------------
  // Loads length L with an armed command swap and measures EPOCHS timer epochs
  // commit to commit. Epoch i starts at commit c. Its timer requests at
  // c + max(L - 2, 0), the closed bank is free the cycle after export_done,
  // and the swap commits two cycles after both have happened. A request
  // that finds the bank busy is deferred and counted.
  localparam int EPOCHS = 3;

  task automatic timer_epochs(input logic [31:0] length);
    logic [31:0] value;
    int          starts                 [EPOCHS+1];
    int          expected_deferrals = 0;
    int          deferred_before;
    int          request;
    int          free;
    int          expected;

    wait_idle();
    read_value(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, value);
    deferred_before = int'(value);
    write_ok(`SRE_REG_CFG_EPOCH_LEN, length);
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    wait_commit();
    starts[0] = last_commit_cycle;
    expect_eq($sformatf("active length %0d", length), active_epoch_length, length);

    for (int i = 0; i < EPOCHS; i++) begin
      if (i == EPOCHS - 1) begin
        write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd0);
        write_ok(`SRE_REG_CTRL, CTRL_ARM);
      end
      wait_commit();
      starts[i+1] = last_commit_cycle;
      request = starts[i] + ((length > 2) ? int'(length) - 2 : 0);
      if (!done_of_commit.exists(starts[i])) begin
        errors++;
        $display("FAIL no export finished for the commit in cycle %0d", starts[i]);
        continue;
      end
      free = done_of_commit[starts[i]] + 1;
      expected = ((free > request) ? free : request) + 2;
      if (free > request) expected_deferrals++;
      expect_eq($sformatf("commit to commit, length %0d epoch %0d", length, i),
                starts[i+1] - starts[i], expected - starts[i]);
    end
    wait_idle();
    read_expect(`SRE_REG_ACT_EPOCH_LEN, 32'd0);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED,
                32'(deferred_before + expected_deferrals));
  endtask

  // A shadow write to CFG_MODE aimed so that it would be carried out at
  // commit + offset of a timer swap of length 300, with the swap armed
  // beforehand. Outside the decide and commit cycles it is carried out as
  // presented. Inside them it waits and is carried out in the cycle after
  // the commit. One carried out before the decide cycle disarms the swap.
  task automatic shadow_write_at_commit(input int offset, input logic [31:0] new_mode);
    logic [31:0] value;
    logic [31:0] mode_before;
    logic [ 1:0] resp;
    int          next_commit;
    int          generation_before;
    int          carry;
    int          commit_now;

    read_value(`SRE_REG_ACT_MODE, mode_before);
    write_ok(`SRE_REG_CFG_MODE, mode_before);
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    read_value(`SRE_REG_STATUS, value);
    generation_before = int'(value[31:16]);
    next_commit = last_commit_cycle + 300;
    until_cycle(next_commit + offset - 2);
    axil_write(`SRE_REG_CFG_MODE, new_mode, resp);
    expect_eq($sformatf("bresp of the shadow write at offset %0d", offset), resp, `SRE_RESP_OKAY);
    if (commits == 0 || last_commit_cycle != next_commit) wait_commit();
    commit_now = last_commit_cycle;
    expect_eq($sformatf("timer commit with shadow write at offset %0d", offset), commit_now,
              next_commit);
    carry = (offset == -1 || offset == 0) ? next_commit + 1 : next_commit + offset;
    expect_eq($sformatf("shadow write at offset %0d carried out", offset), write_carry_cycle,
              carry);
    expect_eq($sformatf("shadow write at offset %0d answered", offset), bvalid_rise_cycle,
              carry + 1);
    read_value(`SRE_REG_STATUS, value);
    if (offset <= -2) begin
      expect_eq($sformatf("generation after disarming write at %0d", offset), value[31:16],
                generation_before);
    end else begin
      expect_eq($sformatf("generation after armed commit, write at %0d", offset), value[31:16],
                generation_before + 1);
      expect_eq($sformatf("matrix word loaded with write at %0d", offset), loaded_word_first,
                model_matrix[0]);
    end
    read_expect(`SRE_REG_ACT_MODE, mode_before);
    expect_eq($sformatf("arm bit after the write at %0d", offset), value[4], 1'b0);
    read_expect(`SRE_REG_CFG_MODE, mode_value(new_mode));
  endtask

  // The same for a write of matrix word 0, which reaches the hash unit one
  // cycle after it is carried out. An armed load must still see the word
  // from before the write, and the write must land after the load.
  task automatic matrix_write_at_commit(input int offset, input logic [31:0] new_word);
    logic [31:0] value;
    logic [31:0] word_before;
    logic [31:0] active_before;
    logic [ 1:0] resp;
    int          next_commit;
    int          generation_before;
    int          carry;

    read_value(MATRIX_FIRST, word_before);
    active_before = u_hash.g_column[0].column_reg[31:0];
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    read_value(`SRE_REG_STATUS, value);
    generation_before = int'(value[31:16]);
    next_commit = last_commit_cycle + 300;
    until_cycle(next_commit + offset - 2);
    axil_write(MATRIX_FIRST, new_word, resp);
    expect_eq($sformatf("bresp of the matrix write at offset %0d", offset), resp, `SRE_RESP_OKAY);
    if (last_commit_cycle != next_commit) wait_commit();
    expect_eq($sformatf("timer commit with matrix write at offset %0d", offset), last_commit_cycle,
              next_commit);
    carry = (offset == -1 || offset == 0) ? next_commit + 1 : next_commit + offset;
    expect_eq($sformatf("matrix write at offset %0d carried out", offset), write_carry_cycle,
              carry);
    read_value(`SRE_REG_STATUS, value);
    if (offset <= -2) begin
      expect_eq($sformatf("generation after disarming matrix write at %0d", offset), value[31:16],
                generation_before);
      expect_eq($sformatf("active word kept with matrix write at %0d", offset),
                u_hash.g_column[0].column_reg[31:0], active_before);
    end else begin
      expect_eq($sformatf("generation after armed commit, matrix write at %0d", offset),
                value[31:16], generation_before + 1);
      expect_eq($sformatf("word loaded with matrix write at %0d", offset), loaded_word_first,
                word_before);
      expect_eq($sformatf("active word with matrix write at %0d", offset),
                u_hash.g_column[0].column_reg[31:0], word_before);
    end
    read_expect(MATRIX_FIRST, new_word);
  endtask

  // An arm write carried out at commit + offset of a timer swap of length
  // 300. The commit samples the bit in the decide cycle, and an arm write in
  // the commit cycle wins over the clear of an armed commit.
  task automatic arm_write_at_commit(input int offset, input bit armed_before);
    logic [31:0] value;
    int          next_commit;
    int          generation_before;
    bit          armed_commit;

    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd300);
    if (armed_before) write_ok(`SRE_REG_CTRL, CTRL_ARM);
    read_value(`SRE_REG_STATUS, value);
    expect_eq($sformatf("arm bit before the arm write at %0d", offset), value[4], armed_before);
    generation_before = int'(value[31:16]);
    next_commit = last_commit_cycle + 300;
    until_cycle(next_commit + offset - 2);
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    expect_eq($sformatf("arm write at %0d carried out", offset), write_carry_cycle,
              next_commit + offset);
    if (last_commit_cycle != next_commit) wait_commit();
    expect_eq($sformatf("timer commit with arm write at %0d", offset), last_commit_cycle,
              next_commit);
    armed_commit = armed_before || offset <= -2;
    read_value(`SRE_REG_STATUS, value);
    expect_eq($sformatf("generation with arm write at %0d", offset), value[31:16],
              generation_before + int'(armed_commit));
    expect_eq($sformatf("arm bit after arm write at %0d", offset), value[4],
              !armed_commit || offset >= 0);
  endtask

  // ---------------------------------------------------------------------------
  // Random soak of both channels
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] soak_address();
    int pick = $urandom_range(5);
    case (pick)
      0: return `SRE_REG_CFG_MODE;
      1: return `SRE_REG_CFG_EPOCH_LEN;
      2: return `SRE_REG_IRQ_ENABLE;
      3: return `SRE_REG_GEOMETRY;
      4: return 12'(32'h400 + 4 * $urandom_range(MATRIX_WORDS - 1));
      default: return 12'(32'h400 + 4 * $urandom_range(MATRIX_WORDS - 1, MATRIX_WORDS - 4));
    endcase
  endfunction

  task automatic soak(input int accesses);
    fork
      begin
        logic [1:0] resp;
        for (int i = 0; i < accesses; i++) begin
          if ($urandom_range(15) == 0) begin
            write_access(`SRE_REG_CTRL, CTRL_SWAP, $urandom_range(3), $urandom_range(3),
                         $urandom_range(4), resp);
          end else begin
            write_access(soak_address(), $urandom, $urandom_range(5), $urandom_range(5),
                         $urandom_range(6), resp);
          end
          cycles($urandom_range(2));
        end
      end
      begin
        logic [31:0] data;
        logic [ 1:0] resp;
        for (int i = 0; i < accesses; i++) begin
          read_access(soak_address(), $urandom_range(4), $urandom_range(6), data, resp);
          cycles($urandom_range(2));
        end
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  logic [31:0] value;
  logic [31:0] counter_low;
  logic [ 1:0] resp;
  int          deferred_before;
  int          epoch_before;
  int          start;

  initial begin
    // accesses presented during reset are taken in the second cycle after it
    @(posedge clk);
    s_axil_araddr  <= `SRE_REG_ID;
    s_axil_arvalid <= 1'b1;
    s_axil_awaddr  <= `SRE_REG_IRQ_ENABLE;
    s_axil_wdata   <= 32'h5;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    s_axil_rready  <= 1'b1;
    cycles(4);
    rst_n <= 1'b1;
    @(negedge clk);
    start = cycle;
    expect_eq("readies in the first cycle after reset", readies, 3'b000);
    @(negedge clk);
    expect_eq("readies in the second cycle after reset", readies, 3'b111);
    @(posedge clk);
    s_axil_arvalid <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    while (!s_axil_bvalid) @(negedge clk);
    @(posedge clk);
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    expect_eq("AR handshake after reset", ar_cycle, start + 1);
    expect_eq("AW handshake after reset", aw_cycle, start + 1);
    expect_eq("read after reset", read_carry_cycle, start + 2);
    expect_eq("RVALID after reset", rvalid_rise_cycle, start + 3);
    expect_eq("write after reset", write_carry_cycle, start + 3);
    expect_eq("BVALID after reset", bvalid_rise_cycle, start + 4);
    read_expect(`SRE_REG_IRQ_ENABLE, 32'h5);
    write_ok(`SRE_REG_IRQ_ENABLE, 32'h0);
    read_expect(`SRE_REG_STATUS, 32'h0);
    read_expect(`SRE_REG_EPOCH, 32'h0);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h0);

    // swap command during initialization waits and is counted once
    expect_eq("init_done before the sweep", init_done, 1'b0);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    cycles(2);
    read_expect(`SRE_REG_STATUS, 32'h4);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    wait_commit();
    expect_eq("init_done cycle after reset", init_done_cycle - reset_release_cycle, INIT_CYCLES);
    expect_eq("commit right after initialization", last_commit_cycle - init_done_cycle, 2);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, 32'h1);
    read_expect(`SRE_REG_EPOCH, 32'h1);
    while (!export_busy) @(posedge clk);
    read_expect(`SRE_REG_STATUS, 32'h0000_000B);
    wait_idle();
    read_expect(`SRE_REG_STATUS, 32'h0000_0003);
    write_ok(`SRE_REG_IRQ_STATUS, 32'hF);

    // reset values
    read_expect(`SRE_REG_ID, `SRE_ID_VALUE);
    read_expect(`SRE_REG_VERSION, `SRE_VERSION_VALUE);
    read_expect(`SRE_REG_CTRL, 32'h0);
    read_expect(`SRE_REG_CFG_MODE, 32'h30);
    read_expect(`SRE_REG_ACT_MODE, 32'h30);
    read_expect(`SRE_REG_CFG_EPOCH_LEN, 32'h0);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h0);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_RECORDS, 32'h0);
    read_expect(MATRIX_LAST, 32'h0);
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

    // geometry
    read_expect(`SRE_REG_GEOMETRY, GEOMETRY);
    if (DEFAULT_SIZE) read_expect(`SRE_REG_GEOMETRY, 32'h0010_0B04);
    if (SMALL_SIZE) read_expect(`SRE_REG_GEOMETRY, 32'h000A_0702);
    write_err(`SRE_REG_GEOMETRY, 32'h1);
    read_expect(`SRE_REG_GEOMETRY, GEOMETRY);

    // unmapped and read-only addresses
    read_err(12'h001);
    read_err(12'h031);
    read_err(12'h034);
    read_err(12'h03C);
    read_err(12'h068);
    read_err(12'h071);
    read_err(12'h084);
    read_err(12'h0FC);
    read_err(12'h150);
    read_err(12'h3FC);
    read_err(12'h402);
    read_err(MATRIX_LAST + 12'h4);
    read_err(12'h8C0);
    read_err(12'hFFC);
    if (!DEFAULT_SIZE) read_err(12'h8BC);
    write_err(`SRE_REG_ID, 32'h1);
    write_err(`SRE_REG_STATUS, 32'h1);
    write_err(`SRE_REG_EPOCH, 32'h1);
    write_err(`SRE_REG_PRODUCER, 32'h1);
    write_err(`SRE_REG_CNT_BASE, 32'h1);
    write_err(`SRE_REG_CLOSED_RECORDS, 32'h1);
    write_err(12'h3FC, 32'h1);
    write_err(12'h402, 32'h1);
    write_err(MATRIX_LAST + 12'h4, 32'h1);
    if (!DEFAULT_SIZE) write_err(12'h8BC, 32'h1);
    read_expect(`SRE_REG_STATUS, 32'h3);

    // lambda clamp and mode layout
    write_ok(`SRE_REG_CFG_MODE, 32'h0000_0000);
    read_expect(`SRE_REG_CFG_MODE, 32'h10);
    write_ok(`SRE_REG_CFG_MODE, 32'hFFFF_FF77);
    read_expect(`SRE_REG_CFG_MODE, 32'h57);
    write_ok(`SRE_REG_CFG_MODE, 32'h0000_0036);
    read_expect(`SRE_REG_CFG_MODE, 32'h36);

    // matrix words land at column c, word w
    write_ok(MATRIX_FIRST, 32'hA5A5_0001);
    write_ok(MATRIX_FIRST + 12'(16 * (HASH_COLUMNS / 2) + 4 * 2), 32'h1234_5678);
    write_ok(MATRIX_LAST, 32'hDEAD_BEEF);
    read_expect(MATRIX_FIRST, 32'hA5A5_0001);
    read_expect(MATRIX_FIRST + 12'(16 * (HASH_COLUMNS / 2) + 4 * 2), 32'h1234_5678);
    read_expect(MATRIX_LAST, 32'hDEAD_BEEF);
    expect_eq("shadow column 0 word 0", u_hash.shadow_reg[31:0], 32'hA5A5_0001);
    expect_eq("shadow middle column word 2", u_hash.shadow_reg[128*(HASH_COLUMNS/2)+64+:32],
              32'h1234_5678);
    expect_eq("shadow last column word 3", u_hash.shadow_reg[128*(HASH_COLUMNS-1)+96+:32],
              32'hDEAD_BEEF);

    // address and data in either order, BREADY and RREADY held low
    timed_write(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_1111, 0, 0, 0);
    timed_write(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_2222, 0, 3, 0);
    timed_write(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_3333, 5, 0, 0);
    timed_write(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_4444, 1, 0, 2);
    timed_write(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_5555, 0, 1, 1);
    timed_write(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_6666, 2, 2, 40);
    timed_write(MATRIX_LAST, 32'h0BAD_F00D, 4, 9, 17);
    timed_read(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_6666, 0, 0);
    timed_read(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_6666, 3, 1);
    timed_read(MATRIX_LAST, 32'h0BAD_F00D, 0, 45);
    timed_read(MATRIX_FIRST, 32'hA5A5_0001, 1, 0);
    timed_read(`SRE_REG_ID, `SRE_ID_VALUE, 2, 30);

    // back to back: a write every four cycles, a read every three
    start = 0;
    for (int i = 0; i < 6; i++) begin
      timed_write(`SRE_REG_IRQ_ENABLE, 32'(i), 0, 0, 0);
      if (i > 0) expect_eq("back-to-back write start", aw_cycle, start + 1);
      start = b_cycle;
    end
    start = 0;
    for (int i = 0; i < 6; i++) begin
      timed_read(`SRE_REG_IRQ_ENABLE, 32'h5, 0, 0);
      if (i > 0) expect_eq("back-to-back read start", ar_cycle, start + 1);
      start = r_cycle;
    end
    write_ok(`SRE_REG_IRQ_ENABLE, 32'h0);

    // reads and writes run side by side
    fork
      for (int i = 0; i < 8; i++) write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'(100 + i));
      for (int i = 0; i < 10; i++) read_expect(`SRE_REG_ID, `SRE_ID_VALUE);
    join
    read_expect(`SRE_REG_CFG_EPOCH_LEN, 32'd107);

    // a read and a write of one register in one cycle: the read goes first
    write_meets_read(`SRE_REG_CFG_EPOCH_LEN, 32'd107, 32'h0000_0777, 0);
    write_meets_read(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_0777, 32'h0000_0888, 1);
    write_meets_read(`SRE_REG_CFG_EPOCH_LEN, 32'h0000_0888, 32'h0000_0999, 2);
    write_meets_read(`SRE_REG_IRQ_ENABLE, 32'h0, 32'h0000_000A, 1);
    write_meets_read(MATRIX_FIRST, 32'hA5A5_0001, 32'h5A5A_0002, 0);
    write_meets_read(MATRIX_FIRST, 32'h5A5A_0002, 32'h5A5A_0003, 1);
    write_meets_read(MATRIX_FIRST, 32'h5A5A_0003, 32'h5A5A_0004, 2);
    write_meets_read(MATRIX_FIRST, 32'h5A5A_0004, 32'h5A5A_0005, 3);
    write_meets_read(MATRIX_LAST, 32'h0BAD_F00D, 32'h0BAD_F00E, 2);
    write_ok(MATRIX_LAST, 32'h0BAD_F00D);
    write_ok(`SRE_REG_IRQ_ENABLE, 32'h0);
    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'h0);
    expect_eq("a read and a write met in one cycle", read_meets_write >= 3, 1);

    // arming: a shadow write clears the bit, an armed commit loads the set
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    read_expect(`SRE_REG_STATUS, 32'h13);
    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd0);
    read_expect(`SRE_REG_STATUS, 32'h03);
    read_expect(`SRE_REG_CTRL, 32'h0);
    write_ok(`SRE_REG_CFG_MODE, 32'h0000_0025);
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    read_expect(`SRE_REG_CTRL, 32'h2);
    traffic = 1'b1;
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    wait_commit();
    expect_eq("matrix loads after armed commit", matrix_loads, 1);
    expect_eq("loaded matrix word after armed commit", loaded_word_last, 32'h0BAD_F00D);
    check_closed(1);
    read_expect(`SRE_REG_ACT_MODE, 32'h25);
    read_expect(`SRE_REG_STATUS, 32'h0001_0009);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h1);
    wait_idle();

    // deferral: requests behind a busy bank wait, and only the first counts
    export_delay = 400;
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    wait_commit();
    expect_eq("command swap commit after its write", last_commit_cycle - write_carry_cycle, 2);
    read_value(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, value);
    deferred_before = int'(value);
    read_value(`SRE_REG_EPOCH, value);
    epoch_before = int'(value);
    cycles(20);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    read_expect(`SRE_REG_STATUS, 32'h0001_000F);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, 32'(deferred_before + 1));
    read_expect(`SRE_REG_EPOCH, 32'(epoch_before));
    wait_commit();
    expect_eq("deferred swap commits once the bank is free", export_busy, 1'b0);
    expect_eq("deferred swap commit after export_done", last_commit_cycle,
              done_of_commit[last_commit_cycle-commit_interval] + 3);
    check_closed(epoch_before);
    wait_idle();
    read_expect(`SRE_REG_EPOCH, 32'(epoch_before + 1));
    export_delay = EXPORT_CYCLES;

    // a CLOSED read within the drain after a commit waits for its end
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    wait_commit();
    read_value(`SRE_REG_CLOSED_RECORDS, value);
    expect_eq("CLOSED read waits for the drain", read_carry_cycle, last_commit_cycle + DRAIN + 1);
    expect_eq("CLOSED read after the drain", value, 32'(total_records[int'(epoch_number)-1]));
    wait_idle();

    // timer epochs measured commit to commit, below, at and above the export
    // time of this model (the bank is free 138 cycles after a commit)
    timer_epochs(32'd1);
    timer_epochs(32'd2);
    timer_epochs(32'd3);
    timer_epochs(32'd4);
    timer_epochs(32'd139);
    timer_epochs(32'd140);
    timer_epochs(32'd141);
    timer_epochs(32'd300);
    timer_epochs(32'd1000);

    // the longest lengths neither wrap nor fire early
    for (int i = 0; i < 3; i++) begin
      automatic
      logic [31:0]
      length = (i == 0) ? 32'hFFFF_FFFF : (i == 1) ? 32'hFFFF_FFFE : 32'h8000_0001;
      write_ok(`SRE_REG_CFG_EPOCH_LEN, length);
      write_ok(`SRE_REG_CTRL, CTRL_ARM);
      write_ok(`SRE_REG_CTRL, CTRL_SWAP);
      wait_commit();
      epoch_before = commits;
      read_expect(`SRE_REG_ACT_EPOCH_LEN, length);
      cycles(2000);
      expect_eq($sformatf("no timer commit within 2000 cycles of length 0x%08h", length), commits,
                epoch_before);
      write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd0);
      write_ok(`SRE_REG_CTRL, CTRL_ARM);
      write_ok(`SRE_REG_CTRL, CTRL_SWAP);
      wait_commit();
      wait_idle();
    end

    // shadow writes held around a timer commit
    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd300);
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    wait_commit();
    start = held_shadow_writes;
    shadow_write_at_commit(-3, 32'h0000_0011);
    shadow_write_at_commit(-2, 32'h0000_0012);
    shadow_write_at_commit(-1, 32'h0000_0013);
    shadow_write_at_commit(0, 32'h0000_0014);
    shadow_write_at_commit(1, 32'h0000_0015);
    shadow_write_at_commit(2, 32'h0000_0016);
    expect_eq("shadow write cycles held in the window", held_shadow_writes - start, 3);
    start = held_shadow_writes;
    matrix_write_at_commit(-3, 32'hC0DE_0001);
    matrix_write_at_commit(-2, 32'hC0DE_0002);
    matrix_write_at_commit(-1, 32'hC0DE_0003);
    matrix_write_at_commit(0, 32'hC0DE_0004);
    matrix_write_at_commit(1, 32'hC0DE_0005);
    matrix_write_at_commit(2, 32'hC0DE_0006);
    expect_eq("matrix write cycles held in the window", held_shadow_writes - start, 3);

    // arm writes around a timer commit
    arm_write_at_commit(-2, 1'b0);
    arm_write_at_commit(-1, 1'b0);
    arm_write_at_commit(0, 1'b0);
    arm_write_at_commit(0, 1'b1);
    arm_write_at_commit(1, 1'b1);

    // a cause raised in the cycle of a clearing write stays set
    read_expect(`SRE_REG_IRQ_STATUS, 32'h1);
    start = last_commit_cycle + 300;
    until_cycle(start - 2);
    write_ok(`SRE_REG_IRQ_STATUS, 32'h1);
    expect_eq("clearing write in the commit cycle", write_carry_cycle, start);
    expect_eq("commit of the clearing write", last_commit_cycle, start);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h1);
    write_ok(`SRE_REG_IRQ_STATUS, 32'h1);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h0);

    // a command swap decided in the cycle of the timer request absorbs it
    read_value(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, value);
    deferred_before = int'(value);
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    if (last_commit_cycle + 300 - cycle < 40) wait_commit();
    epoch_before = commits;
    until_cycle(last_commit_cycle + 300 - 5);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    wait_commit();
    expect_eq("commit of the command swap", commit_interval, 299);
    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd0);
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    wait_commit();
    expect_eq("timer epoch after the absorbed request", commit_interval, 300);
    wait_idle();
    expect_eq("commits for the command and timer request", commits, epoch_before + 2);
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
    write_meets_read(`SRE_REG_IRQ_STATUS, 32'h3, 32'h1, 1);
    read_expect(`SRE_REG_IRQ_STATUS, 32'h2);
    write_ok(`SRE_REG_IRQ_STATUS, 32'h2);
    cycles(2);
    expect_eq("irq after clearing", irq, 1'b0);
    write_ok(`SRE_REG_IRQ_ENABLE, 32'h0);
    write_ok(`SRE_REG_CTRL, 32'h0);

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
    read_expect(`SRE_REG_CTRL, 32'hC);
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
    @(posedge clk);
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
    read_expect(`SRE_REG_CNT_BASE + 8 * `SRE_CNT_DEFERRED, 32'(deferrals));
    expect_eq("one epoch exported", exports_started - drops, 1);

    // both channels at random, with command swaps and a running timer
    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd150);
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    traffic = 1'b1;
    soak(1500);
    write_ok(`SRE_REG_CFG_EPOCH_LEN, 32'd0);
    write_ok(`SRE_REG_CTRL, CTRL_ARM);
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    wait_commit();
    wait_idle();

    // reset in mid-traffic with an export running, then a swap written in the
    // first cycle after reset waits for the new initialization
    write_ok(`SRE_REG_CTRL, CTRL_SWAP);
    wait_commit();
    cycles(30);
    rst_n <= 1'b0;
    cycles(3);
    s_axil_awaddr  <= `SRE_REG_CTRL;
    s_axil_wdata   <= CTRL_SWAP;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    start = cycle;
    while (!s_axil_awready) @(negedge clk);
    @(posedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    while (!s_axil_bvalid) @(negedge clk);
    @(posedge clk);
    s_axil_bready <= 1'b0;
    expect_eq("handshake of the write presented in the first cycle after reset", aw_cycle,
              start + 1);
    expect_eq("BVALID of the first write after reset", bvalid_rise_cycle, start + 4);
    expect_eq("bresp of the first write after reset", s_axil_bresp, `SRE_RESP_OKAY);
    read_expect(`SRE_REG_STATUS, 32'h4);
    read_expect(`SRE_REG_EPOCH, 32'h0);
    read_expect(`SRE_REG_CFG_MODE, 32'h30);
    read_expect(MATRIX_LAST, 32'h0);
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

    // every access scenario was seen
    expect_eq("AW before W seen", aw_before_w > 0, 1);
    expect_eq("W before AW seen", w_before_aw > 0, 1);
    expect_eq("AW with W seen", aw_with_w > 0, 1);
    expect_eq("BREADY held low for 40 cycles", longest_bready_low >= 40, 1);
    expect_eq("RREADY held low for 45 cycles", longest_rready_low >= 45, 1);
    expect_eq("CLOSED reads held", closed_reads_waited > 0, 1);
    expect_eq("reads checked against the reference", reads_checked > 1000, 1);
    expect_eq("active columns checked after every load", matrix_loads > 10, 1);

    $display("tb_sre_epoch: %0d checks, %0d errors, %0d writes, %0d reads checked", checks, errors,
             writes_carried, reads_checked);
    if (errors != 0 || checks < 1000) begin
      $fatal(1, "tb_sre_epoch FAILED");
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #3_000_000;
    $fatal(1, "tb_sre_epoch: time-out");
  end

endmodule
