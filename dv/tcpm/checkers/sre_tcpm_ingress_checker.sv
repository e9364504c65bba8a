// =============================================================================
// sre_tcpm_ingress_checker.sv : handshake, timing and stamp checks for ingress
// =============================================================================

module sre_tcpm_ingress_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_rec_tvalid,
    input logic         s_axis_rec_tready,
    input logic [383:0] s_axis_rec_tdata,
    input logic [ 95:0] s_axis_rec_tuser,
    input logic         init_done,
    input logic         ctl_enable,
    input logic [ 41:0] ctl_idle_bound,
    input logic [ 41:0] ctl_sample_bound,
    input logic         in_valid,
    input logic         in_tcp,
    input logic         in_active,
    input logic         in_v6,
    input logic         in_dir,
    input logic [127:0] in_lo_addr,
    input logic [ 15:0] in_lo_port,
    input logic [127:0] in_hi_addr,
    input logic [ 15:0] in_hi_port,
    input logic [  7:0] in_flags,
    input logic [ 31:0] in_seq,
    input logic [ 31:0] in_ack,
    input logic [ 15:0] in_payload,
    input logic [ 31:0] in_end,
    input logic         in_data,
    input logic [ 47:0] in_time,
    input logic [ 41:0] in_idle_bound,
    input logic [ 41:0] in_sample_bound
);

  localparam logic [47:0] LATENCY = 48'd2;
  localparam int FLAG_FIN = 0;
  localparam int FLAG_SYN = 1;

  logic        push;
  logic        push_d1;
  logic        push_d2;
  logic        push_prev;
  logic        init_prev;
  logic        rst_n_prev;
  logic [47:0] cycle;
  logic        stamp_seen;
  logic [47:0] stamp_prev;
  logic [47:0] stamp_cycle_prev;

  logic        ctl_enable_d1;
  logic        ctl_enable_d2;
  logic [83:0] ctl_bounds_d1;
  logic [83:0] ctl_bounds_d2;

  assign push = s_axis_rec_tvalid && s_axis_rec_tready;

  // ---------------------------------------------------------------------------
  // Source obligations
  // ---------------------------------------------------------------------------
  m_rec_valid_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axis_rec_tvalid && !s_axis_rec_tready |=> s_axis_rec_tvalid)
  else $error("sre_tcpm_ingress: record tvalid dropped before tready");

  m_rec_data_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axis_rec_tvalid && !s_axis_rec_tready |=> $stable(
      {s_axis_rec_tdata, s_axis_rec_tuser}
  ))
  else $error("sre_tcpm_ingress: record tdata or tuser changed while stalled");

  m_controls_known :
  assume property (@(posedge clk) !$isunknown({rst_n, s_axis_rec_tvalid, init_done, ctl_enable}))
  else $error("sre_tcpm_ingress: unknown control input");

  // ---------------------------------------------------------------------------
  // Port admission
  // ---------------------------------------------------------------------------
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_rec_tready)
  else $error("sre_tcpm_ingress: tready high during reset");

  a_no_ready_before_init :
  assert property (@(posedge clk) !init_done |-> !s_axis_rec_tready)
  else $error("sre_tcpm_ingress: tready high before initialization ended");

  // Nothing behind the skid buffer stalls, so the port never waits.
  a_ready_always :
  assert property (@(posedge clk) rst_n && init_done |-> s_axis_rec_tready)
  else $error("sre_tcpm_ingress: tready low after initialization");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_rec_tready, in_valid, in_tcp, in_active}
  ))
  else $error("sre_tcpm_ingress: unknown tready or record valid");

  // ---------------------------------------------------------------------------
  // Record timing
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_d1 <= 1'b0;
      push_d2 <= 1'b0;
    end else begin
      push_d1 <= push;
      push_d2 <= push_d1;
    end
  end

  a_valid_after_push :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid == push_d2)
  else $error("sre_tcpm_ingress: in_valid %0b not %0d cycles after a handshake", in_valid, LATENCY);

  a_active_is_tcp :
  assert property (@(posedge clk) disable iff (!rst_n) in_active |-> in_tcp)
  else $error("sre_tcpm_ingress: in_active without in_tcp");

  a_tcp_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) in_tcp |-> in_valid)
  else $error("sre_tcpm_ingress: in_tcp without in_valid");

  a_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_tcp |-> !$isunknown(
      {
        in_v6,
        in_dir,
        in_lo_addr,
        in_lo_port,
        in_hi_addr,
        in_hi_port,
        in_flags,
        in_seq,
        in_ack,
        in_payload,
        in_end,
        in_data
      }
  ))
  else $error("sre_tcpm_ingress: unknown field of a TCP record");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tcp |-> {in_lo_addr, in_lo_port} <= {in_hi_addr, in_hi_port})
  else $error("sre_tcpm_ingress: lower endpoint above the higher one");

  a_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tcp |-> in_data == (in_payload != 16'd0 || in_flags[FLAG_SYN] || in_flags[FLAG_FIN]))
  else $error("sre_tcpm_ingress: in_data wrong");

  a_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tcp |-> in_end == in_seq + 32'(in_payload) + 32'(in_flags[FLAG_SYN]) + 32'(in_flags[FLAG_FIN]))
  else $error("sre_tcpm_ingress: in_end %h wrong for seq %h", in_end, in_seq);

  // ---------------------------------------------------------------------------
  // Time and control stamps
  // ---------------------------------------------------------------------------
  // The clock counter reads 0 in the first cycle with rst_n high.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle      <= '0;
      stamp_seen <= 1'b0;
    end else begin
      cycle <= cycle + 48'd1;
      if (in_valid) begin
        stamp_seen       <= 1'b1;
        stamp_prev       <= in_time;
        stamp_cycle_prev <= cycle;
      end
    end
  end

  always_ff @(posedge clk) begin
    ctl_enable_d1 <= ctl_enable;
    ctl_enable_d2 <= ctl_enable_d1;
    ctl_bounds_d1 <= {ctl_idle_bound, ctl_sample_bound};
    ctl_bounds_d2 <= ctl_bounds_d1;
  end

  a_time_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_time == cycle - LATENCY)
  else $error("sre_tcpm_ingress: in_time %0d, handshake in cycle %0d", in_time, cycle - LATENCY);

  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && stamp_seen |-> in_time - stamp_prev == cycle - stamp_cycle_prev)
  else
    $error(
        "sre_tcpm_ingress: in_time advanced by %0d over %0d cycles",
        in_time - stamp_prev,
        cycle - stamp_cycle_prev
    );

  a_control_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_active == (in_tcp && ctl_enable_d2) &&
      {in_idle_bound, in_sample_bound} == ctl_bounds_d2)
  else $error("sre_tcpm_ingress: enable or bounds not those of the handshake cycle");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    push_prev  <= push;
    init_prev  <= init_done;
    rst_n_prev <= rst_n;
  end

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) push && push_prev);

  c_first_cycle_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) push && !rst_n_prev);

  c_first_cycle_after_init :
  cover property (@(posedge clk) disable iff (!rst_n) push && rst_n_prev && !init_prev);

  c_refused_before_init :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_rec_tvalid && !init_done);

  c_tcp_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) in_tcp && !in_active);

  c_v6_reversed :
  cover property (@(posedge clk) disable iff (!rst_n) in_active && in_v6 && in_dir);

  c_v4_reversed :
  cover property (@(posedge clk) disable iff (!rst_n) in_active && !in_v6 && in_dir);

  c_equal_endpoints :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_tcp && in_lo_addr == in_hi_addr && in_lo_port == in_hi_port);

  c_end_wraps :
  cover property (@(posedge clk) disable iff (!rst_n) in_tcp && in_end < in_seq);

  c_not_tcp :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_tcp);

endmodule

bind sre_tcpm_ingress sre_tcpm_ingress_checker u_sre_tcpm_ingress_checker (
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
