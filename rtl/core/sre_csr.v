// =============================================================================
// sre_csr.v : AXI4-Lite register block, counters and interrupt
// =============================================================================
`include "sre_defs.vh"

module sre_csr #(
    parameter HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire clk,
    input wire rst_n,

    input  wire [`SRE_CSR_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`SRE_CSR_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    output wire                       swap_cmd,
    output wire                       armed,
    output wire [`SRE_KEY_MODE_W-1:0] shadow_key_mode,
    output wire                       shadow_count_mode,
    output wire [  `SRE_LAMBDA_W-1:0] shadow_lambda_log2,
    output wire [               31:0] shadow_epoch_length,

    output wire                           matrix_write,
    output wire [`SRE_MATRIX_INDEX_W-1:0] matrix_write_index,
    output wire [                   31:0] matrix_write_data,
    output wire [`SRE_MATRIX_INDEX_W-1:0] matrix_read_index,
    input  wire [                   31:0] matrix_read_data,

    input wire                       config_hold,
    input wire                       commit,
    input wire                       arm_clear,
    input wire                       init_done,
    input wire                       active_bank,
    input wire [`SRE_KEY_MODE_W-1:0] active_key_mode,
    input wire                       active_count_mode,
    input wire [  `SRE_LAMBDA_W-1:0] active_lambda_log2,
    input wire [               31:0] active_epoch_length,
    input wire [   `SRE_EPOCH_W-1:0] epoch_number,
    input wire [     `SRE_GEN_W-1:0] generation,
    input wire                       swap_pending,
    input wire [   `SRE_EPOCH_W-1:0] closed_epoch,
    input wire [   `SRE_TOTAL_W-1:0] closed_records,
    input wire [   `SRE_TOTAL_W-1:0] closed_filtered,
    input wire [   `SRE_BYTES_W-1:0] closed_bytes,

    output wire                       export_enable,
    output wire                       light_enable,
    output wire [`SRE_AXI_ADDR_W-1:0] slot_base,
    output wire [               31:0] slot_stride,
    output wire [`SRE_RING_IDX_W-1:0] ring_count,
    output wire [`SRE_AXI_ADDR_W-1:0] comp_base,
    output wire [`SRE_RING_IDX_W-1:0] consumer_index,
    output wire                       ring_reset,
    input  wire [`SRE_RING_IDX_W-1:0] producer_index,
    input  wire                       export_busy,
    input  wire                       export_waiting,
    input  wire                       ev_export_done,
    input  wire                       ev_data_error,
    input  wire                       ev_comp_error,
    input  wire [   `SRE_EPOCH_W-1:0] fail_epoch,
    input  wire [`SRE_RING_IDX_W-1:0] fail_slot,

    input  wire stat_record,
    input  wire stat_filtered,
    input  wire stat_query,
    input  wire stat_eviction,
    input  wire stat_vplus_sat,
    input  wire stat_light_sat,
    input  wire stat_deferred,
    input  wire stat_exported,
    input  wire stat_dropped,
    input  wire stat_export_error,
    output wire irq
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam ADDR_W = `SRE_CSR_ADDR_W;
  localparam DATA_W = 32;
  localparam LENGTH_W = 32;
  localparam IDX_W = `SRE_RING_IDX_W;
  localparam IRQ_W = `SRE_IRQ_W;
  localparam COUNTERS = `SRE_COUNTERS;
  localparam COUNTER_W = `SRE_COUNTER_W;
  localparam COUNTER_HIGH_W = COUNTER_W - DATA_W;
  localparam COUNTER_SEL_W = 4;
  localparam SETTLE_W = 5;

  // matrix words
  localparam MATRIX_WORDS = `SRE_MATRIX_WORDS(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);
  localparam MATRIX_INDEX_W = `SRE_MATRIX_INDEX_W;
  localparam MATRIX_SPAN = 4 * (MATRIX_WORDS - 1);

  // address ranges
  localparam [ADDR_W-1:0] MATRIX_BASE = `SRE_REG_MATRIX_BASE;
  localparam [ADDR_W-1:0] MATRIX_LAST = MATRIX_BASE + MATRIX_SPAN[ADDR_W-1:0];
  localparam [ADDR_W-1:0] COUNTER_BASE = `SRE_REG_CNT_BASE;
  localparam [ADDR_W-1:0] COUNTER_LAST = `SRE_REG_CNT_BASE + 8 * `SRE_COUNTERS - 4;

  // geometry fields
  localparam GEO_FIELD_W = 8;
  localparam DEPTH_LOG2 = `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam LIGHT_LOG2 = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam [GEO_FIELD_W-1:0] GEO_TABLES = HEAVY_TABLES[GEO_FIELD_W-1:0];
  localparam [GEO_FIELD_W-1:0] GEO_DEPTH_LOG2 = DEPTH_LOG2[GEO_FIELD_W-1:0];
  localparam [GEO_FIELD_W-1:0] GEO_LIGHT_LOG2 = LIGHT_LOG2[GEO_FIELD_W-1:0];

  // register fields
  localparam SLOT_ALIGN = 12;
  localparam COMP_ALIGN = 6;
  localparam [`SRE_LAMBDA_W-1:0] LAMBDA_LOG2_RESET = 3'd3;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = `SRE_DRAIN_CYCLES;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  localparam SIZE_SUPPORTED = `SRE_SIZES_SUPPORTED(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);

  generate
    if (!SIZE_SUPPORTED) begin : g_unsupported_size
      sre_csr_size_not_supported u_size_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // write channel
  reg                                awready_reg;
  reg                                wready_reg;
  reg                                aw_held_reg;
  reg                                w_held_reg;
  reg  [                 ADDR_W-1:0] write_addr_reg;
  reg  [                 DATA_W-1:0] write_data_reg;
  reg                                write_pending_reg;
  reg                                bvalid_reg;
  reg  [                        1:0] bresp_reg;

  // read channel
  reg                                arready_reg;
  reg                                ar_held_reg;
  reg  [                 ADDR_W-1:0] read_addr_reg;
  reg                                rvalid_reg;
  reg  [                 DATA_W-1:0] rdata_reg;
  reg  [                        1:0] rresp_reg;
  reg  [               SETTLE_W-1:0] settle_reg;

  // control and shadow configuration
  reg                                armed_reg;
  reg                                export_enable_reg;
  reg                                light_enable_reg;
  reg  [        `SRE_KEY_MODE_W-1:0] cfg_key_mode_reg;
  reg                                cfg_count_mode_reg;
  reg  [          `SRE_LAMBDA_W-1:0] cfg_lambda_log2_reg;
  reg  [               LENGTH_W-1:0] cfg_epoch_length_reg;

  // matrix port
  reg                                matrix_write_reg;
  reg  [         MATRIX_INDEX_W-1:0] matrix_write_index_reg;
  reg  [                 DATA_W-1:0] matrix_write_data_reg;
  reg  [         MATRIX_INDEX_W-1:0] matrix_read_index_reg;
  reg                                matrix_read_pending_reg;

  // ring
  reg  [      DATA_W-SLOT_ALIGN-1:0] slot_base_lo_reg;
  reg  [                 DATA_W-1:0] slot_base_hi_reg;
  reg  [      DATA_W-SLOT_ALIGN-1:0] slot_stride_reg;
  reg  [                  IDX_W-1:0] ring_count_reg;
  reg  [      DATA_W-COMP_ALIGN-1:0] comp_base_lo_reg;
  reg  [                 DATA_W-1:0] comp_base_hi_reg;
  reg  [                  IDX_W-1:0] consumer_reg;

  // interrupt
  reg  [                  IRQ_W-1:0] irq_status_reg;
  reg  [                  IRQ_W-1:0] irq_enable_reg;
  reg                                irq_reg;

  // counters
  reg  [               COUNTERS-1:0] event_reg;
  reg  [     COUNTERS*COUNTER_W-1:0] counter_reg;
  reg  [COUNTERS*COUNTER_HIGH_W-1:0] counter_high_reg;

  // ---------------------------------------------------------------------------
  // Bus handshakes
  // ---------------------------------------------------------------------------
  wire                               aw_fire;
  wire                               w_fire;
  wire                               b_fire;
  wire                               ar_fire;
  wire                               r_fire;
  wire                               aw_held_next;
  wire                               w_held_next;
  wire                               ar_held_next;
  wire                               unused_inputs;

  // Each ready is the inverse of its held flag, one cycle late after reset so
  // that it stays low in the first cycle with rst_n high.
  assign aw_fire       = s_axil_awvalid && s_axil_awready;
  assign w_fire        = s_axil_wvalid && s_axil_wready;
  assign b_fire        = bvalid_reg && s_axil_bready;
  assign ar_fire       = s_axil_arvalid && s_axil_arready;
  assign r_fire        = rvalid_reg && s_axil_rready;

  assign aw_held_next  = aw_fire || (aw_held_reg && !b_fire);
  assign w_held_next   = w_fire || (w_held_reg && !b_fire);
  assign ar_held_next  = ar_fire || (ar_held_reg && !r_fire);

  // Protection and strobes carry no meaning in this block
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb};

  always @(posedge clk) begin
    if (!rst_n) begin
      awready_reg    <= 1'b0;
      wready_reg     <= 1'b0;
      arready_reg    <= 1'b0;
      aw_held_reg    <= 1'b0;
      w_held_reg     <= 1'b0;
      ar_held_reg    <= 1'b0;
      write_addr_reg <= {ADDR_W{1'b0}};
      write_data_reg <= {DATA_W{1'b0}};
      read_addr_reg  <= {ADDR_W{1'b0}};
    end else begin
      awready_reg <= !aw_held_next;
      wready_reg  <= !w_held_next;
      arready_reg <= !ar_held_next;
      aw_held_reg <= aw_held_next;
      w_held_reg  <= w_held_next;
      ar_held_reg <= ar_held_next;

      if (aw_fire) begin
        write_addr_reg <= s_axil_awaddr;
      end
      if (w_fire) begin
        write_data_reg <= s_axil_wdata;
      end
      if (ar_fire) begin
        read_addr_reg <= s_axil_araddr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  wire                      write_is_matrix;
  wire                      write_is_shadow;
  wire                      write_fire;
  wire                      write_ok;
  wire [MATRIX_INDEX_W-1:0] write_matrix_index;
  reg                       write_ctrl;
  reg                       write_irq_status;
  reg                       write_irq_enable;
  reg                       write_cfg_mode;
  reg                       write_cfg_length;
  reg                       write_slot_base_lo;
  reg                       write_slot_base_hi;
  reg                       write_slot_stride;
  reg                       write_ring_count;
  reg                       write_comp_base_lo;
  reg                       write_comp_base_hi;
  reg                       write_consumer;
  reg                       write_ring;
  reg                       write_mapped;
  reg                       write_error;

  assign write_is_matrix = (write_addr_reg[1:0] == 2'b00) && (write_addr_reg >= MATRIX_BASE) &&
      (write_addr_reg <= MATRIX_LAST);
  assign write_is_shadow = write_is_matrix || (write_addr_reg == `SRE_REG_CFG_MODE) ||
      (write_addr_reg == `SRE_REG_CFG_EPOCH_LEN);

  assign write_matrix_index = write_addr_reg[MATRIX_INDEX_W+1:2] - MATRIX_BASE[MATRIX_INDEX_W+1:2];

  always @(*) begin
    write_ctrl         = 1'b0;
    write_irq_status   = 1'b0;
    write_irq_enable   = 1'b0;
    write_cfg_mode     = 1'b0;
    write_cfg_length   = 1'b0;
    write_slot_base_lo = 1'b0;
    write_slot_base_hi = 1'b0;
    write_slot_stride  = 1'b0;
    write_ring_count   = 1'b0;
    write_comp_base_lo = 1'b0;
    write_comp_base_hi = 1'b0;
    write_consumer     = 1'b0;

    case (write_addr_reg)
      `SRE_REG_CTRL:          write_ctrl = 1'b1;
      `SRE_REG_IRQ_STATUS:    write_irq_status = 1'b1;
      `SRE_REG_IRQ_ENABLE:    write_irq_enable = 1'b1;
      `SRE_REG_CFG_MODE:      write_cfg_mode = 1'b1;
      `SRE_REG_CFG_EPOCH_LEN: write_cfg_length = 1'b1;
      `SRE_REG_SLOT_BASE_LO:  write_slot_base_lo = 1'b1;
      `SRE_REG_SLOT_BASE_HI:  write_slot_base_hi = 1'b1;
      `SRE_REG_SLOT_STRIDE:   write_slot_stride = 1'b1;
      `SRE_REG_RING_COUNT:    write_ring_count = 1'b1;
      `SRE_REG_COMP_BASE_LO:  write_comp_base_lo = 1'b1;
      `SRE_REG_COMP_BASE_HI:  write_comp_base_hi = 1'b1;
      `SRE_REG_CONSUMER:      write_consumer = 1'b1;
      default:                ;
    endcase

    write_ring = write_slot_base_lo || write_slot_base_hi || write_slot_stride ||
        write_ring_count || write_comp_base_lo || write_comp_base_hi;
    write_mapped = write_ctrl || write_irq_status || write_irq_enable || write_cfg_mode ||
        write_cfg_length || write_ring || write_consumer || write_is_matrix;

    // read-only and unmapped addresses, locked ring, consumer out of range
    write_error = !write_mapped || (write_ring && (export_enable_reg || export_busy)) ||
        (write_consumer && (write_data_reg >= {{(DATA_W - IDX_W) {1'b0}}, ring_count_reg}));
  end

  // ---------------------------------------------------------------------------
  // Write execution
  // ---------------------------------------------------------------------------
  // A write is carried out one cycle after both halves are held, so the
  // decode above starts from flops. A shadow write waits while the epoch
  // manager samples and loads the configuration, so it lands wholly before or
  // after the load.
  assign write_fire = write_pending_reg && !(config_hold && write_is_shadow);

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pending_reg <= 1'b0;
      bvalid_reg        <= 1'b0;
      bresp_reg         <= `SRE_RESP_OKAY;
    end else begin
      if (write_fire) begin
        write_pending_reg <= 1'b0;
      end else if (aw_held_reg && w_held_reg && !bvalid_reg) begin
        write_pending_reg <= 1'b1;
      end

      if (write_fire) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= write_error ? `SRE_RESP_SLVERR : `SRE_RESP_OKAY;
      end else if (b_fire) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  assign write_ok = write_fire && !write_error;

  // ---------------------------------------------------------------------------
  // Control and shadow configuration
  // ---------------------------------------------------------------------------
  reg                     armed_next;
  wire                    armed_read;
  reg [`SRE_LAMBDA_W-1:0] write_lambda_log2;

  // An arm write wins over arm_clear in the same cycle, since the commit that
  // pulses arm_clear has already sampled the bit.
  always @(*) begin
    armed_next = armed_reg;
    if (write_ok && write_ctrl && write_data_reg[`SRE_CTRL_ARM_BIT]) begin
      armed_next = 1'b1;
    end else if (write_ok && write_is_shadow) begin
      armed_next = 1'b0;
    end else if (arm_clear) begin
      armed_next = 1'b0;
    end
  end

  // The generation moves at the start of the commit cycle, but arm_clear
  // clears the flop only at its end, so a read in that cycle masks the bit.
  assign armed_read = armed_reg && !arm_clear;

  always @(*) begin
    write_lambda_log2 = write_data_reg[`SRE_CFG_LAMBDA_LSB+:`SRE_LAMBDA_W];
    if (write_lambda_log2 < `SRE_LAMBDA_LOG2_MIN) begin
      write_lambda_log2 = `SRE_LAMBDA_LOG2_MIN;
    end else if (write_lambda_log2 > `SRE_LAMBDA_LOG2_MAX) begin
      write_lambda_log2 = `SRE_LAMBDA_LOG2_MAX;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg            <= 1'b0;
      export_enable_reg    <= 1'b0;
      light_enable_reg     <= 1'b0;
      cfg_key_mode_reg     <= `SRE_KEY_MODE_V4_TUPLE;
      cfg_count_mode_reg   <= `SRE_COUNT_PACKETS;
      cfg_lambda_log2_reg  <= LAMBDA_LOG2_RESET;
      cfg_epoch_length_reg <= {LENGTH_W{1'b0}};
    end else begin
      armed_reg <= armed_next;

      if (write_ok && write_ctrl) begin
        export_enable_reg <= write_data_reg[`SRE_CTRL_EXPORT_EN_BIT];
        light_enable_reg  <= write_data_reg[`SRE_CTRL_LIGHT_EN_BIT];
      end

      if (write_ok && write_cfg_mode) begin
        cfg_key_mode_reg    <= write_data_reg[`SRE_CFG_KEY_MODE_LSB+:`SRE_KEY_MODE_W];
        cfg_count_mode_reg  <= write_data_reg[`SRE_CFG_COUNT_MODE_BIT];
        cfg_lambda_log2_reg <= write_lambda_log2;
      end

      if (write_ok && write_cfg_length) begin
        cfg_epoch_length_reg <= write_data_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Matrix port
  // ---------------------------------------------------------------------------
  // A matrix write reaches the hash unit one cycle after it is carried out
  // here. A write carried out two cycles before the commit lands at the end
  // of the decide cycle, and the next one that may be carried out lands after
  // the commit cycle, so the hold-off brackets the load at the end of the
  // commit cycle.
  //
  // The read index is taken from the address at its handshake, so the hash
  // unit reads the word in the cycle the read is carried out.
  wire [MATRIX_INDEX_W-1:0] ar_matrix_index;

  assign ar_matrix_index = s_axil_araddr[MATRIX_INDEX_W+1:2] - MATRIX_BASE[MATRIX_INDEX_W+1:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      matrix_write_reg       <= 1'b0;
      matrix_write_index_reg <= {MATRIX_INDEX_W{1'b0}};
      matrix_write_data_reg  <= {DATA_W{1'b0}};
      matrix_read_index_reg  <= {MATRIX_INDEX_W{1'b0}};
    end else begin
      matrix_write_reg <= write_ok && write_is_matrix;
      if (write_ok && write_is_matrix) begin
        matrix_write_index_reg <= write_matrix_index;
        matrix_write_data_reg  <= write_data_reg;
      end

      if (ar_fire) begin
        matrix_read_index_reg <= ar_matrix_index;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_base_lo_reg <= {(DATA_W - SLOT_ALIGN) {1'b0}};
      slot_base_hi_reg <= {DATA_W{1'b0}};
      slot_stride_reg  <= {(DATA_W - SLOT_ALIGN) {1'b0}};
      ring_count_reg   <= {IDX_W{1'b0}};
      comp_base_lo_reg <= {(DATA_W - COMP_ALIGN) {1'b0}};
      comp_base_hi_reg <= {DATA_W{1'b0}};
      consumer_reg     <= {IDX_W{1'b0}};
    end else begin
      if (write_ok && write_slot_base_lo) begin
        slot_base_lo_reg <= write_data_reg[DATA_W-1:SLOT_ALIGN];
      end
      if (write_ok && write_slot_base_hi) begin
        slot_base_hi_reg <= write_data_reg;
      end
      if (write_ok && write_slot_stride) begin
        slot_stride_reg <= write_data_reg[DATA_W-1:SLOT_ALIGN];
      end
      if (write_ok && write_comp_base_lo) begin
        comp_base_lo_reg <= write_data_reg[DATA_W-1:COMP_ALIGN];
      end
      if (write_ok && write_comp_base_hi) begin
        comp_base_hi_reg <= write_data_reg;
      end

      if (write_ok && write_ring_count) begin
        ring_count_reg <= write_data_reg[IDX_W-1:0];
      end

      if (write_ok && (write_ring_count || write_slot_stride)) begin
        consumer_reg <= {IDX_W{1'b0}};
      end else if (write_ok && write_consumer) begin
        consumer_reg <= write_data_reg[IDX_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  wire [IRQ_W-1:0] irq_cause;
  wire [IRQ_W-1:0] irq_clear;

  assign irq_cause = {ev_comp_error, ev_data_error, ev_export_done, commit};
  assign irq_clear = (write_ok && write_irq_status) ? write_data_reg[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_cause;
      if (write_ok && write_irq_enable) begin
        irq_enable_reg <= write_data_reg[IRQ_W-1:0];
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  integer counter;
  integer selected;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg   <= {COUNTERS{1'b0}};
      counter_reg <= {(COUNTERS * COUNTER_W) {1'b0}};
    end else begin
      event_reg[`SRE_CNT_RECORDS]       <= stat_record;
      event_reg[`SRE_CNT_FILTERED]      <= stat_filtered;
      event_reg[`SRE_CNT_QUERIES]       <= stat_query;
      event_reg[`SRE_CNT_EVICTIONS]     <= stat_eviction;
      event_reg[`SRE_CNT_VPLUS_SAT]     <= stat_vplus_sat;
      event_reg[`SRE_CNT_LIGHT_SAT]     <= stat_light_sat;
      event_reg[`SRE_CNT_DEFERRED]      <= stat_deferred;
      event_reg[`SRE_CNT_EXPORTED]      <= stat_exported;
      event_reg[`SRE_CNT_DROPPED]       <= stat_dropped;
      event_reg[`SRE_CNT_EXPORT_ERRORS] <= stat_export_error;

      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
        counter_reg[counter*COUNTER_W+:COUNTER_W] <=
            counter_reg[counter*COUNTER_W+:COUNTER_W] + event_reg[counter];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  wire                      read_is_matrix;
  wire                      read_is_counter;
  wire                      read_is_closed;
  wire                      read_wait;
  wire                      read_done;
  wire [ COUNTER_SEL_W-1:0] read_counter_index;
  reg  [        DATA_W-1:0] read_data;
  reg                       read_error;
  reg  [        DATA_W-1:0] counter_low_word;
  reg  [COUNTER_HIGH_W-1:0] counter_high_word;
  reg  [COUNTER_HIGH_W-1:0] counter_high_latched;

  assign read_is_matrix = (read_addr_reg[1:0] == 2'b00) && (read_addr_reg >= MATRIX_BASE) &&
      (read_addr_reg <= MATRIX_LAST);
  assign read_is_counter = (read_addr_reg[1:0] == 2'b00) && (read_addr_reg >= COUNTER_BASE) &&
      (read_addr_reg <= COUNTER_LAST);
  assign read_is_closed = (read_addr_reg[1:0] == 2'b00) &&
      (read_addr_reg >= `SRE_REG_CLOSED_EPOCH) && (read_addr_reg <= `SRE_REG_CLOSED_BYTES_HI);

  assign read_counter_index = read_addr_reg[6:3];

  // The closed-epoch totals settle during the drain after a commit, so a read
  // of them waits until the drain has ended. Every other read is carried out
  // in the cycle after its address handshake. A matrix word is read in the
  // hash unit in that cycle and answered one cycle later.
  assign read_wait = read_is_closed && (commit || (settle_reg != {SETTLE_W{1'b0}}));
  assign read_done = ar_held_reg && !rvalid_reg && !matrix_read_pending_reg && !read_wait;

  always @(*) begin
    counter_low_word     = {DATA_W{1'b0}};
    counter_high_word    = {COUNTER_HIGH_W{1'b0}};
    counter_high_latched = {COUNTER_HIGH_W{1'b0}};
    for (selected = 0; selected < COUNTERS; selected = selected + 1) begin
      if (read_counter_index == selected[COUNTER_SEL_W-1:0]) begin
        counter_low_word     = counter_reg[selected*COUNTER_W+:DATA_W];
        counter_high_word    = counter_reg[selected*COUNTER_W+DATA_W+:COUNTER_HIGH_W];
        counter_high_latched = counter_high_reg[selected*COUNTER_HIGH_W+:COUNTER_HIGH_W];
      end
    end
  end

  always @(*) begin
    read_data  = {DATA_W{1'b0}};
    read_error = 1'b0;

    case (read_addr_reg)
      `SRE_REG_ID: read_data = `SRE_ID_VALUE;
      `SRE_REG_VERSION: read_data = `SRE_VERSION_VALUE;
      `SRE_REG_CTRL: begin
        read_data[`SRE_CTRL_ARM_BIT]       = armed_read;
        read_data[`SRE_CTRL_EXPORT_EN_BIT] = export_enable_reg;
        read_data[`SRE_CTRL_LIGHT_EN_BIT]  = light_enable_reg;
      end
      `SRE_REG_STATUS: begin
        read_data[`SRE_STAT_READY_BIT]           = init_done;
        read_data[`SRE_STAT_BANK_BIT]            = active_bank;
        read_data[`SRE_STAT_PENDING_BIT]         = swap_pending;
        read_data[`SRE_STAT_BUSY_BIT]            = export_busy;
        read_data[`SRE_STAT_ARMED_BIT]           = armed_read;
        read_data[`SRE_STAT_WAITING_BIT]         = export_waiting;
        read_data[`SRE_STAT_GEN_LSB+:`SRE_GEN_W] = generation;
      end
      `SRE_REG_EPOCH: read_data = epoch_number;
      `SRE_REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_reg;
      `SRE_REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_reg;
      `SRE_REG_IRQ_PENDING: read_data[IRQ_W-1:0] = irq_status_reg & irq_enable_reg;
      `SRE_REG_CFG_MODE: begin
        read_data[`SRE_CFG_KEY_MODE_LSB+:`SRE_KEY_MODE_W] = cfg_key_mode_reg;
        read_data[`SRE_CFG_COUNT_MODE_BIT]                = cfg_count_mode_reg;
        read_data[`SRE_CFG_LAMBDA_LSB+:`SRE_LAMBDA_W]     = cfg_lambda_log2_reg;
      end
      `SRE_REG_CFG_EPOCH_LEN: read_data = cfg_epoch_length_reg;
      `SRE_REG_ACT_MODE: begin
        read_data[`SRE_CFG_KEY_MODE_LSB+:`SRE_KEY_MODE_W] = active_key_mode;
        read_data[`SRE_CFG_COUNT_MODE_BIT]                = active_count_mode;
        read_data[`SRE_CFG_LAMBDA_LSB+:`SRE_LAMBDA_W]     = active_lambda_log2;
      end
      `SRE_REG_ACT_EPOCH_LEN: read_data = active_epoch_length;
      `SRE_REG_GEOMETRY: begin
        read_data[`SRE_GEO_TABLES_LSB+:GEO_FIELD_W]     = GEO_TABLES;
        read_data[`SRE_GEO_DEPTH_LOG2_LSB+:GEO_FIELD_W] = GEO_DEPTH_LOG2;
        read_data[`SRE_GEO_LIGHT_LOG2_LSB+:GEO_FIELD_W] = GEO_LIGHT_LOG2;
      end
      `SRE_REG_SLOT_BASE_LO: read_data[DATA_W-1:SLOT_ALIGN] = slot_base_lo_reg;
      `SRE_REG_SLOT_BASE_HI: read_data = slot_base_hi_reg;
      `SRE_REG_SLOT_STRIDE: read_data[DATA_W-1:SLOT_ALIGN] = slot_stride_reg;
      `SRE_REG_RING_COUNT: read_data[IDX_W-1:0] = ring_count_reg;
      `SRE_REG_COMP_BASE_LO: read_data[DATA_W-1:COMP_ALIGN] = comp_base_lo_reg;
      `SRE_REG_COMP_BASE_HI: read_data = comp_base_hi_reg;
      `SRE_REG_PRODUCER: read_data[IDX_W-1:0] = producer_index;
      `SRE_REG_CONSUMER: read_data[IDX_W-1:0] = consumer_reg;
      `SRE_REG_FAIL_EPOCH: read_data = fail_epoch;
      `SRE_REG_FAIL_SLOT: read_data[IDX_W-1:0] = fail_slot;
      `SRE_REG_CLOSED_EPOCH: read_data = closed_epoch;
      `SRE_REG_CLOSED_RECORDS: read_data = closed_records;
      `SRE_REG_CLOSED_FILTERED: read_data = closed_filtered;
      `SRE_REG_CLOSED_BYTES_LO: read_data = closed_bytes[DATA_W-1:0];
      `SRE_REG_CLOSED_BYTES_HI:
      read_data[`SRE_BYTES_W-DATA_W-1:0] = closed_bytes[`SRE_BYTES_W-1:DATA_W];
      default: begin
        if (read_is_counter) begin
          if (read_addr_reg[2]) begin
            read_data[COUNTER_HIGH_W-1:0] = counter_high_latched;
          end else begin
            read_data = counter_low_word;
          end
        end else begin
          read_error = !read_is_matrix;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Read response
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg              <= 1'b0;
      rdata_reg               <= {DATA_W{1'b0}};
      rresp_reg               <= `SRE_RESP_OKAY;
      matrix_read_pending_reg <= 1'b0;
      settle_reg              <= {SETTLE_W{1'b0}};
    end else begin
      matrix_read_pending_reg <= read_done && read_is_matrix;

      if (read_done && !read_is_matrix) begin
        rvalid_reg <= 1'b1;
        rdata_reg  <= read_data;
        rresp_reg  <= read_error ? `SRE_RESP_SLVERR : `SRE_RESP_OKAY;
      end else if (matrix_read_pending_reg) begin
        rvalid_reg <= 1'b1;
        rdata_reg  <= matrix_read_data;
        rresp_reg  <= `SRE_RESP_OKAY;
      end else if (r_fire) begin
        rvalid_reg <= 1'b0;
      end

      if (commit) begin
        settle_reg <= SETTLE_CYCLES;
      end else if (settle_reg != {SETTLE_W{1'b0}}) begin
        settle_reg <= settle_reg - 1'b1;
      end
    end
  end

  // high words latched by a low-word read
  always @(posedge clk) begin
    if (!rst_n) begin
      counter_high_reg <= {(COUNTERS * COUNTER_HIGH_W) {1'b0}};
    end else if (read_done && read_is_counter && !read_addr_reg[2]) begin
      counter_high_reg[read_counter_index*COUNTER_HIGH_W+:COUNTER_HIGH_W] <= counter_high_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // rst_n gates the readies and valids so that no transfer is taken or offered
  // in the first reset cycle, before the flops have been cleared.
  assign s_axil_awready      = rst_n && awready_reg;
  assign s_axil_wready       = rst_n && wready_reg;
  assign s_axil_bresp        = bresp_reg;
  assign s_axil_bvalid       = rst_n && bvalid_reg;
  assign s_axil_arready      = rst_n && arready_reg;
  assign s_axil_rdata        = rdata_reg;
  assign s_axil_rresp        = rresp_reg;
  assign s_axil_rvalid       = rst_n && rvalid_reg;

  assign swap_cmd            = write_ok && write_ctrl && write_data_reg[`SRE_CTRL_SWAP_BIT];
  assign armed               = armed_reg;
  assign shadow_key_mode     = cfg_key_mode_reg;
  assign shadow_count_mode   = cfg_count_mode_reg;
  assign shadow_lambda_log2  = cfg_lambda_log2_reg;
  assign shadow_epoch_length = cfg_epoch_length_reg;
  assign matrix_write        = matrix_write_reg;
  assign matrix_write_index  = matrix_write_index_reg;
  assign matrix_write_data   = matrix_write_data_reg;
  assign matrix_read_index   = matrix_read_index_reg;

  assign export_enable       = export_enable_reg;
  assign light_enable        = light_enable_reg;
  assign slot_base           = {slot_base_hi_reg, slot_base_lo_reg, {SLOT_ALIGN{1'b0}}};
  assign slot_stride         = {slot_stride_reg, {SLOT_ALIGN{1'b0}}};
  assign ring_count          = ring_count_reg;
  assign comp_base           = {comp_base_hi_reg, comp_base_lo_reg, {COMP_ALIGN{1'b0}}};
  assign consumer_index      = consumer_reg;
  assign ring_reset          = write_ok && (write_ring_count || write_slot_stride);
  assign irq                 = irq_reg;

endmodule
