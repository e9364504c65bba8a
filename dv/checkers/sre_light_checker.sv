// =============================================================================
// sre_light_checker.sv : latency, forwarding and saturation checks for sre_light
// =============================================================================

module sre_light_checker #(
    parameter int ADDR_W = 13
) (
    input logic clk,
    input logic rst_n,

    // light operation
    input logic        lop_valid,
    input logic        lop_query,
    input logic        lop_update,
    input logic        lop_bank,
    input logic        lop_count_mode,
    input logic [31:0] lop_index,
    input logic [35:0] lop_units,
    input logic [ 5:0] lop_rounding,
    input logic [15:0] lop_tag,
    input logic        lop_found,
    input logic        lop_flag,
    input logic [35:0] lop_vote_plus,

    // maintenance and tallies
    input logic        maint_bank,
    input logic        maint_all_banks,
    input logic        maint_light_rd_en,
    input logic        maint_light_wr_en,
    input logic [ 1:0] tally_clear,
    input logic [95:0] light_lost0,
    input logic [95:0] light_lost1,
    input logic [95:0] light_rounding,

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

  localparam int LATENCY = 4;
  localparam int ROWS = 2;
  localparam int BANKS = 2;
  localparam int RAMS = ROWS * BANKS;
  localparam int GUARD = 4;
  localparam longint PACKET_MAX = 255;
  localparam longint BYTE_MAX = 65535;

  typedef struct packed {
    logic        query;
    logic        write;
    logic        bank;
    logic        mode;
    logic [31:0] index;
    logic [35:0] amount;
    logic [5:0]  rounding;
    logic [15:0] tag;
    logic        found;
    logic        flag;
    logic [35:0] vote_plus;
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
  op_t op_hist[1:LATENCY];
  op_t op_now;
  int  live;

  always_comb begin
    op_now.query     = lop_valid && lop_query;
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
      for (int k = 1; k <= LATENCY; k++) begin
        op_hist[k] <= '0;
      end
    end else begin
      if (live < LATENCY) begin
        live <= live + 1;
      end
      op_hist[1] <= op_now;
      for (int k = 2; k <= LATENCY; k++) begin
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
  // A read at LR sees every write of an earlier cycle. Writes in the read
  // cycle and the two after it, up to the LW write of the operation one stage
  // ahead, must be forwarded, youngest first, from the same bank and word.
  logic [       RAMS-1:0] wr_en_hist  [1:2];
  logic [RAMS*ADDR_W-1:0] wr_addr_hist[1:2];
  logic [    RAMS*64-1:0] wr_data_hist[1:2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en_hist[1] <= '0;
      wr_en_hist[2] <= '0;
    end else begin
      wr_en_hist[1] <= ram_wr_en;
      wr_en_hist[2] <= wr_en_hist[1];
    end
    wr_addr_hist[1] <= ram_wr_addr;
    wr_addr_hist[2] <= wr_addr_hist[1];
    wr_data_hist[1] <= ram_wr_data;
    wr_data_hist[2] <= wr_data_hist[1];
  end

  logic [127:0] expected_base;
  logic [  1:0] forwarded;

  always_comb begin
    logic [       RAMS-1:0] en   [3];
    logic [RAMS*ADDR_W-1:0] addrs[3];
    logic [    RAMS*64-1:0] data [3];
    en[0]    = ram_wr_en;
    addrs[0] = ram_wr_addr;
    data[0]  = ram_wr_data;
    for (int k = 1; k <= 2; k++) begin
      en[k]    = wr_en_hist[k];
      addrs[k] = wr_addr_hist[k];
      data[k]  = wr_data_hist[k];
    end
    for (int r = 0; r < ROWS; r++) begin
      int ram;
      logic [ADDR_W-1:0] addr;
      ram                     = 2 * r + int'(op_hist[2].bank);
      addr                    = op_hist[2].index[16*r+3+:ADDR_W];
      expected_base[64*r+:64] = ram_rd_data[64*ram+:64];
      forwarded[r]            = 1'b0;
      for (int k = 2; k >= 0; k--) begin
        if (en[k][ram] && addrs[k][ADDR_W*ram+:ADDR_W] == addr) begin
          expected_base[64*r+:64] = data[k][64*ram+:64];
          forwarded[r]            = 1'b1;
        end
      end
    end
  end

  generate
    for (genvar r = 0; r < ROWS; r++) begin : g_row_checks
      a_forward_word :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= 2 && (op_hist[2].query || op_hist[2].write) |->
          row_base_word[64*r+:64] == expected_base[64*r+:64])
      else
        $error(
            "sre_light: row %0d word %h at LA, expected %h (forwarded %b)",
            r,
            row_base_word[64*r+:64],
            expected_base[64*r+:64],
            forwarded[r]
        );

      c_forwarded :
      cover property (@(posedge clk) disable iff (!rst_n)
          live >= 2 && (op_hist[2].query || op_hist[2].write) && forwarded[r]);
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
      sum = longint'(row_old_counter[16*r+:16]) + longint'(op_hist[3].amount);
      exp_lost[r] = (sum > max_of(op_hist[3].mode)) ? sum - max_of(op_hist[3].mode) : 0;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      exp_lost_d1[r] <= exp_lost[r];
    end
    exp_sat_d1 <= op_hist[3].write && (exp_lost[0] != 0 || exp_lost[1] != 0);
  end

  generate
    for (genvar r = 0; r < ROWS; r++) begin : g_sat_checks
      a_old_counter :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= 3 && (op_hist[3].query || op_hist[3].write) |->
          64'(row_old_counter[16*r+:16]) ==
          counter_of(
          base_word_d1[64*r+:64], op_hist[3].mode, op_hist[3].index[16*r+:3]
      ))
      else $error("sre_light: row %0d old counter is not the addressed counter", r);

      a_counter_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= 3 && op_hist[3].write |->
          counter_of(
          row_lw_word[64*r+:64], op_hist[3].mode, op_hist[3].index[16*r+:3]
      ) == longint'(row_old_counter[16*r+:16]) + longint'(op_hist[3].amount) - exp_lost[r])
      else $error("sre_light: row %0d counter is not the saturated sum", r);

      a_other_lanes_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= 3 && op_hist[3].write |->
          ((row_lw_word[64*r+:64] ^ base_word_d1[64*r+:64]) &
           ~lane_mask(
          op_hist[3].mode, op_hist[3].index[16*r+:3]
      )) == '0)
      else $error("sre_light: row %0d update changed another counter", r);

      a_write_at_lw :
      assert property (@(posedge clk) disable iff (!rst_n)
          live >= 3 && op_hist[3].write |->
          ram_wr_en[2*r+int'(op_hist[3].bank)] &&
          ram_wr_addr[ADDR_W*(2*r+int'(op_hist[3].bank))+:ADDR_W] ==
          op_hist[3].index[16*r+3+:ADDR_W] &&
          ram_wr_data[64*(2*r+int'(op_hist[3].bank))+:64] == row_lw_word[64*r+:64])
      else $error("sre_light: row %0d update not written at LW", r);

      c_saturated :
      cover property (@(posedge clk) disable iff (!rst_n)
          live >= 3 && op_hist[3].write && exp_lost[r] != 0);
    end
  endgenerate

  a_no_stray_write :
  assert property (@(posedge clk) disable iff (!rst_n) live >= 3 && !op_hist[3].write && !$past(
      maint_light_wr_en
  ) |-> ram_wr_en == '0)
  else $error("sre_light: RAM write without an update or maintenance request");

  a_tally_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      live >= 4 |-> tally_valid == op_hist[4].write &&
      (!tally_valid || tally_bank == op_hist[4].bank &&
       longint'(tally_lost0) == exp_lost_d1[0] && longint'(tally_lost1) == exp_lost_d1[1] &&
       tally_rounding == (op_hist[4].mode ? op_hist[4].rounding : 6'd0)))
  else $error("sre_light: lost units or rounding disagree with the counter update");

  a_stat_light_sat :
  assert property (@(posedge clk) disable iff (!rst_n) live >= 4 |-> stat_light_sat == exp_sat_d1)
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
    .ADDR_W(ADDR_W)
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
    .maint_light_wr_en(maint_light_wr_en),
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
    .row_lw_word({g_row[1].u_row.lw_word_reg, g_row[0].u_row.lw_word_reg}),
    .ram_wr_en({
      g_row[1].u_row.g_bank[1].wr_en,
      g_row[1].u_row.g_bank[0].wr_en,
      g_row[0].u_row.g_bank[1].wr_en,
      g_row[0].u_row.g_bank[0].wr_en
    }),
    .ram_wr_addr({
      g_row[1].u_row.g_bank[1].wr_addr,
      g_row[1].u_row.g_bank[0].wr_addr,
      g_row[0].u_row.g_bank[1].wr_addr,
      g_row[0].u_row.g_bank[0].wr_addr
    }),
    .ram_wr_data({
      g_row[1].u_row.g_bank[1].wr_data,
      g_row[1].u_row.g_bank[0].wr_data,
      g_row[0].u_row.g_bank[1].wr_data,
      g_row[0].u_row.g_bank[0].wr_data
    }),
    .ram_rd_data({
      g_row[1].u_row.ram_rd_data[1],
      g_row[1].u_row.ram_rd_data[0],
      g_row[0].u_row.ram_rd_data[1],
      g_row[0].u_row.ram_rd_data[0]
    }),
    .tally_valid(tally_valid_reg),
    .tally_bank(tally_bank_reg),
    .tally_lost0(tally_lost0_reg),
    .tally_lost1(tally_lost1_reg),
    .tally_rounding(tally_rounding_reg)
);
