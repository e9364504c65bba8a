// =============================================================================
// sre_top.v : Sunrise-ES flow-size sketch top level
// =============================================================================
`include "sre_defs.vh"

module sre_top #(
    parameter HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS
) (
    input wire clk,
    input wire rst_n,

    input  wire                  s_axis_rec_tvalid,
    output wire                  s_axis_rec_tready,
    input  wire [`SRE_REC_W-1:0] s_axis_rec_tdata,

    input  wire                  s_axis_qry_tvalid,
    output wire                  s_axis_qry_tready,
    input  wire [`SRE_QRY_W-1:0] s_axis_qry_tdata,

    output wire                  m_axis_rsp_tvalid,
    input  wire                  m_axis_rsp_tready,
    output wire [`SRE_RSP_W-1:0] m_axis_rsp_tdata,

    input  wire [`SRE_CSR_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`SRE_CSR_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    output wire [  `SRE_AXI_ID_W-1:0] m_axi_awid,
    output wire [`SRE_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `SRE_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`SRE_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`SRE_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `SRE_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,

    output wire irq
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam HEAVY_INDEX_BITS = HEAVY_TABLES * `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam LIGHT_INDEX_BITS = `SRE_LIGHT_ROWS * `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam MAINT_ADDR_W = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS);
  localparam HEAVY_WORD_BITS = HEAVY_TABLES * `SRE_BUCKET_W;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  localparam SIZE_SUPPORTED = `SRE_SIZES_SUPPORTED(HEAVY_TABLES, HEAVY_DEPTH, LIGHT_COUNTERS);

  generate
    if (!SIZE_SUPPORTED) begin : g_unsupported_size
      sre_top_size_not_supported u_size_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  // epoch state
  wire                                         init_done;
  wire                                         stamp_bank;
  wire [                  `SRE_KEY_MODE_W-1:0] stamp_key_mode;
  wire                                         stamp_count_mode;
  wire [                    `SRE_LAMBDA_W-1:0] stamp_lambda_log2;
  wire                                         matrix_load;
  wire                                         config_hold;
  wire                                         commit;
  wire                                         arm_clear;
  wire [                     `SRE_EPOCH_W-1:0] epoch_number;
  wire [                       `SRE_GEN_W-1:0] generation;
  wire                                         swap_pending;
  wire [                                 31:0] active_epoch_length;
  wire [          `SRE_BANKS*`SRE_EPOCH_W-1:0] bank_epoch;
  wire [            `SRE_BANKS*`SRE_GEN_W-1:0] bank_generation;
  wire [                     `SRE_EPOCH_W-1:0] closed_epoch;
  wire [                     `SRE_TOTAL_W-1:0] closed_records;
  wire [                     `SRE_TOTAL_W-1:0] closed_filtered;
  wire [                     `SRE_BYTES_W-1:0] closed_bytes;

  // shadow configuration
  wire                                         swap_cmd;
  wire                                         armed;
  wire [                  `SRE_KEY_MODE_W-1:0] shadow_key_mode;
  wire                                         shadow_count_mode;
  wire [                    `SRE_LAMBDA_W-1:0] shadow_lambda_log2;
  wire [                                 31:0] shadow_epoch_length;

  // matrix port from the CSR block to the hash unit
  wire                                         matrix_write;
  wire [              `SRE_MATRIX_INDEX_W-1:0] matrix_write_index;
  wire [                                 31:0] matrix_write_data;
  wire [              `SRE_MATRIX_INDEX_W-1:0] matrix_read_index;
  wire [                                 31:0] matrix_read_data;

  // ingress to hash
  wire                                         op_valid;
  wire                                         op_query;
  wire                                         op_bank;
  wire [                       `SRE_KEY_W-1:0] op_key;
  wire                                         op_count_mode;
  wire [                    `SRE_LAMBDA_W-1:0] op_lambda_log2;
  wire [                       `SRE_INC_W-1:0] op_increment;
  wire [                     `SRE_UNITS_W-1:0] op_units;
  wire [                       `SRE_TAG_W-1:0] op_tag;

  // hash to heavy
  wire                                         hs_valid;
  wire                                         hs_query;
  wire                                         hs_bank;
  wire [                       `SRE_KEY_W-1:0] hs_key;
  wire                                         hs_count_mode;
  wire [                    `SRE_LAMBDA_W-1:0] hs_lambda_log2;
  wire [                       `SRE_INC_W-1:0] hs_increment;
  wire [                     `SRE_UNITS_W-1:0] hs_units;
  wire [                       `SRE_TAG_W-1:0] hs_tag;
  wire [                 HEAVY_INDEX_BITS-1:0] hs_heavy_index;
  wire [                 LIGHT_INDEX_BITS-1:0] hs_light_index;

  // heavy to light
  wire                                         lop_valid;
  wire                                         lop_query;
  wire                                         lop_update;
  wire                                         lop_bank;
  wire                                         lop_count_mode;
  wire [                 LIGHT_INDEX_BITS-1:0] lop_index;
  wire [                      `SRE_VOTE_W-1:0] lop_units;
  wire [                     `SRE_ROUND_W-1:0] lop_rounding;
  wire [                       `SRE_TAG_W-1:0] lop_tag;
  wire                                         lop_found;
  wire                                         lop_flag;
  wire [                      `SRE_VOTE_W-1:0] lop_vote_plus;

  // light to query
  wire                                         qres_valid;
  wire                                         qres_bank;
  wire                                         qres_count_mode;
  wire [                       `SRE_TAG_W-1:0] qres_tag;
  wire                                         qres_found;
  wire                                         qres_flag;
  wire [                      `SRE_VOTE_W-1:0] qres_vote_plus;
  wire [                 `SRE_LIGHT_MIN_W-1:0] qres_light_min;
  wire                                         rsp_credit_return;

  // maintenance channel
  wire                                         exp_maint_bank;
  wire                                         exp_maint_heavy_rd_en;
  wire                                         exp_maint_light_rd_en;
  wire [                     MAINT_ADDR_W-1:0] exp_maint_rd_addr;
  wire                                         exp_maint_heavy_wr_en;
  wire                                         exp_maint_light_wr_en;
  wire [                     MAINT_ADDR_W-1:0] exp_maint_wr_addr;
  wire                                         maint_bank;
  wire                                         maint_all_banks;
  wire                                         maint_heavy_rd_en;
  wire                                         maint_light_rd_en;
  wire [                     MAINT_ADDR_W-1:0] maint_rd_addr;
  wire                                         maint_heavy_wr_en;
  wire                                         maint_light_wr_en;
  wire [                     MAINT_ADDR_W-1:0] maint_wr_addr;
  wire [                  HEAVY_WORD_BITS-1:0] heavy_maint_rd_data;
  wire [`SRE_LIGHT_ROWS*`SRE_LIGHT_WORD_W-1:0] light_maint_rd_data;

  // light tallies
  wire [                       `SRE_BANKS-1:0] tally_clear;
  wire [          `SRE_BANKS*`SRE_TALLY_W-1:0] light_lost0;
  wire [          `SRE_BANKS*`SRE_TALLY_W-1:0] light_lost1;
  wire [          `SRE_BANKS*`SRE_TALLY_W-1:0] light_rounding;

  // export hand-over
  wire                                         export_start;
  wire                                         export_bank;
  wire [                     `SRE_EPOCH_W-1:0] export_epoch;
  wire [                       `SRE_GEN_W-1:0] export_generation;
  wire [                  `SRE_KEY_MODE_W-1:0] export_key_mode;
  wire                                         export_count_mode;
  wire [                    `SRE_LAMBDA_W-1:0] export_lambda_log2;
  wire [                     `SRE_TOTAL_W-1:0] export_records;
  wire [                     `SRE_TOTAL_W-1:0] export_filtered;
  wire [                     `SRE_BYTES_W-1:0] export_bytes;
  wire [                     `SRE_TOTAL_W-1:0] export_evictions;
  wire                                         export_done;

  // ring and export control
  wire                                         export_enable;
  wire                                         light_enable;
  wire [                  `SRE_AXI_ADDR_W-1:0] slot_base;
  wire [                                 31:0] slot_stride;
  wire [                  `SRE_RING_IDX_W-1:0] ring_count;
  wire [                  `SRE_AXI_ADDR_W-1:0] comp_base;
  wire [                  `SRE_RING_IDX_W-1:0] consumer_index;
  wire                                         ring_reset;
  wire [                  `SRE_RING_IDX_W-1:0] producer_index;
  wire                                         export_busy;
  wire                                         export_waiting;
  wire                                         ev_export_done;
  wire                                         ev_data_error;
  wire                                         ev_comp_error;
  wire [                     `SRE_EPOCH_W-1:0] fail_epoch;
  wire [                  `SRE_RING_IDX_W-1:0] fail_slot;

  // statistics
  wire                                         stat_record;
  wire                                         stat_filtered;
  wire                                         stat_query;
  wire                                         stat_bank;
  wire [                       `SRE_LEN_W-1:0] stat_length;
  wire                                         stat_eviction;
  wire                                         stat_vplus_sat;
  wire                                         stat_heavy_bank;
  wire                                         stat_light_sat;
  wire                                         stat_deferred;
  wire                                         stat_exported;
  wire                                         stat_dropped;
  wire                                         stat_export_error;

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  sre_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_rec_tvalid(s_axis_rec_tvalid),
      .s_axis_rec_tready(s_axis_rec_tready),
      .s_axis_rec_tdata (s_axis_rec_tdata),
      .s_axis_qry_tvalid(s_axis_qry_tvalid),
      .s_axis_qry_tready(s_axis_qry_tready),
      .s_axis_qry_tdata (s_axis_qry_tdata),
      .init_done        (init_done),
      .stamp_bank       (stamp_bank),
      .stamp_key_mode   (stamp_key_mode),
      .stamp_count_mode (stamp_count_mode),
      .stamp_lambda_log2(stamp_lambda_log2),
      .rsp_credit_return(rsp_credit_return),
      .op_valid         (op_valid),
      .op_query         (op_query),
      .op_bank          (op_bank),
      .op_key           (op_key),
      .op_count_mode    (op_count_mode),
      .op_lambda_log2   (op_lambda_log2),
      .op_increment     (op_increment),
      .op_units         (op_units),
      .op_tag           (op_tag),
      .stat_record      (stat_record),
      .stat_filtered    (stat_filtered),
      .stat_query       (stat_query),
      .stat_bank        (stat_bank),
      .stat_length      (stat_length)
  );

  // ---------------------------------------------------------------------------
  // Hash
  // ---------------------------------------------------------------------------
  sre_hash #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_hash (
      .clk               (clk),
      .rst_n             (rst_n),
      .matrix_write      (matrix_write),
      .matrix_write_index(matrix_write_index),
      .matrix_write_data (matrix_write_data),
      .matrix_read_index (matrix_read_index),
      .matrix_read_data  (matrix_read_data),
      .matrix_load       (matrix_load),
      .op_valid          (op_valid),
      .op_query          (op_query),
      .op_bank           (op_bank),
      .op_key            (op_key),
      .op_count_mode     (op_count_mode),
      .op_lambda_log2    (op_lambda_log2),
      .op_increment      (op_increment),
      .op_units          (op_units),
      .op_tag            (op_tag),
      .hs_valid          (hs_valid),
      .hs_query          (hs_query),
      .hs_bank           (hs_bank),
      .hs_key            (hs_key),
      .hs_count_mode     (hs_count_mode),
      .hs_lambda_log2    (hs_lambda_log2),
      .hs_increment      (hs_increment),
      .hs_units          (hs_units),
      .hs_tag            (hs_tag),
      .hs_heavy_index    (hs_heavy_index),
      .hs_light_index    (hs_light_index)
  );

  // ---------------------------------------------------------------------------
  // Heavy part
  // ---------------------------------------------------------------------------
  sre_heavy #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_heavy (
      .clk                (clk),
      .rst_n              (rst_n),
      .hs_valid           (hs_valid),
      .hs_query           (hs_query),
      .hs_bank            (hs_bank),
      .hs_key             (hs_key),
      .hs_count_mode      (hs_count_mode),
      .hs_lambda_log2     (hs_lambda_log2),
      .hs_increment       (hs_increment),
      .hs_units           (hs_units),
      .hs_tag             (hs_tag),
      .hs_heavy_index     (hs_heavy_index),
      .hs_light_index     (hs_light_index),
      .maint_bank         (maint_bank),
      .maint_all_banks    (maint_all_banks),
      .maint_heavy_rd_en  (maint_heavy_rd_en),
      .maint_rd_addr      (maint_rd_addr),
      .maint_heavy_wr_en  (maint_heavy_wr_en),
      .maint_wr_addr      (maint_wr_addr),
      .heavy_maint_rd_data(heavy_maint_rd_data),
      .lop_valid          (lop_valid),
      .lop_query          (lop_query),
      .lop_update         (lop_update),
      .lop_bank           (lop_bank),
      .lop_count_mode     (lop_count_mode),
      .lop_index          (lop_index),
      .lop_units          (lop_units),
      .lop_rounding       (lop_rounding),
      .lop_tag            (lop_tag),
      .lop_found          (lop_found),
      .lop_flag           (lop_flag),
      .lop_vote_plus      (lop_vote_plus),
      .stat_eviction      (stat_eviction),
      .stat_vplus_sat     (stat_vplus_sat),
      .stat_heavy_bank    (stat_heavy_bank)
  );

  // ---------------------------------------------------------------------------
  // Light part
  // ---------------------------------------------------------------------------
  sre_light #(
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_light (
      .clk                (clk),
      .rst_n              (rst_n),
      .lop_valid          (lop_valid),
      .lop_query          (lop_query),
      .lop_update         (lop_update),
      .lop_bank           (lop_bank),
      .lop_count_mode     (lop_count_mode),
      .lop_index          (lop_index),
      .lop_units          (lop_units),
      .lop_rounding       (lop_rounding),
      .lop_tag            (lop_tag),
      .lop_found          (lop_found),
      .lop_flag           (lop_flag),
      .lop_vote_plus      (lop_vote_plus),
      .maint_bank         (maint_bank),
      .maint_all_banks    (maint_all_banks),
      .maint_light_rd_en  (maint_light_rd_en),
      .maint_rd_addr      (maint_rd_addr),
      .maint_light_wr_en  (maint_light_wr_en),
      .maint_wr_addr      (maint_wr_addr),
      .light_maint_rd_data(light_maint_rd_data),
      .tally_clear        (tally_clear),
      .light_lost0        (light_lost0),
      .light_lost1        (light_lost1),
      .light_rounding     (light_rounding),
      .qres_valid         (qres_valid),
      .qres_bank          (qres_bank),
      .qres_count_mode    (qres_count_mode),
      .qres_tag           (qres_tag),
      .qres_found         (qres_found),
      .qres_flag          (qres_flag),
      .qres_vote_plus     (qres_vote_plus),
      .qres_light_min     (qres_light_min),
      .stat_light_sat     (stat_light_sat)
  );

  // ---------------------------------------------------------------------------
  // Query unit
  // ---------------------------------------------------------------------------
  sre_query u_query (
      .clk              (clk),
      .rst_n            (rst_n),
      .qres_valid       (qres_valid),
      .qres_bank        (qres_bank),
      .qres_count_mode  (qres_count_mode),
      .qres_tag         (qres_tag),
      .qres_found       (qres_found),
      .qres_flag        (qres_flag),
      .qres_vote_plus   (qres_vote_plus),
      .qres_light_min   (qres_light_min),
      .bank_epoch       (bank_epoch),
      .bank_generation  (bank_generation),
      .m_axis_rsp_tvalid(m_axis_rsp_tvalid),
      .m_axis_rsp_tready(m_axis_rsp_tready),
      .m_axis_rsp_tdata (m_axis_rsp_tdata),
      .rsp_credit_return(rsp_credit_return)
  );

  // ---------------------------------------------------------------------------
  // Epoch manager
  // ---------------------------------------------------------------------------
  sre_epoch #(
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_epoch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .swap_cmd             (swap_cmd),
      .armed                (armed),
      .shadow_key_mode      (shadow_key_mode),
      .shadow_count_mode    (shadow_count_mode),
      .shadow_lambda_log2   (shadow_lambda_log2),
      .shadow_epoch_length  (shadow_epoch_length),
      .init_done            (init_done),
      .stamp_bank           (stamp_bank),
      .stamp_key_mode       (stamp_key_mode),
      .stamp_count_mode     (stamp_count_mode),
      .stamp_lambda_log2    (stamp_lambda_log2),
      .matrix_load          (matrix_load),
      .config_hold          (config_hold),
      .commit               (commit),
      .arm_clear            (arm_clear),
      .epoch_number         (epoch_number),
      .generation           (generation),
      .swap_pending         (swap_pending),
      .active_epoch_length  (active_epoch_length),
      .bank_epoch           (bank_epoch),
      .bank_generation      (bank_generation),
      .stat_record          (stat_record),
      .stat_filtered        (stat_filtered),
      .stat_bank            (stat_bank),
      .stat_length          (stat_length),
      .stat_eviction        (stat_eviction),
      .stat_heavy_bank      (stat_heavy_bank),
      .closed_epoch         (closed_epoch),
      .closed_records       (closed_records),
      .closed_filtered      (closed_filtered),
      .closed_bytes         (closed_bytes),
      .stat_deferred        (stat_deferred),
      .export_start         (export_start),
      .export_bank          (export_bank),
      .export_epoch         (export_epoch),
      .export_generation    (export_generation),
      .export_key_mode      (export_key_mode),
      .export_count_mode    (export_count_mode),
      .export_lambda_log2   (export_lambda_log2),
      .export_records       (export_records),
      .export_filtered      (export_filtered),
      .export_bytes         (export_bytes),
      .export_evictions     (export_evictions),
      .export_done          (export_done),
      .exp_maint_bank       (exp_maint_bank),
      .exp_maint_heavy_rd_en(exp_maint_heavy_rd_en),
      .exp_maint_light_rd_en(exp_maint_light_rd_en),
      .exp_maint_rd_addr    (exp_maint_rd_addr),
      .exp_maint_heavy_wr_en(exp_maint_heavy_wr_en),
      .exp_maint_light_wr_en(exp_maint_light_wr_en),
      .exp_maint_wr_addr    (exp_maint_wr_addr),
      .maint_bank           (maint_bank),
      .maint_all_banks      (maint_all_banks),
      .maint_heavy_rd_en    (maint_heavy_rd_en),
      .maint_light_rd_en    (maint_light_rd_en),
      .maint_rd_addr        (maint_rd_addr),
      .maint_heavy_wr_en    (maint_heavy_wr_en),
      .maint_light_wr_en    (maint_light_wr_en),
      .maint_wr_addr        (maint_wr_addr)
  );

  // ---------------------------------------------------------------------------
  // Export DMA
  // ---------------------------------------------------------------------------
  sre_export #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_export (
      .clk                  (clk),
      .rst_n                (rst_n),
      .export_start         (export_start),
      .export_bank          (export_bank),
      .export_epoch         (export_epoch),
      .export_generation    (export_generation),
      .export_key_mode      (export_key_mode),
      .export_count_mode    (export_count_mode),
      .export_lambda_log2   (export_lambda_log2),
      .export_records       (export_records),
      .export_filtered      (export_filtered),
      .export_bytes         (export_bytes),
      .export_evictions     (export_evictions),
      .export_done          (export_done),
      .export_enable        (export_enable),
      .light_enable         (light_enable),
      .slot_base            (slot_base),
      .slot_stride          (slot_stride),
      .ring_count           (ring_count),
      .comp_base            (comp_base),
      .consumer_index       (consumer_index),
      .ring_reset           (ring_reset),
      .producer_index       (producer_index),
      .export_busy          (export_busy),
      .export_waiting       (export_waiting),
      .exp_maint_bank       (exp_maint_bank),
      .exp_maint_heavy_rd_en(exp_maint_heavy_rd_en),
      .exp_maint_light_rd_en(exp_maint_light_rd_en),
      .exp_maint_rd_addr    (exp_maint_rd_addr),
      .exp_maint_heavy_wr_en(exp_maint_heavy_wr_en),
      .exp_maint_light_wr_en(exp_maint_light_wr_en),
      .exp_maint_wr_addr    (exp_maint_wr_addr),
      .heavy_maint_rd_data  (heavy_maint_rd_data),
      .light_maint_rd_data  (light_maint_rd_data),
      .light_lost0          (light_lost0),
      .light_lost1          (light_lost1),
      .light_rounding       (light_rounding),
      .tally_clear          (tally_clear),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .ev_export_done       (ev_export_done),
      .ev_data_error        (ev_data_error),
      .ev_comp_error        (ev_comp_error),
      .fail_epoch           (fail_epoch),
      .fail_slot            (fail_slot),
      .stat_exported        (stat_exported),
      .stat_dropped         (stat_dropped),
      .stat_export_error    (stat_export_error)
  );

  // ---------------------------------------------------------------------------
  // CSR block
  // ---------------------------------------------------------------------------
  sre_csr #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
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
      .init_done          (init_done),
      .active_bank        (stamp_bank),
      .active_key_mode    (stamp_key_mode),
      .active_count_mode  (stamp_count_mode),
      .active_lambda_log2 (stamp_lambda_log2),
      .active_epoch_length(active_epoch_length),
      .epoch_number       (epoch_number),
      .generation         (generation),
      .swap_pending       (swap_pending),
      .closed_epoch       (closed_epoch),
      .closed_records     (closed_records),
      .closed_filtered    (closed_filtered),
      .closed_bytes       (closed_bytes),
      .export_enable      (export_enable),
      .light_enable       (light_enable),
      .slot_base          (slot_base),
      .slot_stride        (slot_stride),
      .ring_count         (ring_count),
      .comp_base          (comp_base),
      .consumer_index     (consumer_index),
      .ring_reset         (ring_reset),
      .producer_index     (producer_index),
      .export_busy        (export_busy),
      .export_waiting     (export_waiting),
      .ev_export_done     (ev_export_done),
      .ev_data_error      (ev_data_error),
      .ev_comp_error      (ev_comp_error),
      .fail_epoch         (fail_epoch),
      .fail_slot          (fail_slot),
      .stat_record        (stat_record),
      .stat_filtered      (stat_filtered),
      .stat_query         (stat_query),
      .stat_eviction      (stat_eviction),
      .stat_vplus_sat     (stat_vplus_sat),
      .stat_light_sat     (stat_light_sat),
      .stat_deferred      (stat_deferred),
      .stat_exported      (stat_exported),
      .stat_dropped       (stat_dropped),
      .stat_export_error  (stat_export_error),
      .irq                (irq)
  );

endmodule
