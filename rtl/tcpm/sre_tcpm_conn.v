// =============================================================================
// sre_tcpm_conn.v : connection table pipeline, TR to CW
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_conn #(
    parameter CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES
) (
    input wire clk,
    input wire rst_n,

    // record at HS
    input wire                            hs_active,
    input wire [$clog2(CONN_ENTRIES)-1:0] hs_conn_index,
    input wire [     `SRE_TCPM_SIG_W-1:0] hs_signature,
    input wire                            hs_dir,
    input wire [   `SRE_TCPM_FLAGS_W-1:0] hs_flags,
    input wire [     `SRE_TCPM_SEQ_W-1:0] hs_seq,
    input wire [     `SRE_TCPM_SEQ_W-1:0] hs_ack,
    input wire [     `SRE_TCPM_SEQ_W-1:0] hs_end,
    input wire                            hs_data,
    input wire [   `SRE_TCPM_STAMP_W-1:0] hs_time,
    input wire [   `SRE_TCPM_BOUND_W-1:0] hs_idle_bound,

    // decision at CW
    output wire cd_valid,
    output wire cd_held,
    output wire cd_install,
    output wire cd_replace,
    output wire cd_untracked,
    output wire cd_dup_ack,
    output wire cd_retrans,
    output wire cd_insert,
    output wire cd_lookup,
    output wire cd_sample_ok,

    output wire conn_init_done
);

  localparam INDEX_W = $clog2(CONN_ENTRIES);
  localparam ENTRY_W = `SRE_TCPM_ENTRY_W;
  localparam DIRS_W = 2 * `SRE_TCPM_DIR_W;
  localparam DIRS_LSB = `SRE_TCPM_ENT_DIR0_LSB;
  localparam SIG_W = `SRE_TCPM_SIG_W;
  localparam SIG_LSB = `SRE_TCPM_ENT_SIG_LSB;
  localparam VALID_BIT = `SRE_TCPM_ENT_VALID_BIT;
  localparam FLAGS_W = `SRE_TCPM_FLAGS_W;
  localparam SEQ_W = `SRE_TCPM_SEQ_W;
  localparam STAMP_W = `SRE_TCPM_STAMP_W;
  localparam BOUND_W = `SRE_TCPM_BOUND_W;
  localparam MARGIN_W = BOUND_W + 2;
  localparam OLDEST_AGE = 4;
  localparam [INDEX_W-1:0] LAST_INDEX = {INDEX_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  localparam SIZE_SUPPORTED = (CONN_ENTRIES == (1 << INDEX_W)) &&
      (INDEX_W >= `SRE_TCPM_SIZE_LOG2_MIN) && (INDEX_W <= `SRE_TCPM_SIZE_LOG2_MAX);

  generate
    if (!SIZE_SUPPORTED) begin : g_unsupported_size
      sre_tcpm_conn_entries_not_supported u_size_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  // TM
  reg                 tm_active_reg;
  reg  [ INDEX_W-1:0] tm_index_reg;
  reg  [   SIG_W-1:0] tm_signature_reg;
  reg                 tm_dir_reg;
  reg  [ FLAGS_W-1:0] tm_flags_reg;
  reg  [   SEQ_W-1:0] tm_seq_reg;
  reg  [   SEQ_W-1:0] tm_ack_reg;
  reg  [   SEQ_W-1:0] tm_end_reg;
  reg                 tm_data_reg;
  reg  [ STAMP_W-1:0] tm_time_reg;
  reg  [ BOUND_W-1:0] tm_idle_bound_reg;

  // TF
  reg                 tf_active_reg;
  reg  [ INDEX_W-1:0] tf_index_reg;
  reg  [   SIG_W-1:0] tf_signature_reg;
  reg                 tf_dir_reg;
  reg  [ FLAGS_W-1:0] tf_flags_reg;
  reg  [   SEQ_W-1:0] tf_seq_reg;
  reg  [   SEQ_W-1:0] tf_ack_reg;
  reg  [   SEQ_W-1:0] tf_end_reg;
  reg                 tf_data_reg;
  reg  [ STAMP_W-1:0] tf_time_reg;
  reg  [MARGIN_W-1:0] tf_idle_base_reg;
  reg  [OLDEST_AGE:1] tf_within_reg;
  reg                 tf_hit_lead_reg;
  reg                 tf_hit_cw_reg;
  reg                 tf_hit_win1_reg;
  reg                 tf_hit_win2_reg;

  // CD
  reg                 cd_active_reg;
  reg  [ INDEX_W-1:0] cd_index_reg;
  reg  [   SIG_W-1:0] cd_signature_reg;
  reg                 cd_dir_reg;
  reg  [ FLAGS_W-1:0] cd_flags_reg;
  reg  [   SEQ_W-1:0] cd_seq_reg;
  reg  [   SEQ_W-1:0] cd_ack_reg;
  reg  [   SEQ_W-1:0] cd_end_reg;
  reg                 cd_data_reg;
  reg  [ STAMP_W-1:0] cd_time_reg;
  reg                 cd_view_valid_reg;
  reg                 cd_view_live_reg;
  reg                 cd_view_match_reg;
  reg  [  DIRS_W-1:0] cd_view_dirs_reg;

  // CW, the youngest window entry, and its outputs
  reg                 cw_valid_reg;
  reg                 cw_held_reg;
  reg                 cw_install_reg;
  reg                 cw_replace_reg;
  reg                 cw_untracked_reg;
  reg                 cw_dup_ack_reg;
  reg                 cw_retrans_reg;
  reg                 cw_insert_reg;
  reg                 cw_lookup_reg;
  reg                 cw_sample_ok_reg;
  reg                 cw_write_reg;
  reg  [ INDEX_W-1:0] cw_index_reg;
  reg  [ ENTRY_W-1:0] cw_entry_reg;

  // older window entries
  reg                 win1_write_reg;
  reg  [ INDEX_W-1:0] win1_index_reg;
  reg  [ ENTRY_W-1:0] win1_entry_reg;
  reg                 win2_write_reg;
  reg  [ ENTRY_W-1:0] win2_entry_reg;

  // ---------------------------------------------------------------------------
  // Connection table
  // ---------------------------------------------------------------------------
  wire                table_wr_en;
  wire [ INDEX_W-1:0] table_wr_addr;
  wire [ ENTRY_W-1:0] table_wr_data;
  wire [ ENTRY_W-1:0] table_rd_data;

  assign table_wr_en   = cw_write_reg;
  assign table_wr_addr = cw_index_reg;
  assign table_wr_data = cw_entry_reg;

  sre_ram_1r1w #(
      .DEPTH(CONN_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (hs_active),
      .rd_addr(hs_conn_index),
      .rd_data(table_rd_data),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_data)
  );

  // ---------------------------------------------------------------------------
  // TM registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      tm_active_reg <= 1'b0;
    end else begin
      tm_active_reg <= hs_active;
    end
  end

  always @(posedge clk) begin
    tm_index_reg      <= hs_conn_index;
    tm_signature_reg  <= hs_signature;
    tm_dir_reg        <= hs_dir;
    tm_flags_reg      <= hs_flags;
    tm_seq_reg        <= hs_seq;
    tm_ack_reg        <= hs_ack;
    tm_end_reg        <= hs_end;
    tm_data_reg       <= hs_data;
    tm_time_reg       <= hs_time;
    tm_idle_bound_reg <= hs_idle_bound;
  end

  // ---------------------------------------------------------------------------
  // TM stage
  // ---------------------------------------------------------------------------
  // The RAM word is live when its age (t - last) mod 2^41 is below the bound.
  // The time minus the bound is formed here, so that TF needs one subtract
  // against the stored time and a wrap compare beside it.
  wire [MARGIN_W-1:0] tm_idle_base;
  wire [OLDEST_AGE:1] tm_within;

  assign tm_idle_base = {3'b000, tm_time_reg} - {2'b00, tm_idle_bound_reg};

  // A forwarded entry was written by the record exactly that many cycles ahead
  genvar age;
  generate
    for (age = 1; age <= OLDEST_AGE; age = age + 1) begin : g_within
      localparam [BOUND_W-1:0] AGE_VALUE = age;

      assign tm_within[age] = tm_idle_bound_reg > AGE_VALUE;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // TF registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      tf_active_reg <= 1'b0;
    end else begin
      tf_active_reg <= tm_active_reg;
    end
  end

  // The index compares are made one stage early against the records that
  // will sit at CD, CW and in the window when this record is at TF.
  always @(posedge clk) begin
    tf_index_reg     <= tm_index_reg;
    tf_signature_reg <= tm_signature_reg;
    tf_dir_reg       <= tm_dir_reg;
    tf_flags_reg     <= tm_flags_reg;
    tf_seq_reg       <= tm_seq_reg;
    tf_ack_reg       <= tm_ack_reg;
    tf_end_reg       <= tm_end_reg;
    tf_data_reg      <= tm_data_reg;
    tf_time_reg      <= tm_time_reg;
    tf_idle_base_reg <= tm_idle_base;
    tf_within_reg    <= tm_within;
    tf_hit_lead_reg  <= (tm_index_reg == tf_index_reg);
    tf_hit_cw_reg    <= (tm_index_reg == cd_index_reg);
    tf_hit_win1_reg  <= (tm_index_reg == cw_index_reg);
    tf_hit_win2_reg  <= (tm_index_reg == win1_index_reg);
  end

  // ---------------------------------------------------------------------------
  // TF stage
  // ---------------------------------------------------------------------------
  wire [ STAMP_W-1:0] ram_last;
  wire [MARGIN_W-1:0] ram_margin;
  wire                ram_wrap;
  wire                ram_live;

  assign ram_last = table_rd_data[`SRE_TCPM_ENT_TIME_LSB+:STAMP_W];
  assign ram_margin = tf_idle_base_reg - {3'b000, ram_last};
  assign ram_wrap = tf_time_reg < ram_last;

  // The margin leaves out the 2^41 that a wrapped age carries, so a wrapped
  // age is live only when the margin is below -2^41.
  assign ram_live = table_rd_data[VALID_BIT] && ram_margin[MARGIN_W-1] &&
      !(ram_wrap && ram_margin[MARGIN_W-2] && ram_margin[MARGIN_W-3]);

  // Window forwarding, youngest first. The same-edge read of the record four
  // ahead returns undefined data, which the oldest entry replaces.
  wire               from_cw;
  wire               from_win1;
  wire               from_win2;
  wire [ENTRY_W-1:0] fetch_word;
  wire               fetch_live;
  wire               fetch_match;

  assign from_cw = tf_hit_cw_reg && cw_write_reg;
  assign from_win1 = tf_hit_win1_reg && win1_write_reg;
  assign from_win2 = tf_hit_win2_reg && win2_write_reg;

  assign fetch_word = from_cw ? cw_entry_reg : from_win1 ? win1_entry_reg :
      from_win2 ? win2_entry_reg : table_rd_data;
  assign fetch_live = from_cw ? (cw_entry_reg[VALID_BIT] && tf_within_reg[2]) :
      from_win1 ? (win1_entry_reg[VALID_BIT] && tf_within_reg[3]) :
      from_win2 ? (win2_entry_reg[VALID_BIT] && tf_within_reg[4]) : ram_live;
  assign fetch_match = (fetch_word[SIG_LSB+:SIG_W] == tf_signature_reg);

  // Successor view. The record at CD writes in the next cycle, too late for
  // the window, so its new entry is taken straight from the rules. After an
  // RST the signature compare is meaningless, but the entry is not valid.
  wire               lead_write;
  wire [ENTRY_W-1:0] lead_entry;
  wire               from_lead;
  wire               unused_fetch_time;

  assign from_lead = tf_hit_lead_reg && lead_write;
  assign unused_fetch_time = ^fetch_word[`SRE_TCPM_ENT_TIME_LSB+:STAMP_W];

  // ---------------------------------------------------------------------------
  // CD registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cd_active_reg <= 1'b0;
    end else begin
      cd_active_reg <= tf_active_reg;
    end
  end

  always @(posedge clk) begin
    cd_index_reg      <= tf_index_reg;
    cd_signature_reg  <= tf_signature_reg;
    cd_dir_reg        <= tf_dir_reg;
    cd_flags_reg      <= tf_flags_reg;
    cd_seq_reg        <= tf_seq_reg;
    cd_ack_reg        <= tf_ack_reg;
    cd_end_reg        <= tf_end_reg;
    cd_data_reg       <= tf_data_reg;
    cd_time_reg       <= tf_time_reg;
    cd_view_valid_reg <= from_lead ? lead_entry[VALID_BIT] : fetch_word[VALID_BIT];
    cd_view_live_reg  <= from_lead ? (lead_entry[VALID_BIT] && tf_within_reg[1]) : fetch_live;
    cd_view_match_reg <= from_lead ? (cd_signature_reg == tf_signature_reg) : fetch_match;
    cd_view_dirs_reg  <= from_lead ? lead_entry[DIRS_LSB+:DIRS_W] : fetch_word[DIRS_LSB+:DIRS_W];
  end

  // ---------------------------------------------------------------------------
  // CD stage
  // ---------------------------------------------------------------------------
  wire held_next;
  wire install_next;
  wire replace_next;
  wire untracked_next;
  wire dup_ack_next;
  wire retrans_next;
  wire insert_next;
  wire lookup_next;
  wire sample_ok_next;

  sre_tcpm_conn_rules u_rules (
      .cd_active     (cd_active_reg),
      .cd_dir        (cd_dir_reg),
      .cd_flags      (cd_flags_reg),
      .cd_seq        (cd_seq_reg),
      .cd_ack        (cd_ack_reg),
      .cd_end        (cd_end_reg),
      .cd_data       (cd_data_reg),
      .cd_signature  (cd_signature_reg),
      .cd_time       (cd_time_reg),
      .cd_view_valid (cd_view_valid_reg),
      .cd_view_live  (cd_view_live_reg),
      .cd_view_match (cd_view_match_reg),
      .cd_view_dirs  (cd_view_dirs_reg),
      .held_next     (held_next),
      .install_next  (install_next),
      .replace_next  (replace_next),
      .untracked_next(untracked_next),
      .dup_ack_next  (dup_ack_next),
      .retrans_next  (retrans_next),
      .insert_next   (insert_next),
      .lookup_next   (lookup_next),
      .sample_ok_next(sample_ok_next),
      .write_next    (lead_write),
      .entry_next    (lead_entry)
  );

  // ---------------------------------------------------------------------------
  // CW registers, write window and initialization
  // ---------------------------------------------------------------------------
  // The init pass writes word i in cycle i through the CW write registers, so
  // every table write pin is driven straight from a flop. The entry register
  // is reset, and stays zero during the pass because no record reaches CD.
  reg  init_busy_reg;
  reg  init_done_reg;
  wire init_last;

  assign init_last = init_busy_reg && (cw_index_reg == LAST_INDEX);

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg    <= 1'b1;
      init_done_reg    <= 1'b0;
      cw_valid_reg     <= 1'b0;
      cw_held_reg      <= 1'b0;
      cw_install_reg   <= 1'b0;
      cw_replace_reg   <= 1'b0;
      cw_untracked_reg <= 1'b0;
      cw_dup_ack_reg   <= 1'b0;
      cw_retrans_reg   <= 1'b0;
      cw_insert_reg    <= 1'b0;
      cw_lookup_reg    <= 1'b0;
      cw_sample_ok_reg <= 1'b0;
      cw_write_reg     <= 1'b1;
      cw_index_reg     <= {INDEX_W{1'b0}};
      cw_entry_reg     <= {ENTRY_W{1'b0}};
      win1_write_reg   <= 1'b0;
      win2_write_reg   <= 1'b0;
    end else begin
      init_busy_reg    <= init_busy_reg && !init_last;
      init_done_reg    <= init_done_reg || init_last;
      cw_valid_reg     <= cd_active_reg;
      cw_held_reg      <= held_next;
      cw_install_reg   <= install_next;
      cw_replace_reg   <= replace_next;
      cw_untracked_reg <= untracked_next;
      cw_dup_ack_reg   <= dup_ack_next;
      cw_retrans_reg   <= retrans_next;
      cw_insert_reg    <= insert_next;
      cw_lookup_reg    <= lookup_next;
      cw_sample_ok_reg <= sample_ok_next;
      cw_write_reg     <= (init_busy_reg && !init_last) || lead_write;
      cw_index_reg     <= init_busy_reg ? cw_index_reg + 1'b1 : cd_index_reg;
      cw_entry_reg     <= lead_entry;
      win1_write_reg   <= cw_write_reg;
      win2_write_reg   <= win1_write_reg;
    end
  end

  always @(posedge clk) begin
    win1_index_reg <= cw_index_reg;
    win1_entry_reg <= cw_entry_reg;
    win2_entry_reg <= win1_entry_reg;
  end

  assign conn_init_done = init_done_reg;

  assign cd_valid       = cw_valid_reg;
  assign cd_held        = cw_held_reg;
  assign cd_install     = cw_install_reg;
  assign cd_replace     = cw_replace_reg;
  assign cd_untracked   = cw_untracked_reg;
  assign cd_dup_ack     = cw_dup_ack_reg;
  assign cd_retrans     = cw_retrans_reg;
  assign cd_insert      = cw_insert_reg;
  assign cd_lookup      = cw_lookup_reg;
  assign cd_sample_ok   = cw_sample_ok_reg;

endmodule
