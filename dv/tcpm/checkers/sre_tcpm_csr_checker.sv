// =============================================================================
// sre_tcpm_csr_checker.sv : AXI4-Lite, control, bound and counter checks
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_csr_checker #(
    parameter int CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES,
    parameter int TRACK_SLOTS  = `SRE_TCPM_TRACK_SLOTS,
    parameter int EVT_DEPTH    = `SRE_TCPM_EVT_DEPTH
) (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        init_done,
    input logic        in_valid,
    input logic        in_tcp,
    input logic        cd_held,
    input logic        cd_install,
    input logic        cd_replace,
    input logic        cd_untracked,
    input logic        kd_sample,
    input logic        cd_retrans,
    input logic        cd_dup_ack,
    input logic        kd_collision,
    input logic        evt_dropped,
    input logic        ctl_enable,
    input logic [41:0] ctl_idle_bound,
    input logic [41:0] ctl_sample_bound
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int COUNTERS = 11;
  localparam logic [31:0] GEOMETRY = {
    8'h00, 8'($clog2(EVT_DEPTH)), 8'($clog2(TRACK_SLOTS)), 8'($clog2(CONN_ENTRIES))
  };
  localparam logic [41:0] AGE_MAX = (42'd1 << 41) - 42'd1;

  // Cycles from a record handshake to its pulse at the counter inputs, and
  // the age in cycles of the oldest record that a read must include.
  localparam int HISTORY = 16;
  localparam int PULSE_LAG[COUNTERS] = '{2, 2, 7, 7, 7, 7, 8, 7, 7, 8, 9};

  function automatic logic is_counter(logic [11:0] addr);
    return addr[1:0] == 2'b00 && addr >= 12'h100 && addr < 12'h100 + 12'(8 * COUNTERS);
  endfunction

  function automatic logic is_writable(logic [11:0] addr);
    return addr inside {12'h008, 12'h010, 12'h014};
  endfunction

  function automatic logic is_readable(logic [11:0] addr);
    return addr inside {12'h000, 12'h004, 12'h00C, 12'h018} || is_writable(addr) ||
        is_counter(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // The held flags follow the handshakes alone. A write is due one cycle
  // after both halves are held, and a read in the cycle after its address.
  logic                past_valid;
  logic                aw_fire;
  logic                w_fire;
  logic                ar_fire;
  logic                b_fire;
  logic                r_fire;
  logic                aw_held;
  logic                w_held;
  logic                ar_held;
  logic                both_held_before;
  logic                bvalid_before;
  logic                rvalid_before;
  logic [        11:0] write_addr;
  logic [        31:0] write_data;
  logic [        11:0] read_addr;
  logic                write_due;
  logic                write_done;
  logic                write_applied;
  logic                read_due;
  logic                read_done;

  // control model, as it applies in this cycle
  logic                enable_before;
  logic [        31:0] idle_before;
  logic [        31:0] sample_before;
  logic [        41:0] age_before;
  logic                enable_now;
  logic [        31:0] idle_now;
  logic [        31:0] sample_now;
  logic [        41:0] age_now;
  logic [        41:0] idle_limit;
  logic [        41:0] sample_limit;
  logic [        41:0] expected_idle;
  logic [        41:0] expected_sample;

  // counter model
  logic [COUNTERS-1:0] pulses;
  logic [        47:0] count            [COUNTERS];
  logic [        47:0] count_history    [ HISTORY] [COUNTERS];
  logic [        47:0] window_low;
  logic [        47:0] window_high;
  logic [        47:0] read_low_min;
  logic [        47:0] read_low_max;
  logic [        15:0] latched_high     [COUNTERS];
  logic [        31:0] expected_rdata;
  logic                rdata_checked;
  int                  read_counter;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  assign write_due = aw_held && w_held && both_held_before && !s_axil_bvalid;
  assign read_due = ar_held && !s_axil_rvalid;
  assign write_done = past_valid && s_axil_bvalid && !bvalid_before;
  assign read_done = past_valid && s_axil_rvalid && !rvalid_before;
  assign write_applied = write_done && s_axil_bresp == OKAY;

  assign pulses = {
    evt_dropped,
    kd_collision,
    cd_dup_ack,
    cd_retrans,
    kd_sample,
    cd_untracked,
    cd_replace,
    cd_install,
    cd_held,
    in_tcp,
    in_valid
  };

  // A write applies from the cycle in which BVALID rises, and only a write
  // that sets the enable while it is clear restarts the age.
  always_comb begin
    enable_now = enable_before;
    idle_now   = idle_before;
    sample_now = sample_before;
    age_now    = age_before;
    if (write_applied && write_addr == 12'h008) begin
      enable_now = write_data[0];
      if (write_data[0] && !enable_before) begin
        age_now = '0;
      end
    end
    if (write_applied && write_addr == 12'h010) begin
      idle_now = write_data;
    end
    if (write_applied && write_addr == 12'h014) begin
      sample_now = write_data;
    end

    idle_limit = 42'(idle_now) << 9;
    sample_limit = 42'(sample_now) << 9;
    expected_idle = ((idle_limit < age_now) ? idle_limit : age_now) + 42'd1;
    expected_sample = (sample_limit < age_now + 42'd1) ? sample_limit : age_now + 42'd1;
  end

  always_ff @(posedge clk) begin
    past_valid    <= rst_n;
    bvalid_before <= s_axil_bvalid;
    rvalid_before <= s_axil_rvalid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held          <= 1'b0;
      w_held           <= 1'b0;
      ar_held          <= 1'b0;
      both_held_before <= 1'b0;
      write_addr       <= '0;
      write_data       <= '0;
      read_addr        <= '0;
      enable_before    <= 1'b0;
      idle_before      <= 32'h0010_0000;
      sample_before    <= 32'h0001_0000;
      age_before       <= '0;
    end else begin
      aw_held          <= aw_fire || (aw_held && !b_fire);
      w_held           <= w_fire || (w_held && !b_fire);
      ar_held          <= ar_fire || (ar_held && !r_fire);
      both_held_before <= aw_held && w_held && !b_fire;
      enable_before    <= enable_now;
      idle_before      <= idle_now;
      sample_before    <= sample_now;
      age_before       <= (age_now == AGE_MAX) ? AGE_MAX : age_now + 42'd1;
      if (aw_fire) begin
        write_addr <= s_axil_awaddr;
      end
      if (w_fire) begin
        write_data <= s_axil_wdata;
      end
      if (ar_fire) begin
        read_addr <= s_axil_araddr;
      end
    end
  end

  // Counts of the pulses seen before this cycle, with their history
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < COUNTERS; n++) begin
        count[n] <= '0;
        for (int age = 0; age < HISTORY; age++) begin
          count_history[age][n] <= '0;
        end
      end
    end else begin
      for (int n = 0; n < COUNTERS; n++) begin
        count[n] <= count[n] + 48'(pulses[n]);
        count_history[0][n] <= count[n];
        for (int age = 1; age < HISTORY; age++) begin
          count_history[age][n] <= count_history[age-1][n];
        end
      end
    end
  end

  // A read carried out in cycle r must include every pulse of a record
  // accepted by cycle r - 16, and can include no pulse after cycle r.
  assign read_counter = int'(read_addr[6:3]);

  always_comb begin
    window_low  = '0;
    window_high = '0;
    if (is_counter(read_addr)) begin
      window_low  = count_history[HISTORY-PULSE_LAG[read_counter]-2][read_counter];
      window_high = count[read_counter];
    end
  end

  // expected data of a read, taken in the cycle it is carried out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_rdata <= '0;
      rdata_checked  <= 1'b0;
      read_low_min   <= '0;
      read_low_max   <= '0;
    end else if (read_due) begin
      rdata_checked <= 1'b1;
      read_low_min  <= window_low;
      read_low_max  <= window_high;
      case (read_addr)
        12'h000: expected_rdata <= 32'h5443_504D;
        12'h004: expected_rdata <= 32'h0001_0000;
        12'h008: expected_rdata <= {31'd0, enable_now};
        12'h00C: expected_rdata <= {30'd0, enable_now, init_done};
        12'h010: expected_rdata <= idle_now;
        12'h014: expected_rdata <= sample_now;
        12'h018: expected_rdata <= GEOMETRY;
        default: begin
          expected_rdata <= '0;
          rdata_checked  <= !is_counter(read_addr);
        end
      endcase
    end
  end

  // The high word latched by a low-word read is the one of the value that
  // the low word came from, found inside the window.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < COUNTERS; n++) begin
        latched_high[n] <= '0;
      end
    end else if (read_done && is_counter(read_addr) && !read_addr[2]) begin
      latched_high[read_counter] <= 16'((read_low_min + 48'(s_axil_rdata - read_low_min[31:0])) >> 32);
    end
  end

  // ---------------------------------------------------------------------------
  // Readies
  // ---------------------------------------------------------------------------
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("sre_tcpm_csr: ready high during reset");

  a_no_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("sre_tcpm_csr: response valid during reset");

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_valid |-> s_axil_awready && s_axil_wready && s_axil_arready)
  else $error("sre_tcpm_csr: ready low in the first cycle after reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, ctl_enable}
  ))
  else $error("sre_tcpm_csr: unknown handshake or control output");

  a_awready :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == !aw_held)
  else $error("sre_tcpm_csr: awready %0d with a write address held %0d", s_axil_awready, aw_held);

  a_wready :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wready == !w_held)
  else $error("sre_tcpm_csr: wready %0d with write data held %0d", s_axil_wready, w_held);

  a_arready :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready == !ar_held)
  else $error("sre_tcpm_csr: arready %0d with a read held %0d", s_axil_arready, ar_held);

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  a_bvalid_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_held && w_held)
  else $error("sre_tcpm_csr: bvalid without a held write");

  a_rvalid_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_held)
  else $error("sre_tcpm_csr: rvalid without a held read");

  a_one_b :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |=> !s_axil_bvalid)
  else $error("sre_tcpm_csr: second write response for one write");

  a_one_r :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |=> !s_axil_rvalid)
  else $error("sre_tcpm_csr: second read response for one read");

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("sre_tcpm_csr: write response dropped or changed before bready");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("sre_tcpm_csr: read response dropped or changed before rready");

  a_write_carried_out :
  assert property (@(posedge clk) disable iff (!rst_n) write_due |=> s_axil_bvalid)
  else
    $error("sre_tcpm_csr: write to 0x%03h not carried out one cycle after both halves", write_addr);

  a_write_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) write_done |-> $past(
      write_due
  ))
  else $error("sre_tcpm_csr: write response before the write was due");

  a_bresp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == (is_writable(
      write_addr
  ) ? OKAY : SLVERR))
  else $error("sre_tcpm_csr: bresp %0d for 0x%03h", s_axil_bresp, write_addr);

  a_read_carried_out :
  assert property (@(posedge clk) disable iff (!rst_n) read_due |=> s_axil_rvalid)
  else
    $error(
        "sre_tcpm_csr: read of 0x%03h not carried out in the cycle after its address", read_addr
    );

  a_rresp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == (is_readable(
      read_addr
  ) ? OKAY : SLVERR))
  else $error("sre_tcpm_csr: rresp %0d for 0x%03h", s_axil_rresp, read_addr);

  a_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done && rdata_checked |-> s_axil_rdata == expected_rdata)
  else
    $error(
        "sre_tcpm_csr: read of 0x%03h returned 0x%08h, expected 0x%08h",
        read_addr,
        s_axil_rdata,
        expected_rdata
    );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  a_counter_low_window :
  assert property (@(posedge clk) disable iff (!rst_n) read_done && is_counter(
      read_addr
  ) && !read_addr[2] |-> 48'(s_axil_rdata - read_low_min[31:0]) <= read_low_max - read_low_min)
  else
    $error(
        "sre_tcpm_csr: counter %0d read 0x%08h outside 0x%012h to 0x%012h",
        read_counter,
        s_axil_rdata,
        read_low_min,
        read_low_max
    );

  a_counter_high_latched :
  assert property (@(posedge clk) disable iff (!rst_n) read_done && is_counter(
      read_addr
  ) && read_addr[2] |-> s_axil_rdata == {16'd0, latched_high[read_counter]})
  else
    $error(
        "sre_tcpm_csr: counter %0d high word 0x%08h, latched 0x%04h",
        read_counter,
        s_axil_rdata,
        latched_high[read_counter]
    );

  // ---------------------------------------------------------------------------
  // Control and bounds
  // ---------------------------------------------------------------------------
  a_enable :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_enable == enable_now)
  else $error("sre_tcpm_csr: ctl_enable %0d, expected %0d", ctl_enable, enable_now);

  a_idle_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_now |-> ctl_idle_bound == expected_idle)
  else $error("sre_tcpm_csr: idle bound %0d, expected %0d", ctl_idle_bound, expected_idle);

  a_sample_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_now |-> ctl_sample_bound == expected_sample)
  else $error("sre_tcpm_csr: sample bound %0d, expected %0d", ctl_sample_bound, expected_sample);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_aw_before_w :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && !w_fire && !w_held);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && !aw_fire && !aw_held);

  c_aw_with_w :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && w_fire);

  c_bready_low :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);

  c_rready_low :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);

  c_access_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) !past_valid && (aw_fire || ar_fire));

  c_enable_applied :
  cover property (@(posedge clk) disable iff (!rst_n) enable_now && !enable_before);

  c_enable_rewritten :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_applied && write_addr == 12'h008 && write_data[0] && enable_before);

  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && s_axil_bresp == SLVERR);

  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_done && s_axil_rresp == SLVERR);

  c_counter_pair :
  cover property (@(posedge clk) disable iff (!rst_n) read_done && is_counter(
      read_addr
  ) && !read_addr[2] ##[1:8] read_done && is_counter(
      read_addr
  ) && read_addr[2]);

  c_pulses_together :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(pulses[COUNTERS-1:1]) >= 2);

endmodule

bind sre_tcpm_csr sre_tcpm_csr_checker #(
    .CONN_ENTRIES(CONN_ENTRIES),
    .TRACK_SLOTS (TRACK_SLOTS),
    .EVT_DEPTH   (EVT_DEPTH)
) u_sre_tcpm_csr_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_araddr   (s_axil_araddr),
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
