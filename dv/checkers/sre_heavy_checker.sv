// =============================================================================
// sre_heavy_checker.sv : latency, ownership and bank checks for sre_heavy
// =============================================================================

`include "sre_defs.vh"

module sre_heavy_checker #(
    parameter int TABLES   = 4,
    parameter int IDX_W    = 11,
    parameter int KEY_W    = 128,
    parameter int TAG_W    = 16,
    parameter int LIDX_W   = 32,
    parameter int BUCKET_W = 256,
    parameter int LATENCY  = 5
) (
    input logic clk,
    input logic rst_n,

    // unit ports
    input logic             hs_valid,
    input logic             hs_query,
    input logic             hs_bank,
    input logic             hs_count_mode,
    input logic [      2:0] hs_lambda_log2,
    input logic [TAG_W-1:0] hs_tag,
    input logic             maint_heavy_rd_en,
    input logic             maint_heavy_wr_en,
    input logic [     12:0] maint_rd_addr,
    input logic [     12:0] maint_wr_addr,
    input logic             lop_valid,
    input logic             lop_query,
    input logic             lop_update,
    input logic             lop_bank,
    input logic             lop_count_mode,
    input logic [TAG_W-1:0] lop_tag,
    input logic             lop_found,
    input logic             stat_eviction,
    input logic             stat_vplus_sat,
    input logic             stat_heavy_bank,

    // maintenance requests at the RAM ports
    input logic store_maint_rd_en,
    input logic store_maint_rd_bank,
    input logic store_maint_wr_en,
    input logic store_maint_wr_bank,
    input logic store_maint_wr_all,

    // window hits as registered for HF
    input logic              hm_bank,
    input logic [TABLES-1:0] hit_pending_next,
    input logic [TABLES-1:0] hit_recent_next,
    input logic [TABLES-1:0] hit_oldest_next,
    input logic              hf_valid,
    input logic              hf_bank,
    input logic [TABLES-1:0] hf_hit_pending,
    input logic [TABLES-1:0] hf_hit_recent,
    input logic [TABLES-1:0] hf_hit_oldest,
    input logic              win1_bank,

    // decision
    input logic                hd_valid,
    input logic                hd_query,
    input logic                hd_bank,
    input logic [   KEY_W-1:0] hd_key,
    input logic [  LIDX_W-1:0] hd_light_index,
    input logic [  TABLES-1:0] hd_match,
    input logic [  TABLES-1:0] hd_touch,
    input logic [  TABLES-1:0] hd_current_flag,
    input logic [  TABLES-1:0] hd_table_next,
    input logic                hd_fresh_next,
    input logic                hd_evict_next,
    input logic [BUCKET_W-1:0] hd_word_next,

    // bucket write
    input logic                hw_valid,
    input logic                hw_query,
    input logic                hw_bank,
    input logic [  TABLES-1:0] hw_table,
    input logic                hw_grow,
    input logic                hw_fresh,
    input logic                hw_charge,
    input logic [BUCKET_W-1:0] hw_word
);

  localparam int KEY_LSB = 0;
  localparam int FLAG_BIT = 200;
  localparam int VALID_BIT = 201;
  localparam int LIDX_LSB = 202;
  localparam int RESERVED_LSB = LIDX_LSB + LIDX_W;
  localparam int DEPTH = 1 << IDX_W;

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  // Issued ops are counted from reset, so a light operation that has no op
  // issued exactly LATENCY cycles earlier is caught, including right after reset.
  logic [LATENCY-1:0] issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      issued <= {issued[LATENCY-2:0], hs_valid};
    end
  end

  a_lop_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lop_valid == issued[LATENCY-1])
  else
    $error("sre_heavy: lop_valid %0b without an op issued %0d cycles before", lop_valid, LATENCY);

  a_lop_fields :
  assert property (@(posedge clk) disable iff (!rst_n) lop_valid |-> lop_query == $past(
      hs_query, LATENCY
  ) && lop_bank == $past(
      hs_bank, LATENCY
  ) && lop_count_mode == $past(
      hs_count_mode, LATENCY
  ) && lop_tag == $past(
      hs_tag, LATENCY
  ))
  else $error("sre_heavy: lop fields differ from the op issued %0d cycles before", LATENCY);

  a_lop_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      lop_valid && lop_query |-> !lop_update && !stat_eviction && !stat_vplus_sat)
  else $error("sre_heavy: query made a light update or event");

  a_lop_found_query_only :
  assert property (@(posedge clk) disable iff (!rst_n) lop_valid && !lop_query |-> !lop_found)
  else $error("sre_heavy: record reported found");

  a_stat_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stat_eviction || stat_vplus_sat) |-> lop_valid && lop_update && stat_heavy_bank == lop_bank &&
                                            !(stat_eviction && stat_vplus_sat))
  else $error("sre_heavy: event pulse outside its light update");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hs_valid, maint_heavy_rd_en, maint_heavy_wr_en, lop_valid}
  ))
  else $error("sre_heavy: unknown control");

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  a_lambda_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      hs_valid && !hs_query |-> hs_lambda_log2 >= 3'd1 && hs_lambda_log2 <= 3'd5)
  else $error("sre_heavy: lambda log2 %0d out of range", hs_lambda_log2);

  a_maint_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n) maint_heavy_rd_en |-> maint_rd_addr < 13'(DEPTH))
  else $error("sre_heavy: maintenance read address %0d beyond the sub-table", maint_rd_addr);

  a_maint_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) maint_heavy_wr_en |-> maint_wr_addr < 13'(DEPTH))
  else $error("sre_heavy: maintenance write address %0d beyond the sub-table", maint_wr_addr);

  // ---------------------------------------------------------------------------
  // Bank ownership at the RAM ports
  // ---------------------------------------------------------------------------
  logic pipe_write;
  logic maint_writes_read_bank;
  logic maint_reads_read_bank;
  logic maint_writes_write_bank;
  logic maint_reads_write_bank;

  assign pipe_write = |hw_table;
  assign maint_writes_read_bank = store_maint_wr_en && (store_maint_wr_all || store_maint_wr_bank == hs_bank);
  assign maint_reads_read_bank = store_maint_rd_en && store_maint_rd_bank == hs_bank;
  assign maint_writes_write_bank = store_maint_wr_en && (store_maint_wr_all || store_maint_wr_bank == hw_bank);
  assign maint_reads_write_bank = store_maint_rd_en && store_maint_rd_bank == hw_bank;

  a_no_read_of_maint_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n) hs_valid |-> !maint_writes_read_bank)
  else $error("sre_heavy: pipeline reads bank %0d while maintenance writes it", hs_bank);

  a_no_read_of_maint_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) hs_valid |-> !maint_reads_read_bank)
  else $error("sre_heavy: pipeline and maintenance read bank %0d together", hs_bank);

  a_no_write_of_maint_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_write |-> !maint_writes_write_bank && !maint_reads_write_bank)
  else $error("sre_heavy: pipeline writes bank %0d while maintenance uses it", hw_bank);

  // ---------------------------------------------------------------------------
  // Window and bypass stay within one bank
  // ---------------------------------------------------------------------------
  a_hit_pending_bank :
  assert property (@(posedge clk) disable iff (!rst_n) |hit_pending_next |-> hd_bank == hm_bank)
  else $error("sre_heavy: window hit on the HD op across banks");

  a_hit_recent_bank :
  assert property (@(posedge clk) disable iff (!rst_n) |hit_recent_next |-> hw_bank == hm_bank)
  else $error("sre_heavy: window hit on the HW entry across banks");

  a_hit_oldest_bank :
  assert property (@(posedge clk) disable iff (!rst_n) |hit_oldest_next |-> win1_bank == hm_bank)
  else $error("sre_heavy: window hit on an old entry across banks");

  a_forward_young_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      hf_valid && |(hf_hit_pending & hw_table) |-> hw_bank == hf_bank)
  else $error("sre_heavy: HF forwards the HW word across banks");

  a_bypass_bank :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid && |hd_touch |-> hw_bank == hd_bank)
  else $error("sre_heavy: HD bypass across banks");

  // ---------------------------------------------------------------------------
  // Ownership and writes
  // ---------------------------------------------------------------------------
  a_key_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid |-> $onehot0(hd_match))
  else $error("sre_heavy: key %h owns buckets %b", hd_key, hd_match);

  a_one_write_per_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_valid |-> (hd_query ? hd_table_next == '0 : $onehot(
      hd_table_next
  )))
  else $error("sre_heavy: op writes sub-tables %b", hd_table_next);

  a_install_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_valid && |hd_table_next && hd_fresh_next |->
          hd_word_next[KEY_LSB+:KEY_W] == hd_key && hd_word_next[LIDX_LSB+:LIDX_W] == hd_light_index)
  else $error("sre_heavy: installed bucket does not carry the op's key and light indices");

  // The flag of an install is recomputed here from the bucket flags as the
  // decision sees them, so the precomputed flag selection is checked directly.
  logic [TABLES-1:0] below_target;

  assign below_target = hd_table_next - 1'b1;

  a_install_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_valid && |hd_table_next && hd_fresh_next |->
          hd_word_next[FLAG_BIT] == (hd_evict_next || |(hd_current_flag & below_target)))
  else
    $error(
        "sre_heavy: install flag %0b, eviction %0b, lower flags %b below %b",
        hd_word_next[FLAG_BIT],
        hd_evict_next,
        hd_current_flag,
        hd_table_next
    );

  a_written_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_write |-> hw_valid && !hw_query && hw_word[VALID_BIT] && hw_word[BUCKET_W-1:RESERVED_LSB] == '0)
  else $error("sre_heavy: written bucket is not valid or has reserved bits set");

  a_write_kind :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_write |-> $countones(
      {hw_grow, hw_fresh, hw_charge}
  ) <= 1)
  else $error("sre_heavy: write has more than one kind");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_forward_young :
  cover property (@(posedge clk) hf_valid && |(hf_hit_pending & hw_table));
  c_forward_recent :
  cover property (@(posedge clk) hf_valid && |hf_hit_recent);
  c_forward_oldest :
  cover property (@(posedge clk) hf_valid && |hf_hit_oldest);
  c_bypass_grow :
  cover property (@(posedge clk) hd_valid && |hd_touch && hw_grow);
  c_bypass_fresh :
  cover property (@(posedge clk) hd_valid && |hd_touch && hw_fresh);
  c_bypass_charge :
  cover property (@(posedge clk) hd_valid && |hd_touch && hw_charge);
  c_bypass_overflow :
  cover property (@(posedge clk) hd_valid && |hd_touch && !hw_grow && !hw_fresh && !hw_charge);
  c_install_flagged :
  cover property (@(posedge clk) hd_valid && |hd_table_next && hd_fresh_next && !hd_evict_next &&
                                 hd_word_next[FLAG_BIT]);
  c_install_flag_bypass :
  cover property (@(posedge clk) hd_valid && |hd_table_next && hd_fresh_next && !hd_evict_next &&
                                 |(hd_touch & below_target) && hw_word[FLAG_BIT]);
  c_eviction :
  cover property (@(posedge clk) stat_eviction);
  c_vplus_sat :
  cover property (@(posedge clk) stat_vplus_sat);
  c_bank_switch :
  cover property (@(posedge clk) hd_valid && hf_valid && hd_bank != hf_bank);

  // Hazard counts, printed at the end of simulation. They are statistics of
  // the checker and count across resets, so they start from an initial value.
  /* verilator lint_off PROCASSINIT */
  longint forward_count[3] = '{default: 0};
  longint bypass_count [4] = '{default: 0};
  longint flagged_count[2] = '{default: 0};
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst_n && hf_valid) begin
      if (|(hf_hit_pending & hw_table)) forward_count[0] <= forward_count[0] + 1;
      if (|hf_hit_recent) forward_count[1] <= forward_count[1] + 1;
      if (|hf_hit_oldest) forward_count[2] <= forward_count[2] + 1;
    end
    if (rst_n && hd_valid && |hd_touch) begin
      if (hw_grow) bypass_count[0] <= bypass_count[0] + 1;
      if (hw_fresh) bypass_count[1] <= bypass_count[1] + 1;
      if (hw_charge) bypass_count[2] <= bypass_count[2] + 1;
      if (!hw_grow && !hw_fresh && !hw_charge) bypass_count[3] <= bypass_count[3] + 1;
    end
    if (rst_n && hd_valid && |hd_table_next && hd_fresh_next && !hd_evict_next &&
        hd_word_next[FLAG_BIT]) begin
      flagged_count[0] <= flagged_count[0] + 1;
      if (|(hd_touch & below_target) && hw_word[FLAG_BIT]) flagged_count[1] <= flagged_count[1] + 1;
    end
  end

  final begin
    $display(
        "sre_heavy: window hits %0d/%0d/%0d at ages 0/1/2, bypass grow %0d fresh %0d charge %0d overflow %0d",
        forward_count[0], forward_count[1], forward_count[2], bypass_count[0], bypass_count[1],
        bypass_count[2], bypass_count[3]);
    $display("sre_heavy: flagged installs %0d, %0d of them behind a flag written by the op ahead",
             flagged_count[0], flagged_count[1]);
  end

endmodule

bind sre_heavy sre_heavy_checker #(
    .TABLES  (`SRE_HEAVY_TABLES),
    .IDX_W   (`SRE_HEAVY_IDX_W),
    .KEY_W   (`SRE_KEY_W),
    .TAG_W   (`SRE_TAG_W),
    .LIDX_W  (`SRE_LIGHT_ROWS * `SRE_LIGHT_IDX_W),
    .BUCKET_W(`SRE_BUCKET_W),
    .LATENCY (`SRE_HEAVY_LATENCY)
) u_sre_heavy_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .hs_valid           (hs_valid),
    .hs_query           (hs_query),
    .hs_bank            (hs_bank),
    .hs_count_mode      (hs_count_mode),
    .hs_lambda_log2     (hs_lambda_log2),
    .hs_tag             (hs_tag),
    .maint_heavy_rd_en  (maint_heavy_rd_en),
    .maint_heavy_wr_en  (maint_heavy_wr_en),
    .maint_rd_addr      (maint_rd_addr),
    .maint_wr_addr      (maint_wr_addr),
    .lop_valid          (lop_valid),
    .lop_query          (lop_query),
    .lop_update         (lop_update),
    .lop_bank           (lop_bank),
    .lop_count_mode     (lop_count_mode),
    .lop_tag            (lop_tag),
    .lop_found          (lop_found),
    .stat_eviction      (stat_eviction),
    .stat_vplus_sat     (stat_vplus_sat),
    .stat_heavy_bank    (stat_heavy_bank),
    .store_maint_rd_en  (u_store.maint_rd_en_reg),
    .store_maint_rd_bank(u_store.maint_rd_bank_reg),
    .store_maint_wr_en  (u_store.maint_wr_en_reg),
    .store_maint_wr_bank(u_store.maint_wr_bank_reg),
    .store_maint_wr_all (u_store.maint_wr_all_reg),
    .hm_bank            (hm_bank_reg),
    .hit_pending_next   (hit_pending_next),
    .hit_recent_next    (hit_recent_next),
    .hit_oldest_next    (hit_oldest_next),
    .hf_valid           (hf_valid_reg),
    .hf_bank            (hf_bank_reg),
    .hf_hit_pending     (hf_hit_pending_reg),
    .hf_hit_recent      (hf_hit_recent_reg),
    .hf_hit_oldest      (hf_hit_oldest_reg),
    .win1_bank          (win1_bank_reg),
    .hd_valid           (hd_valid_reg),
    .hd_query           (hd_query_reg),
    .hd_bank            (hd_bank_reg),
    .hd_key             (hd_key_reg),
    .hd_light_index     (hd_light_index_reg),
    .hd_match           (u_decide.match),
    .hd_touch           (u_decide.touch),
    .hd_current_flag    (u_decide.current_flag),
    .hd_table_next      (hd_table_next),
    .hd_fresh_next      (hd_fresh_next),
    .hd_evict_next      (hd_evict_next),
    .hd_word_next       (hd_word_next),
    .hw_valid           (hw_valid_reg),
    .hw_query           (hw_query_reg),
    .hw_bank            (hw_bank_reg),
    .hw_table           (hw_table_reg),
    .hw_grow            (hw_grow_reg),
    .hw_fresh           (hw_fresh_reg),
    .hw_charge          (hw_charge_reg),
    .hw_word            (hw_word_reg)
);
