// =============================================================================
// sre_formal_core.sv : heavy, light and query units against a sequential model
// =============================================================================
`include "sre_defs.vh"

module sre_formal_core #(
    parameter int HEAVY_TABLES   = 2,
    parameter int HEAVY_DEPTH    = 4,
    parameter int LIGHT_COUNTERS = 64,
    parameter int COUNT_MODES    = 2,
    parameter int WIDE_PACKETS   = 0,
    parameter int SHAPE          = 0,
    parameter int LAST_OP_STEP   = 30,
    parameter int MAX_OPS        = 255,
    parameter int READBACK_COVER = 0,
    parameter int RESULT_COVER   = 0,
    parameter int CHECK_OPS      = 1,
    parameter int CHECK_TABLES   = 1,
    // the first read-back falls at least SRE_DRAIN_CYCLES after the stamp of
    // the last operation, one cycle before it reached the heavy part
    parameter int DRAIN          = `SRE_DRAIN_CYCLES - 3
) (
    input logic clk,

    // free stimulus, sampled every cycle
    input logic                    in_valid,
    input logic                    in_query,
    input logic [             1:0] in_key,
    input logic [  `SRE_LEN_W-1:0] in_length,
    input logic [`SRE_UNITS_W-1:0] in_units,
    input logic [  `SRE_TAG_W-1:0] in_tag,
    input logic                    in_switch,
    input logic                    in_stop,
    input logic                    in_rsp_ready
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int T = HEAVY_TABLES;
  localparam int B = HEAVY_DEPTH;
  localparam int ROWS = `SRE_LIGHT_ROWS;
  localparam int BANKS = `SRE_BANKS;
  localparam int KEYS = 4;
  localparam int HIDX_W = `SRE_HEAVY_IDX_W(HEAVY_DEPTH);
  localparam int LIDX_W = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam int WORDS = `SRE_LIGHT_DEPTH(LIGHT_COUNTERS);
  localparam int MADDR_W = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS);
  localparam int TIDX_W = (T > 2) ? $clog2(T) : 1;
  localparam int KEY_W = `SRE_KEY_W;
  localparam int VOTE_W = `SRE_VOTE_W;
  localparam int TALLY_W = `SRE_TALLY_W;
  localparam int EST_W = `SRE_EST_W;
  localparam int HLAT = `SRE_HEAVY_LATENCY;
  localparam int QLAT = `SRE_HEAVY_LATENCY + `SRE_LIGHT_LATENCY;
  localparam int RLAT = `SRE_MAINT_RD_LATENCY;
  localparam int CREDITS = 4;

  localparam logic [VOTE_W-1:0] VOTE_MAX = `SRE_VOTE_MAX;

  // Schedule. Step 0 resets and both banks are then cleared. Operations follow
  // until a free cut, and after the drain the checked bank is read back.
  localparam int OPS_FIRST = WORDS + 4;

  // ---------------------------------------------------------------------------
  // Free constants
  // ---------------------------------------------------------------------------
  // Registers without reset or initial value that only hold themselves take
  // one arbitrary value for the whole trace.
  logic [ KEYS-1:0][        KEY_W-1:0] pool_key;
  logic [ KEYS-1:0][T-1:0][HIDX_W-1:0] pool_hidx;
  logic [ KEYS-1:0][ ROWS-1:0][LIDX_W-1:0] pool_lidx;
  logic [BANKS-1:0][`SRE_LAMBDA_W-1:0] bank_lambda;
  logic [BANKS-1:0]                    bank_count_mode;
  logic [BANKS-1:0][ `SRE_EPOCH_W-1:0] bank_epoch;
  logic [BANKS-1:0][   `SRE_GEN_W-1:0] bank_generation;
  logic                                start_bank;
  logic                                check_bank;
  logic [                 MADDR_W-1:0] check_addr;

  always_ff @(posedge clk) begin
    pool_key        <= pool_key;
    pool_hidx       <= pool_hidx;
    pool_lidx       <= pool_lidx;
    bank_lambda     <= bank_lambda;
    bank_count_mode <= bank_count_mode;
    bank_epoch      <= bank_epoch;
    bank_generation <= bank_generation;
    start_bank      <= start_bank;
    check_bank      <= check_bank;
    check_addr      <= check_addr;
  end

  always_comb begin
    for (int i = 0; i < KEYS; i++) begin
      for (int j = i + 1; j < KEYS; j++) begin
        assume (pool_key[i] != pool_key[j]);
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      assume (bank_lambda[b] >= `SRE_LAMBDA_LOG2_MIN);
      assume (bank_lambda[b] <= `SRE_LAMBDA_LOG2_MAX);
      if (COUNT_MODES < 2) begin
        assume (bank_count_mode[b] == COUNT_MODES[0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  logic [7:0] step_reg;
  logic       stop_reg;
  logic [5:0] tail_reg;
  logic       switched_reg;
  logic [7:0] op_count_reg;
  logic [2:0] outstanding_reg;

  initial begin
    step_reg        = '0;
    stop_reg        = 1'b0;
    tail_reg        = '0;
    switched_reg    = 1'b0;
    op_count_reg    = '0;
    outstanding_reg = '0;
  end

  logic rst_n;
  logic clearing;
  logic ops_phase;
  logic stop_now;
  logic issuing;

  assign rst_n     = step_reg != 8'd0;
  assign clearing  = step_reg >= 8'd1 && step_reg <= 8'(WORDS);
  assign ops_phase = step_reg >= 8'(OPS_FIRST);
  assign stop_now  = stop_reg || in_stop || step_reg > 8'(LAST_OP_STEP);
  assign issuing   = ops_phase && !stop_now;

  always_ff @(posedge clk) begin
    if (step_reg != 8'hFF) begin
      step_reg <= step_reg + 8'd1;
    end
    if (ops_phase && stop_now) begin
      stop_reg <= 1'b1;
    end
    if (stop_reg && tail_reg != 6'h3F) begin
      tail_reg <= tail_reg + 6'd1;
    end
    if (issuing && in_switch) begin
      switched_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Operation
  // ---------------------------------------------------------------------------
  logic                                  op_valid;
  logic                                  op_query;
  logic                                  op_record;
  logic                                  op_bank;
  logic [                           1:0] op_kid;
  logic                                  op_count_mode;
  logic [             `SRE_LAMBDA_W-1:0] op_lambda;
  logic [                `SRE_INC_W-1:0] op_increment;
  logic [              `SRE_UNITS_W-1:0] op_units;
  logic [                     KEY_W-1:0] op_key;
  logic [         T-1:0][HIDX_W-1:0] op_hidx;
  logic [      ROWS-1:0][LIDX_W-1:0] op_lidx;
  logic [                          16:0] length_round;

  assign op_bank       = start_bank ^ switched_reg;
  assign op_kid        = in_key;
  assign op_count_mode = bank_count_mode[op_bank];
  assign op_lambda     = bank_lambda[op_bank];
  assign op_key        = pool_key[op_kid];
  assign op_hidx       = pool_hidx[op_kid];
  assign op_lidx       = pool_lidx[op_kid];
  assign op_valid      = issuing && in_valid;
  assign op_query      = in_query;
  assign op_record     = op_valid && !op_query;
  assign length_round  = 17'(in_length) + 17'd63;

  always_comb begin
    if (op_count_mode) begin
      op_increment = in_length;
      op_units     = `SRE_UNITS_W'(length_round[16:6]);
    end else if (WIDE_PACKETS != 0) begin
      op_increment = `SRE_INC_W'(in_units);
      op_units     = in_units;
    end else begin
      op_increment = `SRE_INC_W'(1);
      op_units     = `SRE_UNITS_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Fixed operation shapes
  // ---------------------------------------------------------------------------
  // A shape fixes the kind and key of each operation, back to back from the
  // first operation step, and the bucket sharing of the keys. Lengths, λ,
  // keys, indices and tags stay free. Key 0 is F, key 1 is G and key 2 is H.
  //   1  F, H, G, F, query F    all three share one bucket of sub-table 0 and
  //                             G shares H's bucket of sub-table 1, so H goes
  //                             to sub-table 1, G can evict F, and F returns
  //                             to its empty bucket of sub-table 1 behind G
  //   2  F, H, G, query F, query G, with the same sharing
  //   3  eight records over keys 0, 1, 2 in turn, all on one bucket set
  //   4  F, H, G, G, F, query F, the packet-mode form of shape 1
  //   5  F, H, G, G, query F, query G, the packet-mode form of shape 2
  //   6  records of keys 2 and 3, then free operations
  localparam int SHAPE_OPS = (SHAPE == 1 || SHAPE == 2) ? 5 : (SHAPE == 3) ? 8 :
                             (SHAPE == 4 || SHAPE == 5) ? 6 : (SHAPE == 6) ? 2 : 0;
  localparam logic SHAPE_FREE_TAIL = SHAPE == 6;

  function automatic logic [2:0] shape_op(input int index);
    // query flag and key of operation index
    case (SHAPE)
      1: case (index)
           0: return {1'b0, 2'd0};
           1: return {1'b0, 2'd2};
           2: return {1'b0, 2'd1};
           3: return {1'b0, 2'd0};
           default: return {1'b1, 2'd0};
         endcase
      2: case (index)
           0: return {1'b0, 2'd0};
           1: return {1'b0, 2'd2};
           2: return {1'b0, 2'd1};
           3: return {1'b1, 2'd0};
           default: return {1'b1, 2'd1};
         endcase
      4: case (index)
           0: return {1'b0, 2'd0};
           1: return {1'b0, 2'd2};
           2: return {1'b0, 2'd1};
           3: return {1'b0, 2'd1};
           4: return {1'b0, 2'd0};
           default: return {1'b1, 2'd0};
         endcase
      5: case (index)
           0: return {1'b0, 2'd0};
           1: return {1'b0, 2'd2};
           2: return {1'b0, 2'd1};
           3: return {1'b0, 2'd1};
           4: return {1'b1, 2'd0};
           default: return {1'b1, 2'd1};
         endcase
      6: return {1'b0, 2'(index + 2)};
      default: return {1'b0, 2'(index % 3)};
    endcase
  endfunction

  logic [7:0] shape_index;

  assign shape_index = step_reg - 8'(OPS_FIRST);

  always_comb begin
    if (SHAPE != 0) begin
      assume (!in_switch);
      if (ops_phase) begin
        if (!SHAPE_FREE_TAIL) begin
          assume (in_stop == (shape_index >= 8'(SHAPE_OPS)));
        end
        if (shape_index < 8'(SHAPE_OPS)) begin
          assume (!in_stop);
          assume (in_valid);
          assume ({in_query, in_key} == shape_op(int'(shape_index)));
        end
      end
      if (SHAPE == 1 || SHAPE == 2 || SHAPE == 4 || SHAPE == 5) begin
        assume (pool_hidx[1][0] == pool_hidx[0][0] && pool_hidx[2][0] == pool_hidx[0][0]);
        assume (pool_hidx[1][1] == pool_hidx[2][1]);
        assume (pool_hidx[0][1] != pool_hidx[2][1]);
      end
      if (SHAPE == 3) begin
        assume (pool_hidx[1] == pool_hidx[0] && pool_hidx[2] == pool_hidx[0]);
        assume (bank_lambda[start_bank] == 3'd1);
      end
    end
  end

  // a query holds one of the four response credits from issue to its response
  always_comb begin
    assume (!(op_valid && op_query && outstanding_reg >= 3'(CREDITS)));
    assume (!(op_valid && op_count_reg >= 8'(MAX_OPS)));
  end

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  logic                                      maint_all_banks;
  logic                                      maint_bank;
  logic                                      maint_rd_en;
  logic [                       MADDR_W-1:0] maint_rd_addr;
  logic                                      maint_wr_en;
  logic [                       MADDR_W-1:0] maint_wr_addr;
  logic [   T-1:0][     `SRE_BUCKET_W-1:0] heavy_maint_rd_data;
  logic [ROWS-1:0][ `SRE_LIGHT_WORD_W-1:0] light_maint_rd_data;

  logic                                  lop_valid;
  logic                                  lop_query;
  logic                                  lop_update;
  logic                                  lop_bank;
  logic                                  lop_count_mode;
  logic [      ROWS-1:0][LIDX_W-1:0] lop_index;
  logic [                    VOTE_W-1:0] lop_units;
  logic [              `SRE_ROUND_W-1:0] lop_rounding;
  logic [                `SRE_TAG_W-1:0] lop_tag;
  logic                                  lop_found;
  logic                                  lop_flag;
  logic [                    VOTE_W-1:0] lop_vote_plus;
  logic                                  stat_eviction;
  logic                                  stat_vplus_sat;
  logic                                  stat_heavy_bank;

  logic [BANKS-1:0][TALLY_W-1:0] light_lost0;
  logic [BANKS-1:0][TALLY_W-1:0] light_lost1;
  logic [BANKS-1:0][TALLY_W-1:0] light_rounding;
  logic                          qres_valid;
  logic                          qres_bank;
  logic                          qres_count_mode;
  logic [        `SRE_TAG_W-1:0] qres_tag;
  logic                          qres_found;
  logic                          qres_flag;
  logic [            VOTE_W-1:0] qres_vote_plus;
  logic [  `SRE_LIGHT_MIN_W-1:0] qres_light_min;
  logic                          stat_light_sat;

  logic                          rsp_valid;
  logic [        `SRE_RSP_W-1:0] rsp_data;
  logic                          rsp_credit_return;

  logic                          reading;

  assign reading         = stop_reg && tail_reg == 6'(DRAIN);
  assign maint_all_banks = clearing;
  assign maint_bank      = clearing ? 1'b0 : check_bank;
  assign maint_wr_en     = clearing;
  assign maint_wr_addr   = MADDR_W'(step_reg - 8'd1);
  assign maint_rd_en     = reading;
  assign maint_rd_addr   = check_addr;

  sre_heavy #(
      .HEAVY_TABLES  (HEAVY_TABLES),
      .HEAVY_DEPTH   (HEAVY_DEPTH),
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_heavy (
      .clk                (clk),
      .rst_n              (rst_n),
      .hs_valid           (op_valid),
      .hs_query           (op_query),
      .hs_bank            (op_bank),
      .hs_key             (op_key),
      .hs_count_mode      (op_count_mode),
      .hs_lambda_log2     (op_lambda),
      .hs_increment       (op_increment),
      .hs_units           (op_units),
      .hs_tag             (in_tag),
      .hs_heavy_index     (op_hidx),
      .hs_light_index     (op_lidx),
      .maint_bank         (maint_bank),
      .maint_all_banks    (maint_all_banks),
      .maint_heavy_rd_en  (maint_rd_en),
      .maint_rd_addr      (maint_rd_addr),
      .maint_heavy_wr_en  (maint_wr_en),
      .maint_wr_addr      (maint_wr_addr),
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
      .maint_bank         (maint_bank),
      .maint_all_banks    (maint_all_banks),
      .maint_light_rd_en  (maint_rd_en),
      .maint_rd_addr      (maint_rd_addr),
      .maint_light_wr_en  (maint_wr_en),
      .maint_wr_addr      (maint_wr_addr),
      .light_maint_rd_data(light_maint_rd_data),
      .tally_clear        (2'b00),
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

  sre_query u_query (
      .clk              (clk),
      .rst_n            (rst_n),
      .qres_valid       (qres_valid),
      .qres_bank        (qres_bank),
      .qres_count_mode  (qres_count_mode),
      .qres_tag         (qres_tag),
      .qres_found       (qres_found),
      .qres_flag        (qres_flag),
      .qres_vote_plus   (qres_vote_plus),
      .qres_light_min   (qres_light_min),
      .bank_epoch       (bank_epoch),
      .bank_generation  (bank_generation),
      .m_axis_rsp_tvalid(rsp_valid),
      .m_axis_rsp_tready(in_rsp_ready),
      .m_axis_rsp_tdata (rsp_data),
      .rsp_credit_return(rsp_credit_return)
  );

  // ---------------------------------------------------------------------------
  // Read-back of one word
  // ---------------------------------------------------------------------------
  // The word and its bank are free constants, so a pass holds for every word
  // of both banks.
  logic [RLAT-1:0]              read_valid_pipe;
  logic [RLAT-1:0][MADDR_W-1:0] read_addr_pipe;

  initial read_valid_pipe = '0;

  always_ff @(posedge clk) begin
    read_valid_pipe <= {read_valid_pipe[RLAT-2:0], maint_rd_en};
    read_addr_pipe  <= {read_addr_pipe[RLAT-2:0], maint_rd_addr};
  end

  logic               back_valid;
  logic [MADDR_W-1:0] data_addr;
  logic               heavy_addr;

  assign back_valid = read_valid_pipe[RLAT-1];
  assign data_addr  = read_addr_pipe[RLAT-1];
  assign heavy_addr = int'(data_addr) < B;

  // ---------------------------------------------------------------------------
  // Sequential reference state
  // ---------------------------------------------------------------------------
  // Buckets hold a key number into the pool, so the reference stores two bits
  // where the design stores the key.
  logic [BANKS-1:0][T-1:0][B-1:0]                   ref_valid;
  logic [BANKS-1:0][T-1:0][B-1:0]                   ref_flag;
  logic [BANKS-1:0][T-1:0][B-1:0][             1:0] ref_kid;
  logic [BANKS-1:0][T-1:0][B-1:0][      VOTE_W-1:0] ref_vp;
  logic [BANKS-1:0][T-1:0][B-1:0][      VOTE_W-1:0] ref_vm;
  logic [BANKS-1:0][ROWS-1:0][WORDS-1:0][     63:0] ref_light;
  logic [BANKS-1:0][TALLY_W-1:0]                    ref_lost0;
  logic [BANKS-1:0][TALLY_W-1:0]                    ref_lost1;
  logic [BANKS-1:0][TALLY_W-1:0]                    ref_rounding;
  logic [BANKS-1:0][TALLY_W-1:0]                    ref_total;
  logic [BANKS-1:0][  EST_W-1:0]                    ref_ghost;
  logic [BANKS-1:0]                                 ref_evicted0;
  logic [BANKS-1:0]                                 ref_reinstalled0;
  logic [BANKS-1:0][        7:0]                    ref_evictions;
  logic [BANKS-1:0][        7:0]                    ref_vplus_sats;
  logic [        7:0]                               ref_light_sats;

  initial begin
    ref_valid        = '0;
    ref_flag         = '0;
    ref_kid          = '0;
    ref_vp           = '0;
    ref_vm           = '0;
    ref_light        = '0;
    ref_lost0        = '0;
    ref_lost1        = '0;
    ref_rounding     = '0;
    ref_total        = '0;
    ref_ghost        = '0;
    ref_evicted0     = '0;
    ref_reinstalled0 = '0;
    ref_evictions    = '0;
    ref_vplus_sats   = '0;
    ref_light_sats   = '0;
  end

  function automatic logic [15:0] counter_get(input logic [63:0] word, input logic count_mode,
                                              input logic [2:0] low);
    if (count_mode) begin
      return word[{low[2:1], 4'd0}+:16];
    end
    return {8'd0, word[{low, 3'd0}+:8]};
  endfunction

  function automatic logic [63:0] counter_put(input logic [63:0] word, input logic count_mode,
                                              input logic [2:0] low, input logic [15:0] value);
    logic [63:0] result;
    result = word;
    if (count_mode) begin
      result[{low[2:1], 4'd0}+:16] = value;
    end else begin
      result[{low, 3'd0}+:8] = value[7:0];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference step
  // ---------------------------------------------------------------------------
  // The operation is applied whole in its own cycle, heavy and light, so the
  // next operation sees the state left by every earlier one.
  logic [T-1:0]              cur_valid;
  logic [T-1:0]              cur_flag;
  logic [T-1:0]              cur_match;
  logic [T-1:0][        1:0] cur_kid;
  logic [T-1:0][ VOTE_W-1:0] cur_vp;
  logic [T-1:0][ VOTE_W-1:0] cur_vm;

  logic                      match_any;
  logic [      TIDX_W-1:0]   match_table;
  logic                      empty_any;
  logic [      TIDX_W-1:0]   empty_table;
  logic [      TIDX_W-1:0]   min_table;
  logic [      TIDX_W-1:0]   sel_table;
  logic                      lower_flag;

  logic [      VOTE_W-1:0]   sel_vp;
  logic [      VOTE_W-1:0]   sel_vm;
  logic                      sel_flag;
  logic [             1:0]   sel_kid;
  logic [        VOTE_W:0]   match_sum;
  logic [        VOTE_W:0]   charge_sum;
  logic [`SRE_THRESH_W-1:0]  threshold;
  logic                      evict;
  logic [        VOTE_W:0]   evict_round_up;

  // bucket write
  logic                      w_en;
  logic [      TIDX_W-1:0]   w_table;
  logic                      w_flag;
  logic [             1:0]   w_kid;
  logic [      VOTE_W-1:0]   w_vp;
  logic [      VOTE_W-1:0]   w_vm;

  // light update
  logic                      l_update;
  logic [ROWS-1:0][LIDX_W-1:0] l_index;
  logic [      VOTE_W-1:0]   l_units;
  logic [`SRE_ROUND_W-1:0]   l_rounding;

  // events
  logic                      e_eviction;
  logic                      e_vplus_sat;
  logic                      e_reinstall;

  always_comb begin
    cur_valid = '0;
    cur_flag  = '0;
    cur_kid   = '0;
    cur_vp    = '0;
    cur_vm    = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < T; t++) begin
        for (int i = 0; i < B; i++) begin
          if (op_bank == b[0] && op_hidx[t] == HIDX_W'(i)) begin
            cur_valid[t] = ref_valid[b][t][i];
            cur_flag[t]  = ref_flag[b][t][i];
            cur_kid[t]   = ref_kid[b][t][i];
            cur_vp[t]    = ref_vp[b][t][i];
            cur_vm[t]    = ref_vm[b][t][i];
          end
        end
      end
    end
    for (int t = 0; t < T; t++) begin
      cur_match[t] = cur_valid[t] && cur_kid[t] == op_kid;
    end

    match_any   = 1'b0;
    match_table = '0;
    empty_any   = 1'b0;
    empty_table = '0;
    for (int t = T - 1; t >= 0; t--) begin
      if (cur_match[t]) begin
        match_any   = 1'b1;
        match_table = TIDX_W'(t);
      end
      if (!cur_valid[t]) begin
        empty_any   = 1'b1;
        empty_table = TIDX_W'(t);
      end
    end
    min_table = '0;
    sel_vp    = cur_vp[0];
    for (int t = 1; t < T; t++) begin
      if (cur_vp[t] < sel_vp) begin
        min_table = TIDX_W'(t);
        sel_vp    = cur_vp[t];
      end
    end
    lower_flag = 1'b0;
    for (int t = 0; t < T; t++) begin
      if (TIDX_W'(t) < empty_table && cur_flag[t]) begin
        lower_flag = 1'b1;
      end
    end

    sel_table = match_any ? match_table : min_table;
    sel_vp    = '0;
    sel_vm    = '0;
    sel_flag  = 1'b0;
    sel_kid   = '0;
    for (int t = 0; t < T; t++) begin
      if (sel_table == TIDX_W'(t)) begin
        sel_vp   = cur_vp[t];
        sel_vm   = cur_vm[t];
        sel_flag = cur_flag[t];
        sel_kid  = cur_kid[t];
      end
    end
    match_sum      = {1'b0, sel_vp} + (VOTE_W + 1)'(op_increment);
    charge_sum     = {1'b0, sel_vm} + (VOTE_W + 1)'(op_increment);
    threshold      = `SRE_THRESH_W'(sel_vp) << op_lambda;
    evict          = `SRE_THRESH_W'(charge_sum) >= threshold;
    evict_round_up = {1'b0, sel_vp} + (VOTE_W + 1)'(63);

    w_en        = 1'b0;
    w_table     = sel_table;
    w_flag      = sel_flag;
    w_kid       = op_kid;
    w_vp        = sel_vp;
    w_vm        = sel_vm;
    l_update    = 1'b0;
    l_index     = op_lidx;
    l_units     = VOTE_W'(op_units);
    l_rounding  = op_count_mode ? `SRE_ROUND_W'(-op_increment) : '0;
    e_eviction  = 1'b0;
    e_vplus_sat = 1'b0;
    e_reinstall = 1'b0;

    if (op_record) begin
      w_en = 1'b1;
      if (match_any) begin
        if (!match_sum[VOTE_W]) begin
          w_vp = match_sum[VOTE_W-1:0];
        end else begin
          w_flag      = 1'b1;
          l_update    = 1'b1;
          e_vplus_sat = 1'b1;
        end
      end else if (empty_any) begin
        w_table     = empty_table;
        w_flag      = lower_flag;
        w_vp        = VOTE_W'(op_increment);
        w_vm        = '0;
        e_reinstall = op_kid == 2'd0 && ref_evicted0[op_bank] && empty_table != '0;
      end else if (evict) begin
        w_flag     = 1'b1;
        w_vp       = VOTE_W'(op_increment);
        w_vm       = '0;
        l_update   = 1'b1;
        l_index    = pool_lidx[sel_kid];
        l_units    = op_count_mode ? VOTE_W'(evict_round_up[VOTE_W:6]) : sel_vp;
        l_rounding = op_count_mode ? `SRE_ROUND_W'(-sel_vp) : '0;
        e_eviction = 1'b1;
      end else begin
        w_kid    = sel_kid;
        w_vm     = charge_sum[VOTE_W] ? VOTE_MAX : charge_sum[VOTE_W-1:0];
        l_update = 1'b1;
      end
    end
  end

  // light half of the step
  logic [ROWS-1:0][       63:0] l_word;
  logic [ROWS-1:0][       63:0] l_new_word;
  logic [ROWS-1:0][TALLY_W-1:0] l_lost;
  logic                         l_saturated;
  logic [ROWS-1:0][       15:0] q_counter;
  logic [              15:0]    q_min;
  logic [              15:0]    counter_max;

  always_comb begin
    counter_max = op_count_mode ? 16'hFFFF : 16'h00FF;
    l_saturated = 1'b0;
    l_word      = '0;
    q_counter   = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int w = 0; w < WORDS; w++) begin
          if (op_bank == b[0] && (l_index[r] >> 3) == LIDX_W'(w)) begin
            l_word[r] = ref_light[b][r][w];
          end
          if (op_bank == b[0] && (op_lidx[r] >> 3) == LIDX_W'(w)) begin
            q_counter[r] = counter_get(ref_light[b][r][w], op_count_mode, op_lidx[r][2:0]);
          end
        end
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      logic [TALLY_W-1:0] sum;
      sum = TALLY_W'(counter_get(l_word[r], op_count_mode, l_index[r][2:0])) + TALLY_W'(l_units);
      if (sum > TALLY_W'(counter_max)) begin
        l_new_word[r] = counter_put(l_word[r], op_count_mode, l_index[r][2:0], counter_max);
        l_lost[r]     = sum - TALLY_W'(counter_max);
        l_saturated   = 1'b1;
      end else begin
        l_new_word[r] = counter_put(l_word[r], op_count_mode, l_index[r][2:0], sum[15:0]);
        l_lost[r]     = '0;
      end
    end
    q_min = (q_counter[0] < q_counter[1]) ? q_counter[0] : q_counter[1];
  end

  // query half of the step
  logic [    VOTE_W-1:0] q_vote_plus;
  logic                  q_flag;
  logic [     EST_W-1:0] q_scaled;
  logic [     EST_W-1:0] q_estimate;
  logic [`SRE_RSP_W-1:0] q_response;

  always_comb begin
    q_flag      = match_any && sel_flag;
    q_vote_plus = match_any ? sel_vp : '0;
    q_scaled    = op_count_mode ? {EST_W'(q_min), 6'd0} : EST_W'(q_min);
    if (!match_any) begin
      q_estimate = q_scaled;
    end else if (q_flag) begin
      q_estimate = EST_W'(q_vote_plus) + q_scaled;
    end else begin
      q_estimate = EST_W'(q_vote_plus);
    end
    q_response                                   = '0;
    q_response[`SRE_RSP_TAG_LSB+:`SRE_TAG_W]     = in_tag;
    q_response[`SRE_RSP_EST_LSB+:EST_W]          = q_estimate;
    q_response[`SRE_RSP_FOUND_BIT]               = match_any;
    q_response[`SRE_RSP_FLAG_BIT]                = q_flag;
    q_response[`SRE_RSP_MODE_BIT]                = op_count_mode;
    q_response[`SRE_RSP_EPOCH_LSB+:`SRE_EPOCH_W] = bank_epoch[op_bank];
    q_response[`SRE_RSP_GEN_LSB+:`SRE_GEN_W]     = bank_generation[op_bank];
  end

  // state update
  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < T; t++) begin
        for (int i = 0; i < B; i++) begin
          if (w_en && op_bank == b[0] && w_table == TIDX_W'(t) && op_hidx[t] == HIDX_W'(i)) begin
            ref_valid[b][t][i] <= 1'b1;
            ref_flag[b][t][i]  <= w_flag;
            ref_kid[b][t][i]   <= w_kid;
            ref_vp[b][t][i]    <= w_vp;
            ref_vm[b][t][i]    <= w_vm;
          end
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        for (int w = 0; w < WORDS; w++) begin
          if (op_record && l_update && op_bank == b[0] && (l_index[r] >> 3) == LIDX_W'(w)) begin
            ref_light[b][r][w] <= l_new_word[r];
          end
        end
      end
      if (op_record && op_bank == b[0]) begin
        if (l_update) begin
          ref_lost0[b]    <= ref_lost0[b] + l_lost[0];
          ref_lost1[b]    <= ref_lost1[b] + l_lost[1];
          ref_rounding[b] <= ref_rounding[b] + TALLY_W'(l_rounding);
        end
        ref_total[b] <= ref_total[b] + TALLY_W'(op_increment);
        if (op_kid == 2'd0) begin
          ref_ghost[b] <= ref_ghost[b] + EST_W'(op_increment);
        end
        if (e_eviction) begin
          ref_evictions[b] <= ref_evictions[b] + 8'd1;
          if (sel_kid == 2'd0) begin
            ref_evicted0[b] <= 1'b1;
          end
        end
        if (e_vplus_sat) begin
          ref_vplus_sats[b] <= ref_vplus_sats[b] + 8'd1;
        end
        if (e_reinstall) begin
          ref_reinstalled0[b] <= 1'b1;
        end
      end
    end
    if (op_record && l_update && l_saturated) begin
      ref_light_sats <= ref_light_sats + 8'd1;
    end
    if (op_valid) begin
      op_count_reg <= op_count_reg + 8'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Light operation and query result, cycle by cycle
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                          valid;
    logic                          query;
    logic                          update;
    logic                          bank;
    logic                          count_mode;
    logic [ROWS-1:0][LIDX_W-1:0] index;
    logic [        VOTE_W-1:0]   units;
    logic [  `SRE_ROUND_W-1:0]   rounding;
    logic [    `SRE_TAG_W-1:0]   tag;
    logic                          found;
    logic                          flag;
    logic [        VOTE_W-1:0]   vote_plus;
    logic [              15:0]   light_min;
  } expect_t;

  expect_t                step_expect;
  expect_t [QLAT-1:0]     expect_pipe;
  expect_t                lop_expect;
  expect_t                qres_expect;

  initial expect_pipe = '0;

  always_comb begin
    step_expect            = '0;
    step_expect.valid      = op_valid;
    step_expect.query      = op_query;
    step_expect.update     = op_record && l_update;
    step_expect.bank       = op_bank;
    step_expect.count_mode = op_count_mode;
    step_expect.index      = op_query ? op_lidx : l_index;
    step_expect.units      = l_units;
    step_expect.rounding   = l_rounding;
    step_expect.tag        = in_tag;
    step_expect.found      = op_query && match_any;
    step_expect.flag       = op_query && q_flag;
    step_expect.vote_plus  = op_query ? q_vote_plus : '0;
    step_expect.light_min  = q_min;
  end

  always_ff @(posedge clk) begin
    expect_pipe <= {expect_pipe[QLAT-2:0], step_expect};
  end

  assign lop_expect  = expect_pipe[HLAT-1];
  assign qres_expect = expect_pipe[QLAT-1];

  always_comb begin
    if (rst_n && CHECK_OPS != 0) begin
      assert (lop_valid == lop_expect.valid);
      if (lop_expect.valid) begin
        assert (lop_query == lop_expect.query);
        assert (lop_bank == lop_expect.bank);
        assert (lop_count_mode == lop_expect.count_mode);
        assert (lop_found == lop_expect.found);
        if (lop_expect.query) begin
          assert (lop_index == lop_expect.index);
          assert (lop_tag == lop_expect.tag);
          assert (lop_flag == lop_expect.flag);
          assert (lop_vote_plus == lop_expect.vote_plus);
        end else begin
          assert (lop_update == lop_expect.update);
          if (lop_expect.update) begin
            assert (lop_index == lop_expect.index);
            assert (lop_units == lop_expect.units);
            assert (lop_rounding == lop_expect.rounding);
          end
        end
      end

      assert (qres_valid == (qres_expect.valid && qres_expect.query));
      if (qres_expect.valid && qres_expect.query) begin
        assert (qres_bank == qres_expect.bank);
        assert (qres_count_mode == qres_expect.count_mode);
        assert (qres_tag == qres_expect.tag);
        assert (qres_found == qres_expect.found);
        assert (qres_light_min == qres_expect.light_min);
        if (qres_expect.found) begin
          assert (qres_flag == qres_expect.flag);
          assert (qres_vote_plus == qres_expect.vote_plus);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  logic [CREDITS-1:0][`SRE_RSP_W-1:0] rsp_expect_reg;
  logic [CREDITS-1:0][     EST_W-1:0] rsp_ghost_reg;
  logic [CREDITS-1:0]                 rsp_tracked_reg;
  logic [CREDITS-1:0]                 rsp_reinstalled_reg;
  logic [CREDITS-1:0]                 rsp_evicted_reg;
  logic [        1:0]                 rsp_head_reg;
  logic [        1:0]                 rsp_tail_reg;

  initial begin
    rsp_head_reg = '0;
    rsp_tail_reg = '0;
  end

  logic                  rsp_pop;
  logic                  rsp_push;
  logic [`SRE_RSP_W-1:0] rsp_head;
  logic [     EST_W-1:0] rsp_estimate;
  logic [     EST_W-1:0] rsp_ghost;
  logic [     EST_W-1:0] rsp_light_limit;
  logic                  rsp_light_saturated;

  assign rsp_pop         = rst_n && rsp_valid && in_rsp_ready;
  assign rsp_push        = op_valid && op_query;
  assign rsp_head        = rsp_expect_reg[rsp_head_reg];
  assign rsp_estimate    = rsp_data[`SRE_RSP_EST_LSB+:EST_W];
  assign rsp_ghost       = rsp_ghost_reg[rsp_head_reg];
  assign rsp_light_limit = rsp_data[`SRE_RSP_MODE_BIT] ? EST_W'(64 * 65535) : EST_W'(255);

  // A light minimum at the counter maximum may hide lost units, and only then
  // may the estimate fall short.
  assign rsp_light_saturated = (!rsp_data[`SRE_RSP_FOUND_BIT] || rsp_data[`SRE_RSP_FLAG_BIT])
                               && rsp_estimate >= rsp_light_limit;

  always_ff @(posedge clk) begin
    if (rsp_push) begin
      rsp_expect_reg[rsp_tail_reg]      <= q_response;
      rsp_ghost_reg[rsp_tail_reg]       <= ref_ghost[op_bank];
      rsp_tracked_reg[rsp_tail_reg]     <= op_kid == 2'd0;
      rsp_reinstalled_reg[rsp_tail_reg] <= ref_reinstalled0[op_bank];
      rsp_evicted_reg[rsp_tail_reg]     <= ref_evicted0[op_bank];
      rsp_tail_reg                      <= rsp_tail_reg + 2'd1;
    end
    if (rsp_pop) begin
      rsp_head_reg <= rsp_head_reg + 2'd1;
    end
    outstanding_reg <= outstanding_reg + 3'(rsp_push) - 3'(rsp_pop);
  end

  always_comb begin
    if (rst_n && CHECK_OPS != 0) begin
      if (rsp_valid) begin
        assert (outstanding_reg != 3'd0);
        assert (rsp_data == rsp_head);
        if (rsp_tracked_reg[rsp_head_reg]) begin
          assert (rsp_estimate >= rsp_ghost || rsp_light_saturated);
        end
      end
      assert (rsp_credit_return == rsp_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Table contents
  // ---------------------------------------------------------------------------
  // The RAM arrays are read in place. At the formal size every RAM is below
  // the macro threshold and is built from flops.
  logic [BANKS-1:0][   T-1:0][    B-1:0][    `SRE_BUCKET_W-1:0] dut_bucket;
  logic [BANKS-1:0][ROWS-1:0][WORDS-1:0][`SRE_LIGHT_WORD_W-1:0] dut_light;

  for (genvar b = 0; b < BANKS; b++) begin : g_tap_bank
    for (genvar t = 0; t < T; t++) begin : g_tap_table
      for (genvar i = 0; i < B; i++) begin : g_tap_bucket
        assign dut_bucket[b][t][i] = u_heavy.u_store.g_bank[b].g_table[t].u_ram.g_flops.mem_reg[i];
      end
    end
    for (genvar r = 0; r < ROWS; r++) begin : g_tap_row
      for (genvar w = 0; w < WORDS; w++) begin : g_tap_word
        assign dut_light[b][r][w] = u_light.g_row[r].u_row.g_bank[b].u_ram.g_flops.mem_reg[w];
      end
    end
  end

  // Lagged reference. The design writes a bucket HLAT - 1 cycles and a light
  // word QLAT cycles after the reference does, so the reference writes are
  // replayed that late into copies of the tables. The copies then equal the
  // RAMs in every cycle, which lets the solver prove one write at a time. A
  // single comparison of whole tables after the drain never finished. The
  // light RAMs register their inputs, so their array takes a write one cycle
  // after LW.
  localparam int HEAVY_LAG = HLAT - 1;
  localparam int LIGHT_LAG = QLAT - 1 + (`SRE_RAM_RD_LATENCY_REGISTERED - `SRE_RAM_RD_LATENCY);
  localparam int CLEARED = WORDS + 2;

  typedef struct packed {
    logic                en;
    logic                bank;
    logic [TIDX_W-1:0]   table_index;
    logic [HIDX_W-1:0]   bucket;
    logic                flag;
    logic [1:0]          kid;
    logic [VOTE_W-1:0]   vote_plus;
    logic [VOTE_W-1:0]   vote_minus;
  } bucket_write_t;

  typedef struct packed {
    logic                            en;
    logic                            bank;
    logic [ROWS-1:0][MADDR_W-1:0]    word;
    logic [ROWS-1:0][63:0]           data;
  } light_write_t;

  bucket_write_t                     bucket_write;
  bucket_write_t [HEAVY_LAG-1:0]     bucket_write_pipe;
  light_write_t                      light_write;
  light_write_t  [LIGHT_LAG-1:0]     light_write_pipe;

  logic [BANKS-1:0][T-1:0][B-1:0]                 lag_valid;
  logic [BANKS-1:0][T-1:0][B-1:0]                 lag_flag;
  logic [BANKS-1:0][T-1:0][B-1:0][       1:0]     lag_kid;
  logic [BANKS-1:0][T-1:0][B-1:0][VOTE_W-1:0]     lag_vp;
  logic [BANKS-1:0][T-1:0][B-1:0][VOTE_W-1:0]     lag_vm;
  logic [BANKS-1:0][ROWS-1:0][WORDS-1:0][63:0]    lag_light;

  initial begin
    bucket_write_pipe = '0;
    light_write_pipe  = '0;
    lag_valid         = '0;
    lag_flag          = '0;
    lag_kid           = '0;
    lag_vp            = '0;
    lag_vm            = '0;
    lag_light         = '0;
  end

  always_comb begin
    bucket_write             = '0;
    bucket_write.en          = op_record && w_en;
    bucket_write.bank        = op_bank;
    bucket_write.table_index = w_table;
    bucket_write.flag        = w_flag;
    bucket_write.kid         = w_kid;
    bucket_write.vote_plus   = w_vp;
    bucket_write.vote_minus  = w_vm;
    for (int t = 0; t < T; t++) begin
      if (w_table == TIDX_W'(t)) begin
        bucket_write.bucket = op_hidx[t];
      end
    end
    light_write      = '0;
    light_write.en   = op_record && l_update;
    light_write.bank = op_bank;
    for (int r = 0; r < ROWS; r++) begin
      light_write.word[r] = MADDR_W'(l_index[r] >> 3);
      light_write.data[r] = l_new_word[r];
    end
  end

  bucket_write_t lag_bucket_write;
  light_write_t  lag_light_write;

  assign lag_bucket_write = bucket_write_pipe[HEAVY_LAG-1];
  assign lag_light_write  = light_write_pipe[LIGHT_LAG-1];

  always_ff @(posedge clk) begin
    bucket_write_pipe <= {bucket_write_pipe[HEAVY_LAG-2:0], bucket_write};
    light_write_pipe  <= {light_write_pipe[LIGHT_LAG-2:0], light_write};
    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < T; t++) begin
        for (int i = 0; i < B; i++) begin
          if (lag_bucket_write.en && lag_bucket_write.bank == b[0]
              && lag_bucket_write.table_index == TIDX_W'(t)
              && lag_bucket_write.bucket == HIDX_W'(i)) begin
            lag_valid[b][t][i] <= 1'b1;
            lag_flag[b][t][i]  <= lag_bucket_write.flag;
            lag_kid[b][t][i]   <= lag_bucket_write.kid;
            lag_vp[b][t][i]    <= lag_bucket_write.vote_plus;
            lag_vm[b][t][i]    <= lag_bucket_write.vote_minus;
          end
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        for (int w = 0; w < WORDS; w++) begin
          if (lag_light_write.en && lag_light_write.bank == b[0]
              && lag_light_write.word[r] == MADDR_W'(w)) begin
            lag_light[b][r][w] <= lag_light_write.data[r];
          end
        end
      end
    end
  end

  // expected words
  logic [BANKS-1:0][   T-1:0][    B-1:0][    `SRE_BUCKET_W-1:0] expect_bucket;
  logic [BANKS-1:0][ROWS-1:0][WORDS-1:0][`SRE_LIGHT_WORD_W-1:0] expect_light;

  always_comb begin
    expect_bucket = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < T; t++) begin
        for (int i = 0; i < B; i++) begin
          if (lag_valid[b][t][i]) begin
            expect_bucket[b][t][i][`SRE_BKT_KEY_LSB+:KEY_W]     = pool_key[lag_kid[b][t][i]];
            expect_bucket[b][t][i][`SRE_BKT_VPLUS_LSB+:VOTE_W]  = lag_vp[b][t][i];
            expect_bucket[b][t][i][`SRE_BKT_VMINUS_LSB+:VOTE_W] = lag_vm[b][t][i];
            expect_bucket[b][t][i][`SRE_BKT_FLAG_BIT]           = lag_flag[b][t][i];
            expect_bucket[b][t][i][`SRE_BKT_VALID_BIT]          = 1'b1;
            expect_bucket[b][t][i][`SRE_BKT_LIDX0_LSB+:16]      = 16'(pool_lidx[lag_kid[b][t][i]][0]);
            expect_bucket[b][t][i][`SRE_BKT_LIDX1_LSB+:16]      = 16'(pool_lidx[lag_kid[b][t][i]][1]);
          end
        end
      end
    end
    expect_light = lag_light;
  end

  // every bucket and light word of both banks in every cycle after the clear
  always_comb begin
    if (CHECK_TABLES != 0 && step_reg >= 8'(CLEARED)) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < T; t++) begin
          for (int i = 0; i < B; i++) begin
            assert (dut_bucket[b][t][i] == expect_bucket[b][t][i]);
          end
        end
        for (int r = 0; r < ROWS; r++) begin
          for (int w = 0; w < WORDS; w++) begin
            assert (dut_light[b][r][w] == expect_light[b][r][w]);
          end
        end
      end
    end
  end

  // the lagged tables catch up with the reference once the pipeline is quiet
  logic [3:0] idle_reg;
  logic       settled;

  initial idle_reg = '0;

  always_ff @(posedge clk) begin
    if (op_valid) begin
      idle_reg <= '0;
    end else if (idle_reg != 4'hF) begin
      idle_reg <= idle_reg + 4'd1;
    end
  end

  assign settled = step_reg >= 8'(CLEARED) && idle_reg >= 4'(LIGHT_LAG);

  // event counts of the design
  logic [BANKS-1:0][7:0] stat_evictions_reg;
  logic [BANKS-1:0][7:0] stat_vplus_sats_reg;
  logic [        7:0]    stat_light_sats_reg;

  initial begin
    stat_evictions_reg  = '0;
    stat_vplus_sats_reg = '0;
    stat_light_sats_reg = '0;
  end

  always_ff @(posedge clk) begin
    if (rst_n && stat_eviction) begin
      stat_evictions_reg[stat_heavy_bank] <= stat_evictions_reg[stat_heavy_bank] + 8'd1;
    end
    if (rst_n && stat_vplus_sat) begin
      stat_vplus_sats_reg[stat_heavy_bank] <= stat_vplus_sats_reg[stat_heavy_bank] + 8'd1;
    end
    if (rst_n && stat_light_sat) begin
      stat_light_sats_reg <= stat_light_sats_reg + 8'd1;
    end
  end

  // tallies and event counts
  always_comb begin
    if (CHECK_TABLES != 0 && settled) begin
      for (int b = 0; b < BANKS; b++) begin
        assert (light_lost0[b] == ref_lost0[b]);
        assert (light_lost1[b] == ref_lost1[b]);
        assert (light_rounding[b] == ref_rounding[b]);
        assert (stat_evictions_reg[b] == ref_evictions[b]);
        assert (stat_vplus_sats_reg[b] == ref_vplus_sats[b]);
      end
      assert (stat_light_sats_reg == ref_light_sats);
    end
  end

  // the checked word through the maintenance port
  logic read_done_reg;

  initial read_done_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (back_valid) begin
      read_done_reg <= 1'b1;
    end
  end

  always_comb begin
    if (back_valid) begin
      for (int t = 0; t < T; t++) begin
        if (heavy_addr) begin
          assert (heavy_maint_rd_data[t] == expect_bucket[check_bank][t][HIDX_W'(data_addr)]);
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        assert (light_maint_rd_data[r] == expect_light[check_bank][r][data_addr]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the reference tables
  // ---------------------------------------------------------------------------
  // Once the tables equal the reference, these hold for the design as well.
  // The row sum is checked as a balance of each step. The tables start empty
  // and a record writes one bucket and at most one counter of each row, so a
  // step whose changes add up to its increment keeps the sum equal to the
  // total. A sum over every counter in every cycle is far too slow to solve.
  logic [ROWS-1:0][TALLY_W-1:0] step_counter_delta;
  logic [ROWS-1:0][TALLY_W-1:0] step_row_delta;
  logic [ROWS-1:0][       63:0] step_lane_mask;
  logic [TALLY_W-1:0]           step_vote_delta;
  logic [TALLY_W-1:0]           step_old_vote;
  logic [BANKS-1:0][KEYS-1:0][2:0] ref_owners;

  always_comb begin
    step_old_vote = '0;
    for (int t = 0; t < T; t++) begin
      if (w_table == TIDX_W'(t) && cur_valid[t]) begin
        step_old_vote = TALLY_W'(cur_vp[t]);
      end
    end
    step_vote_delta = TALLY_W'(w_vp) - step_old_vote;

    for (int r = 0; r < ROWS; r++) begin
      step_lane_mask[r] = counter_put('0, op_count_mode, l_index[r][2:0], 16'hFFFF);
      if (l_update) begin
        step_counter_delta[r] = TALLY_W'(counter_get(l_new_word[r], op_count_mode, l_index[r][2:0]))
                                - TALLY_W'(counter_get(l_word[r], op_count_mode, l_index[r][2:0]))
                                + l_lost[r];
      end else begin
        step_counter_delta[r] = '0;
      end
      if (op_count_mode) begin
        step_row_delta[r] = TALLY_W'({step_counter_delta[r], 6'd0})
                            - (l_update ? TALLY_W'(l_rounding) : '0) + step_vote_delta;
      end else begin
        step_row_delta[r] = step_counter_delta[r] + step_vote_delta;
      end
    end

    for (int b = 0; b < BANKS; b++) begin
      ref_owners[b] = '0;
      for (int t = 0; t < T; t++) begin
        for (int i = 0; i < B; i++) begin
          if (ref_valid[b][t][i]) begin
            ref_owners[b][ref_kid[b][t][i]] = ref_owners[b][ref_kid[b][t][i]] + 3'd1;
          end
        end
      end
    end
  end

  // row balance and single ownership
  always_comb begin
    if (CHECK_TABLES != 0 && op_record) begin
      for (int r = 0; r < ROWS; r++) begin
        assert ((l_new_word[r] & ~step_lane_mask[r]) == (l_word[r] & ~step_lane_mask[r]));
        assert (step_row_delta[r] == TALLY_W'(op_increment));
      end
    end
    if (CHECK_TABLES != 0) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int k = 0; k < KEYS; k++) begin
          assert (ref_owners[b][k] <= 3'd1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  logic                  prev_evict_reg;
  logic                  prev_bank_reg;
  logic [           1:0] prev_evicted_kid_reg;
  logic [T-1:0][HIDX_W-1:0] prev_hidx_reg;
  logic [           3:0] run_length_reg;
  logic [           3:0] run_evictions_reg;

  initial begin
    prev_evict_reg    = 1'b0;
    run_length_reg    = '0;
    run_evictions_reg = '0;
  end

  logic same_set;

  assign same_set = op_record && run_length_reg != 4'd0 && op_hidx == prev_hidx_reg;

  always_ff @(posedge clk) begin
    prev_evict_reg       <= op_record && e_eviction;
    prev_bank_reg        <= op_bank;
    prev_evicted_kid_reg <= sel_kid;
    if (op_record) begin
      prev_hidx_reg <= op_hidx;
    end
    if (!op_record) begin
      run_length_reg    <= '0;
      run_evictions_reg <= '0;
    end else if (same_set) begin
      if (run_length_reg != 4'hF) begin
        run_length_reg <= run_length_reg + 4'd1;
      end
      if (e_eviction && run_evictions_reg != 4'hF) begin
        run_evictions_reg <= run_evictions_reg + 4'd1;
      end
    end else begin
      run_length_reg    <= 4'd1;
      run_evictions_reg <= 4'(e_eviction);
    end
  end

  // eviction marks, in step with the expected light operation
  logic [HLAT-1:0] evict_pipe_reg;

  initial evict_pipe_reg = '0;

  always_ff @(posedge clk) begin
    evict_pipe_reg <= {evict_pipe_reg[HLAT-2:0], op_record && e_eviction};
  end

  logic record_after_eviction;
  logic query_after_eviction;
  logic reinstalled_answer;
  logic found_answer;
  logic evicted_answer;
  logic light_answer;
  logic rounded_update;
  logic rounded_eviction;
  logic rounded_charge;

  assign record_after_eviction = op_record && prev_evict_reg && prev_bank_reg == op_bank
                                 && prev_evicted_kid_reg == op_kid;
  assign query_after_eviction  = op_valid && op_query && prev_evict_reg
                                 && prev_bank_reg == op_bank && prev_evicted_kid_reg == op_kid;
  assign reinstalled_answer    = rsp_pop && rsp_tracked_reg[rsp_head_reg]
                                 && rsp_reinstalled_reg[rsp_head_reg];

  // results at the point where the harness compares them
  assign found_answer          = rst_n && rsp_valid && rsp_tracked_reg[rsp_head_reg]
                                 && rsp_head[`SRE_RSP_FOUND_BIT];
  assign evicted_answer        = rst_n && rsp_valid && rsp_tracked_reg[rsp_head_reg]
                                 && rsp_evicted_reg[rsp_head_reg];
  assign light_answer          = rst_n && rsp_valid && rsp_tracked_reg[rsp_head_reg]
                                 && !rsp_head[`SRE_RSP_FOUND_BIT]
                                 && rsp_head[`SRE_RSP_EST_LSB+:EST_W] != '0;
  assign rounded_update        = rst_n && lop_expect.valid && !lop_expect.query
                                 && lop_expect.update && lop_expect.rounding != '0;
  assign rounded_eviction      = rounded_update && evict_pipe_reg[HLAT-1];
  assign rounded_charge        = rounded_update && !evict_pipe_reg[HLAT-1];

  // The result covers replace the others, which cannot all be reached at the
  // parameters of the proof tasks they stand beside.
  always_comb begin
    if (RESULT_COVER != 0) begin
      if (SHAPE == 0) begin
        // Two free operations never reach a light update, because a record
        // goes to the light part only when both buckets of its set hold other
        // keys or its vote+ overflows. Byte-mode light results are covered
        // from a shape instead.
        cover (found_answer);
      end else begin
        cover (evicted_answer);
        if (COUNT_MODES != 0) begin
          cover (rounded_eviction);
          cover (rounded_charge);
          cover (light_answer);
        end
      end
    end else if (SHAPE == 0) begin
      cover (record_after_eviction);
      cover (query_after_eviction);
      // every record on one bucket set at λ = 2
      cover (run_length_reg >= 4'd8 && run_evictions_reg >= 4'd2 && op_lambda == 3'd1);
      // re-install behind a flagged lower bucket, then its answer
      cover (op_record && e_reinstall);
      cover (reinstalled_answer);
      cover (op_record && l_update && l_saturated && op_count_mode == `SRE_COUNT_PACKETS);
      // a bank change with operations of the old bank in flight
      cover (op_valid && switched_reg && lop_valid && lop_bank != op_bank);
    end else begin
      cover (record_after_eviction);
      cover (op_record && e_reinstall);
      cover (reinstalled_answer);
      if (READBACK_COVER != 0) begin
        cover (read_done_reg);
      end
    end
  end

endmodule
