// =============================================================================
// sre_csr_checker.sv : AXI4-Lite, arming and interrupt checks for sre_csr
// =============================================================================
`include "sre_defs.vh"

module sre_csr_checker #(
    parameter int HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter int HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter int LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [    `SRE_CSR_ADDR_W-1:0] s_axil_awaddr,
    input logic                           s_axil_awvalid,
    input logic                           s_axil_awready,
    input logic [                   31:0] s_axil_wdata,
    input logic                           s_axil_wvalid,
    input logic                           s_axil_wready,
    input logic [                    1:0] s_axil_bresp,
    input logic                           s_axil_bvalid,
    input logic                           s_axil_bready,
    input logic [    `SRE_CSR_ADDR_W-1:0] s_axil_araddr,
    input logic                           s_axil_arvalid,
    input logic                           s_axil_arready,
    input logic [                   31:0] s_axil_rdata,
    input logic [                    1:0] s_axil_rresp,
    input logic                           s_axil_rvalid,
    input logic                           s_axil_rready,
    input logic                           swap_cmd,
    input logic                           armed,
    input logic [    `SRE_KEY_MODE_W-1:0] shadow_key_mode,
    input logic                           shadow_count_mode,
    input logic [      `SRE_LAMBDA_W-1:0] shadow_lambda_log2,
    input logic [                   31:0] shadow_epoch_length,
    input logic                           matrix_write,
    input logic [`SRE_MATRIX_INDEX_W-1:0] matrix_write_index,
    input logic [                   31:0] matrix_write_data,
    input logic [`SRE_MATRIX_INDEX_W-1:0] matrix_read_index,
    input logic [                   31:0] matrix_read_data,
    input logic                           config_hold,
    input logic                           commit,
    input logic                           arm_clear,
    input logic                           export_enable,
    input logic [    `SRE_AXI_ADDR_W-1:0] slot_base,
    input logic [                   31:0] slot_stride,
    input logic [    `SRE_RING_IDX_W-1:0] ring_count,
    input logic [    `SRE_AXI_ADDR_W-1:0] comp_base,
    input logic [    `SRE_RING_IDX_W-1:0] consumer_index,
    input logic                           ring_reset,
    input logic                           export_busy,
    input logic                           ev_export_done,
    input logic                           ev_data_error,
    input logic                           ev_comp_error,
    input logic [         `SRE_IRQ_W-1:0] irq_status,
    input logic [         `SRE_IRQ_W-1:0] irq_enable,
    input logic                           irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int HASH_COLUMNS = HEAVY_TABLES * $clog2(HEAVY_DEPTH) + 2 * $clog2(LIGHT_COUNTERS);
  localparam int MATRIX_WORDS = 4 * HASH_COLUMNS;
  localparam int MATRIX_LAST = 'h400 + 16 * HASH_COLUMNS - 4;
  localparam int DRAIN = `SRE_DRAIN_CYCLES;
  localparam logic [31:0] GEOMETRY = {
    8'h00, 8'($clog2(LIGHT_COUNTERS)), 8'($clog2(HEAVY_DEPTH)), 8'(HEAVY_TABLES)
  };

  function automatic logic is_matrix(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr[1:0] == 2'b00 && 32'(addr) >= 'h400 && 32'(addr) <= MATRIX_LAST;
  endfunction

  function automatic logic [`SRE_MATRIX_INDEX_W-1:0] matrix_index(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return `SRE_MATRIX_INDEX_W'((32'(addr) - 'h400) / 4);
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

  function automatic logic is_closed(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr inside {`SRE_REG_CLOSED_EPOCH, `SRE_REG_CLOSED_RECORDS,
                        `SRE_REG_CLOSED_FILTERED, `SRE_REG_CLOSED_BYTES_LO,
                        `SRE_REG_CLOSED_BYTES_HI};
  endfunction

  function automatic logic is_writable(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr inside {`SRE_REG_CTRL, `SRE_REG_IRQ_STATUS, `SRE_REG_IRQ_ENABLE,
                        `SRE_REG_CONSUMER} || is_shadow(addr) || is_ring(addr);
  endfunction

  function automatic logic is_readable(logic [`SRE_CSR_ADDR_W-1:0] addr);
    return addr inside {`SRE_REG_ID, `SRE_REG_VERSION, `SRE_REG_STATUS, `SRE_REG_EPOCH,
                        `SRE_REG_IRQ_PENDING, `SRE_REG_ACT_MODE, `SRE_REG_ACT_EPOCH_LEN,
                        `SRE_REG_GEOMETRY, `SRE_REG_PRODUCER, `SRE_REG_FAIL_EPOCH,
                        `SRE_REG_FAIL_SLOT} || is_closed(addr) || is_writable(addr) ||
        is_counter(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // The held flags follow the handshakes alone. A write is due one cycle
  // after both halves are held, and a read in the cycle after its address.
  // A matrix read is answered one cycle later than the others, and
  // matrix_read_waiting marks that cycle.
  logic                           past_valid;
  logic                           aw_fire;
  logic                           w_fire;
  logic                           ar_fire;
  logic                           b_fire;
  logic                           r_fire;
  logic                           aw_held;
  logic                           w_held;
  logic                           ar_held;
  logic                           both_held_before;
  logic                           bvalid_before;
  logic [    `SRE_CSR_ADDR_W-1:0] write_addr;
  logic [                   31:0] write_data;
  logic [    `SRE_CSR_ADDR_W-1:0] read_addr;
  logic                           write_due;
  logic                           write_blocked;
  logic                           write_error;
  logic                           write_done;
  logic                           read_due;
  logic                           read_blocked;
  logic                           read_carried;
  logic                           read_is_matrix;
  logic                           write_is_matrix;
  logic [`SRE_MATRIX_INDEX_W-1:0] read_index;
  logic [`SRE_MATRIX_INDEX_W-1:0] write_index;
  logic                           matrix_read_waiting;
  logic [                DRAIN:1] commit_history;
  logic                           ring_locked;
  logic                           ctrl_done;
  logic                           arm_done;
  logic                           shadow_done;
  logic [         `SRE_IRQ_W-1:0] irq_cause;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  assign write_due = aw_held && w_held && both_held_before && !s_axil_bvalid;
  assign write_blocked = config_hold && is_shadow(write_addr);
  assign ring_locked = export_enable || export_busy;
  assign write_error = !is_writable(
      write_addr
  ) || (is_ring(
      write_addr
  ) && ring_locked) || (write_addr == `SRE_REG_CONSUMER && write_data >= 32'(ring_count));

  assign read_due = ar_held && !s_axil_rvalid && !matrix_read_waiting;
  assign read_carried = read_due && !read_blocked;
  assign read_is_matrix = is_matrix(read_addr);
  assign write_is_matrix = is_matrix(write_addr);
  assign read_index = matrix_index(read_addr);
  assign write_index = matrix_index(write_addr);
  assign read_blocked = is_closed(read_addr) && (commit || commit_history != '0);

  // a write carried out in the previous cycle, seen as the rise of BVALID
  assign write_done = past_valid && s_axil_bvalid && !bvalid_before;
  assign ctrl_done = write_done && s_axil_bresp == `SRE_RESP_OKAY && write_addr == `SRE_REG_CTRL;
  assign arm_done = ctrl_done && write_data[`SRE_CTRL_ARM_BIT];
  assign shadow_done = write_done && s_axil_bresp == `SRE_RESP_OKAY && is_shadow(write_addr);
  assign irq_cause = {ev_comp_error, ev_data_error, ev_export_done, commit};

  always_ff @(posedge clk) begin
    past_valid    <= rst_n;
    bvalid_before <= s_axil_bvalid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held             <= 1'b0;
      w_held              <= 1'b0;
      ar_held             <= 1'b0;
      both_held_before    <= 1'b0;
      write_addr          <= '0;
      write_data          <= '0;
      read_addr           <= '0;
      commit_history      <= '0;
      matrix_read_waiting <= 1'b0;
    end else begin
      matrix_read_waiting <= read_carried && read_is_matrix;
      aw_held             <= aw_fire || (aw_held && !b_fire);
      w_held              <= w_fire || (w_held && !b_fire);
      ar_held             <= ar_fire || (ar_held && !r_fire);
      both_held_before    <= aw_held && w_held && !b_fire;
      commit_history      <= {commit_history[DRAIN-1:1], commit};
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

  // ---------------------------------------------------------------------------
  // Readies
  // ---------------------------------------------------------------------------
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("sre_csr: ready high during reset");

  a_no_accept_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_valid |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("sre_csr: ready high in the first cycle after reset");

  a_no_response_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("sre_csr: response valid in the first cycle after reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}
  ))
  else $error("sre_csr: unknown handshake output");

  a_awready :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> s_axil_awready == !aw_held)
  else $error("sre_csr: awready %0d with a write address held %0d", s_axil_awready, aw_held);

  a_wready :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> s_axil_wready == !w_held)
  else $error("sre_csr: wready %0d with write data held %0d", s_axil_wready, w_held);

  a_arready :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> s_axil_arready == !ar_held)
  else $error("sre_csr: arready %0d with a read held %0d", s_axil_arready, ar_held);

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  a_bvalid_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_held && w_held)
  else $error("sre_csr: bvalid without a held write");

  a_rvalid_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_held)
  else $error("sre_csr: rvalid without a held read");

  a_one_b :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |=> !s_axil_bvalid)
  else $error("sre_csr: second write response for one write");

  a_one_r :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |=> !s_axil_rvalid)
  else $error("sre_csr: second read response for one read");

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

  a_write_carried_out :
  assert property (@(posedge clk) disable iff (!rst_n) write_due && !write_blocked |=> s_axil_bvalid)
  else $error("sre_csr: write to 0x%03h not carried out one cycle after both halves", write_addr);

  a_write_waits :
  assert property (@(posedge clk) disable iff (!rst_n) write_due && write_blocked |=> !s_axil_bvalid)
  else $error("sre_csr: shadow write to 0x%03h carried out during config_hold", write_addr);

  a_write_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) write_done |-> $past(
      write_due && !write_blocked
  ))
  else $error("sre_csr: write response before the write was due");

  a_bresp :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      write_done |-> s_axil_bresp == ($past(
      write_error
  ) ? `SRE_RESP_SLVERR : `SRE_RESP_OKAY))
  else $error("sre_csr: bresp %0d for 0x%03h", s_axil_bresp, write_addr);

  a_read_carried_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_carried && !read_is_matrix |=> s_axil_rvalid)
  else $error("sre_csr: read of 0x%03h not carried out in the cycle after its address", read_addr);

  a_matrix_read_later :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_carried && read_is_matrix |=> !s_axil_rvalid)
  else $error("sre_csr: matrix read of 0x%03h answered without the read-back cycle", read_addr);

  a_matrix_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) matrix_read_waiting |=> s_axil_rvalid)
  else $error("sre_csr: matrix read of 0x%03h not answered after its read-back", read_addr);

  a_read_waits :
  assert property (@(posedge clk) disable iff (!rst_n) read_due && read_blocked |=> !s_axil_rvalid)
  else $error("sre_csr: read of 0x%03h answered within the drain after a commit", read_addr);

  a_rresp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == (is_readable(
      read_addr
  ) ? `SRE_RESP_OKAY : `SRE_RESP_SLVERR))
  else $error("sre_csr: rresp %0d for 0x%03h", s_axil_rresp, read_addr);

  a_rdata_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && read_addr inside {`SRE_REG_ID, `SRE_REG_VERSION, `SRE_REG_GEOMETRY} |->
      s_axil_rdata == (read_addr == `SRE_REG_ID ? `SRE_ID_VALUE :
                       read_addr == `SRE_REG_VERSION ? `SRE_VERSION_VALUE : GEOMETRY))
  else $error("sre_csr: read of 0x%03h returned 0x%08h", read_addr, s_axil_rdata);

  a_rdata_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == `SRE_RESP_SLVERR |-> s_axil_rdata == '0)
  else $error("sre_csr: SLVERR read of 0x%03h returned data", read_addr);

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
  // Matrix port
  // ---------------------------------------------------------------------------
  // A matrix write is carried out in the cycle before BVALID rises and
  // reaches the port in the cycle BVALID rises.
  a_matrix_write :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      matrix_write == (shadow_done && write_is_matrix))
  else $error("sre_csr: matrix_write %0d for the write to 0x%03h", matrix_write, write_addr);

  a_matrix_write_fields :
  assert property (@(posedge clk) disable iff (!rst_n) matrix_write |->
      matrix_write_index == write_index && matrix_write_data == write_data)
  else $error("sre_csr: matrix write of word %0d for 0x%03h", matrix_write_index, write_addr);

  a_matrix_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      matrix_write |-> 32'(matrix_write_index) < MATRIX_WORDS)
  else $error("sre_csr: matrix write to word %0d of %0d", matrix_write_index, MATRIX_WORDS);

  a_matrix_write_not_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) config_hold |=> !matrix_write)
  else $error("sre_csr: matrix write reaches the hash unit inside the hold window");

  a_matrix_write_not_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(matrix_write && (commit || arm_clear)))
  else $error("sre_csr: matrix write in the cycle of a matrix load");

  a_matrix_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) read_carried && read_is_matrix |->
      matrix_read_index == read_index && 32'(matrix_read_index) < MATRIX_WORDS)
  else $error("sre_csr: matrix read of 0x%03h presented word %0d", read_addr, matrix_read_index);

  a_matrix_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      matrix_read_waiting |=> s_axil_rdata == $past(
      matrix_read_data
  ))
  else $error("sre_csr: matrix read of 0x%03h did not return the read-back word", read_addr);

  c_matrix_write :
  cover property (@(posedge clk) disable iff (!rst_n) matrix_write);

  c_matrix_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_carried && read_is_matrix);

  c_matrix_read_after_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      matrix_write && read_carried && read_is_matrix && read_index == matrix_write_index);

  c_matrix_write_before_hold :
  cover property (@(posedge clk) disable iff (!rst_n) matrix_write && config_hold);

  // ---------------------------------------------------------------------------
  // Shadow writes and arming
  // ---------------------------------------------------------------------------
  a_shadow_stable_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) config_hold |=> $stable(
      {shadow_key_mode, shadow_count_mode, shadow_lambda_log2, shadow_epoch_length}
  ))
  else $error("sre_csr: shadow configuration written inside the hold window");

  a_shadow_changes_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$stable(
      {shadow_key_mode, shadow_count_mode, shadow_lambda_log2, shadow_epoch_length}
  ) |-> shadow_done)
  else $error("sre_csr: shadow configuration changed without a shadow write");

  a_shadow_write_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_done |-> !armed)
  else $error("sre_csr: arm bit still set after a shadow write");

  a_arm_write_arms :
  assert property (@(posedge clk) disable iff (!rst_n) arm_done |-> armed)
  else $error("sre_csr: arm write did not set the arm bit");

  a_arm_clear_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) arm_clear |=> armed == arm_done)
  else $error("sre_csr: arm_clear and a same-cycle arm write left arm bit %0d", armed);

  a_arm_rises_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(armed) |-> arm_done)
  else $error("sre_csr: arm bit set without a control write");

  a_swap_cmd :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      swap_cmd == (write_due && write_addr == `SRE_REG_CTRL && write_data[`SRE_CTRL_SWAP_BIT]))
  else $error("sre_csr: swap_cmd does not follow a control write with the swap bit");

  // ---------------------------------------------------------------------------
  // Ring registers
  // ---------------------------------------------------------------------------
  a_ring_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$stable(
      {slot_base, slot_stride, ring_count, comp_base}
  ) |-> write_done && s_axil_bresp == `SRE_RESP_OKAY && is_ring(
      write_addr
  ))
  else $error("sre_csr: ring register changed without an allowed write");

  a_ring_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(
      ring_reset
  ) == (write_done && s_axil_bresp == `SRE_RESP_OKAY &&
        (write_addr == `SRE_REG_RING_COUNT || write_addr == `SRE_REG_SLOT_STRIDE)))
  else $error("sre_csr: ring_reset does not follow an accepted slot count or stride write");

  a_consumer_change :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$stable(
      consumer_index
  ) |-> write_done && s_axil_bresp == `SRE_RESP_OKAY &&
      (write_addr == `SRE_REG_CONSUMER || write_addr == `SRE_REG_RING_COUNT ||
       write_addr == `SRE_REG_SLOT_STRIDE))
  else $error("sre_csr: consumer index changed without an accepted write");

  a_consumer_zeroed :
  assert property (@(posedge clk) disable iff (!rst_n) ring_reset |=> consumer_index == '0)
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
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      write_done && s_axil_bresp == `SRE_RESP_OKAY && write_addr == `SRE_REG_IRQ_STATUS |->
      (irq_status & write_data[`SRE_IRQ_W-1:0] & ~$past(
      irq_cause
  )) == '0)
  else $error("sre_csr: IRQ_STATUS bit survived a clearing write");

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
  cover property (@(posedge clk) disable iff (!rst_n) (s_axil_bvalid && !s_axil_bready) [* 8]);

  c_rready_low :
  cover property (@(posedge clk) disable iff (!rst_n) (s_axil_rvalid && !s_axil_rready) [* 8]);

  c_read_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_due && !read_blocked && write_due && !write_blocked && read_addr == write_addr);

  c_shadow_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) write_due && write_blocked);

  c_closed_read_waits :
  cover property (@(posedge clk) disable iff (!rst_n) read_due && read_blocked);

  c_arm_write_at_clear :
  cover property (@(posedge clk) disable iff (!rst_n) arm_clear ##1 arm_done);

  c_cause_at_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_due && !write_blocked && write_addr == `SRE_REG_IRQ_STATUS && irq_cause != '0);

  c_access_after_reset :
  cover property (@(posedge clk) !past_valid && rst_n && (s_axil_awvalid || s_axil_arvalid));

endmodule

bind sre_csr sre_csr_checker #(
    .HEAVY_TABLES  (HEAVY_TABLES),
    .HEAVY_DEPTH   (HEAVY_DEPTH),
    .LIGHT_COUNTERS(LIGHT_COUNTERS)
) u_sre_csr_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_araddr      (s_axil_araddr),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .swap_cmd           (swap_cmd),
    .armed              (armed),
    .shadow_key_mode    (shadow_key_mode),
    .shadow_count_mode  (shadow_count_mode),
    .shadow_lambda_log2 (shadow_lambda_log2),
    .shadow_epoch_length(shadow_epoch_length),
    .matrix_write       (matrix_write),
    .matrix_write_index (matrix_write_index),
    .matrix_write_data  (matrix_write_data),
    .matrix_read_index  (matrix_read_index),
    .matrix_read_data   (matrix_read_data),
    .config_hold        (config_hold),
    .commit             (commit),
    .arm_clear          (arm_clear),
    .export_enable      (export_enable),
    .slot_base          (slot_base),
    .slot_stride        (slot_stride),
    .ring_count         (ring_count),
    .comp_base          (comp_base),
    .consumer_index     (consumer_index),
    .ring_reset         (ring_reset),
    .export_busy        (export_busy),
    .ev_export_done     (ev_export_done),
    .ev_data_error      (ev_data_error),
    .ev_comp_error      (ev_comp_error),
    .irq_status         (irq_status_reg),
    .irq_enable         (irq_enable_reg),
    .irq                (irq)
);
