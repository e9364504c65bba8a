// =============================================================================
// sre_light_checker.sv : forwarding, saturation and sum checks for sre_light
// =============================================================================

`include "sre_defs.vh"

module sre_light_checker #(
    parameter  int LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS,
    localparam int IDX_W          = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS),
    localparam int ADDR_W         = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS),
    localparam int LIDX_W         = `SRE_LIGHT_ROWS * IDX_W
) (
    input logic clk,
    input logic rst_n,

    // light operation
    input logic              lop_valid,
    input logic              lop_query,
    input logic              lop_update,
    input logic              lop_bank,
    input logic              lop_count_mode,
    input logic [LIDX_W-1:0] lop_index,
    input logic [      35:0] lop_units,
    input logic [       5:0] lop_rounding,
    input logic [      15:0] lop_tag,
    input logic              lop_found,
    input logic              lop_flag,
    input logic [      35:0] lop_vote_plus,

    // maintenance and tallies
    input logic              maint_bank,
    input logic              maint_all_banks,
    input logic              maint_light_rd_en,
    input logic [ADDR_W-1:0] maint_rd_addr,
    input logic              maint_light_wr_en,
    input logic [ADDR_W-1:0] maint_wr_addr,
    input logic [     127:0] light_maint_rd_data,
    input logic [       1:0] tally_clear,
    input logic [      95:0] light_lost0,
    input logic [      95:0] light_lost1,
    input logic [      95:0] light_rounding,

    // query result
    input logic        qres_valid,
    input logic        qres_bank,
    input logic        qres_count_mode,
    input logic [15:0] qres_tag,
    input logic        qres_found,
    input logic        qres_flag,
    input logic [35:0] qres_vote_plus,
    input logic [15:0] qres_light_min,
    input logic        stat_light_sat,

    // internal, row r at [W*r +: W], RAM i = 2 * row + bank
    input logic [       127:0] row_base_word,
    input logic [        31:0] row_old_counter,
    input logic [         1:0] row_lw_write,
    input logic [         1:0] row_lw_bank,
    input logic [2*ADDR_W-1:0] row_lw_addr,
    input logic [       127:0] row_lw_word,
    input logic [         3:0] ram_wr_en,
    input logic [4*ADDR_W-1:0] ram_wr_addr,
    input logic [       255:0] ram_wr_data,
    input logic [       255:0] ram_rd_data,
    input logic                tally_valid,
    input logic                tally_bank,
    input logic [        35:0] tally_lost0,
    input logic [        35:0] tally_lost1,
    input logic [         5:0] tally_rounding
);

  localparam int DEPTH = `SRE_LIGHT_DEPTH(LIGHT_COUNTERS);
  localparam int LATENCY = `SRE_LIGHT_LATENCY;
  localparam int HISTORY = LATENCY + 1;
  localparam int ROWS = 2;
  localparam int BANKS = 2;
  localparam int RAMS = ROWS * BANKS;
  localparam int GUARD = 4;
  localparam longint PACKET_MAX = 255;
  localparam longint BYTE_MAX = 65535;

  // cycles from LR to the later stages
  localparam int AT_LA = `SRE_RAM_RD_LATENCY_REGISTERED;
  localparam int AT_LW = AT_LA + 1;
  localparam int AT_TALLY = AT_LW + 1;

  typedef struct packed {
    logic              query;
    logic              update;
    logic              write;
    logic              bank;
    logic              mode;
    logic [LIDX_W-1:0] index;
    logic [35:0]       amount;
    logic [5:0]        rounding;
    logic [15:0]       tag;
    logic              found;
    logic              flag;
    logic [35:0]       vote_plus;
  } op_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int lane_lsb(logic mode, logic [2:0] lane);
    return mode ? 16 * int'(lane[2:1]) : 8 * int'(lane);
  endfunction

  function automatic logic [63:0] lane_mask(logic mode, logic [2:0] index);
    return (mode ? 64'hFFFF : 64'hFF) << lane_lsb(mode, index[2:0]);
  endfunction

  function automatic longint counter_of(logic [63:0] word, logic mode, logic [2:0] index);
    return longint'((word & lane_mask(mode, index)) >> lane_lsb(mode, index[2:0]));
  endfunction

  function automatic longint max_of(logic mode);
    return mode ? BYTE_MAX : PACKET_MAX;
  endfunction

  // ---------------------------------------------------------------------------
  // Operation history
  // ---------------------------------------------------------------------------
  // op_hist[k] is the operation that was at LR k cycles ago
  op_t op_hist[1:HISTORY];
  op_t op_now;
  int  live;

  always_comb begin
    op_now.query     = lop_valid && lop_query;
    op_now.update    = lop_valid && !lop_query && lop_update;
    op_now.write     = lop_valid && !lop_query && lop_update && (lop_units != '0);
    op_now.bank      = lop_bank;
    op_now.mode      = lop_count_mode;
    op_now.index     = lop_index;
    op_now.amount    = lop_units;
    op_now.rounding  = lop_rounding;
    op_now.tag       = lop_tag;
    op_now.found     = lop_found;
    op_now.flag      = lop_flag;
    op_now.vote_plus = lop_vote_plus;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 0;
      for (int k = 1; k <= HISTORY; k++) begin
        op_hist[k] <= '0;
      end
    end else begin
      if (live < HISTORY) begin
        live <= live + 1;
      end
      op_hist[1] <= op_now;
      for (int k = 2; k <= HISTORY; k++) begin
        op_hist[k] <= op_hist[k-1];
      end
    end
  end

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {lop_valid, maint_light_rd_en, maint_light_wr_en, tally_clear}
  ))
  else $error("sre_light: unknown control input");

  a_lop_known :
  assert property (@(posedge clk) disable iff (!rst_n) lop_valid |-> !$isunknown(
      {lop_query, lop_bank, lop_count_mode, lop_index}
  ) && (lop_query || !$isunknown(
      {lop_update, lop_units, lop_rounding}
  )))
  else $error("sre_light: unknown light operation field");

  // ---------------------------------------------------------------------------
  // Query result latency and fields
  // ---------------------------------------------------------------------------
  a_qres_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= LATENCY |-> qres_valid == op_hist[LATENCY].query)
  else $error("sre_light: qres_valid not %0d cycles after the query", LATENCY);

  a_qres_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid |-> qres_bank == op_hist[LATENCY].bank &&
      qres_count_mode == op_hist[LATENCY].mode && qres_tag == op_hist[LATENCY].tag &&
      qres_found == op_hist[LATENCY].found && qres_flag == op_hist[LATENCY].flag &&
      qres_vote_plus == op_hist[LATENCY].vote_plus)
  else $error("sre_light: query result fields do not follow the query");

  a_qres_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {qres_valid, stat_light_sat}
  ) && (!qres_valid || !$isunknown(
      {qres_bank, qres_count_mode, qres_light_min}
  )))
  else $error("sre_light: unknown query result or statistics pulse");

  a_qres_min_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid && !qres_count_mode |-> 64'(qres_light_min) <= PACKET_MAX)
  else $error("sre_light: packet-mode minimum %0d above the counter maximum", qres_light_min);

  // ---------------------------------------------------------------------------
  // Forwarding
  // ---------------------------------------------------------------------------
  // A read presented at LR sees every write presented in an earlier cycle.
  // Writes presented in the read cycle and the three after it, up to the LW
  // write of the operation one stage ahead, must be forwarded, youngest first,
  // from the same bank and word. The one in the read cycle meets the read on
  // one tile edge, where the RAM returns undefined data.
  localparam int WINDOW = AT_LA + 1;
  localparam int FROM_RAM = WINDOW;

  logic [       RAMS-1:0] wr_en_hist  [1:WINDOW-1];
  logic [RAMS*ADDR_W-1:0] wr_addr_hist[1:WINDOW-1];
  logic [    RAMS*64-1:0] wr_data_hist[1:WINDOW-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k < WINDOW; k++) begin
        wr_en_hist[k] <= '0;
      end
    end else begin
      wr_en_hist[1] <= ram_wr_en;
      for (int k = 2; k < WINDOW; k++) begin
        wr_en_hist[k] <= wr_en_hist[k-1];
      end
    end
    wr_addr_hist[1] <= ram_wr_addr;
    wr_data_hist[1] <= ram_wr_data;
    for (int k = 2; k < WINDOW; k++) begin
      wr_addr_hist[k] <= wr_addr_hist[k-1];
      wr_data_hist[k] <= wr_data_hist[k-1];
    end
  end

  // source[r] is the age of the write the word comes from, 0 for the LW
  // write of this cycle, or FROM_RAM
  logic [127:0] expected_base;
  logic [127:0] ram_base;
  logic [  1:0] forwarded;
  int           source        [ROWS];

  always_comb begin
    logic [       RAMS-1:0] en   [WINDOW];
    logic [RAMS*ADDR_W-1:0] addrs[WINDOW];
    logic [    RAMS*64-1:0] data [WINDOW];
    en[0]    = ram_wr_en;
    addrs[0] = ram_wr_addr;
    data[0]  = ram_wr_data;
    for (int k = 1; k < WINDOW; k++) begin
      en[k]    = wr_en_hist[k];
      addrs[k] = wr_addr_hist[k];
      data[k]  = wr_data_hist[k];
    end
    for (int r = 0; r < ROWS; r++) begin
      int ram;
      logic [ADDR_W-1:0] addr;
      ram                     = 2 * r + int'(op_hist[AT_LA].bank);
      addr                    = op_hist[AT_LA].index[IDX_W*r+3+:ADDR_W];
      ram_base[64*r+:64]      = ram_rd_data[64*ram+:64];
      expected_base[64*r+:64] = ram_rd_data[64*ram+:64];
      forwarded[r]            = 1'b0;
      source[r]               = FROM_RAM;
      for (int k = WINDOW - 1; k >= 0; k--) begin
        if (en[k][ram] && addrs[k][ADDR_W*ram+:ADDR_W] == addr) begin
          expected_base[64*r+:64] = data[k][64*ram+:64];
          forwarded[r]            = 1'b1;
          source[r]               = k;
        end
      end
    end
  end

  logic based;

  assign based = live >= AT_LA && (op_hist[AT_LA].query || op_hist[AT_LA].write);

  generate
    for (genvar r = 0; r < ROWS; r++) begin : g_row_checks
      logic packets;
      logic bytes;
      logic differs;

      assign packets = based && op_hist[AT_LA].mode == 1'b0;
      assign bytes   = based && op_hist[AT_LA].mode == 1'b1;
      assign differs = expected_base[64*r+:64] != ram_base[64*r+:64];

      a_forward_word :
      assert property (@(posedge clk) disable iff (!rst_n)
          based |-> row_base_word[64*r+:64] == expected_base[64*r+:64])
      else
        $error(
            "sre_light: row %0d word %h at LA, expected %h (forwarded %b, age %0d)",
            r,
            row_base_word[64*r+:64],
            expected_base[64*r+:64],
            forwarded[r],
            source[r]
        );

      c_forwarded :
      cover property (@(posedge clk) disable iff (!rst_n) based && forwarded[r]);

      // A forwarded word that differs from the RAM word shows that the
      // forward was needed
      c_base_near_packets :
      cover property (@(posedge clk) disable iff (!rst_n) packets && source[r] == 0 && differs);

      c_base_lw_packets :
      cover property (@(posedge clk) disable iff (!rst_n) packets && source[r] == 1 && differs);

      c_base_w2_packets :
      cover property (@(posedge clk) disable iff (!rst_n) packets && source[r] == 2 && differs);

      c_base_w3_packets :
      cover property (@(posedge clk) disable iff (!rst_n) packets && source[r] == 3 && differs);

      c_base_ram_packets :
      cover property (@(posedge clk) disable iff (!rst_n) packets && source[r] == FROM_RAM);

      c_base_near_bytes :
      cover property (@(posedge clk) disable iff (!rst_n) bytes && source[r] == 0 && differs);

      c_base_lw_bytes :
      cover property (@(posedge clk) disable iff (!rst_n) bytes && source[r] == 1 && differs);

      c_base_w2_bytes :
      cover property (@(posedge clk) disable iff (!rst_n) bytes && source[r] == 2 && differs);

      c_base_w3_bytes :
      cover property (@(posedge clk) disable iff (!rst_n) bytes && source[r] == 3 && differs);

      c_base_ram_bytes :
      cover property (@(posedge clk) disable iff (!rst_n) bytes && source[r] == FROM_RAM);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Saturating add and lost units
  // ---------------------------------------------------------------------------
  logic   [127:0] base_word_d1;
  longint         exp_lost     [ROWS];
  longint         exp_lost_d1  [ROWS];
  logic           exp_sat_d1;

  always_ff @(posedge clk) begin
    base_word_d1 <= row_base_word;
  end

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      longint sum;
      sum = longint'(row_old_counter[16*r+:16]) + longint'(op_hist[AT_LW].amount);
      exp_lost[r] = (sum > max_of(op_hist[AT_LW].mode)) ? sum - max_of(op_hist[AT_LW].mode) : 0;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      exp_lost_d1[r] <= exp_lost[r];
    end
    exp_sat_d1 <= op_hist[AT_LW].write && (exp_lost[0] != 0 || exp_lost[1] != 0);
  end

  generate
    for (genvar r = 0; r < ROWS; r++) begin : g_sat_checks
      a_old_counter :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= AT_LW && (op_hist[AT_LW].query || op_hist[AT_LW].write) |->
          64'(row_old_counter[16*r+:16]) ==
          counter_of(
          base_word_d1[64*r+:64], op_hist[AT_LW].mode, op_hist[AT_LW].index[IDX_W*r+:3]
      ))
      else $error("sre_light: row %0d old counter is not the addressed counter", r);

      a_counter_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= AT_LW && op_hist[AT_LW].write |->
          counter_of(
          row_lw_word[64*r+:64], op_hist[AT_LW].mode, op_hist[AT_LW].index[IDX_W*r+:3]
      ) == longint'(row_old_counter[16*r+:16]) + longint'(op_hist[AT_LW].amount) - exp_lost[r])
      else $error("sre_light: row %0d counter is not the saturated sum", r);

      a_other_lanes_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= AT_LW && op_hist[AT_LW].write |->
          ((row_lw_word[64*r+:64] ^ base_word_d1[64*r+:64]) &
           ~lane_mask(
          op_hist[AT_LW].mode, op_hist[AT_LW].index[IDX_W*r+:3]
      )) == '0)
      else $error("sre_light: row %0d update changed another counter", r);

      a_write_at_lw :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= AT_LW && op_hist[AT_LW].write |->
          ram_wr_en[2*r+int'(op_hist[AT_LW].bank)] &&
          ram_wr_addr[ADDR_W*(2*r+int'(op_hist[AT_LW].bank))+:ADDR_W] ==
          op_hist[AT_LW].index[IDX_W*r+3+:ADDR_W] &&
          ram_wr_data[64*(2*r+int'(op_hist[AT_LW].bank))+:64] == row_lw_word[64*r+:64])
      else $error("sre_light: row %0d update not written at LW", r);

      c_saturated :
      cover property (@(posedge clk) disable iff (!rst_n)
          live >= AT_LW && op_hist[AT_LW].write && exp_lost[r] != 0);
    end
  endgenerate

  a_no_stray_write :
  assert property (@(posedge clk) disable iff (!rst_n) live >= AT_LW && !op_hist[AT_LW].write &&
      !maint_light_wr_en |-> ram_wr_en == '0)
  else $error("sre_light: RAM write without an update or maintenance request");

  a_tally_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= AT_TALLY |-> tally_valid == op_hist[AT_TALLY].write &&
      (!tally_valid || tally_bank == op_hist[AT_TALLY].bank &&
       longint'(tally_lost0) == exp_lost_d1[0] && longint'(tally_lost1) == exp_lost_d1[1] &&
       tally_rounding == (op_hist[AT_TALLY].mode ? op_hist[AT_TALLY].rounding : 6'd0)))
  else $error("sre_light: lost units or rounding disagree with the counter update");

  a_stat_light_sat :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= AT_TALLY |-> stat_light_sat == exp_sat_d1)
  else $error("sre_light: stat_light_sat disagrees with the lost units");

  // ---------------------------------------------------------------------------
  // Tallies
  // ---------------------------------------------------------------------------
  generate
    for (genvar b = 0; b < BANKS; b++) begin : g_tally_checks
      logic        add;
      logic [47:0] lost0;
      logic [47:0] lost1;
      logic [47:0] rounding;

      assign add      = tally_valid && tally_bank == b;
      assign lost0    = light_lost0[48*b+:48];
      assign lost1    = light_lost1[48*b+:48];
      assign rounding = light_rounding[48*b+:48];

      logic [47:0] lost0_expected;
      logic [47:0] lost1_expected;
      logic [47:0] rounding_expected;

      always_ff @(posedge clk) begin
        lost0_expected <= (tally_clear[b] ? 48'd0 : lost0) + (add ? 48'(tally_lost0) : 48'd0);
        lost1_expected <= (tally_clear[b] ? 48'd0 : lost1) + (add ? 48'(tally_lost1) : 48'd0);
        rounding_expected <= (tally_clear[b] ? 48'd0 : rounding) +
            (add ? 48'(tally_rounding) : 48'd0);
      end

      a_tally_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= 1 |-> lost0 == lost0_expected && lost1 == lost1_expected &&
          rounding == rounding_expected)
      else
        $error(
            "sre_light: bank %0d tallies %0d %0d %0d, expected %0d %0d %0d",
            b,
            lost0,
            lost1,
            rounding,
            lost0_expected,
            lost1_expected,
            rounding_expected
        );

      c_tally_clear :
      cover property (@(posedge clk) disable iff (!rst_n) tally_clear[b] && lost0 != '0);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sequential mirror of both banks
  // ---------------------------------------------------------------------------
  // maintenance writes per bank, decoded from the ports
  logic [BANKS-1:0] maint_clear;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      maint_clear[b] = maint_light_wr_en && (maint_all_banks || maint_bank == 1'(b));
    end
  end

  // The mirror takes each row's LW write and the maintenance clears in the
  // cycle they are presented to the RAMs, so it holds what a sequential read
  // of each word returns. It lives across resets like the RAMs do, and a word
  // counts as known once it has been written. The known flags start at zero
  // because they are 2-state.
  logic [63:0] mirror[BANKS][ROWS][DEPTH];
  bit          known [BANKS][ROWS][DEPTH];

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      if (row_lw_write[r]) begin
        mirror[row_lw_bank[r]][r][row_lw_addr[ADDR_W*r+:ADDR_W]] <= row_lw_word[64*r+:64];
        known[row_lw_bank[r]][r][row_lw_addr[ADDR_W*r+:ADDR_W]]  <= 1'b1;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (maint_clear[b]) begin
        for (int r = 0; r < ROWS; r++) begin
          mirror[b][r][maint_wr_addr] <= '0;
          known[b][r][maint_wr_addr]  <= 1'b1;
        end
      end
    end
  end

  // The word as a sequential read sees it in this cycle, after the writes
  // presented in this cycle
  function automatic logic [63:0] sequential_word(logic bank, int r, logic [ADDR_W-1:0] addr);
    if (maint_clear[bank] && maint_wr_addr == addr) begin
      return '0;
    end
    if (row_lw_write[r] && row_lw_bank[r] == bank && row_lw_addr[ADDR_W*r+:ADDR_W] == addr) begin
      return row_lw_word[64*r+:64];
    end
    return mirror[bank][r][addr];
  endfunction

  function automatic bit sequential_known(logic bank, int r, logic [ADDR_W-1:0] addr);
    return known[bank][r][addr] || (maint_clear[bank] && maint_wr_addr == addr) ||
        (row_lw_write[r] && row_lw_bank[r] == bank && row_lw_addr[ADDR_W*r+:ADDR_W] == addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Forwarding equivalence
  // ---------------------------------------------------------------------------
  // The word an operation uses at LA must be the word a sequential read
  // returns after every earlier operation, including the LW write of the
  // operation one stage ahead.
  logic [ROWS-1:0] la_known;
  logic [ROWS-1:0] la_equal;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      logic [ADDR_W-1:0] addr;
      addr        = op_hist[AT_LA].index[IDX_W*r+3+:ADDR_W];
      la_known[r] = sequential_known(op_hist[AT_LA].bank, r, addr);
      la_equal[r] = row_base_word[64*r+:64] == sequential_word(op_hist[AT_LA].bank, r, addr);
    end
  end

  a_read_initialized :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= AT_LA && (op_hist[AT_LA].query || op_hist[AT_LA].write) |-> &la_known)
  else $error("sre_light: bank %0d read at LA before its words were written", op_hist[AT_LA].bank);

  a_forward_la :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= AT_LA && (op_hist[AT_LA].query || op_hist[AT_LA].write) |-> &la_equal)
  else $error("sre_light: LA words differ from a sequential read in rows %b", ~la_equal);

  // A maintenance read returns the sequential word of its enable cycle
  // SRE_MAINT_RD_LATENCY cycles later
  localparam int MAINT_DATA_DELAY = `SRE_MAINT_RD_LATENCY;

  logic [127:0] maint_expected[1:MAINT_DATA_DELAY];
  logic         maint_expect  [1:MAINT_DATA_DELAY];

  always_ff @(posedge clk) begin
    logic [127:0] words;
    logic         defined;
    defined = maint_light_rd_en;
    for (int r = 0; r < ROWS; r++) begin
      words[64*r+:64] = mirror[maint_bank][r][maint_rd_addr];
      defined &= known[maint_bank][r][maint_rd_addr];
      // a write to the read address in the read cycle leaves the data undefined
      if ((row_lw_write[r] && row_lw_bank[r] == maint_bank &&
           row_lw_addr[ADDR_W*r+:ADDR_W] == maint_rd_addr) ||
          (maint_clear[maint_bank] && maint_wr_addr == maint_rd_addr)) begin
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
      maint_expect[MAINT_DATA_DELAY] |-> light_maint_rd_data == maint_expected[MAINT_DATA_DELAY])
  else $error("sre_light: maintenance read data differs from the sequential words");

  // A maintenance write is presented to both rows in its enable cycle, so
  // the wrapper input registers put it in the RAM one cycle later
  generate
    for (genvar i = 0; i < RAMS; i++) begin : g_maint_write_checks
      a_maint_write_presented :
      assert property (@(posedge clk) disable iff (!rst_n)
          maint_clear[i%BANKS] |-> ram_wr_en[i] && ram_wr_addr[ADDR_W*i+:ADDR_W] == maint_wr_addr &&
          ram_wr_data[64*i+:64] == '0)
      else $error("sre_light: maintenance write not presented to RAM %0d in its cycle", i);
    end
  endgenerate

  c_maint_read :
  cover property (@(posedge clk) disable iff (!rst_n) maint_expect[MAINT_DATA_DELAY]);

  // ---------------------------------------------------------------------------
  // Counters never fall
  // ---------------------------------------------------------------------------
  // A light minimum that never falls within an epoch is what keeps an evicted
  // or charged key's estimate from dropping.
  logic [ROWS-1:0] counters_kept;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      logic [63:0] previous;
      previous = mirror[op_hist[AT_LW].bank][r][op_hist[AT_LW].index[IDX_W*r+3+:ADDR_W]];
      counters_kept[r] = 1'b1;
      if (!known[op_hist[AT_LW].bank][r][op_hist[AT_LW].index[IDX_W*r+3+:ADDR_W]]) begin
        continue;
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (counter_of(
                row_lw_word[64*r+:64], op_hist[AT_LW].mode, 3'(lane)
            ) < counter_of(
                previous, op_hist[AT_LW].mode, 3'(lane)
            )) begin
          counters_kept[r] = 1'b0;
        end
      end
    end
  end

  a_counters_never_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= AT_LW && op_hist[AT_LW].write |-> &counters_kept)
  else
    $error(
        "sre_light: update at index %h lowers a counter in rows %b",
        op_hist[AT_LW].index,
        ~counters_kept
    );

  // ---------------------------------------------------------------------------
  // Sum conservation of an update
  // ---------------------------------------------------------------------------
  // In each row, the change of the addressed counter at the LW write plus the
  // change of the row's lost tally two cycles later equals the update's units,
  // and the rounding tally changes by exactly the rounding carried. The
  // counter change is taken against the sequential word, and the tally change
  // against the tally as left by a clear in the same cycle.
  localparam longint TALLY_MASK = (64'd1 << 48) - 1;

  longint counter_change   [ROWS];
  longint counter_change_d1[ROWS];
  longint counter_change_d2[ROWS];
  logic   [47:0] lost_base [BANKS][ROWS];
  logic   [47:0] round_base[BANKS];

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      logic [63:0] previous;
      logic [ 2:0] lane;
      previous = mirror[op_hist[AT_LW].bank][r][op_hist[AT_LW].index[IDX_W*r+3+:ADDR_W]];
      lane = op_hist[AT_LW].index[IDX_W*r+:3];
      counter_change[r] = !op_hist[AT_LW].write ? 0 :
          counter_of(row_lw_word[64*r+:64], op_hist[AT_LW].mode, lane) -
          counter_of(previous, op_hist[AT_LW].mode, lane);
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      counter_change_d1[r] <= counter_change[r];
      counter_change_d2[r] <= counter_change_d1[r];
    end
    for (int b = 0; b < BANKS; b++) begin
      lost_base[b][0] <= tally_clear[b] ? 48'd0 : light_lost0[48*b+:48];
      lost_base[b][1] <= tally_clear[b] ? 48'd0 : light_lost1[48*b+:48];
      round_base[b]   <= tally_clear[b] ? 48'd0 : light_rounding[48*b+:48];
    end
  end

  logic [ROWS-1:0] row_conserved;
  logic            rounding_conserved;

  always_comb begin
    logic [47:0] lost_now[ROWS];
    lost_now[0] = light_lost0[48*op_hist[HISTORY].bank+:48];
    lost_now[1] = light_lost1[48*op_hist[HISTORY].bank+:48];
    for (int r = 0; r < ROWS; r++) begin
      logic [47:0] lost_change;
      lost_change = lost_now[r] - lost_base[op_hist[HISTORY].bank][r];
      row_conserved[r] = ((counter_change_d2[r] + longint'(lost_change)) & TALLY_MASK) ==
          (longint'(op_hist[HISTORY].amount) & TALLY_MASK);
    end
    rounding_conserved = (light_rounding[48*op_hist[HISTORY].bank+:48] - round_base[op_hist[HISTORY].bank]) == 48'(op_hist[HISTORY].rounding);
  end

  a_sum_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= HISTORY && op_hist[HISTORY].update |-> &row_conserved)
  else
    $error(
        "sre_light: update of %0d units at index %h not conserved in rows %b",
        op_hist[HISTORY].amount,
        op_hist[HISTORY].index,
        ~row_conserved
    );

  a_rounding_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= HISTORY && op_hist[HISTORY].update |-> rounding_conserved)
  else
    $error(
        "sre_light: rounding tally of bank %0d does not change by the carried %0d",
        op_hist[HISTORY].bank,
        op_hist[HISTORY].rounding
    );

  c_sum_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      live >= HISTORY && op_hist[HISTORY].update && op_hist[HISTORY].mode &&
      counter_change_d2[0] != longint'(op_hist[HISTORY].amount));

  c_sum_rounding :
  cover property (@(posedge clk) disable iff (!rst_n)
      live >= HISTORY && op_hist[HISTORY].update && op_hist[HISTORY].rounding != '0);

  // ---------------------------------------------------------------------------
  // Maintenance exclusion
  // ---------------------------------------------------------------------------
  // The maintenance channel and the pipeline never use one bank within a few
  // cycles of each other, because the RAM ports are shared without arbitration.
  generate
    for (genvar b = 0; b < BANKS; b++) begin : g_maint_checks
      logic             maint_access;
      logic             pipe_access;
      logic [GUARD-1:0] maint_recent;
      logic [GUARD-1:0] pipe_recent;

      assign maint_access = (maint_light_wr_en && (maint_all_banks || maint_bank == b)) ||
          (maint_light_rd_en && maint_bank == b);
      assign pipe_access = (op_now.query || op_now.write) && op_now.bank == b;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          maint_recent <= '0;
          pipe_recent  <= '0;
        end else begin
          maint_recent <= {maint_recent[GUARD-2:0], maint_access};
          pipe_recent  <= {pipe_recent[GUARD-2:0], pipe_access};
        end
      end

      a_no_pipe_in_maint :
      assert property (@(posedge clk) disable iff (!rst_n)
          pipe_access |-> !maint_access && maint_recent == '0)
      else $error("sre_light: pipeline access to bank %0d during maintenance", b);

      a_no_maint_in_pipe :
      assert property (@(posedge clk) disable iff (!rst_n) maint_access |-> pipe_recent == '0)
      else $error("sre_light: maintenance access to bank %0d with operations in flight", b);
    end
  endgenerate

endmodule

bind sre_light sre_light_checker #(
    .LIGHT_COUNTERS(LIGHT_COUNTERS)
) u_sre_light_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lop_valid(lop_valid),
    .lop_query(lop_query),
    .lop_update(lop_update),
    .lop_bank(lop_bank),
    .lop_count_mode(lop_count_mode),
    .lop_index(lop_index),
    .lop_units(lop_units),
    .lop_rounding(lop_rounding),
    .lop_tag(lop_tag),
    .lop_found(lop_found),
    .lop_flag(lop_flag),
    .lop_vote_plus(lop_vote_plus),
    .maint_bank(maint_bank),
    .maint_all_banks(maint_all_banks),
    .maint_light_rd_en(maint_light_rd_en),
    .maint_rd_addr(maint_rd_addr),
    .maint_light_wr_en(maint_light_wr_en),
    .maint_wr_addr(maint_wr_addr),
    .light_maint_rd_data(light_maint_rd_data),
    .tally_clear(tally_clear),
    .light_lost0(light_lost0),
    .light_lost1(light_lost1),
    .light_rounding(light_rounding),
    .qres_valid(qres_valid),
    .qres_bank(qres_bank),
    .qres_count_mode(qres_count_mode),
    .qres_tag(qres_tag),
    .qres_found(qres_found),
    .qres_flag(qres_flag),
    .qres_vote_plus(qres_vote_plus),
    .qres_light_min(qres_light_min),
    .stat_light_sat(stat_light_sat),
    .row_base_word({g_row[1].u_row.base_word, g_row[0].u_row.base_word}),
    .row_old_counter({g_row[1].u_row.old_counter, g_row[0].u_row.old_counter}),
    .row_lw_write({g_row[1].u_row.lw_write_reg, g_row[0].u_row.lw_write_reg}),
    .row_lw_bank({g_row[1].u_row.lw_bank_reg, g_row[0].u_row.lw_bank_reg}),
    .row_lw_addr({g_row[1].u_row.lw_addr_reg, g_row[0].u_row.lw_addr_reg}),
    .row_lw_word({g_row[1].u_row.lw_word_reg, g_row[0].u_row.lw_word_reg}),
    .ram_wr_en({
      g_row[1].u_row.g_bank[1].u_ram.wr_en,
      g_row[1].u_row.g_bank[0].u_ram.wr_en,
      g_row[0].u_row.g_bank[1].u_ram.wr_en,
      g_row[0].u_row.g_bank[0].u_ram.wr_en
    }),
    .ram_wr_addr({
      g_row[1].u_row.g_bank[1].u_ram.wr_addr,
      g_row[1].u_row.g_bank[0].u_ram.wr_addr,
      g_row[0].u_row.g_bank[1].u_ram.wr_addr,
      g_row[0].u_row.g_bank[0].u_ram.wr_addr
    }),
    .ram_wr_data({
      g_row[1].u_row.g_bank[1].u_ram.wr_data,
      g_row[1].u_row.g_bank[0].u_ram.wr_data,
      g_row[0].u_row.g_bank[1].u_ram.wr_data,
      g_row[0].u_row.g_bank[0].u_ram.wr_data
    }),
    .ram_rd_data({
      g_row[1].u_row.g_bank[1].u_ram.rd_data,
      g_row[1].u_row.g_bank[0].u_ram.rd_data,
      g_row[0].u_row.g_bank[1].u_ram.rd_data,
      g_row[0].u_row.g_bank[0].u_ram.rd_data
    }),
    .tally_valid(tally_valid_reg),
    .tally_bank(tally_bank_reg),
    .tally_lost0(tally_lost0_reg),
    .tally_lost1(tally_lost1_reg),
    .tally_rounding(tally_rounding_reg)
);
