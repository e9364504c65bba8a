// =============================================================================
// sre_formal_order.sv : query-to-response order of sre_top at a small size
// =============================================================================
`include "sre_defs.vh"

module sre_formal_order #(
    parameter int HEAVY_TABLES   = 2,
    parameter int HEAVY_DEPTH    = 4,
    parameter int LIGHT_COUNTERS = 64,
    parameter int RSP_LATENCY    = 15,
    parameter int TAG_BITS       = `SRE_TAG_W,
    parameter int FULL_PAYLOAD   = 1,
    parameter int LEMMAS         = 0
) (
    input logic clk,

    // free stimulus, sampled every cycle
    input logic                  in_rec_valid,
    input logic [`SRE_VER_W-1:0] in_rec_version,
    input logic                  in_qry_valid,
    input logic [`SRE_TAG_W-1:0] in_qry_tag,
    input logic                  in_qry_pick,
    input logic                  in_rsp_ready,
    input logic                  in_swap
);

  localparam int TAG_W = `SRE_TAG_W;
  localparam int CREDITS = 4;
  localparam int COUNT_W = 3;
  localparam int AGE_W = 5;
  localparam int FIFO_SLOTS = 4;

  localparam logic [TAG_W-1:0] TAG_MASK = TAG_W'((1 << TAG_BITS) - 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // kind of the query beat on offer
  localparam logic [1:0] KIND_PLAIN = 2'd0;
  localparam logic [1:0] KIND_FIRST = 2'd1;
  localparam logic [1:0] KIND_SECOND = 2'd2;
  localparam logic [1:0] KIND_UNUSED = 2'd3;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic started_reg;

  initial started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  logic rst_n;

  assign rst_n = started_reg;

  // ---------------------------------------------------------------------------
  // Free constants
  // ---------------------------------------------------------------------------
  // Registers without reset or initial value that only hold themselves take
  // one arbitrary value for the whole trace.
  logic [TAG_W-1:0] first_tag;
  logic [TAG_W-1:0] second_tag;
  logic [TAG_W-1:0] watched_tag;

  always_ff @(posedge clk) begin
    first_tag   <= first_tag;
    second_tag  <= second_tag;
    watched_tag <= watched_tag;
  end

  // Tags above TAG_BITS stay zero. The unbounded proof runs with two bits,
  // which still tell the tracked queries from every other one, because at
  // full width its base case stalls the solver.
  always_comb begin
    assume (first_tag != second_tag);
    assume ((first_tag & ~TAG_MASK) == '0);
    assume ((second_tag & ~TAG_MASK) == '0);
    assume ((watched_tag & ~TAG_MASK) == '0);
  end

  // ---------------------------------------------------------------------------
  // Record source
  // ---------------------------------------------------------------------------
  // A beat offered and not taken is held with its payload, so the free inputs
  // only choose what a source offers next.
  logic                  rec_held_reg;
  logic [`SRE_REC_W-1:0] rec_data_reg;

  initial rec_held_reg = 1'b0;

  logic                  rec_valid;
  logic                  rec_ready;
  logic [`SRE_REC_W-1:0] rec_data;

  // Records are zero apart from the version, which decides the filter.
  // Ordering does not depend on keys.
  assign rec_valid = rst_n && (rec_held_reg || in_rec_valid);
  assign rec_data  = rec_held_reg ? rec_data_reg : `SRE_REC_W'(in_rec_version) << `SRE_REC_VER_LSB;

  always_ff @(posedge clk) begin
    rec_held_reg <= rec_valid && !rec_ready;
    rec_data_reg <= rec_data;
  end

  // ---------------------------------------------------------------------------
  // Query source
  // ---------------------------------------------------------------------------
  // Any query can be picked as the first tracked one when it is offered, and
  // any later one as the second. A picked query carries its free tag, and no
  // other query may carry either picked tag, so a response tag names exactly
  // one of them.
  logic             qry_held_reg;
  logic [TAG_W-1:0] qry_tag_reg;
  logic [      1:0] qry_kind_reg;
  logic             first_picked_reg;
  logic             second_picked_reg;

  initial begin
    qry_held_reg      = 1'b0;
    first_picked_reg  = 1'b0;
    second_picked_reg = 1'b0;
  end

  logic                  qry_valid;
  logic                  qry_ready;
  logic                  qry_offer;
  logic [           1:0] offer_kind;
  logic [           1:0] qry_kind;
  logic [     TAG_W-1:0] offer_tag;
  logic [     TAG_W-1:0] qry_tag;
  logic [`SRE_QRY_W-1:0] qry_data;

  always_comb begin
    offer_kind = KIND_PLAIN;
    offer_tag  = in_qry_tag & TAG_MASK;
    if (in_qry_pick && !first_picked_reg) begin
      offer_kind = KIND_FIRST;
      offer_tag  = first_tag;
    end else if (in_qry_pick && !second_picked_reg) begin
      offer_kind = KIND_SECOND;
      offer_tag  = second_tag;
    end
  end

  assign qry_valid = rst_n && (qry_held_reg || in_qry_valid);
  assign qry_offer = qry_valid && !qry_held_reg;
  assign qry_kind  = qry_held_reg ? qry_kind_reg : offer_kind;
  assign qry_tag   = qry_held_reg ? qry_tag_reg : offer_tag;
  assign qry_data  = {qry_tag, `SRE_KEY_W'(0)};

  always_comb begin
    if (qry_valid && qry_kind == KIND_PLAIN) begin
      assume (qry_tag != first_tag);
      assume (qry_tag != second_tag);
    end
  end

  always_ff @(posedge clk) begin
    qry_held_reg <= qry_valid && !qry_ready;
    qry_tag_reg  <= qry_tag;
    qry_kind_reg <= qry_kind;
    if (qry_offer && offer_kind == KIND_FIRST) begin
      first_picked_reg <= 1'b1;
    end
    if (qry_offer && offer_kind == KIND_SECOND) begin
      second_picked_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Swap commands
  // ---------------------------------------------------------------------------
  // Export stays disabled, so a closed epoch is dropped and cleared and the
  // next command can commit again.
  logic aw_pending_reg;
  logic w_pending_reg;

  initial begin
    aw_pending_reg = 1'b0;
    w_pending_reg  = 1'b0;
  end

  logic        awvalid;
  logic        awready;
  logic        wvalid;
  logic        wready;
  logic        bvalid;
  logic [ 1:0] bresp;
  logic        arready;
  logic        rvalid;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        start_swap;

  assign start_swap = rst_n && in_swap && !aw_pending_reg && !w_pending_reg;
  assign awvalid    = aw_pending_reg || start_swap;
  assign wvalid     = w_pending_reg || start_swap;

  always_ff @(posedge clk) begin
    aw_pending_reg <= awvalid && !awready;
    w_pending_reg  <= wvalid && !wready;
  end

  // ---------------------------------------------------------------------------
  // Block under proof
  // ---------------------------------------------------------------------------
  logic                       rsp_valid;
  logic [     `SRE_RSP_W-1:0] rsp_data;
  logic [  `SRE_AXI_ID_W-1:0] m_axi_awid;
  logic [`SRE_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [ `SRE_AXI_LEN_W-1:0] m_axi_awlen;
  logic [                2:0] m_axi_awsize;
  logic [                1:0] m_axi_awburst;
  logic                       m_axi_awlock;
  logic [                3:0] m_axi_awcache;
  logic [                2:0] m_axi_awprot;
  logic                       m_axi_awvalid;
  logic [`SRE_AXI_DATA_W-1:0] m_axi_wdata;
  logic [`SRE_AXI_STRB_W-1:0] m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_wvalid;
  logic                       m_axi_bready;
  logic                       irq;

  sre_top #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_rec_tvalid(rec_valid),
      .s_axis_rec_tready(rec_ready),
      .s_axis_rec_tdata (rec_data),
      .s_axis_qry_tvalid(qry_valid),
      .s_axis_qry_tready(qry_ready),
      .s_axis_qry_tdata (qry_data),
      .m_axis_rsp_tvalid(rsp_valid),
      .m_axis_rsp_tready(in_rsp_ready),
      .m_axis_rsp_tdata (rsp_data),
      .s_axil_awaddr    (`SRE_REG_CTRL),
      .s_axil_awprot    (3'd0),
      .s_axil_awvalid   (awvalid),
      .s_axil_awready   (awready),
      .s_axil_wdata     (32'(1 << `SRE_CTRL_SWAP_BIT)),
      .s_axil_wstrb     (4'hF),
      .s_axil_wvalid    (wvalid),
      .s_axil_wready    (wready),
      .s_axil_bresp     (bresp),
      .s_axil_bvalid    (bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_araddr    ('0),
      .s_axil_arprot    (3'd0),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (arready),
      .s_axil_rdata     (rdata),
      .s_axil_rresp     (rresp),
      .s_axil_rvalid    (rvalid),
      .s_axil_rready    (1'b1),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (1'b1),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (1'b1),
      .m_axi_bid        ('0),
      .m_axi_bresp      (`SRE_RESP_OKAY),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (m_axi_bready),
      .irq              (irq)
  );

  // ---------------------------------------------------------------------------
  // Tracking
  // ---------------------------------------------------------------------------
  logic [     COUNT_W-1:0] outstanding_reg;
  logic [     COUNT_W-1:0] watched_count_reg;
  logic                    first_accepted_reg;
  logic                    first_answered_reg;
  logic [     COUNT_W-1:0] first_ahead_reg;
  logic [       AGE_W-1:0] first_age_reg;
  logic                    second_accepted_reg;
  logic                    second_answered_reg;
  logic [     COUNT_W-1:0] second_ahead_reg;
  logic                    rsp_seen_reg;
  logic [`SRE_EPOCH_W-1:0] last_epoch_reg;
  logic                    rsp_stalled_reg;
  logic [  `SRE_RSP_W-1:0] rsp_data_reg;

  initial begin
    outstanding_reg     = '0;
    watched_count_reg   = '0;
    first_accepted_reg  = 1'b0;
    first_answered_reg  = 1'b0;
    second_accepted_reg = 1'b0;
    second_answered_reg = 1'b0;
    rsp_seen_reg        = 1'b0;
    rsp_stalled_reg     = 1'b0;
  end

  logic                    accept;
  logic                    respond;
  logic [       TAG_W-1:0] rsp_tag;
  logic [`SRE_EPOCH_W-1:0] rsp_epoch;
  logic [     COUNT_W-1:0] ahead;
  logic                    first_outstanding;
  logic                    second_outstanding;
  logic                    watched_accept;
  logic                    watched_respond;

  assign accept = qry_valid && qry_ready;
  assign respond = rst_n && rsp_valid && in_rsp_ready;
  assign rsp_tag = rsp_data[`SRE_RSP_TAG_LSB+:TAG_W];
  assign rsp_epoch = rsp_data[`SRE_RSP_EPOCH_LSB+:`SRE_EPOCH_W];
  assign first_outstanding = first_accepted_reg && !first_answered_reg;
  assign second_outstanding = second_accepted_reg && !second_answered_reg;
  assign watched_accept = accept && qry_tag == watched_tag;
  assign watched_respond = respond && rsp_tag == watched_tag;

  // queries still unanswered once this cycle's response has left
  assign ahead = (respond && outstanding_reg != '0) ? outstanding_reg - 1'b1 : outstanding_reg;

  always_ff @(posedge clk) begin
    if (accept && !respond && outstanding_reg != COUNT_MAX) begin
      outstanding_reg <= outstanding_reg + 1'b1;
    end else if (respond && !accept && outstanding_reg != '0) begin
      outstanding_reg <= outstanding_reg - 1'b1;
    end

    if (watched_accept && !watched_respond && watched_count_reg != COUNT_MAX) begin
      watched_count_reg <= watched_count_reg + 1'b1;
    end else if (watched_respond && !watched_accept && watched_count_reg != '0) begin
      watched_count_reg <= watched_count_reg - 1'b1;
    end

    // first tracked query
    if (accept && qry_kind == KIND_FIRST) begin
      first_accepted_reg <= 1'b1;
      first_ahead_reg    <= ahead;
      first_age_reg      <= AGE_W'(1);
    end else if (first_outstanding) begin
      if (respond && first_ahead_reg != '0) begin
        first_ahead_reg <= first_ahead_reg - 1'b1;
      end
      if (first_age_reg != AGE_MAX) begin
        first_age_reg <= first_age_reg + 1'b1;
      end
    end
    if (first_outstanding && respond && rsp_tag == first_tag) begin
      first_answered_reg <= 1'b1;
    end

    // second tracked query
    if (accept && qry_kind == KIND_SECOND) begin
      second_accepted_reg <= 1'b1;
      second_ahead_reg    <= ahead;
    end else if (second_outstanding && respond && second_ahead_reg != '0) begin
      second_ahead_reg <= second_ahead_reg - 1'b1;
    end
    if (second_outstanding && respond && rsp_tag == second_tag) begin
      second_answered_reg <= 1'b1;
    end

    if (respond) begin
      rsp_seen_reg   <= 1'b1;
      last_epoch_reg <= rsp_epoch;
    end
    rsp_stalled_reg <= rst_n && rsp_valid && !in_rsp_ready;
    rsp_data_reg    <= rsp_data;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // one query per credit
      assert (outstanding_reg <= COUNT_W'(CREDITS));

      // nothing made up, repeated or out of place
      if (rsp_valid) begin
        assert (outstanding_reg != '0);
        if (rsp_tag == watched_tag) begin
          assert (watched_count_reg != '0);
        end
        if (rsp_tag == first_tag) begin
          assert (first_outstanding);
          assert (first_ahead_reg == '0);
        end
        if (rsp_tag == second_tag) begin
          assert (second_outstanding);
          assert (first_answered_reg);
          assert (second_ahead_reg == '0);
        end
        if (first_outstanding && first_ahead_reg == '0) begin
          assert (rsp_tag == first_tag);
        end
        if (second_outstanding && second_ahead_reg == '0) begin
          assert (rsp_tag == second_tag);
        end
      end

      // nothing lost
      if (first_outstanding && first_ahead_reg == '0 && first_age_reg >= AGE_W'(RSP_LATENCY)) begin
        assert (rsp_valid);
      end

      // a stalled response holds
      if (rsp_stalled_reg) begin
        assert (rsp_valid);
        if (FULL_PAYLOAD != 0) begin
          assert (rsp_data == rsp_data_reg);
        end else begin
          assert (rsp_tag == rsp_data_reg[`SRE_RSP_TAG_LSB+:TAG_W]);
        end
      end

      // Epochs never go back. This holds only until the epoch number wraps,
      // so the unbounded proof leaves it out.
      if (FULL_PAYLOAD != 0 && rsp_valid && rsp_seen_reg) begin
        assert (rsp_epoch >= last_epoch_reg);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------
  // Queries are at least 16 cycles apart and reach the response FIFO within
  // RSP_LATENCY, so at most one query is between the port and the FIFO. These
  // lemmas tie the ingress credits and the response FIFO to the tracking
  // above, which k-induction cannot learn from a bounded window.
  logic [AGE_W-1:0] last_age_reg;
  logic             last_spill_reg;
  logic [TAG_W-1:0] last_tag_reg;
  logic [      1:0] last_kind_reg;

  initial begin
    last_age_reg  = AGE_MAX;
    last_tag_reg  = '0;
    last_kind_reg = KIND_PLAIN;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      last_age_reg   <= AGE_W'(1);
      last_spill_reg <= rec_valid && rec_ready;
      last_tag_reg   <= qry_tag;
      last_kind_reg  <= qry_kind;
    end else if (last_age_reg != AGE_MAX) begin
      last_age_reg <= last_age_reg + 1'b1;
    end
  end

  logic                             in_flight;
  logic [   COUNT_W-1:0]            queued;
  logic [   COUNT_W-1:0]            watched_queued;
  logic [FIFO_SLOTS-1:0][TAG_W-1:0] queued_tag;

  // a record taken with the query delays it by one cycle
  assign in_flight = last_age_reg < AGE_W'(last_spill_reg ? RSP_LATENCY : RSP_LATENCY - 1);
  assign queued    = COUNT_W'(u_top.u_query.u_rsp_fifo.count_reg);

  always_comb begin
    watched_queued = '0;
    for (int p = 0; p < FIFO_SLOTS; p++) begin
      queued_tag[p] = u_top.u_query.u_rsp_fifo.mem_reg[2'(u_top.u_query.u_rsp_fifo.read_ptr_reg + 2'(p))][TAG_W-1:0];
      if (COUNT_W'(p) < queued && queued_tag[p] == watched_tag) begin
        watched_queued = watched_queued + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && LEMMAS != 0) begin
      // source and tracking flags
      assert (!first_accepted_reg || first_picked_reg);
      assert (!first_answered_reg || first_accepted_reg);
      assert (!second_picked_reg || first_accepted_reg);
      assert (!second_accepted_reg || second_picked_reg);
      assert (!second_answered_reg || second_accepted_reg);
      if (qry_held_reg) begin
        assert (qry_kind_reg != KIND_UNUSED);
        assert ((qry_tag_reg & ~TAG_MASK) == '0);
      end
      assert (last_kind_reg != KIND_UNUSED);
      assert ((last_tag_reg & ~TAG_MASK) == '0);
      if (qry_held_reg && qry_kind_reg == KIND_FIRST) begin
        assert (first_picked_reg && !first_accepted_reg);
        assert (qry_tag_reg == first_tag);
      end
      if (qry_held_reg && qry_kind_reg == KIND_SECOND) begin
        assert (second_picked_reg && !second_accepted_reg);
        assert (qry_tag_reg == second_tag);
      end
      if (!(qry_held_reg && qry_kind_reg == KIND_FIRST)) begin
        assert (first_picked_reg == first_accepted_reg);
      end
      if (!(qry_held_reg && qry_kind_reg == KIND_SECOND)) begin
        assert (second_picked_reg == second_accepted_reg);
      end
      assert (watched_count_reg <= outstanding_reg);

      // credits and response FIFO
      assert (u_top.u_ingress.credits_reg == 3'(CREDITS) - 3'(outstanding_reg));
      assert (queued + COUNT_W'(in_flight) == outstanding_reg);
      assert (u_top.u_query.u_rsp_fifo.empty_reg == (queued == '0));
      assert (u_top.u_query.u_rsp_fifo.full_reg == (queued == COUNT_W'(FIFO_SLOTS)));
      assert (u_top.u_query.u_rsp_fifo.write_ptr_reg == 2'(u_top.u_query.u_rsp_fifo.read_ptr_reg + 2'(queued)));
      assert (watched_queued + COUNT_W'(in_flight && last_tag_reg == watched_tag) == watched_count_reg);

      // position of the tracked queries
      for (int p = 0; p < FIFO_SLOTS; p++) begin
        if (COUNT_W'(p) < queued) begin
          assert ((queued_tag[p] == first_tag) == (first_outstanding && first_ahead_reg == COUNT_W'(p)));
          assert ((queued_tag[p] == second_tag) == (second_outstanding && second_ahead_reg == COUNT_W'(p)));
        end
      end
      if (first_outstanding) begin
        assert (first_ahead_reg <= queued);
        assert ((first_ahead_reg == queued) == (in_flight && last_kind_reg == KIND_FIRST));
      end
      if (second_outstanding) begin
        assert (second_ahead_reg <= queued);
        assert ((second_ahead_reg == queued) == (in_flight && last_kind_reg == KIND_SECOND));
      end
      if (first_outstanding && second_outstanding) begin
        assert (first_ahead_reg < second_ahead_reg);
      end
      if (in_flight) begin
        assert (last_kind_reg == KIND_FIRST ? first_outstanding : last_tag_reg != first_tag);
        assert (last_kind_reg == KIND_SECOND ? second_outstanding : last_tag_reg != second_tag);
        if (last_kind_reg == KIND_FIRST) begin
          assert (last_tag_reg == first_tag);
          assert (first_age_reg == last_age_reg);
        end
        if (last_kind_reg == KIND_SECOND) begin
          assert (last_tag_reg == second_tag);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (outstanding_reg == COUNT_W'(2));
      cover (outstanding_reg == COUNT_W'(3));
      cover (outstanding_reg == COUNT_W'(CREDITS));
      cover (accept && rec_valid && rec_ready);
      cover (second_outstanding && first_outstanding);
      cover (respond && rsp_tag == second_tag && second_outstanding);
      cover (first_outstanding && first_ahead_reg == '0 && first_age_reg == AGE_MAX && rsp_valid);
      cover (respond && rsp_seen_reg && rsp_epoch != last_epoch_reg);
    end
  end

endmodule
