// =============================================================================
// sre_tcpm_csr.v : TCP monitor registers, liveness bounds and counters
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_csr #(
    parameter CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES,
    parameter TRACK_SLOTS  = `SRE_TCPM_TRACK_SLOTS,
    parameter EVT_DEPTH    = `SRE_TCPM_EVT_DEPTH
) (
    input wire clk,
    input wire rst_n,

    input  wire [`SRE_TCPM_CSR_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                     2:0] s_axil_awprot,
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [                    31:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    output wire [                     1:0] s_axil_bresp,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    input  wire [`SRE_TCPM_CSR_ADDR_W-1:0] s_axil_araddr,
    input  wire [                     2:0] s_axil_arprot,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    output wire [                    31:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,

    input wire init_done,

    // counted pulses
    input wire in_valid,
    input wire in_tcp,
    input wire cd_held,
    input wire cd_install,
    input wire cd_replace,
    input wire cd_untracked,
    input wire kd_sample,
    input wire cd_retrans,
    input wire cd_dup_ack,
    input wire kd_collision,
    input wire evt_dropped,

    // control of the record accepted in this cycle
    output wire                         ctl_enable,
    output wire [`SRE_TCPM_BOUND_W-1:0] ctl_idle_bound,
    output wire [`SRE_TCPM_BOUND_W-1:0] ctl_sample_bound
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam ADDR_W = `SRE_TCPM_CSR_ADDR_W;
  localparam DATA_W = 32;
  localparam TIMEOUT_W = `SRE_TCPM_TIMEOUT_W;
  localparam SHIFT = `SRE_TCPM_TIMEOUT_SHIFT;
  localparam STAMP_W = `SRE_TCPM_STAMP_W;
  localparam BOUND_W = `SRE_TCPM_BOUND_W;
  localparam COUNTERS = `SRE_TCPM_COUNTERS;
  localparam COUNTER_W = `SRE_COUNTER_W;
  localparam COUNTER_HIGH_W = COUNTER_W - DATA_W;
  localparam COUNTER_SEL_W = 4;

  localparam [ADDR_W-1:0] COUNTER_BASE = `SRE_TCPM_REG_CNT_BASE;
  localparam [ADDR_W-1:0] COUNTER_LAST = `SRE_TCPM_REG_CNT_BASE + 8 * `SRE_TCPM_COUNTERS - 4;

  // geometry fields
  localparam GEO_FIELD_W = 8;
  localparam CONN_LOG2 = $clog2(CONN_ENTRIES);
  localparam SLOTS_LOG2 = $clog2(TRACK_SLOTS);
  localparam EVT_LOG2 = $clog2(EVT_DEPTH);
  localparam [GEO_FIELD_W-1:0] GEO_CONN_LOG2 = CONN_LOG2[GEO_FIELD_W-1:0];
  localparam [GEO_FIELD_W-1:0] GEO_SLOTS_LOG2 = SLOTS_LOG2[GEO_FIELD_W-1:0];
  localparam [GEO_FIELD_W-1:0] GEO_EVT_LOG2 = EVT_LOG2[GEO_FIELD_W-1:0];

  // Ages are kept as A + 1, which saturates at 2^41 exactly when A does
  localparam [BOUND_W-1:0] AGE_START = {{(BOUND_W - 1) {1'b0}}, 1'b1};
  localparam [TIMEOUT_W-1:0] IDLE_RESET = `SRE_TCPM_IDLE_RESET;
  localparam [TIMEOUT_W-1:0] SAMPLE_RESET = `SRE_TCPM_SAMPLE_RESET;
  localparam [BOUND_W-1:0] IDLE_BOUND_RESET = AGE_START;
  localparam [BOUND_W-1:0] SAMPLE_BOUND_RESET = {{(BOUND_W - 1) {1'b0}}, SAMPLE_RESET != 0};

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

  // control and bounds
  reg                                enable_reg;
  reg  [              TIMEOUT_W-1:0] idle_timeout_reg;
  reg  [              TIMEOUT_W-1:0] sample_timeout_reg;
  reg  [                BOUND_W-1:0] age_reg;
  reg  [                BOUND_W-1:0] idle_bound_reg;
  reg  [                BOUND_W-1:0] sample_bound_reg;

  // counters
  reg  [               COUNTERS-1:0] pulse_reg;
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

  // The readies reset high to take an access in the first cycle with rst_n
  // high.
  always @(posedge clk) begin
    if (!rst_n) begin
      awready_reg    <= 1'b1;
      wready_reg     <= 1'b1;
      arready_reg    <= 1'b1;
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
  wire write_ctrl;
  wire write_idle;
  wire write_sample;
  wire write_error;
  wire write_ok;

  assign write_ctrl   = write_addr_reg == `SRE_TCPM_REG_CTRL;
  assign write_idle   = write_addr_reg == `SRE_TCPM_REG_IDLE_TIMEOUT;
  assign write_sample = write_addr_reg == `SRE_TCPM_REG_SAMPLE_TIMEOUT;

  // read-only, unmapped and misaligned addresses
  assign write_error  = !(write_ctrl || write_idle || write_sample);

  // ---------------------------------------------------------------------------
  // Write execution
  // ---------------------------------------------------------------------------
  // A write is carried out in the cycle after both halves are held, which
  // lets the decode above start from flops.
  assign write_ok     = write_pending_reg && !write_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pending_reg <= 1'b0;
      bvalid_reg        <= 1'b0;
      bresp_reg         <= `SRE_RESP_OKAY;
    end else begin
      if (write_pending_reg) begin
        write_pending_reg <= 1'b0;
      end else if (aw_held_reg && w_held_reg && !bvalid_reg) begin
        write_pending_reg <= 1'b1;
      end

      if (write_pending_reg) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= write_error ? `SRE_RESP_SLVERR : `SRE_RESP_OKAY;
      end else if (b_fire) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control and timeouts
  // ---------------------------------------------------------------------------
  wire                 enable_apply;
  wire [TIMEOUT_W-1:0] idle_timeout_next;
  wire [TIMEOUT_W-1:0] sample_timeout_next;

  // Only a write that turns the enable on restarts the age
  assign enable_apply = write_ok && write_ctrl && write_data_reg[`SRE_TCPM_CTRL_ENABLE_BIT] &&
      !enable_reg;

  assign idle_timeout_next = (write_ok && write_idle) ? write_data_reg : idle_timeout_reg;
  assign sample_timeout_next = (write_ok && write_sample) ? write_data_reg : sample_timeout_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg         <= 1'b0;
      idle_timeout_reg   <= IDLE_RESET;
      sample_timeout_reg <= SAMPLE_RESET;
    end else begin
      if (write_ok && write_ctrl) begin
        enable_reg <= write_data_reg[`SRE_TCPM_CTRL_ENABLE_BIT];
      end
      idle_timeout_reg   <= idle_timeout_next;
      sample_timeout_reg <= sample_timeout_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Liveness bounds
  // ---------------------------------------------------------------------------
  // Each bound is registered and formed one cycle ahead from the next
  // timeout and the next age. The limit is compared with the current age
  // (limit <= age rather than limit < age + 1) to keep the add out of the
  // compare path.
  wire [BOUND_W-1:0] age_step;
  wire [BOUND_W-1:0] age_next;
  wire [BOUND_W-1:0] idle_limit;
  wire [BOUND_W-1:0] sample_limit;
  wire [BOUND_W-1:0] idle_bound_next;
  wire [BOUND_W-1:0] sample_bound_next;

  assign age_step = age_reg + 1'b1;
  assign age_next = enable_apply ? AGE_START : (age_reg[STAMP_W] ? age_reg : age_step);

  // 512 times the idle timeout, plus one, and 512 times the sample timeout
  assign idle_limit = {1'b0, idle_timeout_next, {(SHIFT - 1) {1'b0}}, 1'b1};
  assign sample_limit = {1'b0, sample_timeout_next, {SHIFT{1'b0}}};

  // At the enable the age is zero, and the idle limit is never below one
  assign idle_bound_next = enable_apply ? AGE_START :
      ((idle_limit <= age_reg) ? idle_limit : age_step);
  assign sample_bound_next = enable_apply ?
      {{(BOUND_W - 1) {1'b0}}, sample_timeout_next != {TIMEOUT_W{1'b0}}} :
      ((sample_limit <= age_reg) ? sample_limit : age_step);

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg          <= AGE_START;
      idle_bound_reg   <= IDLE_BOUND_RESET;
      sample_bound_reg <= SAMPLE_BOUND_RESET;
    end else begin
      age_reg          <= age_next;
      idle_bound_reg   <= idle_bound_next;
      sample_bound_reg <= sample_bound_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  integer counter;
  integer selected;

  always @(posedge clk) begin
    if (!rst_n) begin
      pulse_reg   <= {COUNTERS{1'b0}};
      counter_reg <= {(COUNTERS * COUNTER_W) {1'b0}};
    end else begin
      pulse_reg[`SRE_TCPM_CNT_RECORDS]      <= in_valid;
      pulse_reg[`SRE_TCPM_CNT_TCP]          <= in_tcp;
      pulse_reg[`SRE_TCPM_CNT_HELD]         <= cd_held;
      pulse_reg[`SRE_TCPM_CNT_INSTALLS]     <= cd_install;
      pulse_reg[`SRE_TCPM_CNT_REPLACEMENTS] <= cd_replace;
      pulse_reg[`SRE_TCPM_CNT_UNTRACKED]    <= cd_untracked;
      pulse_reg[`SRE_TCPM_CNT_SAMPLES]      <= kd_sample;
      pulse_reg[`SRE_TCPM_CNT_RETRANS]      <= cd_retrans;
      pulse_reg[`SRE_TCPM_CNT_DUP_ACKS]     <= cd_dup_ack;
      pulse_reg[`SRE_TCPM_CNT_COLLISIONS]   <= kd_collision;
      pulse_reg[`SRE_TCPM_CNT_DROPPED]      <= evt_dropped;

      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
        counter_reg[counter*COUNTER_W+:COUNTER_W] <=
            counter_reg[counter*COUNTER_W+:COUNTER_W] + pulse_reg[counter];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  wire                      read_is_counter;
  wire                      read_done;
  wire [ COUNTER_SEL_W-1:0] read_counter_index;
  reg  [        DATA_W-1:0] read_data;
  reg                       read_error;
  reg  [        DATA_W-1:0] counter_low_word;
  reg  [COUNTER_HIGH_W-1:0] counter_high_word;
  reg  [COUNTER_HIGH_W-1:0] counter_high_latched;

  assign read_is_counter = (read_addr_reg[1:0] == 2'b00) && (read_addr_reg >= COUNTER_BASE) &&
      (read_addr_reg <= COUNTER_LAST);
  assign read_counter_index = read_addr_reg[COUNTER_SEL_W+2:3];
  assign read_done = ar_held_reg && !rvalid_reg;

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
      `SRE_TCPM_REG_ID: read_data = `SRE_TCPM_ID_VALUE;
      `SRE_TCPM_REG_VERSION: read_data = `SRE_TCPM_VERSION_VALUE;
      `SRE_TCPM_REG_CTRL: read_data[`SRE_TCPM_CTRL_ENABLE_BIT] = enable_reg;
      `SRE_TCPM_REG_STATUS: begin
        read_data[`SRE_TCPM_STAT_READY_BIT]   = init_done;
        read_data[`SRE_TCPM_STAT_ENABLED_BIT] = enable_reg;
      end
      `SRE_TCPM_REG_IDLE_TIMEOUT: read_data = idle_timeout_reg;
      `SRE_TCPM_REG_SAMPLE_TIMEOUT: read_data = sample_timeout_reg;
      `SRE_TCPM_REG_GEOMETRY: begin
        read_data[`SRE_TCPM_GEO_CONN_LSB+:GEO_FIELD_W]  = GEO_CONN_LOG2;
        read_data[`SRE_TCPM_GEO_SLOTS_LSB+:GEO_FIELD_W] = GEO_SLOTS_LOG2;
        read_data[`SRE_TCPM_GEO_EVT_LSB+:GEO_FIELD_W]   = GEO_EVT_LOG2;
      end
      default: begin
        if (read_is_counter) begin
          if (read_addr_reg[2]) begin
            read_data[COUNTER_HIGH_W-1:0] = counter_high_latched;
          end else begin
            read_data = counter_low_word;
          end
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Read response
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rdata_reg  <= {DATA_W{1'b0}};
      rresp_reg  <= `SRE_RESP_OKAY;
    end else begin
      if (read_done) begin
        rvalid_reg <= 1'b1;
        rdata_reg  <= read_data;
        rresp_reg  <= read_error ? `SRE_RESP_SLVERR : `SRE_RESP_OKAY;
      end else if (r_fire) begin
        rvalid_reg <= 1'b0;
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
  // rst_n gates the readies and valids so that they are low from the first
  // reset cycle, before the flops have been cleared.
  assign s_axil_awready   = rst_n && awready_reg;
  assign s_axil_wready    = rst_n && wready_reg;
  assign s_axil_bresp     = bresp_reg;
  assign s_axil_bvalid    = rst_n && bvalid_reg;
  assign s_axil_arready   = rst_n && arready_reg;
  assign s_axil_rdata     = rdata_reg;
  assign s_axil_rresp     = rresp_reg;
  assign s_axil_rvalid    = rst_n && rvalid_reg;

  assign ctl_enable       = enable_reg;
  assign ctl_idle_bound   = idle_bound_reg;
  assign ctl_sample_bound = sample_bound_reg;

endmodule
