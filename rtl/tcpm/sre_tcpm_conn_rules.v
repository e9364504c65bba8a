// =============================================================================
// sre_tcpm_conn_rules.v : connection CD stage, record rules and new entry
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_conn_rules (
    input wire                         cd_active,
    input wire                         cd_dir,
    input wire [`SRE_TCPM_FLAGS_W-1:0] cd_flags,
    input wire [  `SRE_TCPM_SEQ_W-1:0] cd_seq,
    input wire [  `SRE_TCPM_SEQ_W-1:0] cd_ack,
    input wire [  `SRE_TCPM_SEQ_W-1:0] cd_end,
    input wire                         cd_data,
    input wire [  `SRE_TCPM_SIG_W-1:0] cd_signature,
    input wire [`SRE_TCPM_STAMP_W-1:0] cd_time,

    // entry as left by every record ahead
    input wire                         cd_view_valid,
    input wire                         cd_view_live,
    input wire                         cd_view_match,
    input wire [2*`SRE_TCPM_DIR_W-1:0] cd_view_dirs,

    output wire                         held_next,
    output wire                         install_next,
    output wire                         replace_next,
    output wire                         untracked_next,
    output wire                         dup_ack_next,
    output wire                         retrans_next,
    output wire                         insert_next,
    output wire                         lookup_next,
    output wire                         sample_ok_next,
    output wire                         write_next,
    output wire [`SRE_TCPM_ENTRY_W-1:0] entry_next
);

  localparam SEQ_W = `SRE_TCPM_SEQ_W;
  localparam ENTRY_W = `SRE_TCPM_ENTRY_W;
  localparam DIR_W = `SRE_TCPM_DIR_W;
  localparam DIR1_OFFSET = `SRE_TCPM_ENT_DIR1_LSB - `SRE_TCPM_ENT_DIR0_LSB;
  localparam END_LSB = `SRE_TCPM_DIR_END_LSB;
  localparam ACK_LSB = `SRE_TCPM_DIR_ACK_LSB;
  localparam KARN_LSB = `SRE_TCPM_DIR_KARN_LSB;
  localparam KARN_BIT = `SRE_TCPM_DIR_KARN_BIT;
  localparam DATA_BIT = `SRE_TCPM_DIR_DATA_BIT;
  localparam ACKED_BIT = `SRE_TCPM_DIR_ACKED_BIT;
  localparam FIN_BIT = `SRE_TCPM_DIR_FIN_BIT;

  // Serial compare a < b from bit 31 of the difference
  function serial_less;
    input [SEQ_W-1:0] left;
    input [SEQ_W-1:0] right;
    reg [SEQ_W-1:0] difference;
    begin
      difference  = left - right;
      serial_less = difference[SEQ_W-1];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Flags and direction fields
  // ---------------------------------------------------------------------------
  wire             flag_fin;
  wire             flag_syn;
  wire             flag_rst;
  wire             flag_ack;
  wire             unused_flags;

  wire [DIR_W-1:0] own_view;
  wire [DIR_W-1:0] other_view;
  wire [SEQ_W-1:0] own_end;
  wire [SEQ_W-1:0] own_ack;
  wire [SEQ_W-1:0] own_karn;
  wire             own_karn_active;
  wire             own_data_seen;
  wire             own_ack_seen;
  wire             own_fin;
  wire [SEQ_W-1:0] other_end;
  wire [SEQ_W-1:0] other_ack;
  wire [SEQ_W-1:0] other_karn;
  wire             other_karn_active;
  wire             other_data_seen;
  wire             other_ack_seen;
  wire             other_fin;

  assign flag_fin = cd_flags[`SRE_TCPM_FLAG_FIN];
  assign flag_syn = cd_flags[`SRE_TCPM_FLAG_SYN];
  assign flag_rst = cd_flags[`SRE_TCPM_FLAG_RST];
  assign flag_ack = cd_flags[`SRE_TCPM_FLAG_ACK];
  assign unused_flags = ^{
    cd_flags[`SRE_TCPM_FLAG_PSH],
    cd_flags[`SRE_TCPM_FLAG_URG],
    cd_flags[`SRE_TCPM_FLAG_ECE],
    cd_flags[`SRE_TCPM_FLAG_CWR]
  };

  assign own_view = cd_dir ? cd_view_dirs[DIR1_OFFSET+:DIR_W] : cd_view_dirs[0+:DIR_W];
  assign other_view = cd_dir ? cd_view_dirs[0+:DIR_W] : cd_view_dirs[DIR1_OFFSET+:DIR_W];

  assign own_end = own_view[END_LSB+:SEQ_W];
  assign own_ack = own_view[ACK_LSB+:SEQ_W];
  assign own_karn = own_view[KARN_LSB+:SEQ_W];
  assign own_karn_active = own_view[KARN_BIT];
  assign own_data_seen = own_view[DATA_BIT];
  assign own_ack_seen = own_view[ACKED_BIT];
  assign own_fin = own_view[FIN_BIT];

  assign other_end = other_view[END_LSB+:SEQ_W];
  assign other_ack = other_view[ACK_LSB+:SEQ_W];
  assign other_karn = other_view[KARN_LSB+:SEQ_W];
  assign other_karn_active = other_view[KARN_BIT];
  assign other_data_seen = other_view[DATA_BIT];
  assign other_ack_seen = other_view[ACKED_BIT];
  assign other_fin = other_view[FIN_BIT];

  // ---------------------------------------------------------------------------
  // Serial compares
  // ---------------------------------------------------------------------------
  wire seq_below_end;
  wire end_beyond_end;
  wire ack_beyond_acked;
  wire ack_equal_acked;
  wire ack_beyond_karn;
  wire ack_below_karn;
  wire repeat_syn;

  assign seq_below_end = serial_less(cd_seq, own_end);
  assign end_beyond_end = serial_less(own_end, cd_end);
  assign ack_beyond_acked = serial_less(other_ack, cd_ack);
  assign ack_equal_acked = (cd_ack == other_ack);
  assign ack_beyond_karn = serial_less(other_karn, cd_ack);
  assign ack_below_karn = serial_less(cd_ack, other_karn);
  assign repeat_syn = own_data_seen && (cd_end == own_end);

  // ---------------------------------------------------------------------------
  // Lookup outcome
  // ---------------------------------------------------------------------------
  wire holds;
  wire closed;
  wire outcome_rst;
  wire outcome_restart;
  wire outcome_held;
  wire outcome_install;
  wire outcome_untracked;
  wire tracked;

  assign holds = cd_view_live && cd_view_match;
  assign closed = cd_view_dirs[FIN_BIT] && cd_view_dirs[DIR1_OFFSET+FIN_BIT];

  assign outcome_rst = cd_active && holds && flag_rst;
  assign outcome_restart = cd_active && holds && !flag_rst && flag_syn && !flag_ack && !repeat_syn;
  assign outcome_held = cd_active && holds && !flag_rst && !outcome_restart;
  assign outcome_install = cd_active && !holds && !flag_rst && (!cd_view_live || closed);
  assign outcome_untracked = cd_active && !holds && cd_view_live && !outcome_install;

  // Held, restart and install in one term without the restart compare, which
  // keeps the write flag and the successor select short
  assign tracked = cd_active && !flag_rst && (holds || !cd_view_live || closed);

  // ---------------------------------------------------------------------------
  // Data, acknowledgment and close
  // ---------------------------------------------------------------------------
  // A restart or install works on a fresh entry, so every field of the view is
  // taken as zero unless the outcome is held.
  wire retrans;
  wire timed;
  wire advance;
  wire karn_reached;

  assign retrans = outcome_held && cd_data && own_data_seen && seq_below_end;
  assign timed = tracked && cd_data && !retrans;
  assign advance = flag_ack && (!(outcome_held && other_ack_seen) || ack_beyond_acked);
  assign karn_reached = flag_ack && !ack_below_karn;

  wire [SEQ_W-1:0] own_end_next;
  wire [SEQ_W-1:0] own_ack_next;
  wire [SEQ_W-1:0] own_karn_next;
  wire             own_karn_active_next;
  wire             own_data_seen_next;
  wire             own_ack_seen_next;
  wire             own_fin_next;
  wire [SEQ_W-1:0] other_end_next;
  wire [SEQ_W-1:0] other_ack_next;
  wire [SEQ_W-1:0] other_karn_next;
  wire             other_karn_active_next;
  wire             other_data_seen_next;
  wire             other_ack_seen_next;
  wire             other_fin_next;

  assign own_end_next = (timed || (retrans && end_beyond_end)) ? cd_end :
      {SEQ_W{outcome_held}} & own_end;
  assign own_ack_next = {SEQ_W{outcome_held}} & own_ack;
  assign own_karn_next = retrans ? own_end : {SEQ_W{outcome_held}} & own_karn;
  assign own_karn_active_next = retrans || (outcome_held && own_karn_active);
  assign own_data_seen_next = timed || (outcome_held && own_data_seen);
  assign own_ack_seen_next = outcome_held && own_ack_seen;
  assign own_fin_next = flag_fin || (outcome_held && own_fin);

  assign other_end_next = {SEQ_W{outcome_held}} & other_end;
  assign other_ack_next = advance ? cd_ack : {SEQ_W{outcome_held}} & other_ack;
  assign other_karn_next = {SEQ_W{outcome_held}} & other_karn;
  assign other_karn_active_next = outcome_held && other_karn_active && !karn_reached;
  assign other_data_seen_next = outcome_held && other_data_seen;
  assign other_ack_seen_next = flag_ack || (outcome_held && other_ack_seen);
  assign other_fin_next = outcome_held && other_fin;

  // ---------------------------------------------------------------------------
  // New entry
  // ---------------------------------------------------------------------------
  wire [  DIR_W-1:0] own_next;
  wire [  DIR_W-1:0] other_next;
  wire [ENTRY_W-1:0] tracked_word;

  assign own_next[END_LSB+:SEQ_W] = own_end_next;
  assign own_next[ACK_LSB+:SEQ_W] = own_ack_next;
  assign own_next[KARN_LSB+:SEQ_W] = own_karn_next;
  assign own_next[KARN_BIT] = own_karn_active_next;
  assign own_next[DATA_BIT] = own_data_seen_next;
  assign own_next[ACKED_BIT] = own_ack_seen_next;
  assign own_next[FIN_BIT] = own_fin_next;

  assign other_next[END_LSB+:SEQ_W] = other_end_next;
  assign other_next[ACK_LSB+:SEQ_W] = other_ack_next;
  assign other_next[KARN_LSB+:SEQ_W] = other_karn_next;
  assign other_next[KARN_BIT] = other_karn_active_next;
  assign other_next[DATA_BIT] = other_data_seen_next;
  assign other_next[ACKED_BIT] = other_ack_seen_next;
  assign other_next[FIN_BIT] = other_fin_next;

  assign tracked_word[`SRE_TCPM_ENT_VALID_BIT] = 1'b1;
  assign tracked_word[`SRE_TCPM_ENT_SIG_LSB+:`SRE_TCPM_SIG_W] = cd_signature;
  assign tracked_word[`SRE_TCPM_ENT_TIME_LSB+:`SRE_TCPM_STAMP_W] = cd_time;
  assign tracked_word[`SRE_TCPM_ENT_DIR0_LSB+:DIR_W] = cd_dir ? other_next : own_next;
  assign tracked_word[`SRE_TCPM_ENT_DIR1_LSB+:DIR_W] = cd_dir ? own_next : other_next;

  // An RST clears the entry, and untracked or ignored records write nothing
  assign entry_next = tracked ? tracked_word : {ENTRY_W{1'b0}};
  assign write_next = outcome_rst || tracked;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  assign held_next = outcome_rst || outcome_restart || outcome_held;
  assign install_next = outcome_install;
  assign replace_next = outcome_restart || (outcome_install && cd_view_valid);
  assign untracked_next = outcome_untracked;
  assign dup_ack_next = outcome_held && flag_ack && other_ack_seen && !ack_beyond_acked &&
      ack_equal_acked && !cd_data;
  assign retrans_next = retrans;
  assign insert_next = timed;
  assign lookup_next = tracked && flag_ack;
  assign sample_ok_next = outcome_held && flag_ack && (!other_karn_active || ack_beyond_karn);

endmodule
