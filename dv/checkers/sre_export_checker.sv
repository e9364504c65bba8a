// =============================================================================
// sre_export_checker.sv : AXI4, ring and sweep checks for sre_export
// =============================================================================

`include "sre_defs.vh"

module sre_export_checker #(
    parameter int MAX_OUTSTANDING = 64,
    parameter int LIGHT_DEPTH     = 8192,
    parameter int HEAVY_DEPTH     = 2048,
    parameter int RD_LATENCY      = 3,

    localparam int ADDR_W = $clog2(LIGHT_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic        export_start,
    input logic        export_done,
    input logic        export_busy,
    input logic        export_waiting,
    input logic        ring_reset,
    input logic [15:0] producer_index,
    input logic        stat_exported,
    input logic        stat_dropped,
    input logic [ 1:0] tally_clear,

    input logic              heavy_rd_en,
    input logic              light_rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              heavy_wr_en,
    input logic              light_wr_en,
    input logic [ADDR_W-1:0] wr_addr,

    input logic [  3:0] awid,
    input logic [ 63:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic         awlock,
    input logic [  3:0] awcache,
    input logic [  2:0] awprot,
    input logic         awvalid,
    input logic         awready,
    input logic [511:0] wdata,
    input logic [ 63:0] wstrb,
    input logic         wlast,
    input logic         wvalid,
    input logic         wready,
    input logic [  1:0] bresp,
    input logic         bvalid,
    input logic         bready,

    input logic       comp_take,
    input logic [6:0] writer_outstanding,
    input logic       aw_skid_full,
    input logic       w_skid_full
);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic past_valid;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  // past_valid masks $past across a reset edge
  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Write address channel
  // ---------------------------------------------------------------------------
  a_aw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else $error("sre_export: AWVALID dropped before AWREADY");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}
  ))
  else $error("sre_export: AW payload changed while stalled");

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == 4'd0 && awsize == 3'd6 && awburst == 2'b01 && !awlock &&
                  awcache == 4'b0011 && awprot == 3'b000)
  else $error("sre_export: AW attributes wrong");

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen <= 8'd63)
  else $error("sre_export: AWLEN %0d above 63", awlen);

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[5:0] == 6'd0)
  else $error("sre_export: AWADDR %h not beat aligned", awaddr);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 32'(awaddr[11:0]) + 64 * (32'(awlen) + 1) <= 4096)
  else $error("sre_export: burst at %h length %0d crosses 4 KiB", awaddr, awlen);

  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, wlast, bready}
  ))
  else $error("sre_export: unknown AXI control");

  // ---------------------------------------------------------------------------
  // Write data channel
  // ---------------------------------------------------------------------------
  a_w_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else $error("sre_export: WVALID dropped before WREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("sre_export: W payload changed while stalled");

  a_wlast_gated :
  assert property (@(posedge clk) disable iff (!rst_n) wlast |-> wvalid)
  else $error("sre_export: WLAST high without WVALID");

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb)
  else $error("sre_export: partial write strobes");

  // Bursts are paired in order, so W may run ahead of AW or behind it
  int unsigned aw_len_q     [$];
  int unsigned w_len_q      [$];
  int unsigned w_beats;
  logic        len_mismatch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_len_q.delete();
      w_len_q.delete();
      w_beats      <= 0;
      len_mismatch <= 1'b0;
    end else begin
      len_mismatch <= 1'b0;
      if (aw_fire) begin
        aw_len_q.push_back(32'(awlen) + 1);
      end
      if (w_fire) begin
        if (wlast) begin
          w_len_q.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_len_q.size() != 0 && w_len_q.size() != 0) begin
        if (aw_len_q.pop_front() != w_len_q.pop_front()) begin
          len_mismatch <= 1'b1;
        end
      end
    end
  end

  a_w_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) !len_mismatch)
  else $error("sre_export: W burst length differs from AWLEN + 1");

  a_w_burst_max :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_beats < 64)
  else $error("sre_export: W burst longer than 64 beats");

  // ---------------------------------------------------------------------------
  // Outstanding bursts and responses
  // ---------------------------------------------------------------------------
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
    end else begin
      aw_count <= aw_count + 32'(aw_fire);
      w_count  <= w_count + 32'(w_fire && wlast);
      b_count  <= b_count + 32'(b_fire);
    end
  end

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count - b_count <= MAX_OUTSTANDING)
  else $error("sre_export: %0d bursts outstanding", aw_count - b_count);

  a_writer_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(writer_outstanding) <= MAX_OUTSTANDING)
  else $error("sre_export: writer counts %0d outstanding", writer_outstanding);

  a_b_after_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> b_count < aw_count && b_count < w_count)
  else $error("sre_export: write response without a finished burst");

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> bready)
  else $error("sre_export: BREADY low");

  // ---------------------------------------------------------------------------
  // Completion record
  // ---------------------------------------------------------------------------
  // The completion burst is the first AW after comp_take. Every earlier burst
  // must have its response before the completion is issued.
  logic comp_aw_pending;
  logic comp_b_pending;
  logic comp_ok;
  int   comp_ok_age;
  int   ring_reset_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comp_aw_pending <= 1'b0;
      comp_b_pending  <= 1'b0;
      comp_ok_age     <= 100;
      ring_reset_age  <= 100;
    end else begin
      if (comp_take) begin
        comp_aw_pending <= 1'b1;
      end else if (aw_fire) begin
        comp_aw_pending <= 1'b0;
      end
      if (comp_aw_pending && aw_fire) begin
        comp_b_pending <= 1'b1;
      end else if (b_fire) begin
        comp_b_pending <= 1'b0;
      end
      comp_ok_age    <= comp_ok ? 0 : (comp_ok_age < 100 ? comp_ok_age + 1 : 100);
      ring_reset_age <= ring_reset ? 0 : (ring_reset_age < 100 ? ring_reset_age + 1 : 100);
    end
  end

  assign comp_ok = comp_b_pending && b_fire && bresp == 2'b00;

  a_comp_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_take |-> aw_count == b_count && w_count == aw_count)
  else $error("sre_export: completion issued with %0d bursts unanswered", aw_count - b_count);

  a_comp_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) comp_aw_pending && aw_fire |-> awlen == 8'd0)
  else $error("sre_export: completion burst longer than one beat");

  a_comp_alone :
  assert property (@(posedge clk) disable iff (!rst_n) comp_b_pending |-> !(awvalid && !comp_aw_pending))
  else $error("sre_export: burst issued while the completion waits");

  // The producer moves one step, at most three cycles after an OKAY
  // completion response, or to zero after a ring reset.
  a_producer_on_ok :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) producer_index != $past(
      producer_index
  ) |-> (ring_reset_age < 2 && producer_index == 16'd0) ||
      (comp_ok_age < 3 && (producer_index == $past(
      producer_index
  ) + 16'd1 || producer_index == 16'd0)))
  else
    $error(
        "sre_export: producer moved from %0d to %0d without an OKAY completion",
        $past(
            producer_index
        ),
        producer_index
    );

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------
  a_heavy_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n) heavy_rd_en |-> 32'(rd_addr) < HEAVY_DEPTH)
  else $error("sre_export: heavy read address %0d out of range", rd_addr);

  a_heavy_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) heavy_wr_en |-> 32'(wr_addr) < HEAVY_DEPTH)
  else $error("sre_export: heavy clear address %0d out of range", wr_addr);

  a_maint_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {heavy_rd_en, light_rd_en, heavy_wr_en, light_wr_en}
  ))
  else $error("sre_export: unknown maintenance enable");

  a_rd_wr_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      (heavy_rd_en && heavy_wr_en) || (light_rd_en && light_wr_en) |-> rd_addr != wr_addr)
  else $error("sre_export: read and clear of address %0d in one cycle", rd_addr);

  a_busy_while_maint :
  assert property (@(posedge clk) disable iff (!rst_n)
      heavy_rd_en || light_rd_en || heavy_wr_en || light_wr_en |-> export_busy || export_done)
  else $error("sre_export: maintenance access while idle");

  // Every address is read at most once and cleared only after its data is
  // back. A drop clears without reading. At export_done all of the bank has
  // been cleared.
  int unsigned read_cycle   [LIGHT_DEPTH];
  logic        read_seen    [LIGHT_DEPTH];
  logic        light_clear  [LIGHT_DEPTH];
  logic        heavy_clear  [HEAVY_DEPTH];
  int unsigned heavy_cycle  [HEAVY_DEPTH];
  logic        heavy_seen   [HEAVY_DEPTH];
  int unsigned light_clears;
  int unsigned heavy_clears;
  int unsigned cycle;
  logic        dropping;
  logic        read_twice;
  logic        early_clear;
  int unsigned tally_clears;
  int unsigned starts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      dropping     <= 1'b0;
      read_twice   <= 1'b0;
      early_clear  <= 1'b0;
      light_clears <= 0;
      heavy_clears <= 0;
      tally_clears <= 0;
      starts       <= 0;
      for (int a = 0; a < LIGHT_DEPTH; a++) begin
        read_seen[a]   <= 1'b0;
        light_clear[a] <= 1'b0;
      end
      for (int a = 0; a < HEAVY_DEPTH; a++) begin
        heavy_clear[a] <= 1'b0;
        heavy_seen[a]  <= 1'b0;
      end
    end else begin
      cycle       <= cycle + 1;
      read_twice  <= 1'b0;
      early_clear <= 1'b0;
      if (export_start) begin
        dropping     <= 1'b0;
        light_clears <= 0;
        heavy_clears <= 0;
        tally_clears <= 0;
        starts       <= starts + 1;
        for (int a = 0; a < LIGHT_DEPTH; a++) begin
          read_seen[a]   <= 1'b0;
          light_clear[a] <= 1'b0;
        end
        for (int a = 0; a < HEAVY_DEPTH; a++) begin
          heavy_clear[a] <= 1'b0;
          heavy_seen[a]  <= 1'b0;
        end
      end else begin
        if (stat_dropped) begin
          dropping <= 1'b1;
        end
        if (tally_clear != 2'b00) begin
          tally_clears <= tally_clears + 1;
        end
        if (light_rd_en) begin
          if (read_seen[rd_addr]) begin
            read_twice <= 1'b1;
          end
          read_seen[rd_addr]  <= 1'b1;
          read_cycle[rd_addr] <= cycle;
        end
        if (light_wr_en) begin
          if (!dropping && (!read_seen[wr_addr] || cycle - read_cycle[wr_addr] <= RD_LATENCY)) begin
            early_clear <= 1'b1;
          end
          if (!light_clear[wr_addr]) begin
            light_clears <= light_clears + 1;
          end
          light_clear[wr_addr] <= 1'b1;
        end
        if (heavy_rd_en && 32'(rd_addr) < HEAVY_DEPTH) begin
          if (heavy_seen[32'(rd_addr)]) begin
            read_twice <= 1'b1;
          end
          heavy_seen[32'(rd_addr)]  <= 1'b1;
          heavy_cycle[32'(rd_addr)] <= cycle;
        end
        if (heavy_wr_en && 32'(wr_addr) < HEAVY_DEPTH) begin
          if (!dropping && (!heavy_seen[32'(wr_addr)] ||
                            cycle - heavy_cycle[32'(wr_addr)] <= RD_LATENCY)) begin
            early_clear <= 1'b1;
          end
          if (!heavy_clear[32'(wr_addr)]) begin
            heavy_clears <= heavy_clears + 1;
          end
          heavy_clear[32'(wr_addr)] <= 1'b1;
        end
      end
    end
  end

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !read_twice)
  else $error("sre_export: a bank address was read twice in one export");

  a_clear_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n) !early_clear)
  else $error("sre_export: an address was cleared before its read data was back");

  a_bank_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      export_done |-> light_clears == LIGHT_DEPTH && heavy_clears == HEAVY_DEPTH)
  else
    $error(
        "sre_export: done with %0d light and %0d heavy words cleared", light_clears, heavy_clears
    );

  a_tally_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      export_done |-> tally_clears + 32'(tally_clear != 2'b00) == 1)
  else $error("sre_export: %0d tally clears for one epoch", tally_clears);

  a_tally_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) tally_clear != 2'b11)
  else $error("sre_export: tallies of both banks cleared");

  // ---------------------------------------------------------------------------
  // Hand-over
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) export_start |-> !export_busy)
  else $error("sre_export: export_start while busy");

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) export_done |-> past_valid && $past(
      export_busy
  ) && !export_busy)
  else $error("sre_export: export_done outside an export");

  a_busy_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) export_start |=> export_busy)
  else $error("sre_export: export_start did not make the unit busy");

  a_waiting_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) export_waiting |-> export_busy)
  else $error("sre_export: waiting while not busy");

  a_outcome_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(stat_exported && stat_dropped))
  else $error("sre_export: epoch both exported and dropped");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  logic producer_wrapped;

  always_ff @(posedge clk) begin
    producer_wrapped <= producer_index != 16'd0;
  end

  c_wait_then_drop :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(
      export_waiting
  ) && stat_dropped);

  c_wait_then_export :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(
      export_waiting
  ) && stat_exported);

  c_data_error :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && bresp[1] && !comp_b_pending);

  c_comp_error :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && bresp[1] && comp_b_pending);

  c_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && !wready);

  c_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);

  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      comp_ok_age < 3 && producer_index == 16'd0 && producer_wrapped);

  c_outstanding_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(writer_outstanding) == MAX_OUTSTANDING);

  // A writer skid buffer holds two entries and its output leaves
  c_skid_used :
  cover property (@(posedge clk) disable iff (!rst_n) w_skid_full && wvalid && wready);

  c_aw_skid_used :
  cover property (@(posedge clk) disable iff (!rst_n) aw_skid_full && awvalid && awready);

endmodule

bind sre_export sre_export_checker #(
    .LIGHT_DEPTH(`SRE_LIGHT_DEPTH(LIGHT_COUNTERS)),
    .HEAVY_DEPTH(HEAVY_DEPTH)
) u_sre_export_checker (
    .clk(clk),
    .rst_n(rst_n),
    .export_start(export_start),
    .export_done(export_done),
    .export_busy(export_busy),
    .export_waiting(export_waiting),
    .ring_reset(ring_reset),
    .producer_index(producer_index),
    .stat_exported(stat_exported),
    .stat_dropped(stat_dropped),
    .tally_clear(tally_clear),
    .heavy_rd_en(exp_maint_heavy_rd_en),
    .light_rd_en(exp_maint_light_rd_en),
    .rd_addr(exp_maint_rd_addr),
    .heavy_wr_en(exp_maint_heavy_wr_en),
    .light_wr_en(exp_maint_light_wr_en),
    .wr_addr(exp_maint_wr_addr),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock(m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot(m_axi_awprot),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .bresp(m_axi_bresp),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .comp_take(comp_take),
    .writer_outstanding(u_writer.outstanding_reg),
    .aw_skid_full(u_writer.u_aw.skid_valid_reg),
    .w_skid_full(u_writer.u_w.skid_valid_reg)
);
