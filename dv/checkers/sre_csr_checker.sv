// =============================================================================
// sre_csr_checker.sv : AXI4-Lite, arming and interrupt checks for sre_csr
// =============================================================================
`include "sre_defs.vh"

module sre_csr_checker (
    input logic                       clk,
    input logic                       rst_n,
    input logic [`SRE_CSR_ADDR_W-1:0] s_axil_awaddr,
    input logic                       s_axil_awvalid,
    input logic                       s_axil_awready,
    input logic [               31:0] s_axil_wdata,
    input logic                       s_axil_wvalid,
    input logic                       s_axil_wready,
    input logic [                1:0] s_axil_bresp,
    input logic                       s_axil_bvalid,
    input logic                       s_axil_bready,
    input logic [`SRE_CSR_ADDR_W-1:0] s_axil_araddr,
    input logic                       s_axil_arvalid,
    input logic                       s_axil_arready,
    input logic [               31:0] s_axil_rdata,
    input logic [                1:0] s_axil_rresp,
    input logic                       s_axil_rvalid,
    input logic                       s_axil_rready,
    input logic                       swap_cmd,
    input logic                       armed,
    input logic                       config_hold,
    input logic                       commit,
    input logic                       arm_clear,
    input logic                       export_enable,
    input logic [`SRE_AXI_ADDR_W-1:0] slot_base,
    input logic [               31:0] slot_stride,
    input logic [`SRE_RING_IDX_W-1:0] ring_count,
    input logic [`SRE_AXI_ADDR_W-1:0] comp_base,
    input logic [`SRE_RING_IDX_W-1:0] consumer_index,
    input logic                       ring_reset,
    input logic                       export_busy,
    input logic                       ev_export_done,
    input logic                       ev_data_error,
    input logic                       ev_comp_error,
    input logic [     `SRE_IRQ_W-1:0] irq_status,
    input logic [     `SRE_IRQ_W-1:0] irq_enable,
    input logic                       irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  function automatic logic is_matrix(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr[1:0] == 2'b00 && addr >= `SRE_REG_MATRIX_BASE && addr <= `SRE_REG_MATRIX_LAST;
  endfunction

  function automatic logic is_counter(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr[1:0] == 2'b00 && addr >= `SRE_REG_CNT_BASE &&
        32'(addr) < 32'(`SRE_REG_CNT_BASE) + 8 * `SRE_COUNTERS;
  endfunction

  function automatic logic is_shadow(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr == `SRE_REG_CFG_MODE || addr == `SRE_REG_CFG_EPOCH_LEN || is_matrix(addr);
  endfunction

  function automatic logic is_ring(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr inside {`SRE_REG_SLOT_BASE_LO, `SRE_REG_SLOT_BASE_HI, `SRE_REG_SLOT_STRIDE,
                        `SRE_REG_RING_COUNT, `SRE_REG_COMP_BASE_LO, `SRE_REG_COMP_BASE_HI};
  endfunction

  function automatic logic is_writable(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr inside {`SRE_REG_CTRL, `SRE_REG_IRQ_STATUS, `SRE_REG_IRQ_ENABLE,
                        `SRE_REG_CONSUMER} || is_shadow(addr) || is_ring(addr);
  endfunction

  function automatic logic is_readable(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr inside {`SRE_REG_ID, `SRE_REG_VERSION, `SRE_REG_STATUS, `SRE_REG_EPOCH,
                        `SRE_REG_IRQ_PENDING, `SRE_REG_ACT_MODE, `SRE_REG_ACT_EPOCH_LEN,
                        `SRE_REG_PRODUCER, `SRE_REG_FAIL_EPOCH, `SRE_REG_FAIL_SLOT,
                        `SRE_REG_CLOSED_EPOCH, `SRE_REG_CLOSED_RECORDS,
                        `SRE_REG_CLOSED_FILTERED, `SRE_REG_CLOSED_BYTES_LO,
                        `SRE_REG_CLOSED_BYTES_HI} || is_writable(addr) || is_counter(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic       past_valid;
  logic       aw_fire;
  logic       ar_fire;
  logic       b_fire;
  logic       r_fire;
  logic       write_open;
  logic       read_open;
  logic [1:0] expected_bresp;
  logic [1:0] expected_rresp;
  logic       write_error;
  logic       ctrl_write;
  logic       arm_write;
  logic       shadow_write;
  logic       ring_locked;
  logic [3:0] irq_cause;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  assign ring_locked = export_enable || export_busy;
  assign write_error = !is_writable(
      s_axil_awaddr
  ) || (is_ring(
      s_axil_awaddr
  ) && ring_locked) || (s_axil_awaddr == `SRE_REG_CONSUMER && s_axil_wdata >= 32'(ring_count));
  assign ctrl_write = aw_fire && s_axil_awaddr == `SRE_REG_CTRL;
  assign arm_write = ctrl_write && s_axil_wdata[`SRE_CTRL_ARM_BIT];
  assign shadow_write = aw_fire && is_shadow(s_axil_awaddr);
  assign irq_cause = {ev_comp_error, ev_data_error, ev_export_done, commit};

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open     <= 1'b0;
      read_open      <= 1'b0;
      expected_bresp <= `SRE_RESP_OKAY;
      expected_rresp <= `SRE_RESP_OKAY;
    end else begin
      if (aw_fire) begin
        write_open     <= 1'b1;
        expected_bresp <= write_error ? `SRE_RESP_SLVERR : `SRE_RESP_OKAY;
      end else if (b_fire) begin
        write_open <= 1'b0;
      end
      if (ar_fire) begin
        read_open      <= 1'b1;
        expected_rresp <= is_readable(s_axil_araddr) ? `SRE_RESP_OKAY : `SRE_RESP_SLVERR;
      end else if (r_fire) begin
        read_open <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite slave handshakes
  // ---------------------------------------------------------------------------
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("sre_csr: ready high during reset");

  a_no_response_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("sre_csr: response valid in the first cycle after reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}
  ))
  else $error("sre_csr: unknown handshake output");

  a_aw_w_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready == s_axil_wready && (!s_axil_awready || s_axil_awvalid && s_axil_wvalid))
  else $error("sre_csr: write address and data not accepted together");

  a_ar_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> s_axil_arvalid)
  else $error("sre_csr: arready without arvalid");

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire || ar_fire |-> !write_open && !read_open && !(aw_fire && ar_fire))
  else $error("sre_csr: access accepted while another is outstanding");

  a_bvalid_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> write_open)
  else $error("sre_csr: bvalid without an accepted write");

  a_rvalid_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> read_open)
  else $error("sre_csr: rvalid without an accepted read");

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("sre_csr: write response dropped or changed before bready");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("sre_csr: read response dropped or changed before rready");

  a_bresp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == expected_bresp)
  else $error("sre_csr: bresp %0d, expected %0d", s_axil_bresp, expected_bresp);

  a_rresp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == expected_rresp)
  else $error("sre_csr: rresp %0d, expected %0d", s_axil_rresp, expected_rresp);

  a_write_responds :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |=> s_axil_bvalid)
  else $error("sre_csr: write response not in the cycle after the write");

  // ---------------------------------------------------------------------------
  // Master side, checked to catch a driver that breaks the protocol
  // ---------------------------------------------------------------------------
  a_master_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("sre_csr: master dropped or changed awaddr before awready");

  a_master_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else $error("sre_csr: master dropped or changed wdata before wready");

  a_master_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("sre_csr: master dropped or changed araddr before arready");

  // ---------------------------------------------------------------------------
  // Shadow writes and arming
  // ---------------------------------------------------------------------------
  a_no_shadow_write_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write |-> !config_hold)
  else $error("sre_csr: shadow write at 0x%03h accepted during config_hold", s_axil_awaddr);

  a_shadow_write_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write |=> !armed)
  else $error("sre_csr: arm bit still set after a shadow write");

  a_arm_write_arms :
  assert property (@(posedge clk) disable iff (!rst_n) arm_write |=> armed)
  else $error("sre_csr: arm write did not set the arm bit");

  a_arm_clear_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) arm_clear && !arm_write |=> !armed)
  else $error("sre_csr: arm_clear did not clear the arm bit");

  a_arm_rises_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      armed
  ) |-> $past(
      arm_write
  ))
  else $error("sre_csr: arm bit set without a control write");

  a_swap_cmd :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) swap_cmd == $past(
      ctrl_write && s_axil_wdata[`SRE_CTRL_SWAP_BIT]
  ))
  else $error("sre_csr: swap_cmd does not follow a control write with the swap bit");

  // ---------------------------------------------------------------------------
  // Ring registers
  // ---------------------------------------------------------------------------
  a_ring_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$stable(
      {slot_base, slot_stride, ring_count, comp_base}
  ) |-> $past(
      aw_fire && is_ring(s_axil_awaddr) && !ring_locked
  ))
  else $error("sre_csr: ring register changed without an allowed write");

  a_ring_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ring_reset == $past(
      aw_fire && (s_axil_awaddr == `SRE_REG_RING_COUNT || s_axil_awaddr == `SRE_REG_SLOT_STRIDE) &&
      !ring_locked
  ))
  else $error("sre_csr: ring_reset does not follow an accepted slot count or stride write");

  a_consumer_change :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$stable(
      consumer_index
  ) |-> $past(
      aw_fire && !write_error &&
      (s_axil_awaddr == `SRE_REG_CONSUMER || s_axil_awaddr == `SRE_REG_RING_COUNT ||
       s_axil_awaddr == `SRE_REG_SLOT_STRIDE)
  ))
  else $error("sre_csr: consumer index changed without an accepted write");

  a_consumer_zeroed :
  assert property (@(posedge clk) disable iff (!rst_n) ring_reset |-> consumer_index == '0)
  else $error("sre_csr: consumer index not zeroed with ring_reset");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) irq == $past(
      |(irq_status & irq_enable)
  ))
  else $error("sre_csr: irq does not follow IRQ_PENDING");

  a_cause_sets :
  assert property (@(posedge clk) disable iff (!rst_n) irq_cause != '0 |=> (irq_status & $past(
      irq_cause
  )) == $past(
      irq_cause
  ))
  else $error("sre_csr: interrupt cause lost");

  a_status_rises_by_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) (irq_status & ~$past(
      irq_status
  )) == '0 || $past(
      irq_cause
  ) != '0)
  else $error("sre_csr: IRQ_STATUS bit set without a cause");

  a_w1c :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && s_axil_awaddr == `SRE_REG_IRQ_STATUS |=>
      (irq_status & $past(
      s_axil_wdata[`SRE_IRQ_W-1:0] & ~irq_cause
  )) == '0)
  else $error("sre_csr: IRQ_STATUS bit survived a clearing write");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_shadow_blocked :
  cover property (@(posedge clk) disable iff (!rst_n)
      config_hold && s_axil_awvalid && s_axil_wvalid && is_shadow(
      s_axil_awaddr
  ));

  c_arm_write_at_clear :
  cover property (@(posedge clk) disable iff (!rst_n) arm_write && arm_clear);

  c_cause_at_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_fire && s_axil_awaddr == `SRE_REG_IRQ_STATUS && irq_cause != '0);

endmodule

bind sre_csr sre_csr_checker u_sre_csr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .swap_cmd      (swap_cmd),
    .armed         (armed),
    .config_hold   (config_hold),
    .commit        (commit),
    .arm_clear     (arm_clear),
    .export_enable (export_enable),
    .slot_base     (slot_base),
    .slot_stride   (slot_stride),
    .ring_count    (ring_count),
    .comp_base     (comp_base),
    .consumer_index(consumer_index),
    .ring_reset    (ring_reset),
    .export_busy   (export_busy),
    .ev_export_done(ev_export_done),
    .ev_data_error (ev_data_error),
    .ev_comp_error (ev_comp_error),
    .irq_status    (irq_status_reg),
    .irq_enable    (irq_enable_reg),
    .irq           (irq)
);
