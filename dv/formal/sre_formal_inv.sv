// =============================================================================
// sre_formal_inv.sv : row sum composition and estimate bound
// =============================================================================
`include "sre_defs.vh"

// PART 0 composes sre_heavy and sre_light and checks the row sum change of
// every operation. PART 1 runs sre_query behind a sequential reference of one
// tracked key and checks that no response falls below its true count.
module sre_formal_inv #(
    parameter int HEAVY_TABLES      = 2,
    parameter int HEAVY_DEPTH       = 4,
    parameter int LIGHT_COUNTERS    = 64,
    parameter int PART              = 0,
    parameter int COUNT_MODES       = 2,
    parameter int COVERS            = 0,
    // 1 takes the heavy half at the light operation as proved by the heavy
    // harness, so that the induction need not reach back into the decision
    parameter int HEAVY_HALF_PROVED = 0
) (
    input logic clk,

    // free stimulus, sampled every cycle
    input logic                                                        in_valid,
    input logic                                                        in_query,
    input logic                                                        in_bank,
    input logic [                                      `SRE_KEY_W-1:0] in_key,
    input logic [                                      `SRE_LEN_W-1:0] in_length,
    input logic [                                      `SRE_TAG_W-1:0] in_tag,
    input logic [      HEAVY_TABLES*`SRE_HEAVY_IDX_W(HEAVY_DEPTH)-1:0] in_heavy_index,
    input logic [`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] in_light_index,
    input logic [                                                 1:0] in_kind,
    input logic [                                                 3:0] in_choice,
    input logic [                                     `SRE_VOTE_W-1:0] in_other_vote,
    input logic [                                 `SRE_LIGHT_ROWS-1:0] in_add_enable,
    input logic [                                `SRE_LIGHT_MIN_W-1:0] in_add_units0,
    input logic [                                `SRE_LIGHT_MIN_W-1:0] in_add_units1,
    input logic                                                        in_rsp_ready
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int T = HEAVY_TABLES;
  localparam int ROWS = `SRE_LIGHT_ROWS;
  localparam int BANKS = `SRE_BANKS;
  localparam int HIDX_W = `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam int LIDX_W = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam int MADDR_W = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS);
  localparam int KEY_W = `SRE_KEY_W;
  localparam int VOTE_W = `SRE_VOTE_W;
  localparam int INC_W = `SRE_INC_W;
  localparam int UNITS_W = `SRE_UNITS_W;
  localparam int ROUND_W = `SRE_ROUND_W;
  localparam int TALLY_W = `SRE_TALLY_W;
  localparam int MIN_W = `SRE_LIGHT_MIN_W;
  localparam int EST_W = `SRE_EST_W;
  localparam int TAG_W = `SRE_TAG_W;
  localparam int EPOCH_W = `SRE_EPOCH_W;
  localparam int GEN_W = `SRE_GEN_W;
  localparam int WORD_W = `SRE_LIGHT_WORD_W;
  localparam int BUCKET_W = `SRE_BUCKET_W;
  localparam int CREDITS = 4;
  localparam int TRUE_W = EST_W + 1;

  localparam int PART_ROW_SUM = 0;
  localparam int PART_ESTIMATE = 1;

  localparam logic [VOTE_W-1:0] VOTE_MAX = `SRE_VOTE_MAX;
  localparam logic [TRUE_W-1:0] TRUE_MAX = {TRUE_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Free constants
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0]                    bank_count_mode;
  logic [BANKS-1:0][`SRE_LAMBDA_W-1:0] bank_lambda;
  logic [BANKS-1:0][ `SRE_EPOCH_W-1:0] bank_epoch;
  logic [BANKS-1:0][   `SRE_GEN_W-1:0] bank_generation;

  always_ff @(posedge clk) begin
    bank_count_mode <= bank_count_mode;
    bank_lambda     <= bank_lambda;
    bank_epoch      <= bank_epoch;
    bank_generation <= bank_generation;
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      assume (bank_lambda[b] >= `SRE_LAMBDA_LOG2_MIN);
      assume (bank_lambda[b] <= `SRE_LAMBDA_LOG2_MAX);
      if (COUNT_MODES < 2) begin
        assume (bank_count_mode[b] == COUNT_MODES[0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // The first cycle resets the control state. RAM words and every register
  // without reset start arbitrary.
  logic first_reg;
  logic rst_n;

  initial first_reg = 1'b1;

  always_ff @(posedge clk) begin
    first_reg <= 1'b0;
  end

  assign rst_n = !first_reg;

  // ---------------------------------------------------------------------------
  // Operation increments
  // ---------------------------------------------------------------------------
  logic               op_count_mode;
  logic [  INC_W-1:0] op_increment;
  logic [UNITS_W-1:0] op_units;

  assign op_count_mode = bank_count_mode[in_bank];
  assign op_increment  = op_count_mode ? in_length : INC_W'(1);
  assign op_units      = units_of(op_increment, op_count_mode);

  function automatic logic [UNITS_W-1:0] units_of(input logic [INC_W-1:0] increment,
                                                  input logic bytes);
    logic [INC_W+6-1:0] rounded;
    rounded = {6'd0, increment} + 22'd63;
    return bytes ? UNITS_W'(rounded[INC_W+6-1:6]) : UNITS_W'(1);
  endfunction

  generate
    if (PART == PART_ROW_SUM) begin : g_row_sum

      // -----------------------------------------------------------------------
      // Units under test
      // -----------------------------------------------------------------------
      localparam int LAST = 10;

      logic                     lop_valid;
      logic                     lop_query;
      logic                     lop_update;
      logic                     lop_bank;
      logic                     lop_count_mode;
      logic [  ROWS*LIDX_W-1:0] lop_index;
      logic [       VOTE_W-1:0] lop_units;
      logic [      ROUND_W-1:0] lop_rounding;
      logic [        TAG_W-1:0] lop_tag;
      logic                     lop_found;
      logic                     lop_flag;
      logic [       VOTE_W-1:0] lop_vote_plus;
      logic [   T*BUCKET_W-1:0] heavy_maint_rd_data;
      logic [  ROWS*WORD_W-1:0] light_maint_rd_data;
      logic [BANKS*TALLY_W-1:0] light_lost0;
      logic [BANKS*TALLY_W-1:0] light_lost1;
      logic [BANKS*TALLY_W-1:0] light_rounding;
      logic                     qres_valid;
      logic                     qres_bank;
      logic                     qres_count_mode;
      logic [        TAG_W-1:0] qres_tag;
      logic                     qres_found;
      logic                     qres_flag;
      logic [       VOTE_W-1:0] qres_vote_plus;
      logic [        MIN_W-1:0] qres_light_min;
      logic                     stat_eviction;
      logic                     stat_vplus_sat;
      logic                     stat_heavy_bank;
      logic                     stat_light_sat;

      sre_heavy #(
          .HEAVY_TABLES  (HEAVY_TABLES),
          .HEAVY_DEPTH   (HEAVY_DEPTH),
          .LIGHT_COUNTERS(LIGHT_COUNTERS)
      ) u_heavy (
          .clk                (clk),
          .rst_n              (rst_n),
          .hs_valid           (rst_n && in_valid),
          .hs_query           (in_query),
          .hs_bank            (in_bank),
          .hs_key             (in_key),
          .hs_count_mode      (op_count_mode),
          .hs_lambda_log2     (bank_lambda[in_bank]),
          .hs_increment       (op_increment),
          .hs_units           (op_units),
          .hs_tag             (in_tag),
          .hs_heavy_index     (in_heavy_index),
          .hs_light_index     (in_light_index),
          .maint_bank         (1'b0),
          .maint_all_banks    (1'b0),
          .maint_heavy_rd_en  (1'b0),
          .maint_rd_addr      ({MADDR_W{1'b0}}),
          .maint_heavy_wr_en  (1'b0),
          .maint_wr_addr      ({MADDR_W{1'b0}}),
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
          .maint_bank         (1'b0),
          .maint_all_banks    (1'b0),
          .maint_light_rd_en  (1'b0),
          .maint_rd_addr      ({MADDR_W{1'b0}}),
          .maint_light_wr_en  (1'b0),
          .maint_wr_addr      ({MADDR_W{1'b0}}),
          .light_maint_rd_data(light_maint_rd_data),
          .tally_clear        ({BANKS{1'b0}}),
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

      // -----------------------------------------------------------------------
      // Operation history
      // -----------------------------------------------------------------------
      // hist[k] is the operation issued k + 1 cycles ago. Each change of the
      // tables is attached to it in the cycle the pipeline makes it.
      typedef struct packed {
        logic                   valid;
        logic                   query;
        logic                   bank;
        logic                   bytes;
        logic [INC_W-1:0]       increment;
        logic                   old_valid;
        logic [VOTE_W-1:0]      old_vote_plus;
        logic [VOTE_W:0]        heavy_delta;
        logic                   update;
        logic [VOTE_W-1:0]      light_units;
        logic [ROUND_W-1:0]     rounding;
        logic [ROWS*LIDX_W-1:0] index;
        logic [ROWS-1:0][20:0]  light_delta;
        logic [TALLY_W-1:0]     lost0_before;
        logic [TALLY_W-1:0]     lost1_before;
        logic [TALLY_W-1:0]     rounding_before;
      } op_t;

      op_t hist[0:LAST];

      logic [BANKS-1:0][TALLY_W-1:0] lost0;
      logic [BANKS-1:0][TALLY_W-1:0] lost1;
      logic [BANKS-1:0][TALLY_W-1:0] rounding;

      assign lost0    = light_lost0;
      assign lost1    = light_lost1;
      assign rounding = light_rounding;

      // old target bucket as the decision sees it, at HD
      logic              hd_old_valid;
      logic [VOTE_W-1:0] hd_old_vote_plus;

      assign hd_old_valid     = |(u_heavy.u_decide.target & u_heavy.u_decide.occupied);
      assign hd_old_vote_plus = u_heavy.u_decide.target_vote_plus;

      // written bucket at HW
      logic [VOTE_W-1:0] hw_new_vote_plus;
      logic [  VOTE_W:0] hw_delta;

      assign hw_new_vote_plus = u_heavy.hw_word_reg[`SRE_BKT_VPLUS_LSB+:VOTE_W];
      assign hw_delta = (|u_heavy.hw_table_reg) ?
          ({1'b0, hw_new_vote_plus} - (hist[3].old_valid ? {1'b0, hist[3].old_vote_plus} : '0)) :
          '0;

      // counter change of each row, at LA
      logic [ROWS-1:0][20:0] la_delta;

      always_ff @(posedge clk) begin
        hist[0]           <= '0;
        hist[0].valid     <= rst_n && in_valid;
        hist[0].query     <= in_query;
        hist[0].bank      <= in_bank;
        hist[0].bytes     <= op_count_mode;
        hist[0].increment <= op_increment;
        for (int k = 1; k <= LAST; k++) begin
          hist[k] <= hist[k-1];
        end
        hist[3].old_valid        <= hd_old_valid;
        hist[3].old_vote_plus    <= hd_old_vote_plus;
        hist[4].heavy_delta      <= hw_delta;
        hist[5].update           <= lop_update;
        hist[5].light_units      <= lop_units;
        hist[5].rounding         <= lop_rounding;
        hist[5].index            <= lop_index;
        hist[8].light_delta      <= la_delta;
        hist[10].lost0_before    <= lost0[hist[9].bank];
        hist[10].lost1_before    <= lost1[hist[9].bank];
        hist[10].rounding_before <= rounding[hist[9].bank];
        if (!rst_n) begin
          for (int k = 0; k <= LAST; k++) begin
            hist[k].valid <= 1'b0;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Operation alignment
      // -----------------------------------------------------------------------
      always_comb begin
        if (rst_n) begin
          assert (u_heavy.hm_valid_reg == hist[0].valid);
          assert (u_heavy.hf_valid_reg == hist[1].valid);
          if (hist[0].valid) begin
            assert (u_heavy.hm_bank_reg == hist[0].bank);
            assert (u_heavy.hm_query_reg == hist[0].query);
            assert (u_heavy.hm_count_mode_reg == hist[0].bytes);
            assert (u_heavy.hm_increment_reg == hist[0].increment);
            assert (u_heavy.hm_units_reg == units_of(hist[0].increment, hist[0].bytes));
          end
          if (hist[1].valid) begin
            assert (u_heavy.hf_bank_reg == hist[1].bank);
            assert (u_heavy.hf_query_reg == hist[1].query);
            assert (u_heavy.hf_count_mode_reg == hist[1].bytes);
            assert (u_heavy.hf_increment_reg == hist[1].increment);
            assert (u_heavy.hf_units_reg == units_of(hist[1].increment, hist[1].bytes));
          end
          if (hist[2].valid) begin
            assert (u_heavy.hd_count_mode_reg == hist[2].bytes);
            assert (u_heavy.hd_units_reg == units_of(hist[2].increment, hist[2].bytes));
          end
          if (hist[3].valid) begin
            assert (u_heavy.hw_bank_reg == hist[3].bank);
            assert (u_heavy.hw_query_reg == hist[3].query);
            assert (u_heavy.hw_count_mode_reg == hist[3].bytes);
            assert (u_heavy.hw_units_reg == units_of(hist[3].increment, hist[3].bytes));
            assert (u_heavy.hw_increment_low_reg == hist[3].increment[ROUND_W-1:0]);
          end
          assert (u_heavy.hd_valid_reg == hist[2].valid);
          assert (!hist[2].valid || u_heavy.hd_bank_reg == hist[2].bank);
          assert (!hist[2].valid || u_heavy.hd_query_reg == hist[2].query);
          assert (!hist[2].valid || u_heavy.hd_increment_reg == hist[2].increment);
          assert (u_heavy.hw_valid_reg == hist[3].valid);
          assert ((|u_heavy.hw_table_reg) == (hist[3].valid && !hist[3].query));
          assert (!(|u_heavy.hw_table_reg) || u_heavy.hw_bank_reg == hist[3].bank);
          assert (lop_valid == hist[4].valid);
          assert (!lop_valid || lop_bank == hist[4].bank);
          assert (!lop_valid || lop_query == hist[4].query);
          assert (!lop_valid || lop_count_mode == hist[4].bytes);
          assert (!(lop_valid && lop_query) || !lop_update);
          assert (!(lop_valid && lop_update && lop_units == '0) || lop_rounding == '0);
          assert (!(lop_valid && !lop_count_mode) || lop_rounding == '0);
          assert (!u_light.tally_valid_reg || (hist[9].valid && !hist[9].query));
          assert (!u_light.tally_valid_reg || u_light.tally_bank_reg == hist[9].bank);
        end
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row_align
        always_comb begin
          if (rst_n) begin
            assert (!u_light.g_row[row].u_row.la_write_reg || (hist[7].valid && !hist[7].query));
            assert (!u_light.g_row[row].u_row.la_write_reg ||
                    u_light.g_row[row].u_row.la_bank_reg == hist[7].bank);
            assert (!u_light.g_row[row].u_row.la_write_reg ||
                    u_light.g_row[row].u_row.la_count_mode_reg == hist[7].bytes);
            assert (!u_light.g_row[row].u_row.lw_write_reg ||
                    u_light.g_row[row].u_row.lw_bank_reg == hist[8].bank);
            assert (!u_light.g_row[row].u_row.lw_write_reg || (hist[8].valid && !hist[8].query));
          end
        end
      end

      // -----------------------------------------------------------------------
      // Stage lemmas
      // -----------------------------------------------------------------------
      // The heavy half holds from the light operation on, and the light_units it
      // hands over travel unchanged to the counter add and the tallies.
      function automatic logic [TALLY_W-1:0] handed(input logic update, input logic bytes,
                                                    input logic [VOTE_W-1:0] light_units,
                                                    input logic [ROUND_W-1:0] rounding);
        if (!update) begin
          return '0;
        end
        return bytes ? (TALLY_W'(light_units) << 6) - TALLY_W'(rounding) : TALLY_W'(light_units);
      endfunction

      function automatic logic heavy_half(input op_t op);
        return TALLY_W'($signed(op.heavy_delta)) +
            handed(op.update, op.bytes, op.light_units, op.rounding) == TALLY_W'(op.increment);
      endfunction

      function automatic logic carried(input op_t op);
        return !op.update || ((op.light_units != '0 || op.rounding == '0) &&
                              (op.bytes || op.rounding == '0));
      endfunction

      function automatic logic writes(input op_t op);
        return op.valid && !op.query && op.update && op.light_units != '0;
      endfunction

      function automatic logic [MIN_W-1:0] clamped(input logic [VOTE_W-1:0] light_units);
        return (|light_units[VOTE_W-1:MIN_W]) ? {MIN_W{1'b1}} : light_units[MIN_W-1:0];
      endfunction

      always_comb begin
        if (rst_n) begin
          if (hist[4].valid && !hist[4].query) begin
            if (HEAVY_HALF_PROVED != 0) begin
              assume (TALLY_W'($signed(hist[4].heavy_delta)) +
                      handed(lop_update, lop_count_mode, lop_units, lop_rounding) ==
                      TALLY_W'(hist[4].increment));
            end else begin
              assert (TALLY_W'($signed(hist[4].heavy_delta)) +
                      handed(lop_update, lop_count_mode, lop_units, lop_rounding) ==
                      TALLY_W'(hist[4].increment));
            end
          end
          if (hist[4].valid && hist[4].query) begin
            assert (hist[4].heavy_delta == '0);
          end
          for (int k = 5; k <= LAST; k++) begin
            if (hist[k].valid && !hist[k].query) begin
              assert (heavy_half(hist[k]));
              assert (carried(hist[k]));
            end
            if (hist[k].valid && hist[k].query) begin
              assert (hist[k].heavy_delta == '0 && !hist[k].update);
            end
          end

          // LT, LM, LA and LW of the light part
          assert (u_light.lt_write_reg == writes(hist[5]));
          assert (u_light.lm_write_reg == writes(hist[6]));
          assert (u_light.la_write_reg == writes(hist[7]));
          assert (u_light.lw_write_reg == writes(hist[8]));
          assert (u_light.tally_valid_reg == writes(hist[9]));
          if (writes(hist[5])) begin
            assert (u_light.lt_units_reg == hist[5].light_units);
            assert (u_light.lt_rounding_reg == hist[5].rounding);
            assert (u_light.lt_count_mode_reg == hist[5].bytes);
            assert (u_light.lt_bank_reg == hist[5].bank);
          end
          if (writes(hist[6])) begin
            assert (u_light.lm_units_reg == hist[6].light_units);
            assert (u_light.lm_rounding_reg == hist[6].rounding);
            assert (u_light.lm_count_mode_reg == hist[6].bytes);
            assert (u_light.lm_bank_reg == hist[6].bank);
          end
          if (writes(hist[7])) begin
            assert (u_light.la_units_reg == hist[7].light_units);
            assert (u_light.la_rounding_reg == hist[7].rounding);
            assert (u_light.la_count_mode_reg == hist[7].bytes);
            assert (u_light.la_bank_reg == hist[7].bank);
          end
          if (writes(hist[8])) begin
            assert (u_light.lw_units_reg == hist[8].light_units);
            assert (u_light.lw_rounding_reg == hist[8].rounding);
            assert (u_light.lw_count_mode_reg == hist[8].bytes);
            assert (u_light.lw_bank_reg == hist[8].bank);
          end
          if (writes(hist[9])) begin
            assert (u_light.tally_bank_reg == hist[9].bank);
            assert (u_light.tally_rounding_reg == (hist[9].bytes ? hist[9].rounding : '0));
            assert (TALLY_W'(u_light.tally_lost0_reg) + TALLY_W'($signed(
                hist[9].light_delta[0]
            )) == TALLY_W'(hist[9].light_units));
            assert (TALLY_W'(u_light.tally_lost1_reg) + TALLY_W'($signed(
                hist[9].light_delta[1]
            )) == TALLY_W'(hist[9].light_units));
          end else if (hist[9].valid) begin
            assert (hist[9].light_delta == '0);
          end
        end
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row_lemma
        logic [VOTE_W:0] lw_lost;
        logic [   2:0] la_lane;
        logic [WORD_W-1:0] la_mask;
        logic [WORD_W-1:0] la_base;
        logic [WORD_W-1:0] la_new;
        logic [ MIN_W-1:0] la_old_counter;
        logic [ MIN_W-1:0] la_new_counter;

        assign lw_lost = u_light.row_lost[row] ? u_light.excess[row] : '0;

        // the addressed counter before and after the add, and the other
        // counters of the word, which must not move
        assign la_lane = hist[7].index[row*LIDX_W+:3];
        assign la_mask = hist[7].bytes ? (WORD_W'(16'hFFFF) << {la_lane[2:1], 4'b0000}) :
            (WORD_W'(8'hFF) << {la_lane, 3'b000});
        assign la_base = u_light.g_row[row].u_row.base_word;
        assign la_new = u_light.g_row[row].u_row.new_word;
        assign la_old_counter = hist[7].bytes ? la_base[{la_lane[2:1], 4'b0000}+:16] :
            MIN_W'(la_base[{la_lane, 3'b000}+:8]);
        assign la_new_counter = hist[7].bytes ? la_new[{la_lane[2:1], 4'b0000}+:16] :
            MIN_W'(la_new[{la_lane, 3'b000}+:8]);
        assign la_delta[row] = writes(
            hist[7]
        ) ? ({5'd0, la_new_counter} - {5'd0, la_old_counter}) : '0;

        always_comb begin
          if (rst_n) begin
            assert (u_light.g_row[row].u_row.lt_write_reg == writes(hist[5]));
            assert (u_light.g_row[row].u_row.lm_write_reg == writes(hist[6]));
            assert (u_light.g_row[row].u_row.la_write_reg == writes(hist[7]));
            assert (u_light.g_row[row].u_row.lw_write_reg == writes(hist[8]));
            if (writes(hist[5])) begin
              assert (u_light.g_row[row].u_row.lt_units_reg == clamped(hist[5].light_units));
              assert (u_light.g_row[row].u_row.lt_count_mode_reg == hist[5].bytes);
              assert (u_light.g_row[row].u_row.lt_bank_reg == hist[5].bank);
              assert (u_light.g_row[row].u_row.lt_lane_reg == hist[5].index[row*LIDX_W+:3]);
            end
            if (writes(hist[6])) begin
              assert (u_light.g_row[row].u_row.lm_units_reg == clamped(hist[6].light_units));
              assert (u_light.g_row[row].u_row.lm_count_mode_reg == hist[6].bytes);
              assert (u_light.g_row[row].u_row.lm_bank_reg == hist[6].bank);
              assert (u_light.g_row[row].u_row.lm_lane_reg == hist[6].index[row*LIDX_W+:3]);
            end
            if (writes(hist[7])) begin
              assert (((la_new ^ la_base) & ~la_mask) == '0);
              assert (u_light.g_row[row].u_row.la_lane_reg == la_lane);
              assert (u_light.g_row[row].u_row.la_units_reg == clamped(hist[7].light_units));
              assert (u_light.g_row[row].u_row.la_lane_mask_reg ==
                      (hist[7].bytes ?
                       (WORD_W'(16'hFFFF) << {u_light.g_row[row].u_row.la_lane_reg[2:1], 4'b0000}) :
                       (WORD_W'(8'hFF) << {u_light.g_row[row].u_row.la_lane_reg, 3'b000})));
            end
            if (writes(hist[8])) begin
              assert (TALLY_W'(lw_lost) + TALLY_W'($signed(hist[8].light_delta[row])) ==
                      TALLY_W'(hist[8].light_units));
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      // Row sum change of each operation
      // -----------------------------------------------------------------------
      // In packet mode the counters plus the lost tally plus vote+ must change
      // by the increment, in byte mode 64 times the light side minus the
      // rounding tally plus vote+. A query changes nothing, and a bank that no
      // operation reaches now keeps its tallies.
      logic [TALLY_W-1:0] lost0_delta;
      logic [TALLY_W-1:0] lost1_delta;
      logic [TALLY_W-1:0] rounding_delta;
      logic [TALLY_W-1:0] row0_light;
      logic [TALLY_W-1:0] row1_light;
      logic [TALLY_W-1:0] row0_change;
      logic [TALLY_W-1:0] row1_change;
      logic [TALLY_W-1:0] heavy_change;
      op_t                done;

      assign done = hist[LAST];
      assign lost0_delta = lost0[done.bank] - done.lost0_before;
      assign lost1_delta = lost1[done.bank] - done.lost1_before;
      assign rounding_delta = rounding[done.bank] - done.rounding_before;
      assign heavy_change = TALLY_W'($signed(done.heavy_delta));
      assign row0_light = TALLY_W'($signed(done.light_delta[0])) + lost0_delta;
      assign row1_light = TALLY_W'($signed(done.light_delta[1])) + lost1_delta;
      assign row0_change    = (done.bytes ? row0_light << 6 : row0_light) - rounding_delta +
          heavy_change;
      assign row1_change    = (done.bytes ? row1_light << 6 : row1_light) - rounding_delta +
          heavy_change;

      always_comb begin
        if (rst_n && done.valid) begin
          if (done.query) begin
            assert (done.heavy_delta == '0);
            assert (done.light_delta == '0);
            assert (lost0_delta == '0 && lost1_delta == '0 && rounding_delta == '0);
          end else begin
            assert (row0_change == TALLY_W'(done.increment));
            assert (row1_change == TALLY_W'(done.increment));
            assert (done.bytes || rounding_delta == '0);
          end
        end
      end

      logic [BANKS-1:0][TALLY_W-1:0] lost0_prev;
      logic [BANKS-1:0][TALLY_W-1:0] lost1_prev;
      logic [BANKS-1:0][TALLY_W-1:0] rounding_prev;

      logic                          prev_valid_reg;

      always_ff @(posedge clk) begin
        prev_valid_reg <= rst_n;
        lost0_prev     <= lost0;
        lost1_prev     <= lost1;
        rounding_prev  <= rounding;
      end

      always_comb begin
        if (rst_n && prev_valid_reg) begin
          for (int b = 0; b < BANKS; b++) begin
            if (!(done.valid && !done.query && done.bank == b[0])) begin
              assert (lost0[b] == lost0_prev[b]);
              assert (lost1[b] == lost1_prev[b]);
              assert (rounding[b] == rounding_prev[b]);
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      // Coverage
      // -----------------------------------------------------------------------
      if (COVERS != 0) begin : g_cover
        always_comb begin
          cover (rst_n && done.valid && !done.query && done.bytes && lost0_delta != '0 &&
                 done.heavy_delta != '0);
          cover (rst_n && done.valid && !done.query && !done.bytes && lost1_delta != '0);
          cover (rst_n && done.valid && !done.query && done.bytes && rounding_delta != '0 &&
                 $signed(
              done.heavy_delta
          ) < 0);
          cover (rst_n && stat_vplus_sat && lop_count_mode);
          cover (rst_n && stat_eviction && !lop_count_mode && lop_units > VOTE_W'(255));
        end
      end

    end else begin : g_estimate

      // -----------------------------------------------------------------------
      // Sequential reference of the tracked key
      // -----------------------------------------------------------------------
      // Only the tracked key's candidate buckets and light counters of its
      // bank are kept. Other keys may do to those buckets and counters
      // anything that the rules of the specification allow, and choose freely
      // wherever the choice depends on state that is not kept. The key's own
      // records follow the rules exactly, except that a charge or eviction
      // may pick either full bucket, so the reference covers every table.
      localparam int OP_NONE = 0;
      localparam int OP_RECORD = 1;
      localparam int OP_QUERY = 2;
      localparam int OP_OTHER = 3;

      logic             count_mode;
      logic [MIN_W-1:0] counter_max;
      logic             bank;

      assign bank        = 1'b0;
      assign count_mode  = bank_count_mode[bank];
      assign counter_max = count_mode ? {MIN_W{1'b1}} : MIN_W'(8'hFF);

      logic [     T-1:0]             valid_reg;
      logic [     T-1:0]             owned_reg;
      logic [     T-1:0]             flag_reg;
      logic [     T-1:0][VOTE_W-1:0] vote_plus_reg;
      logic [  ROWS-1:0][ MIN_W-1:0] counter_reg;
      logic [TRUE_W-1:0]             true_reg;
      logic                          saturated_reg;

      logic [     T-1:0]             valid_next;
      logic [     T-1:0]             owned_next;
      logic [     T-1:0]             flag_next;
      logic [     T-1:0][VOTE_W-1:0] vote_plus_next;
      logic [  ROWS-1:0][ MIN_W-1:0] counter_next;
      logic [TRUE_W-1:0]             true_next;
      logic                          saturated_next;

      // light light_units of the record and of an evicted vote+
      function automatic logic [VOTE_W-1:0] evicted_units(input logic [VOTE_W-1:0] vote_plus,
                                                          input logic bytes);
        logic [VOTE_W-1:0] rounded;
        rounded = {6'd0, vote_plus[VOTE_W-1:6]} + VOTE_W'(|vote_plus[5:0]);
        return bytes ? rounded : vote_plus;
      endfunction

      // saturating add of one counter, lost light_units in the top bit
      function automatic logic [MIN_W:0] counter_add(input logic [MIN_W-1:0] counter,
                                                     input logic [VOTE_W-1:0] light_units,
                                                     input logic [MIN_W-1:0] maximum);
        logic [VOTE_W:0] sum;
        sum = {1'b0, light_units} + (VOTE_W + 1)'(counter);
        if (sum > (VOTE_W + 1)'(maximum)) begin
          return {1'b1, maximum};
        end
        return {1'b0, sum[MIN_W-1:0]};
      endfunction

      // estimate of the Sunrise-ES Interface Specification, section 8.1, with
      // vote+ zero when not found
      function automatic logic [TRUE_W-1:0] estimate_of(
          input logic found, input logic flag, input logic [VOTE_W-1:0] vote_plus,
          input logic [MIN_W-1:0] light_min, input logic bytes);
        logic [TRUE_W-1:0] light;
        light = bytes ? {TRUE_W'(light_min), 6'd0} : TRUE_W'(light_min);
        if (!found) begin
          return light;
        end
        return flag ? TRUE_W'(vote_plus) + light : TRUE_W'(vote_plus);
      endfunction

      // -----------------------------------------------------------------------
      // Operation kind
      // -----------------------------------------------------------------------
      logic [1:0] kind;
      logic       fifo_full;

      assign fifo_full = u_query.u_rsp_fifo.full_reg;
      assign kind = rst_n ? in_kind : 2'(OP_NONE);

      // the ingress takes a query only against a free credit
      always_comb begin
        if (kind == 2'(OP_QUERY)) begin
          assume (!fifo_full);
        end
      end

      // -----------------------------------------------------------------------
      // Lookup
      // -----------------------------------------------------------------------
      logic [     T-1:0] match;
      logic [     T-1:0] lowest_match;
      logic [     T-1:0] lowest_empty;
      logic [     T-1:0] lower_flag;
      logic              found;
      logic              found_flag;
      logic [VOTE_W-1:0] found_vote_plus;
      logic [ MIN_W-1:0] light_min;
      logic [TRUE_W-1:0] estimate;

      always_comb begin
        logic seen_match;
        logic seen_empty;
        logic seen_flag;
        seen_match      = 1'b0;
        seen_empty      = 1'b0;
        seen_flag       = 1'b0;
        found_flag      = 1'b0;
        found_vote_plus = '0;
        for (int t = 0; t < T; t++) begin
          match[t]        = valid_reg[t] && owned_reg[t];
          lowest_match[t] = match[t] && !seen_match;
          lowest_empty[t] = !valid_reg[t] && !seen_empty;
          lower_flag[t]   = seen_flag;
          if (lowest_match[t]) begin
            found_flag      = flag_reg[t];
            found_vote_plus = vote_plus_reg[t];
          end
          seen_match = seen_match || match[t];
          seen_empty = seen_empty || !valid_reg[t];
          seen_flag  = seen_flag || (valid_reg[t] && flag_reg[t]);
        end
      end

      assign found     = |match;
      assign light_min = (counter_reg[1] < counter_reg[0]) ? counter_reg[1] : counter_reg[0];
      assign estimate  = estimate_of(found, found_flag, found_vote_plus, light_min, count_mode);

      // -----------------------------------------------------------------------
      // Update
      // -----------------------------------------------------------------------
      logic [  INC_W-1:0] increment;
      logic [ VOTE_W-1:0] light_units;
      logic [INC_W+6-1:0] rounded;

      assign rounded     = {6'd0, in_length} + 22'd63;
      assign increment   = count_mode ? in_length : INC_W'(1);
      assign light_units = count_mode ? VOTE_W'(rounded[INC_W+6-1:6]) : VOTE_W'(1);

      always_comb begin
        logic [T-1:0] pick;
        logic [ROWS-1:0] add_enable;
        logic [ROWS-1:0][VOTE_W-1:0] add_units;
        logic [MIN_W:0] added;
        logic [VOTE_W:0] grown;

        valid_next     = valid_reg;
        owned_next     = owned_reg;
        flag_next      = flag_reg;
        vote_plus_next = vote_plus_reg;
        counter_next   = counter_reg;
        true_next      = true_reg;
        saturated_next = saturated_reg;
        add_enable     = '0;
        add_units      = '0;
        pick           = T'(1) << in_choice[0+:$clog2(T)];
        grown          = '0;

        if (kind == 2'(OP_RECORD)) begin
          true_next = ((TRUE_W + 1)'(true_reg) + (TRUE_W + 1)'(increment) > (TRUE_W + 1)'(TRUE_MAX)) ?
              TRUE_MAX : true_reg + TRUE_W'(increment);
          if (found) begin
            // rule 1, with vote+ overflow
            for (int t = 0; t < T; t++) begin
              if (lowest_match[t]) begin
                grown = {1'b0, vote_plus_reg[t]} + (VOTE_W + 1)'(increment);
                if (grown[VOTE_W]) begin
                  flag_next[t]   = 1'b1;
                  saturated_next = 1'b1;
                  add_enable     = '1;
                  add_units      = {ROWS{light_units}};
                end else begin
                  vote_plus_next[t] = grown[VOTE_W-1:0];
                end
              end
            end
          end else if (|lowest_empty) begin
            // rule 2
            for (int t = 0; t < T; t++) begin
              if (lowest_empty[t]) begin
                valid_next[t]     = 1'b1;
                owned_next[t]     = 1'b1;
                flag_next[t]      = lower_flag[t];
                vote_plus_next[t] = VOTE_W'(increment);
              end
            end
          end else if (in_choice[3]) begin
            // rule 3, eviction of another key, whose units may share a counter
            for (int t = 0; t < T; t++) begin
              if (pick[t]) begin
                owned_next[t]     = 1'b1;
                flag_next[t]      = 1'b1;
                vote_plus_next[t] = VOTE_W'(increment);
              end
            end
            add_enable   = in_add_enable;
            add_units[0] = VOTE_W'(in_add_units0);
            add_units[1] = VOTE_W'(in_add_units1);
          end else begin
            // rule 3, charge
            add_enable = '1;
            add_units  = {ROWS{light_units}};
          end
        end else if (kind == 2'(OP_OTHER)) begin
          // another key's record on one bucket of the tracked key
          for (int t = 0; t < T; t++) begin
            if (pick[t] && in_choice[2]) begin
              if (!valid_reg[t]) begin
                valid_next[t]     = 1'b1;
                flag_next[t]      = in_choice[3];
                vote_plus_next[t] = in_other_vote;
              end else if (owned_reg[t]) begin
                if (in_choice[3]) begin
                  owned_next[t]     = 1'b0;
                  flag_next[t]      = 1'b1;
                  vote_plus_next[t] = in_other_vote;
                  add_enable        = '1;
                  add_units         = {ROWS{evicted_units(vote_plus_reg[t], count_mode)}};
                end
              end else begin
                flag_next[t]      = flag_reg[t] || in_choice[3];
                vote_plus_next[t] = in_other_vote;
              end
            end
          end
          // light updates of other keys that share a counter
          if (add_enable == '0) begin
            add_enable   = in_add_enable;
            add_units[0] = VOTE_W'(in_add_units0);
            add_units[1] = VOTE_W'(in_add_units1);
          end
        end

        for (int r = 0; r < ROWS; r++) begin
          if (add_enable[r]) begin
            added           = counter_add(counter_reg[r], add_units[r], counter_max);
            counter_next[r] = added[MIN_W-1:0];
            if (added[MIN_W]) begin
              saturated_next = 1'b1;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        valid_reg     <= valid_next;
        owned_reg     <= owned_next;
        flag_reg      <= flag_next;
        vote_plus_reg <= vote_plus_next;
        counter_reg   <= counter_next;
        true_reg      <= true_next;
        saturated_reg <= saturated_next;
      end

      // -----------------------------------------------------------------------
      // Reference invariants
      // -----------------------------------------------------------------------
      // They hold for every table the specification can reach, so they are
      // assumed of the arbitrary first state and proved for every later one.
      logic [T-1:0] empty_covered;
      logic [T-1:0] lower_valid;
      logic         bound_holds;

      always_comb begin
        for (int t = 0; t < T; t++) begin
          empty_covered[t] = valid_reg[t] || lower_flag[t];
          lower_valid[t]   = 1'b1;
          for (int u = 0; u < t; u++) begin
            lower_valid[t] = lower_valid[t] && valid_reg[u];
          end
        end
      end

      assign bound_holds = saturated_reg || (estimate >= true_reg);

      always_comb begin
        if (first_reg) begin
          for (int t = 0; t < T; t++) begin
            assume (valid_reg[t] || (!owned_reg[t] && !flag_reg[t] && vote_plus_reg[t] == '0));
            assume (!match[t] || lower_valid[t]);
          end
          for (int r = 0; r < ROWS; r++) begin
            assume (counter_reg[r] <= counter_max);
          end
          assume ($countones(match) <= 1);
          assume (found || true_reg == '0 || (&empty_covered));
          assume (bound_holds);
        end else begin
          for (int t = 0; t < T; t++) begin
            assert (valid_reg[t] || (!owned_reg[t] && !flag_reg[t] && vote_plus_reg[t] == '0));
            assert (!match[t] || lower_valid[t]);
          end
          for (int r = 0; r < ROWS; r++) begin
            assert (counter_reg[r] <= counter_max);
          end
          // invariant 3 for the tracked key
          assert ($countones(match) <= 1);
          // an install of the key with its flag clear finds no count elsewhere
          assert (found || true_reg == '0 || (&empty_covered));
          // invariant 2 on the reference
          assert (bound_holds);
        end
      end

      // -----------------------------------------------------------------------
      // Query unit
      // -----------------------------------------------------------------------
      logic                  m_axis_rsp_tvalid;
      logic [`SRE_RSP_W-1:0] m_axis_rsp_tdata;
      logic                  rsp_credit_return;
      logic                  qres_valid;

      assign qres_valid = kind == 2'(OP_QUERY);

      sre_query u_query (
          .clk              (clk),
          .rst_n            (rst_n),
          .qres_valid       (qres_valid),
          .qres_bank        (bank),
          .qres_count_mode  (count_mode),
          .qres_tag         (in_tag),
          .qres_found       (found),
          .qres_flag        (found && found_flag),
          .qres_vote_plus   (found_vote_plus),
          .qres_light_min   (light_min),
          .bank_epoch       (bank_epoch),
          .bank_generation  (bank_generation),
          .m_axis_rsp_tvalid(m_axis_rsp_tvalid),
          .m_axis_rsp_tready(in_rsp_ready),
          .m_axis_rsp_tdata (m_axis_rsp_tdata),
          .rsp_credit_return(rsp_credit_return)
      );

      // -----------------------------------------------------------------------
      // Expected responses
      // -----------------------------------------------------------------------
      // One slot per FIFO entry, written and read at the FIFO's own pointers.
      typedef struct packed {
        logic [TAG_W-1:0]  tag;
        logic [TRUE_W-1:0] estimate;
        logic              found;
        logic              flag;
        logic [TRUE_W-1:0] bound;
        logic              saturated;
      } expect_t;

      expect_t       expect_reg[0:CREDITS-1];
      logic    [1:0] write_ptr;
      logic    [1:0] read_ptr;
      logic    [2:0] count;

      assign write_ptr = u_query.u_rsp_fifo.write_ptr_reg;
      assign read_ptr  = u_query.u_rsp_fifo.read_ptr_reg;
      assign count     = u_query.u_rsp_fifo.count_reg;

      always_ff @(posedge clk) begin
        if (qres_valid) begin
          expect_reg[write_ptr].tag       <= in_tag;
          expect_reg[write_ptr].estimate  <= estimate;
          expect_reg[write_ptr].found     <= found;
          expect_reg[write_ptr].flag      <= found && found_flag;
          expect_reg[write_ptr].bound     <= true_reg;
          expect_reg[write_ptr].saturated <= saturated_reg;
        end
      end

      // response beat of the Sunrise-ES Interface Specification, section 8.2
      function automatic logic [`SRE_RSP_W-1:0] response_of(input expect_t entry,
                                                            input logic bytes);
        logic [`SRE_RSP_W-1:0] beat;
        beat = '0;
        beat[`SRE_RSP_TAG_LSB+:TAG_W] = entry.tag;
        beat[`SRE_RSP_EST_LSB+:EST_W] = entry.estimate[EST_W-1:0];
        beat[`SRE_RSP_FOUND_BIT] = entry.found;
        beat[`SRE_RSP_FLAG_BIT] = entry.flag;
        beat[`SRE_RSP_MODE_BIT] = bytes;
        beat[`SRE_RSP_EPOCH_LSB+:EPOCH_W] = bank_epoch[bank];
        beat[`SRE_RSP_GEN_LSB+:GEN_W] = bank_generation[bank];
        return beat;
      endfunction

      // the FIFO payload of sre_query, used by the slot lemma only
      function automatic logic [EST_W+TAG_W+3+EPOCH_W+GEN_W-1:0] payload_of(input expect_t entry,
                                                                            input logic bytes);
        return {
          bank_generation[bank],
          bank_epoch[bank],
          bytes,
          entry.flag,
          entry.found,
          entry.estimate[EST_W-1:0],
          entry.tag
        };
      endfunction

      logic [EST_W-1:0] rsp_estimate;

      assign rsp_estimate = m_axis_rsp_tdata[`SRE_RSP_EST_LSB+:EST_W];

      always_comb begin
        if (rst_n) begin
          // FIFO bookkeeping
          assert (count <= 3'(CREDITS));
          assert (u_query.u_rsp_fifo.full_reg == (count == 3'(CREDITS)));
          assert (u_query.u_rsp_fifo.empty_reg == (count == 3'd0));
          assert (2'(write_ptr - read_ptr) == count[1:0]);
          for (int slot = 0; slot < CREDITS; slot++) begin
            if (3'(2'(slot - read_ptr)) < count) begin
              assert (u_query.u_rsp_fifo.mem_reg[slot] == payload_of(expect_reg[slot], count_mode));
              assert (expect_reg[slot].saturated ||
                      expect_reg[slot].estimate >= expect_reg[slot].bound);
              assert (expect_reg[slot].estimate < TRUE_W'(1) << EST_W);
            end
          end

          // every response as the specification forms it, in query order
          if (m_axis_rsp_tvalid) begin
            assert (m_axis_rsp_tdata == response_of(expect_reg[read_ptr], count_mode));
            // invariant 2 at the response port
            assert (expect_reg[read_ptr].saturated ||
                    TRUE_W'(rsp_estimate) >= expect_reg[read_ptr].bound);
          end
          assert (rsp_credit_return == (m_axis_rsp_tvalid && in_rsp_ready));
        end
      end

      // -----------------------------------------------------------------------
      // Coverage
      // -----------------------------------------------------------------------
      if (COVERS != 0) begin : g_cover
        logic    rsp_hs;
        expect_t head;
        logic    evicted_reg;
        logic    reinstalled_reg;

        assign rsp_hs = rst_n && m_axis_rsp_tvalid && in_rsp_ready;
        assign head   = expect_reg[read_ptr];

        // the tracked key evicted by another key and installed again
        initial evicted_reg = 1'b0;
        initial reinstalled_reg = 1'b0;

        always_ff @(posedge clk) begin
          if (kind == 2'(OP_OTHER) && |(owned_reg & ~owned_next)) begin
            evicted_reg <= 1'b1;
          end
          if (evicted_reg && !found && |owned_next) begin
            reinstalled_reg <= 1'b1;
          end
        end

        always_comb begin
          cover (rsp_hs && head.found && head.flag && !head.saturated && head.bound != '0);
          cover (rsp_hs && head.found && !head.flag && !head.saturated && head.bound != '0);
          cover (rsp_hs && !head.found && !head.saturated && head.bound != '0 && count_mode);
          cover (rsp_hs && head.found && head.flag && valid_reg[0] && !owned_reg[0] &&
                 !head.saturated && head.bound != '0);
          cover (rsp_hs && TRUE_W'(rsp_estimate) == head.bound && head.bound > TRUE_W'(64) &&
                 !head.found);
          cover (rst_n && count == 3'(CREDITS));
          cover (rsp_hs && reinstalled_reg && head.found && head.flag && !head.saturated &&
                 TRUE_W'(rsp_estimate) == head.bound);
          cover (rsp_hs && evicted_reg && !head.found && !head.saturated && head.bound != '0 &&
                 !count_mode);
        end
      end

    end
  endgenerate

endmodule
