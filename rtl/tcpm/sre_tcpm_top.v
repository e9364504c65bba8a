// =============================================================================
// sre_tcpm_top.v : TCP monitor top level
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_top #(
    parameter CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES,
    parameter TRACK_SLOTS  = `SRE_TCPM_TRACK_SLOTS,
    parameter EVT_DEPTH    = `SRE_TCPM_EVT_DEPTH
) (
    input wire clk,
    input wire rst_n,

    input  wire                        s_axis_rec_tvalid,
    output wire                        s_axis_rec_tready,
    input  wire [      `SRE_REC_W-1:0] s_axis_rec_tdata,
    input  wire [`SRE_TCPM_USER_W-1:0] s_axis_rec_tuser,

    output wire                       m_axis_evt_tvalid,
    input  wire                       m_axis_evt_tready,
    output wire [`SRE_TCPM_EVT_W-1:0] m_axis_evt_tdata,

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
    input  wire                            s_axil_rready
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam CONN_INDEX_W = $clog2(CONN_ENTRIES);
  localparam SLOT_INDEX_W = $clog2(TRACK_SLOTS);
  localparam STAMP_W = `SRE_TCPM_STAMP_W;
  localparam TABLE_MIN = 1 << `SRE_TCPM_SIZE_LOG2_MIN;
  localparam TABLE_MAX = 1 << `SRE_TCPM_SIZE_LOG2_MAX;
  localparam EVT_DEPTH_MIN = `SRE_TCPM_EVT_DEPTH_MIN;
  localparam EVT_DEPTH_MAX = `SRE_TCPM_EVT_DEPTH_MAX;

  localparam CONN_SUPPORTED = (CONN_ENTRIES >= TABLE_MIN) && (CONN_ENTRIES <= TABLE_MAX) &&
      ((CONN_ENTRIES & (CONN_ENTRIES - 1)) == 0);
  localparam SLOTS_SUPPORTED = (TRACK_SLOTS >= TABLE_MIN) && (TRACK_SLOTS <= TABLE_MAX) &&
      ((TRACK_SLOTS & (TRACK_SLOTS - 1)) == 0);
  localparam EVT_SUPPORTED = (EVT_DEPTH >= EVT_DEPTH_MIN) && (EVT_DEPTH <= EVT_DEPTH_MAX) &&
      ((EVT_DEPTH & (EVT_DEPTH - 1)) == 0);

  // An unsupported size instantiates a module that does not exist, which
  // every Verilog-2005 tool rejects at elaboration.
  generate
    if (!(CONN_SUPPORTED && SLOTS_SUPPORTED && EVT_SUPPORTED)) begin : g_unsupported_size
      sre_tcpm_unsupported_size u_unsupported_size ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  // initialization and control
  wire                           init_done;
  wire                           conn_init_done;
  wire                           track_init_done;
  wire                           ctl_enable;
  wire [  `SRE_TCPM_BOUND_W-1:0] ctl_idle_bound;
  wire [  `SRE_TCPM_BOUND_W-1:0] ctl_sample_bound;

  // ingress to hash
  wire                           in_valid;
  wire                           in_tcp;
  wire                           in_active;
  wire                           in_v6;
  wire                           in_dir;
  wire [        `SRE_ADDR_W-1:0] in_lo_addr;
  wire [        `SRE_PORT_W-1:0] in_lo_port;
  wire [        `SRE_ADDR_W-1:0] in_hi_addr;
  wire [        `SRE_PORT_W-1:0] in_hi_port;
  wire [  `SRE_TCPM_FLAGS_W-1:0] in_flags;
  wire [    `SRE_TCPM_SEQ_W-1:0] in_seq;
  wire [    `SRE_TCPM_SEQ_W-1:0] in_ack;
  wire [`SRE_TCPM_PAYLOAD_W-1:0] in_payload;
  wire [    `SRE_TCPM_SEQ_W-1:0] in_end;
  wire                           in_data;
  wire [   `SRE_TCPM_TIME_W-1:0] in_time;
  wire [  `SRE_TCPM_BOUND_W-1:0] in_idle_bound;
  wire [  `SRE_TCPM_BOUND_W-1:0] in_sample_bound;

  // hash outputs
  wire                           hs_valid;
  wire                           hs_active;
  wire                           hs_v6;
  wire                           hs_dir;
  wire [        `SRE_ADDR_W-1:0] hs_lo_addr;
  wire [        `SRE_PORT_W-1:0] hs_lo_port;
  wire [        `SRE_ADDR_W-1:0] hs_hi_addr;
  wire [        `SRE_PORT_W-1:0] hs_hi_port;
  wire [  `SRE_TCPM_FLAGS_W-1:0] hs_flags;
  wire [    `SRE_TCPM_SEQ_W-1:0] hs_seq;
  wire [    `SRE_TCPM_SEQ_W-1:0] hs_ack;
  wire [`SRE_TCPM_PAYLOAD_W-1:0] hs_payload;
  wire [    `SRE_TCPM_SEQ_W-1:0] hs_end;
  wire                           hs_data;
  wire [   `SRE_TCPM_TIME_W-1:0] hs_time;
  wire [  `SRE_TCPM_BOUND_W-1:0] hs_idle_bound;
  wire [  `SRE_TCPM_BOUND_W-1:0] hs_sample_bound;
  wire [   `SRE_TCPM_HASH_W-1:0] hs_tag;
  wire [       CONN_INDEX_W-1:0] hs_conn_index;
  wire [    `SRE_TCPM_SIG_W-1:0] hs_signature;
  wire [       SLOT_INDEX_W-1:0] hs_insert_index;
  wire [       SLOT_INDEX_W-1:0] hs_lookup_index;

  // No unit needs the TCP flag after the hash, because records are counted at
  // the ingress and active records are marked by hs_active.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           hs_tcp;
  /* verilator lint_on UNUSEDSIGNAL */

  // connection decision
  wire                           cd_valid;
  wire                           cd_held;
  wire                           cd_install;
  wire                           cd_replace;
  wire                           cd_untracked;
  wire                           cd_dup_ack;
  wire                           cd_retrans;
  wire                           cd_insert;
  wire                           cd_lookup;
  wire                           cd_sample_ok;

  // tracker decision
  wire                           kd_sample;
  wire [            STAMP_W-1:0] kd_rtt;
  wire                           kd_collision;

  // event unit
  wire                           evt_dropped;

  assign init_done = conn_init_done && track_init_done;

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  sre_tcpm_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_rec_tvalid(s_axis_rec_tvalid),
      .s_axis_rec_tready(s_axis_rec_tready),
      .s_axis_rec_tdata (s_axis_rec_tdata),
      .s_axis_rec_tuser (s_axis_rec_tuser),
      .init_done        (init_done),
      .ctl_enable       (ctl_enable),
      .ctl_idle_bound   (ctl_idle_bound),
      .ctl_sample_bound (ctl_sample_bound),
      .in_valid         (in_valid),
      .in_tcp           (in_tcp),
      .in_active        (in_active),
      .in_v6            (in_v6),
      .in_dir           (in_dir),
      .in_lo_addr       (in_lo_addr),
      .in_lo_port       (in_lo_port),
      .in_hi_addr       (in_hi_addr),
      .in_hi_port       (in_hi_port),
      .in_flags         (in_flags),
      .in_seq           (in_seq),
      .in_ack           (in_ack),
      .in_payload       (in_payload),
      .in_end           (in_end),
      .in_data          (in_data),
      .in_time          (in_time),
      .in_idle_bound    (in_idle_bound),
      .in_sample_bound  (in_sample_bound)
  );

  // ---------------------------------------------------------------------------
  // Hash
  // ---------------------------------------------------------------------------
  sre_tcpm_hash #(
      .CONN_ENTRIES(CONN_ENTRIES),
      .TRACK_SLOTS (TRACK_SLOTS)
  ) u_hash (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_tcp         (in_tcp),
      .in_active      (in_active),
      .in_v6          (in_v6),
      .in_dir         (in_dir),
      .in_lo_addr     (in_lo_addr),
      .in_lo_port     (in_lo_port),
      .in_hi_addr     (in_hi_addr),
      .in_hi_port     (in_hi_port),
      .in_flags       (in_flags),
      .in_seq         (in_seq),
      .in_ack         (in_ack),
      .in_payload     (in_payload),
      .in_end         (in_end),
      .in_data        (in_data),
      .in_time        (in_time),
      .in_idle_bound  (in_idle_bound),
      .in_sample_bound(in_sample_bound),
      .hs_valid       (hs_valid),
      .hs_tcp         (hs_tcp),
      .hs_active      (hs_active),
      .hs_v6          (hs_v6),
      .hs_dir         (hs_dir),
      .hs_lo_addr     (hs_lo_addr),
      .hs_lo_port     (hs_lo_port),
      .hs_hi_addr     (hs_hi_addr),
      .hs_hi_port     (hs_hi_port),
      .hs_flags       (hs_flags),
      .hs_seq         (hs_seq),
      .hs_ack         (hs_ack),
      .hs_payload     (hs_payload),
      .hs_end         (hs_end),
      .hs_data        (hs_data),
      .hs_time        (hs_time),
      .hs_idle_bound  (hs_idle_bound),
      .hs_sample_bound(hs_sample_bound),
      .hs_tag         (hs_tag),
      .hs_conn_index  (hs_conn_index),
      .hs_signature   (hs_signature),
      .hs_insert_index(hs_insert_index),
      .hs_lookup_index(hs_lookup_index)
  );

  // ---------------------------------------------------------------------------
  // Connection table
  // ---------------------------------------------------------------------------
  sre_tcpm_conn #(
      .CONN_ENTRIES(CONN_ENTRIES)
  ) u_conn (
      .clk           (clk),
      .rst_n         (rst_n),
      .hs_active     (hs_active),
      .hs_conn_index (hs_conn_index),
      .hs_signature  (hs_signature),
      .hs_dir        (hs_dir),
      .hs_flags      (hs_flags),
      .hs_seq        (hs_seq),
      .hs_ack        (hs_ack),
      .hs_end        (hs_end),
      .hs_data       (hs_data),
      .hs_time       (hs_time[STAMP_W-1:0]),
      .hs_idle_bound (hs_idle_bound),
      .cd_valid      (cd_valid),
      .cd_held       (cd_held),
      .cd_install    (cd_install),
      .cd_replace    (cd_replace),
      .cd_untracked  (cd_untracked),
      .cd_dup_ack    (cd_dup_ack),
      .cd_retrans    (cd_retrans),
      .cd_insert     (cd_insert),
      .cd_lookup     (cd_lookup),
      .cd_sample_ok  (cd_sample_ok),
      .conn_init_done(conn_init_done)
  );

  // ---------------------------------------------------------------------------
  // Segment tracker
  // ---------------------------------------------------------------------------
  sre_tcpm_track #(
      .TRACK_SLOTS(TRACK_SLOTS)
  ) u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .hs_active      (hs_active),
      .hs_dir         (hs_dir),
      .hs_tag         (hs_tag),
      .hs_insert_index(hs_insert_index),
      .hs_lookup_index(hs_lookup_index),
      .hs_end         (hs_end),
      .hs_ack         (hs_ack),
      .hs_time        (hs_time[STAMP_W-1:0]),
      .hs_sample_bound(hs_sample_bound),
      .cd_valid       (cd_valid),
      .cd_insert      (cd_insert),
      .cd_lookup      (cd_lookup),
      .cd_sample_ok   (cd_sample_ok),
      .kd_sample      (kd_sample),
      .kd_rtt         (kd_rtt),
      .kd_collision   (kd_collision),
      .track_init_done(track_init_done)
  );

  // ---------------------------------------------------------------------------
  // Event unit
  // ---------------------------------------------------------------------------
  sre_tcpm_event #(
      .EVT_DEPTH(EVT_DEPTH)
  ) u_event (
      .clk              (clk),
      .rst_n            (rst_n),
      .hs_valid         (hs_valid),
      .hs_v6            (hs_v6),
      .hs_dir           (hs_dir),
      .hs_lo_addr       (hs_lo_addr),
      .hs_lo_port       (hs_lo_port),
      .hs_hi_addr       (hs_hi_addr),
      .hs_hi_port       (hs_hi_port),
      .hs_time          (hs_time),
      .hs_seq           (hs_seq),
      .hs_payload       (hs_payload),
      .hs_ack           (hs_ack),
      .cd_retrans       (cd_retrans),
      .kd_sample        (kd_sample),
      .kd_rtt           (kd_rtt),
      .m_axis_evt_tvalid(m_axis_evt_tvalid),
      .m_axis_evt_tready(m_axis_evt_tready),
      .m_axis_evt_tdata (m_axis_evt_tdata),
      .evt_dropped      (evt_dropped)
  );

  // ---------------------------------------------------------------------------
  // CSR block
  // ---------------------------------------------------------------------------
  sre_tcpm_csr #(
      .CONN_ENTRIES(CONN_ENTRIES),
      .TRACK_SLOTS (TRACK_SLOTS),
      .EVT_DEPTH   (EVT_DEPTH)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .init_done       (init_done),
      .in_valid        (in_valid),
      .in_tcp          (in_tcp),
      .cd_held         (cd_held),
      .cd_install      (cd_install),
      .cd_replace      (cd_replace),
      .cd_untracked    (cd_untracked),
      .kd_sample       (kd_sample),
      .cd_retrans      (cd_retrans),
      .cd_dup_ack      (cd_dup_ack),
      .kd_collision    (kd_collision),
      .evt_dropped     (evt_dropped),
      .ctl_enable      (ctl_enable),
      .ctl_idle_bound  (ctl_idle_bound),
      .ctl_sample_bound(ctl_sample_bound)
  );

endmodule
