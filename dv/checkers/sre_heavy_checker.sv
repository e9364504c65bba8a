// =============================================================================
// sre_heavy_checker.sv : forwarding, ownership and sum checks for sre_heavy
// =============================================================================

`include "sre_defs.vh"

module sre_heavy_checker #(
    parameter  int HEAVY_TABLES   = `SRE_HEAVY_TABLES,
    parameter  int HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter  int LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS,
    parameter  int LATENCY        = `SRE_HEAVY_LATENCY,
    localparam int TABLES         = HEAVY_TABLES,
    localparam int IDX_W          = `SRE_HEAVY_IDX_W(HEAVY_DEPTH),
    localparam int LIDX_W         = `SRE_LIGHT_ROWS * `SRE_LIGHT_IDX_W(LIGHT_COUNTERS),
    localparam int MAINT_W        = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS)
) (
    input logic clk,
    input logic rst_n,

    // unit ports
    input logic                            hs_valid,
    input logic                            hs_query,
    input logic                            hs_bank,
    input logic                            hs_count_mode,
    input logic [       `SRE_LAMBDA_W-1:0] hs_lambda_log2,
    input logic [          `SRE_INC_W-1:0] hs_increment,
    input logic [        `SRE_UNITS_W-1:0] hs_units,
    input logic [          `SRE_TAG_W-1:0] hs_tag,
    input logic                            maint_heavy_rd_en,
    input logic                            maint_heavy_wr_en,
    input logic [             MAINT_W-1:0] maint_rd_addr,
    input logic [             MAINT_W-1:0] maint_wr_addr,
    input logic [TABLES*`SRE_BUCKET_W-1:0] heavy_maint_rd_data,
    input logic                            lop_valid,
    input logic                            lop_query,
    input logic                            lop_update,
    input logic                            lop_bank,
    input logic                            lop_count_mode,
    input logic [         `SRE_VOTE_W-1:0] lop_units,
    input logic [        `SRE_ROUND_W-1:0] lop_rounding,
    input logic [          `SRE_TAG_W-1:0] lop_tag,
    input logic                            lop_found,
    input logic                            stat_eviction,
    input logic                            stat_vplus_sat,
    input logic                            stat_heavy_bank,

    // maintenance requests at the RAM ports
    input logic             store_maint_rd_en,
    input logic             store_maint_rd_bank,
    input logic [IDX_W-1:0] store_maint_rd_addr,
    input logic             store_maint_wr_en,
    input logic             store_maint_wr_bank,
    input logic             store_maint_wr_all,
    input logic [IDX_W-1:0] store_maint_wr_addr,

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

    // bucket fields as fetched at HF
    input logic [      TABLES*IDX_W-1:0] hf_heavy_index,
    input logic [            TABLES-1:0] hf_bucket_valid,
    input logic [            TABLES-1:0] hf_bucket_flag,
    input logic [ TABLES*`SRE_KEY_W-1:0] hf_bucket_key,
    input logic [TABLES*`SRE_VOTE_W-1:0] hf_bucket_vote_plus,
    input logic [TABLES*`SRE_VOTE_W-1:0] hf_bucket_vote_minus,
    input logic [     TABLES*LIDX_W-1:0] hf_bucket_light_index,

    // decision, with the bucket fields after the bypass
    input logic                          hd_valid,
    input logic                          hd_query,
    input logic                          hd_bank,
    input logic [        `SRE_KEY_W-1:0] hd_key,
    input logic [      TABLES*IDX_W-1:0] hd_heavy_index,
    input logic [            LIDX_W-1:0] hd_light_index,
    input logic [            TABLES-1:0] hd_match,
    input logic [            TABLES-1:0] hd_touch,
    input logic [            TABLES-1:0] hd_occupied,
    input logic [            TABLES-1:0] hd_current_flag,
    input logic [ TABLES*`SRE_KEY_W-1:0] hd_current_key,
    input logic [TABLES*`SRE_VOTE_W-1:0] hd_current_vote_plus,
    input logic [TABLES*`SRE_VOTE_W-1:0] hd_current_vote_minus,
    input logic [     TABLES*LIDX_W-1:0] hd_current_light_index,
    input logic [            TABLES-1:0] hd_table_next,
    input logic                          hd_fresh_next,
    input logic                          hd_evict_next,
    input logic [     `SRE_BUCKET_W-1:0] hd_word_next,

    // bucket write
    input logic                     hw_valid,
    input logic                     hw_query,
    input logic                     hw_bank,
    input logic [ TABLES*IDX_W-1:0] hw_heavy_index,
    input logic [       TABLES-1:0] hw_table,
    input logic                     hw_grow,
    input logic                     hw_fresh,
    input logic                     hw_charge,
    input logic [`SRE_BUCKET_W-1:0] hw_word
);

  localparam int DEPTH = HEAVY_DEPTH;
  localparam int BANKS = `SRE_BANKS;
  localparam int ROWS = `SRE_LIGHT_ROWS;
  localparam int LIGHT_IDX_W = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam int KEY_W = `SRE_KEY_W;
  localparam int VOTE_W = `SRE_VOTE_W;
  localparam int BUCKET_W = `SRE_BUCKET_W;
  localparam int FIELD_W = `SRE_BKT_LIDX1_LSB - `SRE_BKT_LIDX0_LSB;
  localparam int VPLUS_LSB = `SRE_BKT_VPLUS_LSB;
  localparam int VMINUS_LSB = `SRE_BKT_VMINUS_LSB;
  localparam int KEY_LSB = `SRE_BKT_KEY_LSB;
  localparam int FLAG_BIT = `SRE_BKT_FLAG_BIT;
  localparam int VALID_BIT = `SRE_BKT_VALID_BIT;
  localparam int LIDX_LSB = `SRE_BKT_LIDX0_LSB;
  localparam int RESERVED_LSB = LIDX_LSB + ROWS * FIELD_W;

  // light indices of a bucket word, each zero-extended in its field
  function automatic logic [LIDX_W-1:0] word_light_index(logic [BUCKET_W-1:0] word);
    logic [LIDX_W-1:0] index;
    for (int r = 0; r < ROWS; r++) begin
      index[r*LIGHT_IDX_W+:LIGHT_IDX_W] = word[LIDX_LSB+r*FIELD_W+:LIGHT_IDX_W];
    end
    return index;
  endfunction

  function automatic bit padding_clear(logic [BUCKET_W-1:0] word);
    bit clear;
    clear = word[BUCKET_W-1:RESERVED_LSB] == '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int b = LIGHT_IDX_W; b < FIELD_W; b++) begin
        clear &= !word[LIDX_LSB+r*FIELD_W+b];
      end
    end
    return clear;
  endfunction

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  // Issued ops are counted from reset, so a light operation that has no op
  // issued exactly LATENCY cycles earlier is caught, including right after reset.
  // live counts the cycles since reset, up to LATENCY.
  logic [LATENCY-1:0] issued;
  int                 live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      live   <= 0;
    end else begin
      issued <= {issued[LATENCY-2:0], hs_valid};
      if (live < LATENCY) begin
        live <= live + 1;
      end
    end
  end

  a_lop_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lop_valid == issued[LATENCY-1])
  else
    $error("sre_heavy: lop_valid %0b without an op issued %0d cycles before", lop_valid, LATENCY);

  // $past reaches LATENCY cycles back, so the first LATENCY cycles after a
  // reset are left out.
  a_lop_fields :
  assert property (@(posedge clk) disable iff (!rst_n) live >= LATENCY && lop_valid |-> lop_query == $past(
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
      hs_valid && !hs_query |-> hs_lambda_log2 >= `SRE_LAMBDA_LOG2_MIN && hs_lambda_log2 <= `SRE_LAMBDA_LOG2_MAX)
  else $error("sre_heavy: lambda log2 %0d out of range", hs_lambda_log2);

  a_maint_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n) maint_heavy_rd_en |-> 32'(maint_rd_addr) < DEPTH)
  else $error("sre_heavy: maintenance read address %0d beyond the sub-table", maint_rd_addr);

  a_maint_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) maint_heavy_wr_en |-> 32'(maint_wr_addr) < DEPTH)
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
          hd_word_next[KEY_LSB+:KEY_W] == hd_key && word_light_index(
      hd_word_next
  ) == hd_light_index)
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
      pipe_write |-> hw_valid && !hw_query && hw_word[VALID_BIT] && padding_clear(
      hw_word
  ))
  else $error("sre_heavy: written bucket is not valid or has reserved bits set");

  a_write_kind :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_write |-> $countones(
      {hw_grow, hw_fresh, hw_charge}
  ) <= 1)
  else $error("sre_heavy: write has more than one kind");

  // ---------------------------------------------------------------------------
  // Sequential mirror of both banks
  // ---------------------------------------------------------------------------
  // The mirror takes every write as it reaches the RAM ports, the pipeline's
  // bucket write at HW and the registered maintenance clear, so it holds what
  // a sequential read of each bucket returns. It lives across resets like the
  // RAMs do, and a bucket counts as known once it has been written. The known
  // flags start at zero because they are 2-state.
  logic [BUCKET_W-1:0] mirror[BANKS][TABLES][DEPTH];
  bit                  known [BANKS][TABLES][DEPTH];

  // The testbench back door also writes the mirror, so this block is a plain
  // always rather than always_ff.
  always @(posedge clk) begin
    for (int t = 0; t < TABLES; t++) begin
      if (hw_table[t]) begin
        mirror[hw_bank][t][hw_heavy_index[t*IDX_W+:IDX_W]] <= hw_word;
        known[hw_bank][t][hw_heavy_index[t*IDX_W+:IDX_W]]  <= 1'b1;
      end
    end
    if (store_maint_wr_en) begin
      for (int b = 0; b < BANKS; b++) begin
        if (store_maint_wr_all || store_maint_wr_bank == 1'(b)) begin
          for (int t = 0; t < TABLES; t++) begin
            mirror[b][t][store_maint_wr_addr] <= '0;
            known[b][t][store_maint_wr_addr]  <= 1'b1;
          end
        end
      end
    end
  end

  // The bucket as a sequential read sees it in this cycle, after the writes
  // that reach the RAM ports in this cycle
  function automatic logic [BUCKET_W-1:0] sequential_word(logic bank, int t,
                                                          logic [IDX_W-1:0] index);
    if (store_maint_wr_en && (store_maint_wr_all || store_maint_wr_bank == bank) &&
        store_maint_wr_addr == index) begin
      return '0;
    end
    if (hw_table[t] && hw_bank == bank && hw_heavy_index[t*IDX_W+:IDX_W] == index) begin
      return hw_word;
    end
    return mirror[bank][t][index];
  endfunction

  function automatic bit sequential_known(logic bank, int t, logic [IDX_W-1:0] index);
    return known[bank][t][index] || (hw_table[t] && hw_bank == bank &&
                                     hw_heavy_index[t*IDX_W+:IDX_W] == index) ||
        (store_maint_wr_en && (store_maint_wr_all || store_maint_wr_bank == bank) &&
         store_maint_wr_addr == index);
  endfunction

  // ---------------------------------------------------------------------------
  // Forwarding equivalence
  // ---------------------------------------------------------------------------
  // At HF every op must see each bucket as left by all ops ahead of it except
  // the one in HD, whose write comes through the bypass one stage later. At
  // HD the bucket fields after the bypass must equal the sequential word.
  logic [TABLES-1:0] hf_read_known;
  logic [TABLES-1:0] hf_equal;
  logic [TABLES-1:0] hd_equal;
  logic [TABLES-1:0] hf_from_window;

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      logic [BUCKET_W-1:0] hf_word;
      logic [BUCKET_W-1:0] hd_word;
      hf_word = sequential_word(hf_bank, t, hf_heavy_index[t*IDX_W+:IDX_W]);
      hd_word = sequential_word(hd_bank, t, hd_heavy_index[t*IDX_W+:IDX_W]);
      hf_read_known[t] = sequential_known(hf_bank, t, hf_heavy_index[t*IDX_W+:IDX_W]);
      hf_equal[t] = hf_bucket_valid[t] == hf_word[VALID_BIT] &&
          hf_bucket_flag[t] == hf_word[FLAG_BIT] &&
          hf_bucket_key[t*KEY_W+:KEY_W] == hf_word[KEY_LSB+:KEY_W] &&
          hf_bucket_vote_plus[t*VOTE_W+:VOTE_W] == hf_word[VPLUS_LSB+:VOTE_W] &&
          hf_bucket_vote_minus[t*VOTE_W+:VOTE_W] == hf_word[VMINUS_LSB+:VOTE_W] &&
          hf_bucket_light_index[t*LIDX_W+:LIDX_W] == word_light_index(hf_word);
      hd_equal[t] = hd_occupied[t] == hd_word[VALID_BIT] &&
          hd_current_flag[t] == hd_word[FLAG_BIT] &&
          hd_current_key[t*KEY_W+:KEY_W] == hd_word[KEY_LSB+:KEY_W] &&
          hd_current_vote_plus[t*VOTE_W+:VOTE_W] == hd_word[VPLUS_LSB+:VOTE_W] &&
          hd_current_vote_minus[t*VOTE_W+:VOTE_W] == hd_word[VMINUS_LSB+:VOTE_W] &&
          hd_current_light_index[t*LIDX_W+:LIDX_W] == word_light_index(hd_word);
    end
    hf_from_window = (hf_hit_pending & hw_table) | hf_hit_recent | hf_hit_oldest;
  end

  a_read_initialized :
  assert property (@(posedge clk) disable iff (!rst_n) hf_valid |-> &hf_read_known)
  else $error("sre_heavy: bank %0d read at HF before its buckets were written", hf_bank);

  a_forward_hf :
  assert property (@(posedge clk) disable iff (!rst_n) hf_valid |-> &hf_equal)
  else
    $error(
        "sre_heavy: HF buckets differ from a sequential read in sub-tables %b (window %b)",
        ~hf_equal,
        hf_from_window
    );

  a_forward_hd :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid |-> &hd_equal)
  else
    $error(
        "sre_heavy: HD buckets differ from a sequential read in sub-tables %b (bypass %b)",
        ~hd_equal,
        hd_touch
    );

  c_forward_hf_window :
  cover property (@(posedge clk) disable iff (!rst_n) hf_valid && |hf_from_window);

  // Maintenance reads return the sequential word at the RAM read cycle
  localparam int MAINT_DATA_DELAY = `SRE_MAINT_RD_LATENCY - 1;

  logic [TABLES*BUCKET_W-1:0] maint_expected[1:MAINT_DATA_DELAY];
  logic                       maint_expect  [1:MAINT_DATA_DELAY];

  always_ff @(posedge clk) begin
    logic [TABLES*BUCKET_W-1:0] words;
    logic                       defined;
    defined = store_maint_rd_en;
    for (int t = 0; t < TABLES; t++) begin
      words[t*BUCKET_W+:BUCKET_W] = mirror[store_maint_rd_bank][t][store_maint_rd_addr];
      defined &= known[store_maint_rd_bank][t][store_maint_rd_addr];
      // a write to the read address in the read cycle leaves the data undefined
      if ((hw_table[t] && hw_bank == store_maint_rd_bank &&
           hw_heavy_index[t*IDX_W+:IDX_W] == store_maint_rd_addr) ||
          (store_maint_wr_en && store_maint_wr_addr == store_maint_rd_addr &&
           (store_maint_wr_all || store_maint_wr_bank == store_maint_rd_bank))) begin
        defined = 1'b0;
      end
    end
    if (!rst_n) begin
      for (int k = 1; k <= MAINT_DATA_DELAY; k++) maint_expect[k] <= 1'b0;
    end else begin
      maint_expect[1] <= defined;
      for (int k = 2; k <= MAINT_DATA_DELAY; k++) maint_expect[k] <= maint_expect[k-1];
    end
    maint_expected[1] <= words;
    for (int k = 2; k <= MAINT_DATA_DELAY; k++) maint_expected[k] <= maint_expected[k-1];
  end

  a_maint_read_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_expect[MAINT_DATA_DELAY] |-> heavy_maint_rd_data == maint_expected[MAINT_DATA_DELAY])
  else $error("sre_heavy: maintenance read data differs from the sequential words");

  // ---------------------------------------------------------------------------
  // A key owns at most one valid entry
  // ---------------------------------------------------------------------------
  // The written word must not hold a key that another bucket of the op holds,
  // as the decision sees those buckets after forwarding.
  logic [TABLES-1:0] written_key_elsewhere;

  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      written_key_elsewhere[t] = !hd_table_next[t] && hd_occupied[t] &&
          hd_current_key[t*KEY_W+:KEY_W] == hd_word_next[KEY_LSB+:KEY_W];
    end
  end

  a_written_key_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_valid && |hd_table_next |-> written_key_elsewhere == '0)
  else
    $error(
        "sre_heavy: key %h written to sub-table %b is also held in %b",
        hd_word_next[KEY_LSB+:KEY_W],
        hd_table_next,
        written_key_elsewhere
    );

  // ---------------------------------------------------------------------------
  // Sum conservation of a record
  // ---------------------------------------------------------------------------
  // For every record, the change of vote+ of the bucket it writes plus the
  // units it hands to the light part times the scale (1 in packet mode, 64
  // in byte mode), minus the rounding it hands over, equals its heavy
  // increment. With the light side this keeps invariant 1 for every record.
  // It is checked for records whose units follow from their increment, as
  // the ingress forms them. The old vote+ is the sequential word at the HW
  // write, counted only when the bucket was valid.
  localparam int SCALE_SHIFT = 6;

  function automatic bit units_consistent(logic mode, logic [`SRE_INC_W-1:0] increment,
                                          logic [`SRE_UNITS_W-1:0] light_units);
    if (mode == `SRE_COUNT_BYTES) begin
      return longint'(light_units) == (longint'(increment) + 63) / 64;
    end
    return longint'(light_units) == longint'(increment);
  endfunction

  longint vote_change;
  logic   write_known;

  always_comb begin
    logic [BUCKET_W-1:0] previous;
    vote_change = 0;
    write_known = 1'b1;
    previous = '0;
    for (int t = 0; t < TABLES; t++) begin
      if (hw_table[t]) begin
        previous = mirror[hw_bank][t][hw_heavy_index[t*IDX_W+:IDX_W]];
        write_known = known[hw_bank][t][hw_heavy_index[t*IDX_W+:IDX_W]];
        vote_change = longint'(hw_word[VPLUS_LSB+:VOTE_W]) -
            (previous[VALID_BIT] ? longint'(previous[VPLUS_LSB+:VOTE_W]) : 0);
      end
    end
  end

  longint lop_vote_change;
  logic   lop_write_known;

  always_ff @(posedge clk) begin
    lop_vote_change <= vote_change;
    lop_write_known <= write_known;
  end

  // the record's increment and units, delayed to the light operation
  logic   issue_consistent[1:LATENCY];
  longint issue_increment [1:LATENCY];

  always_ff @(posedge clk) begin
    issue_consistent[1] <= units_consistent(hs_count_mode, hs_increment, hs_units);
    issue_increment[1]  <= longint'(hs_increment);
    for (int k = 2; k <= LATENCY; k++) begin
      issue_consistent[k] <= issue_consistent[k-1];
      issue_increment[k]  <= issue_increment[k-1];
    end
  end

  logic   lop_consistent;
  longint lop_increment;
  longint lop_handed;

  assign lop_consistent = issue_consistent[LATENCY];
  assign lop_increment = issue_increment[LATENCY];
  assign lop_handed = !lop_update ? 0 : lop_count_mode == `SRE_COUNT_BYTES ?
      (longint'(lop_units) << SCALE_SHIFT) - longint'(lop_rounding) : longint'(lop_units);

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) lop_valid && !lop_query |-> lop_write_known)
  else $error("sre_heavy: record wrote a bucket that was never initialized");

  a_sum_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      lop_valid && !lop_query && lop_consistent |->
          lop_vote_change + lop_handed == lop_increment)
  else
    $error(
        "sre_heavy: record of increment %0d changed vote+ by %0d and handed %0d units, rounding %0d",
        lop_increment,
        lop_vote_change,
        lop_units,
        lop_rounding
    );

  c_sum_eviction :
  cover property (@(posedge clk) disable iff (!rst_n)
      lop_valid && !lop_query && lop_consistent && stat_eviction && lop_count_mode);
  c_sum_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
      lop_valid && !lop_query && lop_consistent && stat_vplus_sat);
  c_sum_charge :
  cover property (@(posedge clk) disable iff (!rst_n)
      lop_valid && !lop_query && lop_consistent && lop_update && !stat_eviction &&
      !stat_vplus_sat && lop_count_mode);

  // ---------------------------------------------------------------------------
  // Light operation as the light part takes it
  // ---------------------------------------------------------------------------
  // The light part adds the rounding only with a counter write, which a
  // zero-unit update never makes, and never in packet mode.
  a_query_no_update :
  assert property (@(posedge clk) disable iff (!rst_n) lop_valid && lop_query |-> !lop_update)
  else $error("sre_heavy: query hands an update to the light part");

  a_rounding_packets :
  assert property (@(posedge clk) disable iff (!rst_n)
      lop_valid && !lop_query && lop_count_mode == `SRE_COUNT_PACKETS |-> lop_rounding == '0)
  else $error("sre_heavy: packet-mode light operation carries rounding %0d", lop_rounding);

  a_rounding_zero_units :
  assert property (@(posedge clk) disable iff (!rst_n)
      lop_valid && lop_update && lop_units == '0 |-> lop_rounding == '0)
  else $error("sre_heavy: zero-unit update carries rounding %0d", lop_rounding);

  // ---------------------------------------------------------------------------
  // Bucket history of a key
  // ---------------------------------------------------------------------------
  // The estimate bound rests on two facts. A bucket that held a key never
  // becomes empty and never loses its flag within an epoch, and a stored key
  // has every candidate bucket in a lower sub-table occupied.
  logic [BUCKET_W-1:0] write_previous;
  logic                write_previous_known;

  always_comb begin
    write_previous       = '0;
    write_previous_known = 1'b0;
    for (int t = 0; t < TABLES; t++) begin
      if (hw_table[t]) begin
        write_previous       = mirror[hw_bank][t][hw_heavy_index[t*IDX_W+:IDX_W]];
        write_previous_known = known[hw_bank][t][hw_heavy_index[t*IDX_W+:IDX_W]];
      end
    end
  end

  a_flag_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_write && write_previous_known && write_previous[VALID_BIT] &&
          write_previous[FLAG_BIT] |-> hw_word[VALID_BIT] && hw_word[FLAG_BIT])
  else $error("sre_heavy: write clears the flag of a valid bucket");

  a_lower_occupied :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_valid && |hd_match |-> ((hd_match - 1'b1) & ~hd_occupied) == '0)
  else $error("sre_heavy: key %h held in %b with lower buckets %b", hd_key, hd_match, hd_occupied);

  c_flag_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      pipe_write && write_previous_known && write_previous[VALID_BIT] &&
      write_previous[FLAG_BIT] && hw_charge);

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

  // Hazard counts, printed at the end of simulation. They count across
  // resets, and as 2-state variables they start at zero.
  longint forward_count[3];
  longint bypass_count [4];
  longint flagged_count[2];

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
    .HEAVY_TABLES  (HEAVY_TABLES),
    .HEAVY_DEPTH   (HEAVY_DEPTH),
    .LIGHT_COUNTERS(LIGHT_COUNTERS),
    .LATENCY       (`SRE_HEAVY_LATENCY)
) u_sre_heavy_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .hs_valid              (hs_valid),
    .hs_query              (hs_query),
    .hs_bank               (hs_bank),
    .hs_count_mode         (hs_count_mode),
    .hs_lambda_log2        (hs_lambda_log2),
    .hs_increment          (hs_increment),
    .hs_units              (hs_units),
    .hs_tag                (hs_tag),
    .maint_heavy_rd_en     (maint_heavy_rd_en),
    .maint_heavy_wr_en     (maint_heavy_wr_en),
    .maint_rd_addr         (maint_rd_addr),
    .maint_wr_addr         (maint_wr_addr),
    .heavy_maint_rd_data   (heavy_maint_rd_data),
    .lop_valid             (lop_valid),
    .lop_query             (lop_query),
    .lop_update            (lop_update),
    .lop_bank              (lop_bank),
    .lop_count_mode        (lop_count_mode),
    .lop_units             (lop_units),
    .lop_rounding          (lop_rounding),
    .lop_tag               (lop_tag),
    .lop_found             (lop_found),
    .stat_eviction         (stat_eviction),
    .stat_vplus_sat        (stat_vplus_sat),
    .stat_heavy_bank       (stat_heavy_bank),
    .store_maint_rd_en     (u_store.maint_rd_en_reg),
    .store_maint_rd_bank   (u_store.maint_rd_bank_reg),
    .store_maint_rd_addr   (u_store.maint_rd_addr_reg),
    .store_maint_wr_en     (u_store.maint_wr_en_reg),
    .store_maint_wr_bank   (u_store.maint_wr_bank_reg),
    .store_maint_wr_all    (u_store.maint_wr_all_reg),
    .store_maint_wr_addr   (u_store.maint_wr_addr_reg),
    .hm_bank               (hm_bank_reg),
    .hit_pending_next      (hit_pending_next),
    .hit_recent_next       (hit_recent_next),
    .hit_oldest_next       (hit_oldest_next),
    .hf_valid              (hf_valid_reg),
    .hf_bank               (hf_bank_reg),
    .hf_hit_pending        (hf_hit_pending_reg),
    .hf_hit_recent         (hf_hit_recent_reg),
    .hf_hit_oldest         (hf_hit_oldest_reg),
    .win1_bank             (win1_bank_reg),
    .hf_heavy_index        (hf_heavy_index_reg),
    .hf_bucket_valid       (hf_bucket_valid),
    .hf_bucket_flag        (hf_bucket_flag),
    .hf_bucket_key         (hf_bucket_key),
    .hf_bucket_vote_plus   (hf_bucket_vote_plus),
    .hf_bucket_vote_minus  (hf_bucket_vote_minus),
    .hf_bucket_light_index (hf_bucket_light_index),
    .hd_valid              (hd_valid_reg),
    .hd_query              (hd_query_reg),
    .hd_bank               (hd_bank_reg),
    .hd_key                (hd_key_reg),
    .hd_heavy_index        (hd_heavy_index_reg),
    .hd_light_index        (hd_light_index_reg),
    .hd_match              (u_decide.match),
    .hd_touch              (u_decide.touch),
    .hd_occupied           (u_decide.occupied),
    .hd_current_flag       (u_decide.current_flag),
    .hd_current_key        (u_decide.current_key),
    .hd_current_vote_plus  (u_decide.current_vote_plus),
    .hd_current_vote_minus (u_decide.current_vote_minus),
    .hd_current_light_index(u_decide.current_light_index),
    .hd_table_next         (hd_table_next),
    .hd_fresh_next         (hd_fresh_next),
    .hd_evict_next         (hd_evict_next),
    .hd_word_next          (hd_word_next),
    .hw_valid              (hw_valid_reg),
    .hw_query              (hw_query_reg),
    .hw_bank               (hw_bank_reg),
    .hw_heavy_index        (hw_heavy_index_reg),
    .hw_table              (hw_table_reg),
    .hw_grow               (hw_grow_reg),
    .hw_fresh              (hw_fresh_reg),
    .hw_charge             (hw_charge_reg),
    .hw_word               (hw_word_reg)
);
