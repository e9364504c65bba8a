// =============================================================================
// sre_tcpm_hash_checker.sv : stage timing and hash field checks for hash
// =============================================================================

module sre_tcpm_hash_checker #(
    parameter int CONN_ENTRIES = 4096,
    parameter int TRACK_SLOTS  = 4096
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input logic                            in_tcp,
    input logic                            in_active,
    input logic                            in_v6,
    input logic                            in_dir,
    input logic [                   127:0] in_lo_addr,
    input logic [                    15:0] in_lo_port,
    input logic [                   127:0] in_hi_addr,
    input logic [                    15:0] in_hi_port,
    input logic [                     7:0] in_flags,
    input logic [                    31:0] in_seq,
    input logic [                    31:0] in_ack,
    input logic [                    15:0] in_payload,
    input logic [                    31:0] in_end,
    input logic                            in_data,
    input logic [                    47:0] in_time,
    input logic [                    41:0] in_idle_bound,
    input logic [                    41:0] in_sample_bound,
    input logic                            hs_valid,
    input logic                            hs_tcp,
    input logic                            hs_active,
    input logic                            hs_v6,
    input logic                            hs_dir,
    input logic [                   127:0] hs_lo_addr,
    input logic [                    15:0] hs_lo_port,
    input logic [                   127:0] hs_hi_addr,
    input logic [                    15:0] hs_hi_port,
    input logic [                     7:0] hs_flags,
    input logic [                    31:0] hs_seq,
    input logic [                    31:0] hs_ack,
    input logic [                    15:0] hs_payload,
    input logic [                    31:0] hs_end,
    input logic                            hs_data,
    input logic [                    47:0] hs_time,
    input logic [                    41:0] hs_idle_bound,
    input logic [                    41:0] hs_sample_bound,
    input logic [                    31:0] hs_tag,
    input logic [$clog2(CONN_ENTRIES)-1:0] hs_conn_index,
    input logic [                    13:0] hs_signature,
    input logic [ $clog2(TRACK_SLOTS)-1:0] hs_insert_index,
    input logic [ $clog2(TRACK_SLOTS)-1:0] hs_lookup_index
);

  localparam int CI = $clog2(CONN_ENTRIES);
  localparam int SIG_LSB = 16;
  localparam int SIG_W = 14;
  localparam int FIELDS_W = 1 + 1 + 128 + 16 + 128 + 16 + 8 + 32 + 32 + 16 + 32 + 1 + 48 + 42 + 42;

  logic [           FIELDS_W-1:0] in_fields;
  logic [           FIELDS_W-1:0] hs_fields;
  logic [           FIELDS_W-1:0] fields_d1;
  logic                           valid_d1;
  logic                           tcp_d1;
  logic                           active_d1;

  // tuple, direction and hash of the previous TCP record
  logic                           prev_seen;
  logic [                  288:0] prev_tuple;
  logic                           prev_dir;
  logic [                   31:0] prev_tag;
  logic [                   31:0] prev_end;
  logic [$clog2(TRACK_SLOTS)-1:0] prev_insert_index;
  logic [                  288:0] hs_tuple;
  logic                           same_tuple;

  assign in_fields = {
    in_v6,
    in_dir,
    in_lo_addr,
    in_lo_port,
    in_hi_addr,
    in_hi_port,
    in_flags,
    in_seq,
    in_ack,
    in_payload,
    in_end,
    in_data,
    in_time,
    in_idle_bound,
    in_sample_bound
  };

  assign hs_fields = {
    hs_v6,
    hs_dir,
    hs_lo_addr,
    hs_lo_port,
    hs_hi_addr,
    hs_hi_port,
    hs_flags,
    hs_seq,
    hs_ack,
    hs_payload,
    hs_end,
    hs_data,
    hs_time,
    hs_idle_bound,
    hs_sample_bound
  };

  assign hs_tuple = {hs_v6, hs_hi_port, hs_hi_addr, hs_lo_port, hs_lo_addr};

  // ---------------------------------------------------------------------------
  // One stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_d1  <= 1'b0;
      tcp_d1    <= 1'b0;
      active_d1 <= 1'b0;
    end else begin
      valid_d1  <= in_valid;
      tcp_d1    <= in_tcp;
      active_d1 <= in_active;
    end
    fields_d1 <= in_fields;
  end

  a_controls_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      {hs_valid, hs_tcp, hs_active} == {valid_d1, tcp_d1, active_d1})
  else $error("sre_tcpm_hash: hs valid bits not the in valid bits of the cycle before");

  a_fields_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) hs_valid |-> hs_fields == fields_d1)
  else $error("sre_tcpm_hash: hs fields not the in fields of the cycle before");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({hs_valid, hs_tcp, hs_active}))
  else $error("sre_tcpm_hash: unknown hs valid bit");

  a_hash_known :
  assert property (@(posedge clk) disable iff (!rst_n) hs_tcp |-> !$isunknown(
      {hs_tag, hs_insert_index, hs_lookup_index}
  ))
  else $error("sre_tcpm_hash: unknown hash of a TCP record");

  // ---------------------------------------------------------------------------
  // Hash fields
  // ---------------------------------------------------------------------------
  a_conn_index :
  assert property (@(posedge clk) disable iff (!rst_n) hs_valid |-> hs_conn_index == hs_tag[CI-1:0])
  else $error("sre_tcpm_hash: index %h not the low bits of tag %h", hs_conn_index, hs_tag);

  a_signature :
  assert property (@(posedge clk) disable iff (!rst_n)
      hs_valid |-> hs_signature == hs_tag[SIG_LSB+:SIG_W])
  else $error("sre_tcpm_hash: signature %h not bits 29:16 of tag %h", hs_signature, hs_tag);

  // both slot indices hash the same tag, so equal values give equal slots
  a_slot_same_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      hs_tcp && hs_end == hs_ack |-> hs_insert_index == hs_lookup_index)
  else
    $error("sre_tcpm_hash: end and ack equal, slots %h and %h", hs_insert_index, hs_lookup_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_seen <= 1'b0;
    end else if (hs_tcp) begin
      prev_seen         <= 1'b1;
      prev_tuple        <= hs_tuple;
      prev_dir          <= hs_dir;
      prev_tag          <= hs_tag;
      prev_end          <= hs_end;
      prev_insert_index <= hs_insert_index;
    end
  end

  assign same_tuple = hs_tcp && prev_seen && hs_tuple == prev_tuple;

  a_tag_per_tuple :
  assert property (@(posedge clk) disable iff (!rst_n) same_tuple |-> hs_tag == prev_tag)
  else $error("sre_tcpm_hash: one canonical tuple gave tags %h and %h", prev_tag, hs_tag);

  a_slot_per_tuple :
  assert property (@(posedge clk) disable iff (!rst_n)
      same_tuple && hs_end == prev_end |-> hs_insert_index == prev_insert_index)
  else
    $error(
        "sre_tcpm_hash: one tuple and end gave slots %h and %h", prev_insert_index, hs_insert_index
    );

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_both_directions :
  cover property (@(posedge clk) disable iff (!rst_n) same_tuple && hs_dir != prev_dir);

  c_same_segment_end :
  cover property (@(posedge clk) disable iff (!rst_n) same_tuple && hs_end == prev_end);

  c_end_is_ack :
  cover property (@(posedge clk) disable iff (!rst_n) hs_tcp && hs_end == hs_ack);

  c_v6_active :
  cover property (@(posedge clk) disable iff (!rst_n) hs_active && hs_v6);

  c_v4_active :
  cover property (@(posedge clk) disable iff (!rst_n) hs_active && !hs_v6);

endmodule

bind sre_tcpm_hash sre_tcpm_hash_checker #(
    .CONN_ENTRIES(CONN_ENTRIES),
    .TRACK_SLOTS (TRACK_SLOTS)
) u_sre_tcpm_hash_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_tcp         (in_tcp),
    .in_active      (in_active),
    .in_v6          (in_v6),
    .in_dir         (in_dir),
    .in_lo_addr     (in_lo_addr),
    .in_lo_port     (in_lo_port),
    .in_hi_addr     (in_hi_addr),
    .in_hi_port     (in_hi_port),
    .in_flags       (in_flags),
    .in_seq         (in_seq),
    .in_ack         (in_ack),
    .in_payload     (in_payload),
    .in_end         (in_end),
    .in_data        (in_data),
    .in_time        (in_time),
    .in_idle_bound  (in_idle_bound),
    .in_sample_bound(in_sample_bound),
    .hs_valid       (hs_valid),
    .hs_tcp         (hs_tcp),
    .hs_active      (hs_active),
    .hs_v6          (hs_v6),
    .hs_dir         (hs_dir),
    .hs_lo_addr     (hs_lo_addr),
    .hs_lo_port     (hs_lo_port),
    .hs_hi_addr     (hs_hi_addr),
    .hs_hi_port     (hs_hi_port),
    .hs_flags       (hs_flags),
    .hs_seq         (hs_seq),
    .hs_ack         (hs_ack),
    .hs_payload     (hs_payload),
    .hs_end         (hs_end),
    .hs_data        (hs_data),
    .hs_time        (hs_time),
    .hs_idle_bound  (hs_idle_bound),
    .hs_sample_bound(hs_sample_bound),
    .hs_tag         (hs_tag),
    .hs_conn_index  (hs_conn_index),
    .hs_signature   (hs_signature),
    .hs_insert_index(hs_insert_index),
    .hs_lookup_index(hs_lookup_index)
);
