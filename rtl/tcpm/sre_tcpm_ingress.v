// =============================================================================
// sre_tcpm_ingress.v : record skid buffer, TCP filter, endpoint order, time
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_ingress (
    input wire clk,
    input wire rst_n,

    input  wire                        s_axis_rec_tvalid,
    output wire                        s_axis_rec_tready,
    input  wire [      `SRE_REC_W-1:0] s_axis_rec_tdata,
    input  wire [`SRE_TCPM_USER_W-1:0] s_axis_rec_tuser,

    input wire                         init_done,
    input wire                         ctl_enable,
    input wire [`SRE_TCPM_BOUND_W-1:0] ctl_idle_bound,
    input wire [`SRE_TCPM_BOUND_W-1:0] ctl_sample_bound,

    output wire                           in_valid,
    output wire                           in_tcp,
    output wire                           in_active,
    output wire                           in_v6,
    output wire                           in_dir,
    output wire [        `SRE_ADDR_W-1:0] in_lo_addr,
    output wire [        `SRE_PORT_W-1:0] in_lo_port,
    output wire [        `SRE_ADDR_W-1:0] in_hi_addr,
    output wire [        `SRE_PORT_W-1:0] in_hi_port,
    output wire [  `SRE_TCPM_FLAGS_W-1:0] in_flags,
    output wire [    `SRE_TCPM_SEQ_W-1:0] in_seq,
    output wire [    `SRE_TCPM_SEQ_W-1:0] in_ack,
    output wire [`SRE_TCPM_PAYLOAD_W-1:0] in_payload,
    output wire [    `SRE_TCPM_SEQ_W-1:0] in_end,
    output wire                           in_data,
    output wire [   `SRE_TCPM_TIME_W-1:0] in_time,
    output wire [  `SRE_TCPM_BOUND_W-1:0] in_idle_bound,
    output wire [  `SRE_TCPM_BOUND_W-1:0] in_sample_bound
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  // The buffered beat keeps the record from src up to proto in place, then
  // the version, the used tuser fields, the time and the control values.
  localparam HEAD_W = `SRE_REC_LEN_LSB;
  localparam USER_USED_W = `SRE_TCPM_USER_FLAGS_LSB + `SRE_TCPM_FLAGS_W;
  localparam BEAT_VER_LSB = HEAD_W;
  localparam BEAT_USER_LSB = BEAT_VER_LSB + `SRE_VER_W;
  localparam BEAT_TIME_LSB = BEAT_USER_LSB + USER_USED_W;
  localparam BEAT_ENABLE_BIT = BEAT_TIME_LSB + `SRE_TCPM_TIME_W;
  localparam BEAT_IDLE_LSB = BEAT_ENABLE_BIT + 1;
  localparam BEAT_SAMPLE_LSB = BEAT_IDLE_LSB + `SRE_TCPM_BOUND_W;
  localparam BEAT_W = BEAT_SAMPLE_LSB + `SRE_TCPM_BOUND_W;

  localparam ENDPOINT_W = `SRE_ADDR_W + `SRE_PORT_W;
  localparam V4_PAD_W = `SRE_ADDR_W - `SRE_TCPM_V4_ADDR_W;
  localparam PAYLOAD_PAD_W = `SRE_TCPM_SEQ_W - `SRE_TCPM_PAYLOAD_W;
  localparam FLAG_PAD_W = `SRE_TCPM_SEQ_W - 1;

  localparam [`SRE_VER_W-1:0] VERSION_4 = 4'd4;
  localparam [`SRE_VER_W-1:0] VERSION_6 = 4'd6;
  localparam [`SRE_TCPM_TIME_W-1:0] TIME_STEP = 48'd1;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  reg  [   `SRE_TCPM_TIME_W-1:0] time_reg;

  // IN1 registers
  reg                            in_valid_reg;
  reg                            in_tcp_reg;
  reg                            in_active_reg;
  reg                            in_v6_reg;
  reg                            in_dir_reg;
  reg  [        `SRE_ADDR_W-1:0] in_lo_addr_reg;
  reg  [        `SRE_PORT_W-1:0] in_lo_port_reg;
  reg  [        `SRE_ADDR_W-1:0] in_hi_addr_reg;
  reg  [        `SRE_PORT_W-1:0] in_hi_port_reg;
  reg  [  `SRE_TCPM_FLAGS_W-1:0] in_flags_reg;
  reg  [    `SRE_TCPM_SEQ_W-1:0] in_seq_reg;
  reg  [    `SRE_TCPM_SEQ_W-1:0] in_ack_reg;
  reg  [`SRE_TCPM_PAYLOAD_W-1:0] in_payload_reg;
  reg  [    `SRE_TCPM_SEQ_W-1:0] in_end_reg;
  reg                            in_data_reg;
  reg  [   `SRE_TCPM_TIME_W-1:0] in_time_reg;
  reg  [  `SRE_TCPM_BOUND_W-1:0] in_idle_bound_reg;
  reg  [  `SRE_TCPM_BOUND_W-1:0] in_sample_bound_reg;

  wire                           port_open;
  wire                           rec_offered;
  wire                           skid_ready;
  wire                           beat_valid;
  wire [             BEAT_W-1:0] skid_beat;
  wire [             BEAT_W-1:0] beat;

  // beat fields
  wire [        `SRE_ADDR_W-1:0] src_field;
  wire [        `SRE_ADDR_W-1:0] dst_field;
  wire [        `SRE_PORT_W-1:0] sport;
  wire [        `SRE_PORT_W-1:0] dport;
  wire [       `SRE_PROTO_W-1:0] proto;
  wire [         `SRE_VER_W-1:0] version;
  wire [    `SRE_TCPM_SEQ_W-1:0] seq;
  wire [    `SRE_TCPM_SEQ_W-1:0] ack;
  wire [`SRE_TCPM_PAYLOAD_W-1:0] payload;
  wire [  `SRE_TCPM_FLAGS_W-1:0] flags;
  wire                           syn;
  wire                           fin;
  wire                           beat_enable;

  // filter, endpoints and segment end
  wire                           version_4;
  wire                           version_6;
  wire                           tcp;
  wire [        `SRE_ADDR_W-1:0] src_addr;
  wire [        `SRE_ADDR_W-1:0] dst_addr;
  wire [         ENDPOINT_W-1:0] src_endpoint;
  wire [         ENDPOINT_W-1:0] dst_endpoint;
  wire                           dir;
  wire [    `SRE_TCPM_SEQ_W-1:0] segment_end;
  wire                           data;

  wire                           unused_fields;

  // ---------------------------------------------------------------------------
  // Clock counter
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg <= {`SRE_TCPM_TIME_W{1'b0}};
    end else begin
      time_reg <= time_reg + TIME_STEP;
    end
  end

  // ---------------------------------------------------------------------------
  // IN0 skid buffer
  // ---------------------------------------------------------------------------
  // Nothing after the buffer stalls, so its skid entry stays empty and its
  // ready is a constant one once out of reset. rst_n and init_done gate the
  // port so that no beat is taken in the first cycle of a reset.
  assign port_open = rst_n && init_done;
  assign s_axis_rec_tready = port_open && skid_ready;
  assign rec_offered = s_axis_rec_tvalid && port_open;

  assign skid_beat = {
    ctl_sample_bound,
    ctl_idle_bound,
    ctl_enable,
    time_reg,
    s_axis_rec_tuser[USER_USED_W-1:0],
    s_axis_rec_tdata[`SRE_REC_VER_LSB+:`SRE_VER_W],
    s_axis_rec_tdata[HEAD_W-1:0]
  };

  sre_skid_buffer #(
      .WIDTH(BEAT_W)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rec_offered),
      .s_ready(skid_ready),
      .s_data (skid_beat),
      .m_valid(beat_valid),
      .m_ready(1'b1),
      .m_data (beat)
  );

  // length and reserved bits
  assign unused_fields = ^{
    s_axis_rec_tdata[`SRE_REC_W-1:`SRE_REC_VER_LSB+`SRE_VER_W],
    s_axis_rec_tdata[`SRE_REC_VER_LSB-1:HEAD_W],
    s_axis_rec_tuser[`SRE_TCPM_USER_W-1:USER_USED_W]
  };

  // ---------------------------------------------------------------------------
  // Beat fields
  // ---------------------------------------------------------------------------
  assign src_field = beat[`SRE_REC_SRC_LSB+:`SRE_ADDR_W];
  assign dst_field = beat[`SRE_REC_DST_LSB+:`SRE_ADDR_W];
  assign sport = beat[`SRE_REC_SPORT_LSB+:`SRE_PORT_W];
  assign dport = beat[`SRE_REC_DPORT_LSB+:`SRE_PORT_W];
  assign proto = beat[`SRE_REC_PROTO_LSB+:`SRE_PROTO_W];
  assign version = beat[BEAT_VER_LSB+:`SRE_VER_W];
  assign seq = beat[BEAT_USER_LSB+`SRE_TCPM_USER_SEQ_LSB+:`SRE_TCPM_SEQ_W];
  assign ack = beat[BEAT_USER_LSB+`SRE_TCPM_USER_ACK_LSB+:`SRE_TCPM_SEQ_W];
  assign payload = beat[BEAT_USER_LSB+`SRE_TCPM_USER_LEN_LSB+:`SRE_TCPM_PAYLOAD_W];
  assign flags = beat[BEAT_USER_LSB+`SRE_TCPM_USER_FLAGS_LSB+:`SRE_TCPM_FLAGS_W];
  assign beat_enable = beat[BEAT_ENABLE_BIT];

  assign syn = flags[`SRE_TCPM_FLAG_SYN];
  assign fin = flags[`SRE_TCPM_FLAG_FIN];

  // ---------------------------------------------------------------------------
  // IN1 filter and canonical order
  // ---------------------------------------------------------------------------
  assign version_4 = (version == VERSION_4);
  assign version_6 = (version == VERSION_6);
  assign tcp = (version_4 || version_6) && (proto == `SRE_TCPM_PROTO_TCP);

  assign src_addr = version_6 ? src_field : {{V4_PAD_W{1'b0}}, src_field[`SRE_TCPM_V4_ADDR_W-1:0]};
  assign dst_addr = version_6 ? dst_field : {{V4_PAD_W{1'b0}}, dst_field[`SRE_TCPM_V4_ADDR_W-1:0]};

  assign src_endpoint = {src_addr, sport};
  assign dst_endpoint = {dst_addr, dport};
  assign dir = (src_endpoint > dst_endpoint);

  // ---------------------------------------------------------------------------
  // IN1 segment end
  // ---------------------------------------------------------------------------
  assign segment_end = seq + {{PAYLOAD_PAD_W{1'b0}}, payload} +
                       {{FLAG_PAD_W{1'b0}}, syn} + {{FLAG_PAD_W{1'b0}}, fin};
  assign data = (|payload) || syn || fin;

  // ---------------------------------------------------------------------------
  // IN1 registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg  <= 1'b0;
      in_tcp_reg    <= 1'b0;
      in_active_reg <= 1'b0;
    end else begin
      in_valid_reg  <= beat_valid;
      in_tcp_reg    <= beat_valid && tcp;
      in_active_reg <= beat_valid && tcp && beat_enable;
    end
  end

  always @(posedge clk) begin
    in_v6_reg           <= version_6;
    in_dir_reg          <= dir;
    in_lo_addr_reg      <= dir ? dst_addr : src_addr;
    in_lo_port_reg      <= dir ? dport : sport;
    in_hi_addr_reg      <= dir ? src_addr : dst_addr;
    in_hi_port_reg      <= dir ? sport : dport;
    in_flags_reg        <= flags;
    in_seq_reg          <= seq;
    in_ack_reg          <= ack;
    in_payload_reg      <= payload;
    in_end_reg          <= segment_end;
    in_data_reg         <= data;
    in_time_reg         <= beat[BEAT_TIME_LSB+:`SRE_TCPM_TIME_W];
    in_idle_bound_reg   <= beat[BEAT_IDLE_LSB+:`SRE_TCPM_BOUND_W];
    in_sample_bound_reg <= beat[BEAT_SAMPLE_LSB+:`SRE_TCPM_BOUND_W];
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign in_valid        = in_valid_reg;
  assign in_tcp          = in_tcp_reg;
  assign in_active       = in_active_reg;
  assign in_v6           = in_v6_reg;
  assign in_dir          = in_dir_reg;
  assign in_lo_addr      = in_lo_addr_reg;
  assign in_lo_port      = in_lo_port_reg;
  assign in_hi_addr      = in_hi_addr_reg;
  assign in_hi_port      = in_hi_port_reg;
  assign in_flags        = in_flags_reg;
  assign in_seq          = in_seq_reg;
  assign in_ack          = in_ack_reg;
  assign in_payload      = in_payload_reg;
  assign in_end          = in_end_reg;
  assign in_data         = in_data_reg;
  assign in_time         = in_time_reg;
  assign in_idle_bound   = in_idle_bound_reg;
  assign in_sample_bound = in_sample_bound_reg;

endmodule
