// =============================================================================
// sre_ingress.v : record and query merge, bank stamp, key extraction
// =============================================================================
`include "sre_defs.vh"

module sre_ingress (
    input wire clk,
    input wire rst_n,

    input  wire                  s_axis_rec_tvalid,
    output wire                  s_axis_rec_tready,
    input  wire [`SRE_REC_W-1:0] s_axis_rec_tdata,

    input  wire                  s_axis_qry_tvalid,
    output wire                  s_axis_qry_tready,
    input  wire [`SRE_QRY_W-1:0] s_axis_qry_tdata,

    input wire                       init_done,
    input wire                       stamp_bank,
    input wire [`SRE_KEY_MODE_W-1:0] stamp_key_mode,
    input wire                       stamp_count_mode,
    input wire [  `SRE_LAMBDA_W-1:0] stamp_lambda_log2,
    input wire                       rsp_credit_return,

    output wire                     op_valid,
    output wire                     op_query,
    output wire                     op_bank,
    output wire [   `SRE_KEY_W-1:0] op_key,
    output wire                     op_count_mode,
    output wire [`SRE_LAMBDA_W-1:0] op_lambda_log2,
    output wire [   `SRE_INC_W-1:0] op_increment,
    output wire [ `SRE_UNITS_W-1:0] op_units,
    output wire [   `SRE_TAG_W-1:0] op_tag,

    output wire                  stat_record,
    output wire                  stat_filtered,
    output wire                  stat_query,
    output wire                  stat_bank,
    output wire [`SRE_LEN_W-1:0] stat_length
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  // A queue entry keeps the record bits up to the version field. A query beat
  // fits in the low bits of the same entry.
  localparam BEAT_W = `SRE_REC_VER_LSB + `SRE_VER_W;
  localparam SPACING_W = 4;
  localparam CREDITS = 4;
  localparam CREDIT_W = 3;
  localparam UNIT_SHIFT = 6;
  localparam V4_ADDR_W = 32;
  localparam PREFIX_W = 64;
  localparam TUPLE_PAD_W = `SRE_KEY_W - `SRE_PROTO_W - 2 * `SRE_PORT_W - 2 * V4_ADDR_W;
  localparam MAPPED_PREFIX_W = 16;
  localparam MAPPED_PAD_W = `SRE_KEY_W - MAPPED_PREFIX_W - V4_ADDR_W;

  // query handshakes at least 16 cycles apart
  localparam [SPACING_W-1:0] SPACING_RELOAD = 4'd15;
  localparam [CREDIT_W-1:0] CREDITS_RESET = CREDITS;
  localparam [`SRE_VER_W-1:0] VERSION_4 = 4'd4;
  localparam [`SRE_VER_W-1:0] VERSION_6 = 4'd6;
  localparam [MAPPED_PREFIX_W-1:0] MAPPED_V4_PREFIX = 16'hFFFF;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // merge queue
  reg                      head_valid_reg;
  reg                      head_query_reg;
  reg  [       BEAT_W-1:0] head_beat_reg;
  reg                      spill_valid_reg;
  reg  [   `SRE_QRY_W-1:0] spill_beat_reg;

  reg                      head_valid_next;
  reg                      head_query_next;
  reg  [       BEAT_W-1:0] head_beat_next;
  reg                      spill_valid_next;

  // port admission
  reg                      rec_room_reg;
  reg                      qry_open_reg;
  reg  [    SPACING_W-1:0] spacing_reg;
  reg  [     CREDIT_W-1:0] credits_reg;

  reg  [    SPACING_W-1:0] spacing_next;
  reg  [     CREDIT_W-1:0] credits_next;

  // operation stage
  reg                      op_valid_reg;
  reg                      op_query_reg;
  reg                      op_bank_reg;
  reg  [   `SRE_KEY_W-1:0] op_key_reg;
  reg                      op_count_mode_reg;
  reg  [`SRE_LAMBDA_W-1:0] op_lambda_log2_reg;
  reg  [   `SRE_INC_W-1:0] op_increment_reg;
  reg  [ `SRE_UNITS_W-1:0] op_units_reg;
  reg  [   `SRE_TAG_W-1:0] op_tag_reg;
  reg                      stat_record_reg;
  reg                      stat_filtered_reg;
  reg                      stat_query_reg;
  reg                      stat_bank_reg;
  reg  [   `SRE_LEN_W-1:0] stat_length_reg;

  reg  [   `SRE_KEY_W-1:0] record_key;
  reg                      record_counted;
  reg  [   `SRE_KEY_W-1:0] op_key_next;
  reg  [   `SRE_INC_W-1:0] op_increment_next;
  reg  [ `SRE_UNITS_W-1:0] op_units_next;

  wire                     rec_push;
  wire                     qry_push;
  wire                     port_open;

  wire [  `SRE_ADDR_W-1:0] src;
  wire [  `SRE_ADDR_W-1:0] dst;
  wire [  `SRE_PORT_W-1:0] sport;
  wire [  `SRE_PORT_W-1:0] dport;
  wire [ `SRE_PROTO_W-1:0] proto;
  wire [   `SRE_LEN_W-1:0] length;
  wire [   `SRE_VER_W-1:0] version;
  wire                     version_4;
  wire                     version_6;
  wire                     length_remainder;
  wire [ `SRE_UNITS_W-1:0] length_units;
  wire                     head_record;

  wire                     unused_reserved;

  // ---------------------------------------------------------------------------
  // Port handshakes
  // ---------------------------------------------------------------------------
  // Both readies come from flops. rst_n and init_done gate them so that no
  // beat is taken in the first cycle of a reset, before the flops clear.
  assign port_open         = rst_n && init_done;
  assign s_axis_rec_tready = port_open && rec_room_reg;
  assign s_axis_qry_tready = port_open && qry_open_reg;

  assign rec_push          = s_axis_rec_tvalid && s_axis_rec_tready;
  assign qry_push          = s_axis_qry_tvalid && s_axis_qry_tready;

  // reserved record bits
  assign unused_reserved   = ^s_axis_rec_tdata[`SRE_REC_W-1:BEAT_W];

  // ---------------------------------------------------------------------------
  // Merge queue
  // ---------------------------------------------------------------------------
  // The head is handed to the operation stage in every cycle, so the queue
  // holds two beats only after a record and a query arrive together. Both
  // readies are low while the spill entry is full, which means a push always
  // finds the queue empty once the head has left. The spill entry only ever
  // holds the query of such a pair.
  always @(*) begin
    head_valid_next  = rec_push || qry_push || spill_valid_reg;
    head_query_next  = !rec_push;
    spill_valid_next = rec_push && qry_push;
    head_beat_next   = {BEAT_W{1'b0}};

    if (rec_push) begin
      head_beat_next = s_axis_rec_tdata[BEAT_W-1:0];
    end else if (qry_push) begin
      head_beat_next[`SRE_QRY_W-1:0] = s_axis_qry_tdata;
    end else begin
      head_beat_next[`SRE_QRY_W-1:0] = spill_beat_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      spill_valid_reg <= 1'b0;
    end else begin
      head_valid_reg  <= head_valid_next;
      spill_valid_reg <= spill_valid_next;
    end
  end

  always @(posedge clk) begin
    head_query_reg <= head_query_next;
    head_beat_reg  <= head_beat_next;
    if (qry_push) begin
      spill_beat_reg <= s_axis_qry_tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Query spacing and credits
  // ---------------------------------------------------------------------------
  always @(*) begin
    spacing_next = spacing_reg;
    if (qry_push) begin
      spacing_next = SPACING_RELOAD;
    end else if (spacing_reg != {SPACING_W{1'b0}}) begin
      spacing_next = spacing_reg - 1'b1;
    end

    credits_next = credits_reg;
    if (qry_push && !rsp_credit_return) begin
      credits_next = credits_reg - 1'b1;
    end else if (rsp_credit_return && !qry_push) begin
      credits_next = credits_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_room_reg <= 1'b1;
      qry_open_reg <= 1'b1;
      spacing_reg  <= {SPACING_W{1'b0}};
      credits_reg  <= CREDITS_RESET;
    end else begin
      rec_room_reg <= !spill_valid_next;
      qry_open_reg <= !spill_valid_next &&
                      (spacing_next == {SPACING_W{1'b0}}) &&
                      (credits_next != {CREDIT_W{1'b0}});
      spacing_reg <= spacing_next;
      credits_reg <= credits_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Record fields
  // ---------------------------------------------------------------------------
  assign src = head_beat_reg[`SRE_REC_SRC_LSB+:`SRE_ADDR_W];
  assign dst = head_beat_reg[`SRE_REC_DST_LSB+:`SRE_ADDR_W];
  assign sport = head_beat_reg[`SRE_REC_SPORT_LSB+:`SRE_PORT_W];
  assign dport = head_beat_reg[`SRE_REC_DPORT_LSB+:`SRE_PORT_W];
  assign proto = head_beat_reg[`SRE_REC_PROTO_LSB+:`SRE_PROTO_W];
  assign length = head_beat_reg[`SRE_REC_LEN_LSB+:`SRE_LEN_W];
  assign version = head_beat_reg[`SRE_REC_VER_LSB+:`SRE_VER_W];

  assign version_4 = (version == VERSION_4);
  assign version_6 = (version == VERSION_6);
  assign head_record = head_valid_reg && !head_query_reg;

  // ceil(length / 64)
  assign length_remainder = |length[UNIT_SHIFT-1:0];
  assign length_units = {1'b0, length[`SRE_LEN_W-1:UNIT_SHIFT]} +
                        {{(`SRE_UNITS_W - 1) {1'b0}}, length_remainder};

  // ---------------------------------------------------------------------------
  // Key extraction and filter
  // ---------------------------------------------------------------------------
  always @(*) begin
    case (stamp_key_mode)
      `SRE_KEY_MODE_V4_TUPLE: begin
        record_key = {
          {TUPLE_PAD_W{1'b0}}, proto, dport, sport, dst[V4_ADDR_W-1:0], src[V4_ADDR_W-1:0]
        };
        record_counted = version_4;
      end
      `SRE_KEY_MODE_V6_PREFIX: begin
        record_key     = {dst[`SRE_ADDR_W-1-:PREFIX_W], src[`SRE_ADDR_W-1-:PREFIX_W]};
        record_counted = version_6;
      end
      `SRE_KEY_MODE_SRC: begin
        record_key = version_6 ? src : {{MAPPED_PAD_W{1'b0}}, MAPPED_V4_PREFIX, src[V4_ADDR_W-1:0]};
        record_counted = version_4 || version_6;
      end
      default: begin
        record_key = version_6 ? dst : {{MAPPED_PAD_W{1'b0}}, MAPPED_V4_PREFIX, dst[V4_ADDR_W-1:0]};
        record_counted = version_4 || version_6;
      end
    endcase

    op_key_next = head_query_reg ? head_beat_reg[`SRE_QRY_KEY_LSB+:`SRE_KEY_W] : record_key;
  end

  // ---------------------------------------------------------------------------
  // Increments
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (stamp_count_mode == `SRE_COUNT_BYTES) begin
      op_increment_next = length;
      op_units_next     = length_units;
    end else begin
      op_increment_next = {{(`SRE_INC_W - 1) {1'b0}}, 1'b1};
      op_units_next     = {{(`SRE_UNITS_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Operation and statistics registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg      <= 1'b0;
      stat_record_reg   <= 1'b0;
      stat_filtered_reg <= 1'b0;
      stat_query_reg    <= 1'b0;
      stat_length_reg   <= {`SRE_LEN_W{1'b0}};
    end else begin
      op_valid_reg      <= head_valid_reg && (head_query_reg || record_counted);
      stat_record_reg   <= head_record;
      stat_filtered_reg <= head_record && !record_counted;
      stat_query_reg    <= head_valid_reg && head_query_reg;
      stat_length_reg   <= (head_record && record_counted) ? length : {`SRE_LEN_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    op_query_reg       <= head_query_reg;
    op_bank_reg        <= stamp_bank;
    op_key_reg         <= op_key_next;
    op_count_mode_reg  <= stamp_count_mode;
    op_lambda_log2_reg <= stamp_lambda_log2;
    op_increment_reg   <= op_increment_next;
    op_units_reg       <= op_units_next;
    op_tag_reg         <= head_beat_reg[`SRE_QRY_TAG_LSB+:`SRE_TAG_W];
    stat_bank_reg      <= stamp_bank;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign op_valid       = op_valid_reg;
  assign op_query       = op_query_reg;
  assign op_bank        = op_bank_reg;
  assign op_key         = op_key_reg;
  assign op_count_mode  = op_count_mode_reg;
  assign op_lambda_log2 = op_lambda_log2_reg;
  assign op_increment   = op_increment_reg;
  assign op_units       = op_units_reg;
  assign op_tag         = op_tag_reg;
  assign stat_record    = stat_record_reg;
  assign stat_filtered  = stat_filtered_reg;
  assign stat_query     = stat_query_reg;
  assign stat_bank      = stat_bank_reg;
  assign stat_length    = stat_length_reg;

endmodule
