// =============================================================================
// sre_tcpm_event_miter.sv : event unit against its M56 mutant
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_event_miter #(
    parameter int EVT_DEPTH = 4
) (
    input logic clk,

    // free stimulus, shared by both copies
    input logic                           in_rst_n,
    input logic                           hs_valid,
    input logic                           hs_v6,
    input logic                           hs_dir,
    input logic [        `SRE_ADDR_W-1:0] hs_lo_addr,
    input logic [        `SRE_PORT_W-1:0] hs_lo_port,
    input logic [        `SRE_ADDR_W-1:0] hs_hi_addr,
    input logic [        `SRE_PORT_W-1:0] hs_hi_port,
    input logic [   `SRE_TCPM_TIME_W-1:0] hs_time,
    input logic [    `SRE_TCPM_SEQ_W-1:0] hs_seq,
    input logic [`SRE_TCPM_PAYLOAD_W-1:0] hs_payload,
    input logic [    `SRE_TCPM_SEQ_W-1:0] hs_ack,
    input logic                           cd_retrans,
    input logic                           kd_sample,
    input logic [  `SRE_TCPM_STAMP_W-1:0] kd_rtt,
    input logic                           m_axis_evt_tready
);

  localparam int EVT_W = `SRE_TCPM_EVT_W;
  localparam int DELAY = `SRE_TCPM_HS_TO_KD;
  localparam int RETRANS_DELAY = `SRE_TCPM_HS_TO_CD;
  localparam int PTR_W = $clog2(EVT_DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  // delay line word of the event unit
  localparam int RECORD_W = 2 + 2 * `SRE_ADDR_W + 2 * `SRE_PORT_W + `SRE_TCPM_TIME_W +
      2 * `SRE_TCPM_SEQ_W + `SRE_TCPM_PAYLOAD_W;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // The first cycle is a reset, later ones are free. Registers without reset
  // start from their own arbitrary value in each copy.
  logic started_reg;

  initial started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  logic rst_n;

  assign rst_n = started_reg && in_rst_n;

  // ---------------------------------------------------------------------------
  // Upstream contract
  // ---------------------------------------------------------------------------
  // Bit j of accepted_reg is set when a record was accepted j + 1 cycles ago
  // and no reset has been seen since. The connection and tracker decisions
  // report only on such records, HS_TO_CD and HS_TO_KD cycles after them.
  logic [DELAY-1:0] accepted_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_reg <= '0;
    end else begin
      accepted_reg <= {accepted_reg[DELAY-2:0], hs_valid};
    end
  end

  always_comb begin
    if (cd_retrans) begin
      assume (accepted_reg[RETRANS_DELAY-1]);
    end
    if (kd_sample) begin
      assume (accepted_reg[DELAY-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  logic             gold_tvalid;
  logic [EVT_W-1:0] gold_tdata;
  logic             gold_dropped;
  logic             mutant_tvalid;
  logic [EVT_W-1:0] mutant_tdata;
  logic             mutant_dropped;

  sre_tcpm_event #(
      .EVT_DEPTH(EVT_DEPTH)
  ) gold (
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
      .m_axis_evt_tvalid(gold_tvalid),
      .m_axis_evt_tready(m_axis_evt_tready),
      .m_axis_evt_tdata (gold_tdata),
      .evt_dropped      (gold_dropped)
  );

  sre_tcpm_event_mutant #(
      .EVT_DEPTH(EVT_DEPTH)
  ) mutant (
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
      .m_axis_evt_tvalid(mutant_tvalid),
      .m_axis_evt_tready(m_axis_evt_tready),
      .m_axis_evt_tdata (mutant_tdata),
      .evt_dropped      (mutant_dropped)
  );

  // ---------------------------------------------------------------------------
  // Port equality
  // ---------------------------------------------------------------------------
  // tdata is compared while tvalid is asserted, because the FIFO output
  // register has no reset and shows its own power-up value before the first
  // event in each copy.
  always_comb begin
    if (started_reg) begin
      assert (gold_tvalid == mutant_tvalid);
      assert (gold_dropped == mutant_dropped);
      if (gold_tvalid) begin
        assert (gold_tdata == mutant_tdata);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic covers
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started_reg) begin
      cover (gold_tvalid && m_axis_evt_tready && gold_tdata[`SRE_TCPM_EVT_RETX_BIT]);
      cover (gold_tvalid && m_axis_evt_tready && gold_tdata[`SRE_TCPM_EVT_SAMPLE_BIT]);
      cover (gold_dropped);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------
  // With these lemmas the induction closes in one step. A record in flight
  // sits at stage j of both delay lines while bit j of accepted_reg is set.
  // The extra stage enables of the mutant only move words that no result
  // will read.
  always_comb begin
    if (started_reg) begin
      assert (gold.stage_valid_reg == accepted_reg[DELAY-2:0]);
      assert ((mutant.stage_valid_reg & accepted_reg[DELAY-2:0]) == accepted_reg[DELAY-2:0]);
      assert (gold.retransmit_reg == mutant.retransmit_reg);
      assert (!gold.retransmit_reg || accepted_reg[DELAY-1]);
      assert (gold.dropped_reg == mutant.dropped_reg);
    end
  end

  genvar stage;
  generate
    for (stage = 0; stage < DELAY; stage = stage + 1) begin : g_stage
      always_comb begin
        if (started_reg && accepted_reg[stage]) begin
          assert (gold.stage_word_reg[stage*RECORD_W+:RECORD_W] ==
                  mutant.stage_word_reg[stage*RECORD_W+:RECORD_W]);
        end
      end
    end
  endgenerate

  // FIFO control is equal in both copies, and so are the words that can
  // still reach the output.
  always_comb begin
    if (started_reg) begin
      assert (gold.u_evt_fifo.write_ptr_reg == mutant.u_evt_fifo.write_ptr_reg);
      assert (gold.u_evt_fifo.read_ptr_reg == mutant.u_evt_fifo.read_ptr_reg);
      assert (gold.u_evt_fifo.count_reg == mutant.u_evt_fifo.count_reg);
      assert (gold.u_evt_fifo.unread_reg == mutant.u_evt_fifo.unread_reg);
      assert (gold.u_evt_fifo.full_reg == mutant.u_evt_fifo.full_reg);
      assert (gold.u_evt_fifo.unread_any_reg == mutant.u_evt_fifo.unread_any_reg);
      assert (gold.u_evt_fifo.flight_reg == mutant.u_evt_fifo.flight_reg);
      assert (gold.u_evt_fifo.head_valid_reg == mutant.u_evt_fifo.head_valid_reg);
      assert (gold.u_evt_fifo.spare_valid_reg == mutant.u_evt_fifo.spare_valid_reg);

      assert (gold.u_evt_fifo.write_ptr_reg - gold.u_evt_fifo.read_ptr_reg ==
              gold.u_evt_fifo.unread_reg[PTR_W-1:0]);
      assert (gold.u_evt_fifo.count_reg <= COUNT_W'(EVT_DEPTH));
      assert (gold.u_evt_fifo.unread_reg <= COUNT_W'(EVT_DEPTH));
      assert (!gold.u_evt_fifo.spare_valid_reg || gold.u_evt_fifo.head_valid_reg);
      assert (!(gold.u_evt_fifo.spare_valid_reg && gold.u_evt_fifo.flight_reg));
      assert (gold.u_evt_fifo.full_reg == (gold.u_evt_fifo.count_reg == COUNT_W'(EVT_DEPTH)));
      assert (gold.u_evt_fifo.count_reg == gold.u_evt_fifo.unread_reg +
              COUNT_W'(gold.u_evt_fifo.flight_reg) + COUNT_W'(gold.u_evt_fifo.head_valid_reg) +
              COUNT_W'(gold.u_evt_fifo.spare_valid_reg));
      assert (gold.u_evt_fifo.unread_any_reg == (gold.u_evt_fifo.unread_reg != '0));

      // read_valid_reg has no reset and can be left set by a read issued in
      // reset, but no word is held then.
      if (gold.u_evt_fifo.flight_reg || gold.u_evt_fifo.head_valid_reg) begin
        assert (gold.u_evt_fifo.u_ram.g_flops.read_valid_reg == gold.u_evt_fifo.flight_reg);
        assert (mutant.u_evt_fifo.u_ram.g_flops.read_valid_reg == mutant.u_evt_fifo.flight_reg);
      end

      if (gold.u_evt_fifo.flight_reg) begin
        assert (gold.u_evt_fifo.u_ram.g_flops.read_word_reg ==
                mutant.u_evt_fifo.u_ram.g_flops.read_word_reg);
      end
      if (gold.u_evt_fifo.head_valid_reg) begin
        assert (gold.u_evt_fifo.u_ram.rd_data_reg == mutant.u_evt_fifo.u_ram.rd_data_reg);
      end
      if (gold.u_evt_fifo.spare_valid_reg) begin
        assert (gold.u_evt_fifo.spare_data_reg == mutant.u_evt_fifo.spare_data_reg);
      end
    end
  end

  genvar address;
  generate
    for (address = 0; address < EVT_DEPTH; address = address + 1) begin : g_word
      logic [PTR_W-1:0] offset;

      assign offset = PTR_W'(address) - gold.u_evt_fifo.read_ptr_reg;

      always_comb begin
        if (started_reg && COUNT_W'(offset) < gold.u_evt_fifo.unread_reg) begin
          assert (gold.u_evt_fifo.u_ram.g_flops.mem_reg[address] ==
                  mutant.u_evt_fifo.u_ram.g_flops.mem_reg[address]);
        end
      end
    end
  endgenerate

endmodule
