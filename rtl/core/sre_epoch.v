// =============================================================================
// sre_epoch.v : epoch manager, bank swaps and initialization clear
// =============================================================================
`include "sre_defs.vh"

module sre_epoch #(
    parameter HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               swap_cmd,
    input  wire                               armed,
    input  wire [        `SRE_KEY_MODE_W-1:0] shadow_key_mode,
    input  wire                               shadow_count_mode,
    input  wire [          `SRE_LAMBDA_W-1:0] shadow_lambda_log2,
    input  wire [                       31:0] shadow_epoch_length,
    output wire                               init_done,
    output wire                               stamp_bank,
    output wire [        `SRE_KEY_MODE_W-1:0] stamp_key_mode,
    output wire                               stamp_count_mode,
    output wire [          `SRE_LAMBDA_W-1:0] stamp_lambda_log2,
    output wire                               matrix_load,
    output wire                               config_hold,
    output wire                               commit,
    output wire                               arm_clear,
    output wire [           `SRE_EPOCH_W-1:0] epoch_number,
    output wire [             `SRE_GEN_W-1:0] generation,
    output wire                               swap_pending,
    output wire [                       31:0] active_epoch_length,
    output wire [`SRE_BANKS*`SRE_EPOCH_W-1:0] bank_epoch,
    output wire [  `SRE_BANKS*`SRE_GEN_W-1:0] bank_generation,
    input  wire                               stat_record,
    input  wire                               stat_filtered,
    input  wire                               stat_bank,
    input  wire [             `SRE_LEN_W-1:0] stat_length,
    input  wire                               stat_eviction,
    input  wire                               stat_heavy_bank,
    output wire [           `SRE_EPOCH_W-1:0] closed_epoch,
    output wire [           `SRE_TOTAL_W-1:0] closed_records,
    output wire [           `SRE_TOTAL_W-1:0] closed_filtered,
    output wire [           `SRE_BYTES_W-1:0] closed_bytes,
    output wire                               stat_deferred,
    output wire                               export_start,
    output wire                               export_bank,
    output wire [           `SRE_EPOCH_W-1:0] export_epoch,
    output wire [             `SRE_GEN_W-1:0] export_generation,
    output wire [        `SRE_KEY_MODE_W-1:0] export_key_mode,
    output wire                               export_count_mode,
    output wire [          `SRE_LAMBDA_W-1:0] export_lambda_log2,
    output wire [           `SRE_TOTAL_W-1:0] export_records,
    output wire [           `SRE_TOTAL_W-1:0] export_filtered,
    output wire [           `SRE_BYTES_W-1:0] export_bytes,
    output wire [           `SRE_TOTAL_W-1:0] export_evictions,
    input  wire                               export_done,

    input  wire                                         exp_maint_bank,
    input  wire                                         exp_maint_heavy_rd_en,
    input  wire                                         exp_maint_light_rd_en,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] exp_maint_rd_addr,
    input  wire                                         exp_maint_heavy_wr_en,
    input  wire                                         exp_maint_light_wr_en,
    input  wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] exp_maint_wr_addr,
    output wire                                         maint_bank,
    output wire                                         maint_all_banks,
    output wire                                         maint_heavy_rd_en,
    output wire                                         maint_light_rd_en,
    output wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_rd_addr,
    output wire                                         maint_heavy_wr_en,
    output wire                                         maint_light_wr_en,
    output wire [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] maint_wr_addr
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam LENGTH_W = 32;
  localparam DRAIN_COUNT_W = 5;
  localparam MAINT_ADDR_W = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS);
  localparam INIT_LAST = `SRE_LIGHT_DEPTH(LIGHT_COUNTERS) - 1;
  localparam [MAINT_ADDR_W-1:0] INIT_LAST_ADDR = INIT_LAST[MAINT_ADDR_W-1:0];

  // one bit wider, since the heavy depth may equal the light word count
  localparam [MAINT_ADDR_W:0] HEAVY_WORDS = HEAVY_DEPTH[MAINT_ADDR_W:0];
  localparam [DRAIN_COUNT_W-1:0] DRAIN_LAST = `SRE_DRAIN_CYCLES - 1;
  localparam [`SRE_LAMBDA_W-1:0] RESET_LAMBDA_LOG2 = 3'd3;
  localparam [LENGTH_W-1:0] SWAP_LEAD = 32'd2;

  localparam EPOCH_W = `SRE_EPOCH_W;
  localparam GEN_W = `SRE_GEN_W;
  localparam KEY_MODE_W = `SRE_KEY_MODE_W;
  localparam LAMBDA_W = `SRE_LAMBDA_W;
  localparam TOTAL_W = `SRE_TOTAL_W;
  localparam BYTES_W = `SRE_BYTES_W;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  localparam DEPTH_SUPPORTED = `SRE_DEPTH_SUPPORTED(HEAVY_DEPTH);
  localparam COUNTERS_SUPPORTED = `SRE_COUNTERS_SUPPORTED(LIGHT_COUNTERS);
  localparam SIZE_SUPPORTED = DEPTH_SUPPORTED && COUNTERS_SUPPORTED &&
      (LIGHT_COUNTERS >= 8 * HEAVY_DEPTH);

  generate
    if (!SIZE_SUPPORTED) begin : g_unsupported_size
      sre_epoch_size_not_supported u_size_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // initialization clear
  reg                                 init_done_reg;
  reg     [         MAINT_ADDR_W-1:0] init_addr_reg;
  reg                                 init_done_next;
  reg     [         MAINT_ADDR_W-1:0] init_addr_next;
  wire                                init_heavy_wr_en;

  // swap sequence
  reg                                 pending_reg;
  reg                                 config_hold_reg;
  reg                                 decide_reg;
  reg                                 commit_reg;
  reg                                 arm_clear_reg;
  reg                                 deferred_reg;
  reg                                 closed_busy_reg;
  reg                                 pending_next;
  reg                                 config_hold_next;
  reg                                 start;
  reg                                 deferred_next;
  reg                                 closed_busy_next;

  // epoch timer
  reg     [             LENGTH_W-1:0] timer_reg;
  reg                                 timer_run_reg;
  reg     [             LENGTH_W-1:0] timer_next;
  reg                                 timer_run_next;
  wire    [             LENGTH_W-1:0] timer_load;
  wire                                timer_request;
  wire                                swap_request;
  wire                                can_start;

  // drain to hand-over
  reg                                 drain_active_reg;
  reg     [        DRAIN_COUNT_W-1:0] drain_count_reg;
  reg                                 export_start_reg;
  reg                                 drain_active_next;
  reg     [        DRAIN_COUNT_W-1:0] drain_count_next;

  // active configuration
  reg     [              EPOCH_W-1:0] epoch_number_reg;
  reg     [                GEN_W-1:0] generation_reg;
  reg     [           KEY_MODE_W-1:0] active_key_mode_reg;
  reg                                 active_count_mode_reg;
  reg     [             LAMBDA_W-1:0] active_lambda_log2_reg;
  reg     [             LENGTH_W-1:0] active_epoch_length_reg;
  reg     [              EPOCH_W-1:0] epoch_number_next;
  reg     [                GEN_W-1:0] generation_next;
  reg     [           KEY_MODE_W-1:0] active_key_mode_next;
  reg                                 active_count_mode_next;
  reg     [             LAMBDA_W-1:0] active_lambda_log2_next;
  reg     [             LENGTH_W-1:0] active_epoch_length_next;

  // per-bank configuration
  reg     [   `SRE_BANKS*EPOCH_W-1:0] bank_epoch_reg;
  reg     [     `SRE_BANKS*GEN_W-1:0] bank_generation_reg;
  reg     [`SRE_BANKS*KEY_MODE_W-1:0] bank_key_mode_reg;
  reg     [           `SRE_BANKS-1:0] bank_count_mode_reg;
  reg     [  `SRE_BANKS*LAMBDA_W-1:0] bank_lambda_log2_reg;
  reg     [   `SRE_BANKS*EPOCH_W-1:0] bank_epoch_next;
  reg     [     `SRE_BANKS*GEN_W-1:0] bank_generation_next;
  reg     [`SRE_BANKS*KEY_MODE_W-1:0] bank_key_mode_next;
  reg     [           `SRE_BANKS-1:0] bank_count_mode_next;
  reg     [  `SRE_BANKS*LAMBDA_W-1:0] bank_lambda_log2_next;

  // per-bank epoch totals
  reg     [   `SRE_BANKS*TOTAL_W-1:0] bank_records_reg;
  reg     [   `SRE_BANKS*TOTAL_W-1:0] bank_filtered_reg;
  reg     [   `SRE_BANKS*BYTES_W-1:0] bank_bytes_reg;
  reg     [   `SRE_BANKS*TOTAL_W-1:0] bank_evictions_reg;
  reg     [   `SRE_BANKS*TOTAL_W-1:0] bank_records_next;
  reg     [   `SRE_BANKS*TOTAL_W-1:0] bank_filtered_next;
  reg     [   `SRE_BANKS*BYTES_W-1:0] bank_bytes_next;
  reg     [   `SRE_BANKS*TOTAL_W-1:0] bank_evictions_next;

  wire    [              BYTES_W-1:0] length_wide;
  wire                                active_bank;
  wire                                closed_bank;
  wire                                new_bank;
  integer                             bank;

  assign length_wide = {{(BYTES_W - `SRE_LEN_W) {1'b0}}, stat_length};
  assign active_bank = epoch_number_reg[0];
  assign closed_bank = !active_bank;
  assign new_bank    = !active_bank;

  // ---------------------------------------------------------------------------
  // Initialization clear
  // ---------------------------------------------------------------------------
  always @(*) begin
    init_addr_next = init_addr_reg;
    init_done_next = init_done_reg;

    if (!init_done_reg) begin
      init_addr_next = init_addr_reg + 1'b1;
      if (init_addr_reg == INIT_LAST_ADDR) begin
        init_done_next = 1'b1;
      end
    end
  end

  // heavy words end below the light word count
  assign init_heavy_wr_en = ({1'b0, init_addr_reg} < HEAVY_WORDS);

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_addr_reg <= {MAINT_ADDR_W{1'b0}};
    end else begin
      init_done_reg <= init_done_next;
      init_addr_reg <= init_addr_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance channel
  // ---------------------------------------------------------------------------
  // The export sweep passes through unregistered, so the maintenance read
  // latency seen by the export unit is that of the RAM units alone.
  assign maint_all_banks   = !init_done_reg;
  assign maint_bank        = init_done_reg && exp_maint_bank;
  assign maint_heavy_rd_en = init_done_reg && exp_maint_heavy_rd_en;
  assign maint_light_rd_en = init_done_reg && exp_maint_light_rd_en;
  assign maint_rd_addr     = exp_maint_rd_addr;
  assign maint_heavy_wr_en = init_done_reg ? exp_maint_heavy_wr_en : init_heavy_wr_en;
  assign maint_light_wr_en = init_done_reg ? exp_maint_light_wr_en : 1'b1;
  assign maint_wr_addr     = init_done_reg ? exp_maint_wr_addr : init_addr_reg;

  // ---------------------------------------------------------------------------
  // Swap requests
  // ---------------------------------------------------------------------------
  assign timer_request     = timer_run_reg && (timer_reg == {LENGTH_W{1'b0}});
  assign swap_request      = swap_cmd || timer_request;
  assign can_start         = init_done_reg && !closed_busy_reg && !config_hold_reg;

  // A swap takes three cycles. In the cycle a request may commit, the hold
  // register is set. In the next (decide) cycle the arm bit and the shadow
  // configuration are sampled, and at its end the stamp, epoch number and
  // active configuration change. The cycle after that is the first of the new
  // epoch and carries commit, matrix_load and arm_clear. config_hold covers the
  // decide and commit cycles, so no shadow write lands between the sample and
  // the matrix load at the end of the commit cycle.
  //
  // A request seen in the decide cycle joins the swap being committed. From
  // the commit cycle on the closed bank is busy, so a new request is deferred.
  always @(*) begin
    pending_next  = pending_reg;
    start         = 1'b0;
    deferred_next = 1'b0;

    if (pending_reg) begin
      if (can_start) begin
        start        = 1'b1;
        pending_next = 1'b0;
      end
    end else if (swap_request && !decide_reg) begin
      if (can_start) begin
        start = 1'b1;
      end else begin
        pending_next  = 1'b1;
        deferred_next = 1'b1;
      end
    end
  end

  always @(*) begin
    config_hold_next = start || decide_reg;
    closed_busy_next = closed_busy_reg;

    if (decide_reg) begin
      closed_busy_next = 1'b1;
    end else if (export_done) begin
      closed_busy_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg     <= 1'b0;
      config_hold_reg <= 1'b0;
      decide_reg      <= 1'b0;
      commit_reg      <= 1'b0;
      arm_clear_reg   <= 1'b0;
      deferred_reg    <= 1'b0;
      closed_busy_reg <= 1'b0;
    end else begin
      pending_reg     <= pending_next;
      config_hold_reg <= config_hold_next;
      decide_reg      <= start;
      commit_reg      <= decide_reg;
      arm_clear_reg   <= decide_reg && armed;
      deferred_reg    <= deferred_next;
      closed_busy_reg <= closed_busy_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch timer
  // ---------------------------------------------------------------------------
  // Epoch 0 starts in the first cycle with init_done high, and every later
  // epoch in its commit cycle. The count runs down from there and requests
  // at zero, SWAP_LEAD cycles before the length has passed, so that the
  // commit lands exactly one length after the start. Lengths up to SWAP_LEAD
  // request in the first cycle, when the closed bank is still busy.
  assign timer_load = (active_epoch_length_next > SWAP_LEAD) ?
      active_epoch_length_next - SWAP_LEAD : {LENGTH_W{1'b0}};

  always @(*) begin
    timer_next     = timer_reg;
    timer_run_next = timer_run_reg;

    if (decide_reg) begin
      timer_next     = timer_load;
      timer_run_next = (active_epoch_length_next != {LENGTH_W{1'b0}});
    end else if (init_done_next && !init_done_reg) begin
      timer_next     = timer_load;
      timer_run_next = (active_epoch_length_reg != {LENGTH_W{1'b0}});
    end else if (timer_request) begin
      timer_run_next = 1'b0;
    end else if (timer_run_reg) begin
      timer_next = timer_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg     <= {LENGTH_W{1'b0}};
      timer_run_reg <= 1'b0;
    end else begin
      timer_reg     <= timer_next;
      timer_run_reg <= timer_run_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Active configuration
  // ---------------------------------------------------------------------------
  always @(*) begin
    epoch_number_next        = epoch_number_reg;
    generation_next          = generation_reg;
    active_key_mode_next     = active_key_mode_reg;
    active_count_mode_next   = active_count_mode_reg;
    active_lambda_log2_next  = active_lambda_log2_reg;
    active_epoch_length_next = active_epoch_length_reg;

    if (decide_reg) begin
      epoch_number_next = epoch_number_reg + 1'b1;
      if (armed) begin
        generation_next          = generation_reg + 1'b1;
        active_key_mode_next     = shadow_key_mode;
        active_count_mode_next   = shadow_count_mode;
        active_lambda_log2_next  = shadow_lambda_log2;
        active_epoch_length_next = shadow_epoch_length;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_number_reg        <= {EPOCH_W{1'b0}};
      generation_reg          <= {GEN_W{1'b0}};
      active_key_mode_reg     <= `SRE_KEY_MODE_V4_TUPLE;
      active_count_mode_reg   <= `SRE_COUNT_PACKETS;
      active_lambda_log2_reg  <= RESET_LAMBDA_LOG2;
      active_epoch_length_reg <= {LENGTH_W{1'b0}};
    end else begin
      epoch_number_reg        <= epoch_number_next;
      generation_reg          <= generation_next;
      active_key_mode_reg     <= active_key_mode_next;
      active_count_mode_reg   <= active_count_mode_next;
      active_lambda_log2_reg  <= active_lambda_log2_next;
      active_epoch_length_reg <= active_epoch_length_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-bank configuration
  // ---------------------------------------------------------------------------
  always @(*) begin
    bank_epoch_next       = bank_epoch_reg;
    bank_generation_next  = bank_generation_reg;
    bank_key_mode_next    = bank_key_mode_reg;
    bank_count_mode_next  = bank_count_mode_reg;
    bank_lambda_log2_next = bank_lambda_log2_reg;

    if (decide_reg) begin
      bank_epoch_next[new_bank*EPOCH_W+:EPOCH_W]          = epoch_number_next;
      bank_generation_next[new_bank*GEN_W+:GEN_W]         = generation_next;
      bank_key_mode_next[new_bank*KEY_MODE_W+:KEY_MODE_W] = active_key_mode_next;
      bank_count_mode_next[new_bank]                      = active_count_mode_next;
      bank_lambda_log2_next[new_bank*LAMBDA_W+:LAMBDA_W]  = active_lambda_log2_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_epoch_reg       <= {(`SRE_BANKS * EPOCH_W) {1'b0}};
      bank_generation_reg  <= {(`SRE_BANKS * GEN_W) {1'b0}};
      bank_key_mode_reg    <= {`SRE_BANKS{`SRE_KEY_MODE_V4_TUPLE}};
      bank_count_mode_reg  <= {`SRE_BANKS{`SRE_COUNT_PACKETS}};
      bank_lambda_log2_reg <= {`SRE_BANKS{RESET_LAMBDA_LOG2}};
    end else begin
      bank_epoch_reg       <= bank_epoch_next;
      bank_generation_reg  <= bank_generation_next;
      bank_key_mode_reg    <= bank_key_mode_next;
      bank_count_mode_reg  <= bank_count_mode_next;
      bank_lambda_log2_reg <= bank_lambda_log2_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-bank epoch totals
  // ---------------------------------------------------------------------------
  // The bank that becomes active is cleared in the decide cycle. No operation
  // is stamped with it before the commit, so no pulse of its own is lost.
  always @(*) begin
    bank_records_next   = bank_records_reg;
    bank_filtered_next  = bank_filtered_reg;
    bank_bytes_next     = bank_bytes_reg;
    bank_evictions_next = bank_evictions_reg;

    for (bank = 0; bank < `SRE_BANKS; bank = bank + 1) begin
      if (decide_reg && (new_bank == bank[0])) begin
        bank_records_next[bank*TOTAL_W+:TOTAL_W]   = {TOTAL_W{1'b0}};
        bank_filtered_next[bank*TOTAL_W+:TOTAL_W]  = {TOTAL_W{1'b0}};
        bank_bytes_next[bank*BYTES_W+:BYTES_W]     = {BYTES_W{1'b0}};
        bank_evictions_next[bank*TOTAL_W+:TOTAL_W] = {TOTAL_W{1'b0}};
      end else begin
        if (stat_record && (stat_bank == bank[0])) begin
          bank_records_next[bank*TOTAL_W+:TOTAL_W] = bank_records_reg[bank*TOTAL_W+:TOTAL_W] + 1'b1;
          if (stat_filtered) begin
            bank_filtered_next[bank*TOTAL_W+:TOTAL_W] =
                bank_filtered_reg[bank*TOTAL_W+:TOTAL_W] + 1'b1;
          end else begin
            bank_bytes_next[bank*BYTES_W+:BYTES_W] =
                bank_bytes_reg[bank*BYTES_W+:BYTES_W] + length_wide;
          end
        end
        if (stat_eviction && (stat_heavy_bank == bank[0])) begin
          bank_evictions_next[bank*TOTAL_W+:TOTAL_W] =
              bank_evictions_reg[bank*TOTAL_W+:TOTAL_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_records_reg   <= {(`SRE_BANKS * TOTAL_W) {1'b0}};
      bank_filtered_reg  <= {(`SRE_BANKS * TOTAL_W) {1'b0}};
      bank_bytes_reg     <= {(`SRE_BANKS * BYTES_W) {1'b0}};
      bank_evictions_reg <= {(`SRE_BANKS * TOTAL_W) {1'b0}};
    end else begin
      bank_records_reg   <= bank_records_next;
      bank_filtered_reg  <= bank_filtered_next;
      bank_bytes_reg     <= bank_bytes_next;
      bank_evictions_reg <= bank_evictions_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain and hand-over
  // ---------------------------------------------------------------------------
  always @(*) begin
    drain_active_next = drain_active_reg;
    drain_count_next  = drain_count_reg;

    if (decide_reg) begin
      drain_active_next = 1'b1;
      drain_count_next  = {DRAIN_COUNT_W{1'b0}};
    end else if (drain_active_reg) begin
      drain_count_next = drain_count_reg + 1'b1;
      if (drain_count_reg == DRAIN_LAST) begin
        drain_active_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_active_reg <= 1'b0;
      drain_count_reg  <= {DRAIN_COUNT_W{1'b0}};
      export_start_reg <= 1'b0;
    end else begin
      drain_active_reg <= drain_active_next;
      drain_count_reg  <= drain_count_next;
      export_start_reg <= drain_active_reg && (drain_count_reg == DRAIN_LAST);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign init_done           = init_done_reg;
  assign stamp_bank          = active_bank;
  assign stamp_key_mode      = active_key_mode_reg;
  assign stamp_count_mode    = active_count_mode_reg;
  assign stamp_lambda_log2   = active_lambda_log2_reg;
  assign matrix_load         = arm_clear_reg;
  assign config_hold         = config_hold_reg;
  assign commit              = commit_reg;
  assign arm_clear           = arm_clear_reg;
  assign epoch_number        = epoch_number_reg;
  assign generation          = generation_reg;
  assign swap_pending        = pending_reg;
  assign active_epoch_length = active_epoch_length_reg;
  assign bank_epoch          = bank_epoch_reg;
  assign bank_generation     = bank_generation_reg;
  assign stat_deferred       = deferred_reg;

  // Closed-epoch totals are not copied at the commit. They are read from the
  // registers of the inactive bank, to which stat pulses of operations still
  // in flight keep adding. They are final when export_start pulses,
  // SRE_DRAIN_CYCLES after the commit, and hold until the next commit. The CSR
  // block holds reads of the closed-epoch registers for that window.
  assign closed_epoch        = bank_epoch_reg[closed_bank*EPOCH_W+:EPOCH_W];
  assign closed_records      = bank_records_reg[closed_bank*TOTAL_W+:TOTAL_W];
  assign closed_filtered     = bank_filtered_reg[closed_bank*TOTAL_W+:TOTAL_W];
  assign closed_bytes        = bank_bytes_reg[closed_bank*BYTES_W+:BYTES_W];

  // export hand-over
  assign export_start        = export_start_reg;
  assign export_bank         = closed_bank;
  assign export_epoch        = closed_epoch;
  assign export_generation   = bank_generation_reg[closed_bank*GEN_W+:GEN_W];
  assign export_key_mode     = bank_key_mode_reg[closed_bank*KEY_MODE_W+:KEY_MODE_W];
  assign export_count_mode   = bank_count_mode_reg[closed_bank];
  assign export_lambda_log2  = bank_lambda_log2_reg[closed_bank*LAMBDA_W+:LAMBDA_W];
  assign export_records      = closed_records;
  assign export_filtered     = closed_filtered;
  assign export_bytes        = closed_bytes;
  assign export_evictions    = bank_evictions_reg[closed_bank*TOTAL_W+:TOTAL_W];

endmodule
