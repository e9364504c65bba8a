// =============================================================================
// sre_tcpm_top_checker.sv : bus rules at the sre_tcpm_top ports
// =============================================================================

module sre_tcpm_top_checker #(
    parameter int CONN_ENTRIES = 4096,
    parameter int TRACK_SLOTS  = 4096,
    parameter int EVT_DEPTH    = 128
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_rec_tvalid,
    input logic         s_axis_rec_tready,
    input logic [383:0] s_axis_rec_tdata,
    input logic [ 95:0] s_axis_rec_tuser,
    input logic         m_axis_evt_tvalid,
    input logic         m_axis_evt_tready,
    input logic [511:0] m_axis_evt_tdata,
    input logic [ 11:0] s_axil_awaddr,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 31:0] s_axil_wdata,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [ 11:0] s_axil_araddr,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready
);

  localparam longint INIT_CYCLES =
      CONN_ENTRIES > TRACK_SLOTS ? longint'(CONN_ENTRIES) : longint'(TRACK_SLOTS);
  localparam longint EVT_LATENCY = 11;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // ---------------------------------------------------------------------------
  // Supported sizes
  // ---------------------------------------------------------------------------
  function automatic bit power_of_two(int value);
    return value > 0 && (value & (value - 1)) == 0;
  endfunction

  initial begin
    if (!(power_of_two(
            CONN_ENTRIES
        ) && CONN_ENTRIES >= 16 && CONN_ENTRIES <= 65536 && power_of_two(
            TRACK_SLOTS
        ) && TRACK_SLOTS >= 16 && TRACK_SLOTS <= 65536 && power_of_two(
            EVT_DEPTH
        ) && EVT_DEPTH >= 32 && EVT_DEPTH <= 1024))
      $fatal(
          1, "sre_tcpm_top: unsupported sizes %0d/%0d/%0d", CONN_ENTRIES, TRACK_SLOTS, EVT_DEPTH
      );
  end

  // ---------------------------------------------------------------------------
  // Clock counter and channel state
  // ---------------------------------------------------------------------------
  // cycle is the clock counter of the block. A channel is held from the
  // cycle after its address or data handshake until the cycle after its
  // response handshake, and the age of a held access counts from the cycle
  // in which it became complete (both halves of a write, the address of a
  // read).
  logic   seen_reset;
  longint cycle;
  logic   aw_held;
  logic   w_held;
  logic   ar_held;
  longint write_age;
  longint read_age;

  logic   rec_hs;
  logic   evt_hs;
  logic   aw_hs;
  logic   w_hs;
  logic   b_hs;
  logic   ar_hs;
  logic   r_hs;
  logic   write_both;
  logic   checking;

  assign rec_hs     = s_axis_rec_tvalid && s_axis_rec_tready;
  assign evt_hs     = m_axis_evt_tvalid && m_axis_evt_tready;
  assign aw_hs      = s_axil_awvalid && s_axil_awready;
  assign w_hs       = s_axil_wvalid && s_axil_wready;
  assign b_hs       = s_axil_bvalid && s_axil_bready;
  assign ar_hs      = s_axil_arvalid && s_axil_arready;
  assign r_hs       = s_axil_rvalid && s_axil_rready;
  assign write_both = aw_held && w_held;
  assign checking   = rst_n && seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
      cycle      <= 0;
      aw_held    <= 1'b0;
      w_held     <= 1'b0;
      ar_held    <= 1'b0;
      write_age  <= 0;
      read_age   <= 0;
    end else begin
      cycle <= cycle + 1;

      // write channels
      if (b_hs) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
      end else begin
        if (aw_hs) aw_held <= 1'b1;
        if (w_hs) w_held <= 1'b1;
      end
      write_age <= write_both ? write_age + 1 : 0;

      // read channels
      if (r_hs) ar_held <= 1'b0;
      else if (ar_hs) ar_held <= 1'b1;
      read_age <= ar_hs ? 1 : ar_held ? read_age + 1 : 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !s_axis_rec_tready && !m_axis_evt_tvalid && !s_axil_awready && !s_axil_wready &&
      !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid)
  else $error("sre_tcpm_top: a valid or ready output is high while rst_n is low");

  a_inputs_low_in_reset :
  assert property (@(posedge clk) seen_reset && !rst_n |->
      !s_axis_rec_tvalid && !s_axil_awvalid && !s_axil_wvalid && !s_axil_arvalid)
  else $error("sre_tcpm_top: a master drives valid while rst_n is low");

  // ---------------------------------------------------------------------------
  // Record port
  // ---------------------------------------------------------------------------
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!checking)
      s_axis_rec_tvalid && !s_axis_rec_tready |=>
      s_axis_rec_tvalid && $stable(
      s_axis_rec_tdata
  ) && $stable(
      s_axis_rec_tuser
  ))
  else $error("sre_tcpm_top: record withdrawn or changed before its handshake");

  a_rec_init_low :
  assert property (@(posedge clk) disable iff (!checking)
      cycle < INIT_CYCLES |-> !s_axis_rec_tready)
  else
    $error("sre_tcpm_top: s_axis_rec_tready high in cycle %0d, before initialization ends", cycle);

  a_rec_no_stall :
  assert property (@(posedge clk) disable iff (!checking)
      cycle >= INIT_CYCLES |-> s_axis_rec_tready)
  else $error("sre_tcpm_top: s_axis_rec_tready low in cycle %0d after initialization", cycle);

  // ---------------------------------------------------------------------------
  // Event port
  // ---------------------------------------------------------------------------
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid && !m_axis_evt_tready |=>
      m_axis_evt_tvalid && $stable(
      m_axis_evt_tdata
  ))
  else $error("sre_tcpm_top: event withdrawn or changed before its handshake");

  // fields of an event beat
  logic [127:0] evt_src;
  logic [127:0] evt_dst;
  logic [ 15:0] evt_sport;
  logic [ 15:0] evt_dport;
  logic [  3:0] evt_version;
  logic         evt_dir;
  logic         evt_retx;
  logic         evt_sample;
  logic [ 47:0] evt_time;
  logic [ 15:0] evt_payload;
  logic [ 31:0] evt_seq;
  logic [ 31:0] evt_acked;
  logic [ 47:0] evt_rtt;

  assign evt_src     = m_axis_evt_tdata[127:0];
  assign evt_dst     = m_axis_evt_tdata[255:128];
  assign evt_sport   = m_axis_evt_tdata[271:256];
  assign evt_dport   = m_axis_evt_tdata[287:272];
  assign evt_version = m_axis_evt_tdata[291:288];
  assign evt_dir     = m_axis_evt_tdata[292];
  assign evt_retx    = m_axis_evt_tdata[293];
  assign evt_sample  = m_axis_evt_tdata[294];
  assign evt_time    = m_axis_evt_tdata[367:320];
  assign evt_payload = m_axis_evt_tdata[383:368];
  assign evt_seq     = m_axis_evt_tdata[415:384];
  assign evt_acked   = m_axis_evt_tdata[447:416];
  assign evt_rtt     = m_axis_evt_tdata[495:448];

  a_evt_reserved :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid |-> m_axis_evt_tdata[319:295] == '0 && m_axis_evt_tdata[511:496] == '0)
  else $error("sre_tcpm_top: reserved event bits set");

  a_evt_result :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid |-> evt_retx || evt_sample)
  else $error("sre_tcpm_top: event without a retransmission or a sample");

  a_evt_version :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid |-> evt_version == 4'd4 || evt_version == 4'd6)
  else $error("sre_tcpm_top: event of version %0d", evt_version);

  a_evt_v4_addresses :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid && evt_version == 4'd4 |-> evt_src[127:32] == '0 && evt_dst[127:32] == '0)
  else $error("sre_tcpm_top: IPv4 event with upper address bits set");

  a_evt_direction :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid |-> evt_dir == ({evt_src, evt_sport} > {evt_dst, evt_dport}))
  else $error("sre_tcpm_top: event direction bit does not follow its endpoints");

  a_evt_retx_fields :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid && !evt_retx |-> evt_payload == '0 && evt_seq == '0)
  else $error("sre_tcpm_top: sequence fields set on an event without a retransmission");

  a_evt_sample_fields :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid && !evt_sample |-> evt_acked == '0 && evt_rtt == '0)
  else $error("sre_tcpm_top: sample fields set on an event without a sample");

  a_evt_rtt_range :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid && evt_sample |-> evt_rtt != '0 && evt_rtt[47:41] == '0)
  else $error("sre_tcpm_top: round-trip time %0d out of range", evt_rtt);

  a_evt_latency :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_evt_tvalid |-> longint'(evt_time) + EVT_LATENCY <= cycle)
  else $error("sre_tcpm_top: event of time %0d on the port in cycle %0d", evt_time, cycle);

  // ---------------------------------------------------------------------------
  // AXI4-Lite master side
  // ---------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!checking)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("sre_tcpm_top: write address withdrawn before its handshake");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!checking)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else $error("sre_tcpm_top: write data withdrawn before its handshake");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!checking)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("sre_tcpm_top: read address withdrawn before its handshake");

  // ---------------------------------------------------------------------------
  // AXI4-Lite slave side
  // ---------------------------------------------------------------------------
  // Each ready is high exactly while its channel holds nothing, from the
  // first cycle after reset on. A write answers two cycles after it became
  // complete and a read two cycles after its address handshake.
  a_awready :
  assert property (@(posedge clk) disable iff (!checking) s_axil_awready == !aw_held)
  else
    $error(
        "sre_tcpm_top: awready %b in cycle %0d with the address %0s",
        s_axil_awready,
        cycle,
        aw_held ? "held" : "free"
    );

  a_wready :
  assert property (@(posedge clk) disable iff (!checking) s_axil_wready == !w_held)
  else
    $error(
        "sre_tcpm_top: wready %b in cycle %0d with the data %0s",
        s_axil_wready,
        cycle,
        w_held ? "held" : "free"
    );

  a_arready :
  assert property (@(posedge clk) disable iff (!checking) s_axil_arready == !ar_held)
  else
    $error(
        "sre_tcpm_top: arready %b in cycle %0d with the read %0s",
        s_axil_arready,
        cycle,
        ar_held ? "held" : "free"
    );

  a_b_timing :
  assert property (@(posedge clk) disable iff (!checking)
      s_axil_bvalid == (write_both && write_age >= 2))
  else
    $error(
        "sre_tcpm_top: bvalid %b in cycle %0d, write complete for %0d cycles",
        s_axil_bvalid,
        cycle,
        write_both ? write_age : -1
    );

  a_r_timing :
  assert property (@(posedge clk) disable iff (!checking)
      s_axil_rvalid == (ar_held && read_age >= 2))
  else
    $error(
        "sre_tcpm_top: rvalid %b in cycle %0d, read taken %0d cycles ago",
        s_axil_rvalid,
        cycle,
        ar_held ? read_age : -1
    );

  a_b_hold :
  assert property (@(posedge clk) disable iff (!checking)
      s_axil_bvalid && !s_axil_bready |=> $stable(
      s_axil_bresp
  ))
  else $error("sre_tcpm_top: bresp changed before its handshake");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!checking)
      s_axil_rvalid && !s_axil_rready |=> $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ))
  else $error("sre_tcpm_top: rdata or rresp changed before its handshake");

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!checking)
      s_axil_bvalid |-> s_axil_bresp == OKAY || s_axil_bresp == SLVERR)
  else $error("sre_tcpm_top: bresp %0d", s_axil_bresp);

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!checking)
      s_axil_rvalid |-> s_axil_rresp == OKAY || s_axil_rresp == SLVERR)
  else $error("sre_tcpm_top: rresp %0d", s_axil_rresp);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_evt_stalled :
  cover property (@(posedge clk) disable iff (!checking) m_axis_evt_tvalid && !m_axis_evt_tready);

  c_rec_under_stalled_evt :
  cover property (@(posedge clk) disable iff (!checking)
      rec_hs && m_axis_evt_tvalid && !m_axis_evt_tready);

  c_evt_back_to_back :
  cover property (@(posedge clk) disable iff (!checking) evt_hs ##1 evt_hs);

  c_evt_both_results :
  cover property (@(posedge clk) disable iff (!checking) evt_hs && evt_retx && evt_sample);

  c_evt_ipv6 :
  cover property (@(posedge clk) disable iff (!checking) evt_hs && evt_version == 4'd6);

  c_axil_write_slverr :
  cover property (@(posedge clk) disable iff (!checking) b_hs && s_axil_bresp == SLVERR);

  c_axil_read_slverr :
  cover property (@(posedge clk) disable iff (!checking) r_hs && s_axil_rresp == SLVERR);

  c_axil_cycle_zero :
  cover property (@(posedge clk) disable iff (!checking) cycle == 0 && (aw_hs || ar_hs));

  c_axil_read_write_together :
  cover property (@(posedge clk) disable iff (!checking) write_both && write_age == 1 &&
      ar_held && read_age == 1);

  c_rec_at_init :
  cover property (@(posedge clk) disable iff (!checking) rec_hs && cycle == INIT_CYCLES);

  c_reset_under_valid :
  cover property (@(posedge clk) seen_reset && rst_n ##1 !rst_n && $past(
      m_axis_evt_tvalid || s_axil_bvalid || s_axil_rvalid || s_axis_rec_tvalid
  ));

endmodule

bind sre_tcpm_top sre_tcpm_top_checker #(
    .CONN_ENTRIES(CONN_ENTRIES),
    .TRACK_SLOTS (TRACK_SLOTS),
    .EVT_DEPTH   (EVT_DEPTH)
) u_sre_tcpm_top_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_rec_tvalid(s_axis_rec_tvalid),
    .s_axis_rec_tready(s_axis_rec_tready),
    .s_axis_rec_tdata (s_axis_rec_tdata),
    .s_axis_rec_tuser (s_axis_rec_tuser),
    .m_axis_evt_tvalid(m_axis_evt_tvalid),
    .m_axis_evt_tready(m_axis_evt_tready),
    .m_axis_evt_tdata (m_axis_evt_tdata),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready)
);
