// =============================================================================
// sre_tcpm_conn_checker.sv : outcome, init and forwarding checks for sre_tcpm_conn
// =============================================================================

`include "sre_tcpm_defs.vh"

module sre_tcpm_conn_checker #(
    parameter  int CONN_ENTRIES = `SRE_TCPM_CONN_ENTRIES,
    localparam int INDEX_W      = $clog2(CONN_ENTRIES),
    localparam int ENTRY_W      = `SRE_TCPM_ENTRY_W,
    localparam int DIRS_W       = 2 * `SRE_TCPM_DIR_W
) (
    input logic clk,
    input logic rst_n,

    // unit ports
    input logic                         hs_active,
    input logic [          INDEX_W-1:0] hs_conn_index,
    input logic [  `SRE_TCPM_SIG_W-1:0] hs_signature,
    input logic [`SRE_TCPM_FLAGS_W-1:0] hs_flags,
    input logic [`SRE_TCPM_STAMP_W-1:0] hs_time,
    input logic [`SRE_TCPM_BOUND_W-1:0] hs_idle_bound,
    input logic                         cd_valid,
    input logic                         cd_held,
    input logic                         cd_install,
    input logic                         cd_replace,
    input logic                         cd_untracked,
    input logic                         cd_dup_ack,
    input logic                         cd_retrans,
    input logic                         cd_insert,
    input logic                         cd_lookup,
    input logic                         cd_sample_ok,
    input logic                         conn_init_done,

    // table ports
    input logic               table_wr_en,
    input logic [INDEX_W-1:0] table_wr_addr,
    input logic [ENTRY_W-1:0] table_wr_data,

    // forwarding at TF and the view at CD
    input logic              tf_active,
    input logic              from_lead,
    input logic              from_cw,
    input logic              from_win1,
    input logic              from_win2,
    input logic              cd_active,
    input logic              cd_view_valid,
    input logic              cd_view_live,
    input logic              cd_view_match,
    input logic [DIRS_W-1:0] cd_view_dirs
);

  localparam int STAMP_W = `SRE_TCPM_STAMP_W;
  localparam int SIG_W = `SRE_TCPM_SIG_W;
  localparam int FLAGS_W = `SRE_TCPM_FLAGS_W;
  localparam int BOUND_W = `SRE_TCPM_BOUND_W;
  localparam int TO_CD = `SRE_TCPM_HS_TO_CD - 1;
  localparam int TO_CW = `SRE_TCPM_HS_TO_CD;

  // ---------------------------------------------------------------------------
  // Record history
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               active;
    logic [INDEX_W-1:0] index;
    logic [SIG_W-1:0]   signature;
    logic [FLAGS_W-1:0] flags;
    logic [STAMP_W-1:0] time_stamp;
    logic [BOUND_W-1:0] bound;
  } record_t;

  record_t history[1:TO_CW];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= TO_CW; k++) history[k].active <= 1'b0;
    end else begin
      history[1].active <= hs_active;
      for (int k = 2; k <= TO_CW; k++) history[k].active <= history[k-1].active;
    end
    history[1].index      <= hs_conn_index;
    history[1].signature  <= hs_signature;
    history[1].flags      <= hs_flags;
    history[1].time_stamp <= hs_time;
    history[1].bound      <= hs_idle_bound;
    for (int k = 2; k <= TO_CW; k++) begin
      history[k].index      <= history[k-1].index;
      history[k].signature  <= history[k-1].signature;
      history[k].flags      <= history[k-1].flags;
      history[k].time_stamp <= history[k-1].time_stamp;
      history[k].bound      <= history[k-1].bound;
    end
  end

  // ---------------------------------------------------------------------------
  // Outcomes
  // ---------------------------------------------------------------------------
  logic tracked;
  logic any_result;

  assign tracked = (cd_held || cd_install) && !(cd_held && history[TO_CW].flags[`SRE_TCPM_FLAG_RST]);
  assign any_result = |{cd_held, cd_install, cd_replace, cd_untracked, cd_dup_ack, cd_retrans,
                        cd_insert, cd_lookup, cd_sample_ok};

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cd_valid == history[TO_CW].active)
  else
    $error(
        "sre_tcpm_conn: cd_valid %0b differs from the record of %0d cycles before", cd_valid, TO_CW
    );

  a_bubble_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !cd_valid |-> !any_result)
  else $error("sre_tcpm_conn: result bits on a bubble");

  a_outcome_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cd_held, cd_install, cd_untracked}
  ))
  else
    $error(
        "sre_tcpm_conn: outcomes held %0b install %0b untracked %0b at once",
        cd_held,
        cd_install,
        cd_untracked
    );

  a_replace_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) cd_replace |-> cd_install || cd_held)
  else $error("sre_tcpm_conn: replacement without install or restart");

  a_results_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_retrans || cd_insert || cd_lookup || cd_dup_ack |-> tracked)
  else $error("sre_tcpm_conn: data or acknowledgment result on an untracked record");

  a_sample_ok_held :
  assert property (@(posedge clk) disable iff (!rst_n) cd_sample_ok |-> cd_lookup && cd_held)
  else $error("sre_tcpm_conn: sample allowed without a lookup on a held connection");

  a_insert_not_retrans :
  assert property (@(posedge clk) disable iff (!rst_n) cd_insert |-> !cd_retrans)
  else $error("sre_tcpm_conn: a retransmission is also timed");

  a_dup_ack_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_dup_ack |-> cd_lookup && !cd_insert && !cd_retrans && !cd_install)
  else $error("sre_tcpm_conn: duplicate acknowledgment on a data record or an install");

  a_restart_no_sample :
  assert property (@(posedge clk) disable iff (!rst_n) cd_replace |-> !cd_sample_ok)
  else $error("sre_tcpm_conn: sample allowed on a restart or install");

  // ---------------------------------------------------------------------------
  // Table writes
  // ---------------------------------------------------------------------------
  a_write_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      conn_init_done |-> table_wr_en == (cd_held || cd_install))
  else
    $error(
        "sre_tcpm_conn: write enable %0b with held %0b install %0b",
        table_wr_en,
        cd_held,
        cd_install
    );

  a_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      conn_init_done && table_wr_en |-> table_wr_addr == history[TO_CW].index)
  else $error("sre_tcpm_conn: write to %0d for a record of index %0d", table_wr_addr, history[TO_CW].index);

  a_rst_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      conn_init_done && table_wr_en && !tracked |-> table_wr_data == '0)
  else $error("sre_tcpm_conn: RST left entry %0d nonzero", table_wr_addr);

  a_tracked_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      conn_init_done && table_wr_en && tracked |->
          table_wr_data[`SRE_TCPM_ENT_VALID_BIT] &&
          table_wr_data[`SRE_TCPM_ENT_SIG_LSB+:SIG_W] == history[TO_CW].signature &&
          table_wr_data[`SRE_TCPM_ENT_TIME_LSB+:STAMP_W] == history[TO_CW].time_stamp)
  else $error("sre_tcpm_conn: tracked record wrote a wrong valid bit, signature or time");

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------
  // Word i is cleared in cycle i after reset, and nothing else touches the
  // table until every word is cleared.
  int                      init_cycle;
  logic [CONN_ENTRIES-1:0] cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_cycle <= 0;
      cleared    <= '0;
    end else begin
      if (init_cycle <= CONN_ENTRIES) init_cycle <= init_cycle + 1;
      if (!conn_init_done && table_wr_en) cleared[table_wr_addr] <= 1'b1;
    end
  end

  a_init_done_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      conn_init_done == (init_cycle >= CONN_ENTRIES))
  else $error("sre_tcpm_conn: init done %0b in cycle %0d", conn_init_done, init_cycle);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) conn_init_done |=> conn_init_done)
  else $error("sre_tcpm_conn: init done fell without a reset");

  a_init_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !conn_init_done |-> table_wr_en && table_wr_addr == INDEX_W'(init_cycle) &&
          table_wr_data == '0)
  else $error("sre_tcpm_conn: init cycle %0d did not clear its own word", init_cycle);

  a_init_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !conn_init_done && table_wr_en |-> !cleared[table_wr_addr])
  else $error("sre_tcpm_conn: word %0d cleared twice in one init pass", table_wr_addr);

  a_init_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      conn_init_done && init_cycle == CONN_ENTRIES |-> &cleared)
  else $error("sre_tcpm_conn: init ended with words left uncleared");

  a_no_read_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !conn_init_done |-> !hs_active)
  else $error("sre_tcpm_conn: record read before init ended");

  // ---------------------------------------------------------------------------
  // Forwarding against a sequential table
  // ---------------------------------------------------------------------------
  // The mirror takes every write on its edge. The record at CD must see the
  // mirror with the write of the record at CW applied.
  logic [ENTRY_W-1:0] mirror[CONN_ENTRIES];

  always_ff @(posedge clk) begin
    if (table_wr_en) mirror[table_wr_addr] <= table_wr_data;
  end

  logic [ENTRY_W-1:0] expected_word;
  logic [STAMP_W-1:0] expected_age;
  logic               expected_live;

  always_comb begin
    expected_word = (table_wr_en && table_wr_addr == history[TO_CD].index) ? table_wr_data :
        mirror[history[TO_CD].index];
    expected_age = history[TO_CD].time_stamp - expected_word[`SRE_TCPM_ENT_TIME_LSB+:STAMP_W];
    expected_live = expected_word[`SRE_TCPM_ENT_VALID_BIT] && ({1'b0, expected_age} < history[TO_CD].bound);
  end

  a_view_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_active |-> cd_view_valid == expected_word[`SRE_TCPM_ENT_VALID_BIT])
  else $error("sre_tcpm_conn: entry %0d valid bit differs from a sequential read", history[TO_CD].index);

  a_view_live :
  assert property (@(posedge clk) disable iff (!rst_n) cd_active |-> cd_view_live == expected_live)
  else
    $error(
        "sre_tcpm_conn: entry %0d live %0b, age %0d against bound %0d",
        history[TO_CD].index,
        cd_view_live,
        expected_age,
        history[TO_CD].bound
    );

  // The signature compare counts only on a valid entry
  a_view_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_active && expected_word[`SRE_TCPM_ENT_VALID_BIT] |-> cd_view_match ==
          (expected_word[`SRE_TCPM_ENT_SIG_LSB+:SIG_W] == history[TO_CD].signature))
  else $error("sre_tcpm_conn: entry %0d signature match differs", history[TO_CD].index);

  a_view_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_active |-> cd_view_dirs == expected_word[`SRE_TCPM_ENT_DIR0_LSB+:DIRS_W])
  else
    $error("sre_tcpm_conn: entry %0d direction fields differ from a sequential read", history[TO_CD].index);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_outcome_held :
  cover property (@(posedge clk) cd_valid && cd_held && !cd_replace && tracked);
  c_outcome_rst :
  cover property (@(posedge clk) cd_valid && cd_held && !tracked);
  c_outcome_restart :
  cover property (@(posedge clk) cd_valid && cd_held && cd_replace);
  c_outcome_install :
  cover property (@(posedge clk) cd_valid && cd_install && !cd_replace);
  c_outcome_replace :
  cover property (@(posedge clk) cd_valid && cd_install && cd_replace);
  c_outcome_untracked :
  cover property (@(posedge clk) cd_valid && cd_untracked);
  c_outcome_ignored :
  cover property (@(posedge clk) cd_valid && !cd_held && !cd_install && !cd_untracked);
  c_dup_ack :
  cover property (@(posedge clk) cd_dup_ack);
  c_retrans :
  cover property (@(posedge clk) cd_retrans);
  c_insert :
  cover property (@(posedge clk) cd_insert);
  c_lookup :
  cover property (@(posedge clk) cd_lookup);
  c_sample_ok :
  cover property (@(posedge clk) cd_sample_ok);
  c_retrans_with_sample :
  cover property (@(posedge clk) cd_retrans && cd_sample_ok);
  c_karn_blocks :
  cover property (@(posedge clk) cd_lookup && cd_held && !cd_replace && tracked && !cd_sample_ok);

  c_forward_lead :
  cover property (@(posedge clk) tf_active && from_lead);
  c_forward_cw :
  cover property (@(posedge clk) tf_active && !from_lead && from_cw);
  c_forward_win1 :
  cover property (@(posedge clk) tf_active && !from_lead && !from_cw && from_win1);
  c_forward_win2 :
  cover property (@(posedge clk) tf_active && !from_lead && !from_cw && !from_win1 && from_win2);
  c_forward_live_edge :
  cover property (@(posedge clk) cd_active && cd_view_valid && !cd_view_live);

endmodule

bind sre_tcpm_conn sre_tcpm_conn_checker #(
    .CONN_ENTRIES(CONN_ENTRIES)
) u_sre_tcpm_conn_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .hs_active     (hs_active),
    .hs_conn_index (hs_conn_index),
    .hs_signature  (hs_signature),
    .hs_flags      (hs_flags),
    .hs_time       (hs_time),
    .hs_idle_bound (hs_idle_bound),
    .cd_valid      (cd_valid),
    .cd_held       (cd_held),
    .cd_install    (cd_install),
    .cd_replace    (cd_replace),
    .cd_untracked  (cd_untracked),
    .cd_dup_ack    (cd_dup_ack),
    .cd_retrans    (cd_retrans),
    .cd_insert     (cd_insert),
    .cd_lookup     (cd_lookup),
    .cd_sample_ok  (cd_sample_ok),
    .conn_init_done(conn_init_done),
    .table_wr_en   (table_wr_en),
    .table_wr_addr (table_wr_addr),
    .table_wr_data (table_wr_data),
    .tf_active     (tf_active_reg),
    .from_lead     (from_lead),
    .from_cw       (from_cw),
    .from_win1     (from_win1),
    .from_win2     (from_win2),
    .cd_active     (cd_active_reg),
    .cd_view_valid (cd_view_valid_reg),
    .cd_view_live  (cd_view_live_reg),
    .cd_view_match (cd_view_match_reg),
    .cd_view_dirs  (cd_view_dirs_reg)
);
