// =============================================================================
// sre_formal_order.sv : query-to-response order of sre_top at a small size
// =============================================================================
`include "sre_defs.vh"

module sre_formal_order #(
    parameter int HEAVY_TABLES   = 2,
    parameter int HEAVY_DEPTH    = 4,
    parameter int LIGHT_COUNTERS = 64,
    parameter int RSP_LATENCY    = 16
) (
    input logic clk,

    // free stimulus, sampled every cycle
    input logic                  in_rec_valid,
    input logic [ `SRE_VER_W-1:0] in_rec_version,
    input logic                  in_qry_valid,
    input logic                  in_rsp_ready,
    input logic                  in_swap
);

  localparam int CREDITS = 4;
  localparam int SLOTS = 8;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic [7:0] step_reg;

  initial step_reg = '0;

  always_ff @(posedge clk) begin
    if (step_reg != 8'hFF) begin
      step_reg <= step_reg + 8'd1;
    end
  end

  logic rst_n;

  assign rst_n = step_reg != 8'd0;

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  // A beat offered and not taken is held with its payload, so the free inputs
  // only choose what a source offers next.
  logic                  rec_held_reg;
  logic [`SRE_REC_W-1:0] rec_data_reg;
  logic                  qry_held_reg;
  logic [`SRE_TAG_W-1:0] next_tag_reg;

  initial begin
    rec_held_reg = 1'b0;
    qry_held_reg = 1'b0;
    next_tag_reg = '0;
  end

  logic                  rec_valid;
  logic                  rec_ready;
  logic [`SRE_REC_W-1:0] rec_data;
  logic                  qry_valid;
  logic                  qry_ready;
  logic [`SRE_QRY_W-1:0] qry_data;
  logic                  rsp_valid;
  logic [`SRE_RSP_W-1:0] rsp_data;

  // Record and query payloads are zero apart from the record version, which
  // decides the filter, and the query tag. Ordering does not depend on keys.
  assign rec_valid = rst_n && (rec_held_reg || in_rec_valid);
  assign rec_data  = rec_held_reg ? rec_data_reg : `SRE_REC_W'(in_rec_version) << `SRE_REC_VER_LSB;
  assign qry_valid = rst_n && (qry_held_reg || in_qry_valid);
  assign qry_data  = {next_tag_reg, `SRE_KEY_W'(0)};

  always_ff @(posedge clk) begin
    rec_held_reg <= rec_valid && !rec_ready;
    rec_data_reg <= rec_data;
    qry_held_reg <= qry_valid && !qry_ready;
    if (qry_valid && qry_ready) begin
      next_tag_reg <= next_tag_reg + 1'b1;
    end
  end

  // command swaps through a control register write
  logic aw_pending_reg;
  logic w_pending_reg;

  initial begin
    aw_pending_reg = 1'b0;
    w_pending_reg  = 1'b0;
  end

  logic                       awvalid;
  logic                       awready;
  logic                       wvalid;
  logic                       wready;
  logic                       bvalid;
  logic [                1:0] bresp;
  logic                       arready;
  logic                       rvalid;
  logic [               31:0] rdata;
  logic [                1:0] rresp;
  logic                       start_swap;

  assign start_swap = rst_n && in_swap && !aw_pending_reg && !w_pending_reg;
  assign awvalid    = aw_pending_reg || start_swap;
  assign wvalid     = w_pending_reg || start_swap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending_reg <= 1'b0;
      w_pending_reg  <= 1'b0;
    end else begin
      aw_pending_reg <= awvalid && !awready;
      w_pending_reg  <= wvalid && !wready;
    end
  end

  // ---------------------------------------------------------------------------
  // Block under proof
  // ---------------------------------------------------------------------------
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
  // Scoreboard of accepted tags
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0][`SRE_TAG_W-1:0] tag_reg;
  logic [SLOTS-1:0][           7:0] accept_step_reg;
  logic [      2:0]                 head_reg;
  logic [      3:0]                 count_reg;
  logic                             rsp_seen_reg;
  logic [`SRE_EPOCH_W-1:0]          last_epoch_reg;
  logic                             rsp_stalled_reg;
  logic [`SRE_RSP_W-1:0]            rsp_data_reg;

  initial begin
    head_reg        = '0;
    count_reg       = '0;
    rsp_seen_reg    = 1'b0;
    rsp_stalled_reg = 1'b0;
  end

  logic                  accept;
  logic                  respond;
  logic [`SRE_TAG_W-1:0] head_tag;
  logic [`SRE_TAG_W-1:0] rsp_tag;
  logic [`SRE_EPOCH_W-1:0] rsp_epoch;
  logic [             7:0] head_age;

  assign accept    = qry_valid && qry_ready;
  assign respond   = rst_n && rsp_valid && in_rsp_ready;
  assign head_age  = step_reg - accept_step_reg[head_reg];
  assign head_tag  = tag_reg[head_reg];
  assign rsp_tag   = rsp_data[`SRE_RSP_TAG_LSB+:`SRE_TAG_W];
  assign rsp_epoch = rsp_data[`SRE_RSP_EPOCH_LSB+:`SRE_EPOCH_W];

  always_ff @(posedge clk) begin
    if (accept) begin
      tag_reg[3'(head_reg + 3'(count_reg))]         <= qry_data[`SRE_QRY_TAG_LSB+:`SRE_TAG_W];
      accept_step_reg[3'(head_reg + 3'(count_reg))] <= step_reg;
    end
    if (respond) begin
      head_reg       <= head_reg + 3'd1;
      rsp_seen_reg   <= 1'b1;
      last_epoch_reg <= rsp_epoch;
    end
    if (count_reg != 4'hF) begin
      count_reg <= count_reg + 4'(accept) - 4'(respond);
    end
    rsp_stalled_reg <= rst_n && rsp_valid && !in_rsp_ready;
    rsp_data_reg    <= rsp_data;
  end

  always_comb begin
    if (rst_n) begin
      // at most one query per credit is held
      assert (count_reg <= 4'(CREDITS));

      // responses leave in acceptance order, none made up or repeated
      if (rsp_valid) begin
        assert (count_reg != 4'd0);
        assert (rsp_tag == head_tag);
        if (rsp_seen_reg) begin
          assert (rsp_epoch >= last_epoch_reg);
        end
      end

      // none lost: the oldest query is answered within the pipeline latency
      if (count_reg != 4'd0 && head_age > 8'(RSP_LATENCY)) begin
        assert (rsp_valid);
      end

      // a stalled response holds
      if (rsp_stalled_reg) begin
        assert (rsp_valid);
        assert (rsp_data == rsp_data_reg);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // a second query accepted while the first is held, answered in order
      cover (accept && count_reg == 4'd1);
      cover (respond && count_reg == 4'd2);
      // a response from a new epoch after a command swap
      cover (respond && rsp_seen_reg && rsp_epoch != last_epoch_reg);
    end
  end

endmodule
