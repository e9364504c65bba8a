// =============================================================================
// sre_tcpm_hash.v : connection hash, index, signature and slot indices
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_hash #(
    parameter CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES,
    parameter TRACK_SLOTS  = `SRE_TCPM_TRACK_SLOTS
) (
    input wire clk,
    input wire rst_n,

    input wire                           in_valid,
    input wire                           in_tcp,
    input wire                           in_active,
    input wire                           in_v6,
    input wire                           in_dir,
    input wire [        `SRE_ADDR_W-1:0] in_lo_addr,
    input wire [        `SRE_PORT_W-1:0] in_lo_port,
    input wire [        `SRE_ADDR_W-1:0] in_hi_addr,
    input wire [        `SRE_PORT_W-1:0] in_hi_port,
    input wire [  `SRE_TCPM_FLAGS_W-1:0] in_flags,
    input wire [    `SRE_TCPM_SEQ_W-1:0] in_seq,
    input wire [    `SRE_TCPM_SEQ_W-1:0] in_ack,
    input wire [`SRE_TCPM_PAYLOAD_W-1:0] in_payload,
    input wire [    `SRE_TCPM_SEQ_W-1:0] in_end,
    input wire                           in_data,
    input wire [   `SRE_TCPM_TIME_W-1:0] in_time,
    input wire [  `SRE_TCPM_BOUND_W-1:0] in_idle_bound,
    input wire [  `SRE_TCPM_BOUND_W-1:0] in_sample_bound,

    output wire                           hs_valid,
    output wire                           hs_tcp,
    output wire                           hs_active,
    output wire                           hs_v6,
    output wire                           hs_dir,
    output wire [        `SRE_ADDR_W-1:0] hs_lo_addr,
    output wire [        `SRE_PORT_W-1:0] hs_lo_port,
    output wire [        `SRE_ADDR_W-1:0] hs_hi_addr,
    output wire [        `SRE_PORT_W-1:0] hs_hi_port,
    output wire [  `SRE_TCPM_FLAGS_W-1:0] hs_flags,
    output wire [    `SRE_TCPM_SEQ_W-1:0] hs_seq,
    output wire [    `SRE_TCPM_SEQ_W-1:0] hs_ack,
    output wire [`SRE_TCPM_PAYLOAD_W-1:0] hs_payload,
    output wire [    `SRE_TCPM_SEQ_W-1:0] hs_end,
    output wire                           hs_data,
    output wire [   `SRE_TCPM_TIME_W-1:0] hs_time,
    output wire [  `SRE_TCPM_BOUND_W-1:0] hs_idle_bound,
    output wire [  `SRE_TCPM_BOUND_W-1:0] hs_sample_bound,

    output wire [    `SRE_TCPM_HASH_W-1:0] hs_tag,
    output wire [$clog2(CONN_ENTRIES)-1:0] hs_conn_index,
    output wire [     `SRE_TCPM_SIG_W-1:0] hs_signature,
    output wire [ $clog2(TRACK_SLOTS)-1:0] hs_insert_index,
    output wire [ $clog2(TRACK_SLOTS)-1:0] hs_lookup_index
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam CI = $clog2(CONN_ENTRIES);
  localparam SI = $clog2(TRACK_SLOTS);
  localparam SIZE_MIN = 1 << `SRE_TCPM_SIZE_LOG2_MIN;
  localparam SIZE_MAX = 1 << `SRE_TCPM_SIZE_LOG2_MAX;
  localparam CONN_SIZE_OK = (CONN_ENTRIES >= SIZE_MIN) && (CONN_ENTRIES <= SIZE_MAX) &&
                            (CONN_ENTRIES == (1 << CI));
  localparam TRACK_SIZE_OK = (TRACK_SLOTS >= SIZE_MIN) && (TRACK_SLOTS <= SIZE_MAX) &&
                             (TRACK_SLOTS == (1 << SI));

  // the slot hash input is {value, H}, with H in the low half
  localparam SLOT_VALUE_LSB = `SRE_TCPM_HASH_W;

  `include "sre_tcpm_h3.vh"

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  generate
    if (!CONN_SIZE_OK) begin : g_conn_entries_check
      sre_tcpm_conn_entries_not_supported u_conn_entries_not_supported ();
    end
    if (!TRACK_SIZE_OK) begin : g_track_slots_check
      sre_tcpm_track_slots_not_supported u_track_slots_not_supported ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Column masks
  // ---------------------------------------------------------------------------
  // Hash bit b of a vector is the parity of the vector ANDed with bit b of
  // every column.
  function [`SRE_TCPM_TUPLE_W-1:0] conn_mask;
    input integer position;
    reg     [`SRE_TCPM_TUPLE_W-1:0] mask;
    integer                         column;
    begin
      for (column = 0; column < `SRE_TCPM_TUPLE_W; column = column + 1) begin
        mask[column] = H3_CONN_COLUMNS[column*`SRE_TCPM_HASH_W+position];
      end
      conn_mask = mask;
    end
  endfunction

  function [`SRE_TCPM_SEQ_W-1:0] slot_value_mask;
    input integer position;
    reg     [`SRE_TCPM_SEQ_W-1:0] mask;
    integer                       column;
    begin
      for (column = 0; column < `SRE_TCPM_SEQ_W; column = column + 1) begin
        mask[column] = H3_SLOT_COLUMNS[(SLOT_VALUE_LSB+column)*`SRE_TCPM_SLOT_HASH_W+position];
      end
      slot_value_mask = mask;
    end
  endfunction

  // H is linear in the tuple, so the H half of a slot hash folds into one
  // mask over the tuple. The slot indices then need no wait for H.
  function [`SRE_TCPM_TUPLE_W-1:0] slot_tuple_mask;
    input integer position;
    reg     [ `SRE_TCPM_HASH_W-1:0] tag_mask;
    reg     [`SRE_TCPM_TUPLE_W-1:0] mask;
    integer                         column;
    begin
      for (column = 0; column < `SRE_TCPM_HASH_W; column = column + 1) begin
        tag_mask[column] = H3_SLOT_COLUMNS[column*`SRE_TCPM_SLOT_HASH_W+position];
      end
      for (column = 0; column < `SRE_TCPM_TUPLE_W; column = column + 1) begin
        mask[column] = ^(H3_CONN_COLUMNS[column*`SRE_TCPM_HASH_W+:`SRE_TCPM_HASH_W] & tag_mask);
      end
      slot_tuple_mask = mask;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  reg                            hs_valid_reg;
  reg                            hs_tcp_reg;
  reg                            hs_active_reg;
  reg                            hs_v6_reg;
  reg                            hs_dir_reg;
  reg  [        `SRE_ADDR_W-1:0] hs_lo_addr_reg;
  reg  [        `SRE_PORT_W-1:0] hs_lo_port_reg;
  reg  [        `SRE_ADDR_W-1:0] hs_hi_addr_reg;
  reg  [        `SRE_PORT_W-1:0] hs_hi_port_reg;
  reg  [  `SRE_TCPM_FLAGS_W-1:0] hs_flags_reg;
  reg  [    `SRE_TCPM_SEQ_W-1:0] hs_seq_reg;
  reg  [    `SRE_TCPM_SEQ_W-1:0] hs_ack_reg;
  reg  [`SRE_TCPM_PAYLOAD_W-1:0] hs_payload_reg;
  reg  [    `SRE_TCPM_SEQ_W-1:0] hs_end_reg;
  reg                            hs_data_reg;
  reg  [   `SRE_TCPM_TIME_W-1:0] hs_time_reg;
  reg  [  `SRE_TCPM_BOUND_W-1:0] hs_idle_bound_reg;
  reg  [  `SRE_TCPM_BOUND_W-1:0] hs_sample_bound_reg;
  reg  [   `SRE_TCPM_HASH_W-1:0] hs_tag_reg;
  reg  [                 SI-1:0] hs_insert_index_reg;
  reg  [                 SI-1:0] hs_lookup_index_reg;

  wire [  `SRE_TCPM_TUPLE_W-1:0] tuple;
  wire [   `SRE_TCPM_HASH_W-1:0] conn_hash;
  wire [                 SI-1:0] insert_hash;
  wire [                 SI-1:0] lookup_hash;

  // ---------------------------------------------------------------------------
  // Connection hash
  // ---------------------------------------------------------------------------
  assign tuple = {in_v6, in_hi_port, in_hi_addr, in_lo_port, in_lo_addr};

  genvar hash_bit;
  generate
    for (hash_bit = 0; hash_bit < `SRE_TCPM_HASH_W; hash_bit = hash_bit + 1) begin : g_conn_bit
      localparam [`SRE_TCPM_TUPLE_W-1:0] MASK = conn_mask(hash_bit);

      assign conn_hash[hash_bit] = ^(tuple & MASK);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Slot hashes
  // ---------------------------------------------------------------------------
  genvar slot_bit;
  generate
    for (slot_bit = 0; slot_bit < SI; slot_bit = slot_bit + 1) begin : g_slot_bit
      localparam [`SRE_TCPM_SEQ_W-1:0] VALUE_MASK = slot_value_mask(slot_bit);
      localparam [`SRE_TCPM_TUPLE_W-1:0] TUPLE_MASK = slot_tuple_mask(slot_bit);

      wire tag_part;

      assign tag_part = ^(tuple & TUPLE_MASK);
      assign insert_hash[slot_bit] = tag_part ^ (^(in_end & VALUE_MASK));
      assign lookup_hash[slot_bit] = tag_part ^ (^(in_ack & VALUE_MASK));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // HS registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      hs_valid_reg  <= 1'b0;
      hs_tcp_reg    <= 1'b0;
      hs_active_reg <= 1'b0;
    end else begin
      hs_valid_reg  <= in_valid;
      hs_tcp_reg    <= in_tcp;
      hs_active_reg <= in_active;
    end
  end

  always @(posedge clk) begin
    hs_v6_reg           <= in_v6;
    hs_dir_reg          <= in_dir;
    hs_lo_addr_reg      <= in_lo_addr;
    hs_lo_port_reg      <= in_lo_port;
    hs_hi_addr_reg      <= in_hi_addr;
    hs_hi_port_reg      <= in_hi_port;
    hs_flags_reg        <= in_flags;
    hs_seq_reg          <= in_seq;
    hs_ack_reg          <= in_ack;
    hs_payload_reg      <= in_payload;
    hs_end_reg          <= in_end;
    hs_data_reg         <= in_data;
    hs_time_reg         <= in_time;
    hs_idle_bound_reg   <= in_idle_bound;
    hs_sample_bound_reg <= in_sample_bound;
    hs_tag_reg          <= conn_hash;
    hs_insert_index_reg <= insert_hash;
    hs_lookup_index_reg <= lookup_hash;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign hs_valid        = hs_valid_reg;
  assign hs_tcp          = hs_tcp_reg;
  assign hs_active       = hs_active_reg;
  assign hs_v6           = hs_v6_reg;
  assign hs_dir          = hs_dir_reg;
  assign hs_lo_addr      = hs_lo_addr_reg;
  assign hs_lo_port      = hs_lo_port_reg;
  assign hs_hi_addr      = hs_hi_addr_reg;
  assign hs_hi_port      = hs_hi_port_reg;
  assign hs_flags        = hs_flags_reg;
  assign hs_seq          = hs_seq_reg;
  assign hs_ack          = hs_ack_reg;
  assign hs_payload      = hs_payload_reg;
  assign hs_end          = hs_end_reg;
  assign hs_data         = hs_data_reg;
  assign hs_time         = hs_time_reg;
  assign hs_idle_bound   = hs_idle_bound_reg;
  assign hs_sample_bound = hs_sample_bound_reg;
  assign hs_tag          = hs_tag_reg;
  assign hs_conn_index   = hs_tag_reg[CI-1:0];
  assign hs_signature    = hs_tag_reg[`SRE_TCPM_SIG_LSB+:`SRE_TCPM_SIG_W];
  assign hs_insert_index = hs_insert_index_reg;
  assign hs_lookup_index = hs_lookup_index_reg;

endmodule
