// =============================================================================
// sre_formal_light.sv : light part against a sequential counter model
// =============================================================================
`include "sre_defs.vh"

module sre_formal_light #(
    parameter int LIGHT_COUNTERS = 64,
    parameter int COVERS         = 0
) (
    input logic clk,

    // free light operation, one per cycle
    input logic                                                      in_valid,
    input logic                                                      in_query,
    input logic                                                      in_update,
    input logic                                                      in_bank,
    input logic                                                      in_count_mode,
    input logic [`SRE_LIGHT_ROWS*`SRE_LIGHT_IDX_W(LIGHT_COUNTERS)-1:0] in_index,
    input logic [                                   `SRE_VOTE_W-1:0] in_units,
    input logic [                                  `SRE_ROUND_W-1:0] in_rounding,
    input logic [                                    `SRE_TAG_W-1:0] in_tag,
    input logic                                                      in_found,
    input logic                                                      in_flag,
    input logic [                                   `SRE_VOTE_W-1:0] in_vote_plus,

    // free maintenance requests and tally clears
    input logic                                         in_maint_bank,
    input logic                                         in_maint_all_banks,
    input logic                                         in_maint_rd_en,
    input logic [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] in_maint_rd_addr,
    input logic                                         in_maint_wr_en,
    input logic [`SRE_MAINT_ADDR_W(LIGHT_COUNTERS)-1:0] in_maint_wr_addr,
    input logic [                       `SRE_BANKS-1:0] in_tally_clear
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int ROWS = `SRE_LIGHT_ROWS;
  localparam int BANKS = `SRE_BANKS;
  localparam int IDX_W = `SRE_LIGHT_IDX_W(LIGHT_COUNTERS);
  localparam int WORDS = `SRE_LIGHT_DEPTH(LIGHT_COUNTERS);
  localparam int ADDR_W = `SRE_MAINT_ADDR_W(LIGHT_COUNTERS);
  localparam int WORD_W = `SRE_LIGHT_WORD_W;
  localparam int COUNTER_W = `SRE_LIGHT_MIN_W;
  localparam int UNITS_W = `SRE_VOTE_W;
  localparam int ROUND_W = `SRE_ROUND_W;
  localparam int TALLY_W = `SRE_TALLY_W;
  localparam int TAG_W = `SRE_TAG_W;
  localparam int LANE_W = 3;
  localparam int PACKET_LANES = 8;
  localparam int BYTE_LANES = 4;
  localparam int PACKET_W = 8;
  localparam int BYTE_W = 16;

  // Stages after LR: 1 LT, 2 LM, 3 LA, 4 LW, 5 query result and tally add,
  // 6 tally register. The reference applies an update when it reaches LA.
  localparam int STAGES = 6;
  localparam int AT_LM = 2;
  localparam int AT_LA = 3;
  localparam int AT_LW = 4;
  localparam int AT_RESULT = 5;
  localparam int AT_TALLY = 6;

  // Bank ownership, as the least distance in cycles from a request to the
  // next request of the same bank. An update at LR in cycle t reaches the
  // array at the end of t + 5, and a maintenance read samples the array one
  // cycle after its request, so a maintenance request must wait five cycles.
  // A clear reaches the array before an operation of the next cycle reads
  // it, so an operation may follow a maintenance request by one cycle.
  localparam int OP_CLEAR_CYCLES = 5;
  localparam int MAINT_CLEAR_CYCLES = 1;
  localparam int AGE_W = 3;

  localparam logic [COUNTER_W-1:0] PACKET_MAX = 16'h00FF;
  localparam logic [COUNTER_W-1:0] BYTE_MAX = 16'hFFFF;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // One reset cycle, then free running. Checks of the tallies start one cycle
  // later, because they compare with the cycle before. The initial value
  // belongs to the harness only, and a plain always block keeps it legal.
  logic [1:0] age_reg;

  initial age_reg = 2'd0;

  always @(posedge clk) begin
    if (age_reg != 2'd3) begin
      age_reg <= age_reg + 2'd1;
    end
  end

  logic rst_n;
  logic settled;

  assign rst_n   = age_reg != 2'd0;
  assign settled = age_reg >= 2'd2;

  // ---------------------------------------------------------------------------
  // Tracked words
  // ---------------------------------------------------------------------------
  // Registers without reset or initial value that only hold themselves take
  // one arbitrary value for the whole trace, so a pass covers every word.
  logic [ROWS-1:0]             tracked_bank;
  logic [ROWS-1:0][ADDR_W-1:0] tracked_addr;

  always_ff @(posedge clk) begin
    tracked_bank <= tracked_bank;
    tracked_addr <= tracked_addr;
  end

  // ---------------------------------------------------------------------------
  // Counter model
  // ---------------------------------------------------------------------------
  function automatic logic [COUNTER_W-1:0] counter_max(input logic mode);
    return (mode == `SRE_COUNT_BYTES) ? BYTE_MAX : PACKET_MAX;
  endfunction

  function automatic logic [COUNTER_W-1:0] counter_of(input logic [WORD_W-1:0] word,
                                                      input logic mode,
                                                      input logic [LANE_W-1:0] lane);
    logic [COUNTER_W-1:0] value;
    value = '0;
    for (int i = 0; i < PACKET_LANES; i++) begin
      if (mode == `SRE_COUNT_BYTES) begin
        if (i < BYTE_LANES && lane[LANE_W-1:1] == 2'(i)) begin
          value = word[BYTE_W*i+:BYTE_W];
        end
      end else if (lane == LANE_W'(i)) begin
        value = COUNTER_W'(word[PACKET_W*i+:PACKET_W]);
      end
    end
    return value;
  endfunction

  function automatic logic [UNITS_W:0] raw_sum(input logic [COUNTER_W-1:0] old,
                                               input logic [UNITS_W-1:0] units);
    return (UNITS_W + 1)'(old) + (UNITS_W + 1)'(units);
  endfunction

  function automatic logic [COUNTER_W-1:0] saturated(input logic [COUNTER_W-1:0] old,
                                                     input logic mode,
                                                     input logic [UNITS_W-1:0] units);
    logic [UNITS_W:0] sum;
    sum = raw_sum(old, units);
    return (sum > (UNITS_W + 1)'(counter_max(mode))) ? counter_max(mode) : sum[COUNTER_W-1:0];
  endfunction

  function automatic logic [UNITS_W-1:0] lost_units(input logic [COUNTER_W-1:0] old,
                                                    input logic mode,
                                                    input logic [UNITS_W-1:0] units);
    return UNITS_W'(raw_sum(old, units) - (UNITS_W + 1)'(saturated(old, mode, units)));
  endfunction

  function automatic logic [WORD_W-1:0] lane_mask(input logic mode,
                                                  input logic [LANE_W-1:0] lane);
    return with_counter('0, mode, lane, '1);
  endfunction

  function automatic logic [WORD_W-1:0] with_counter(input logic [WORD_W-1:0] word,
                                                     input logic mode,
                                                     input logic [LANE_W-1:0] lane,
                                                     input logic [COUNTER_W-1:0] value);
    logic [WORD_W-1:0] result;
    result = word;
    for (int i = 0; i < PACKET_LANES; i++) begin
      if (mode == `SRE_COUNT_BYTES) begin
        if (i < BYTE_LANES && lane[LANE_W-1:1] == 2'(i)) begin
          result[BYTE_W*i+:BYTE_W] = value;
        end
      end else if (lane == LANE_W'(i)) begin
        result[PACKET_W*i+:PACKET_W] = value[PACKET_W-1:0];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       valid;
    logic                       query;
    logic                       write;
    logic                       bank;
    logic                       mode;
    logic [ROWS-1:0][IDX_W-1:0] index;
    logic [UNITS_W-1:0]         units;
    logic [ROUND_W-1:0]         rounding;
    logic [TAG_W-1:0]           tag;
    logic                       found;
    logic                       flag;
    logic [UNITS_W-1:0]         vote_plus;
  } op_t;

  // what the reference and the design showed for an operation on its way
  typedef struct packed {
    logic [ROWS-1:0]                hit;
    logic [ROWS-1:0][COUNTER_W-1:0] old_counter;
    logic [ROWS-1:0][UNITS_W-1:0]   lost;
    logic [ROWS-1:0][WORD_W-1:0]    dut_base_word;
    logic [ROWS-1:0][COUNTER_W-1:0] dut_old_counter;
    logic [ROWS-1:0][COUNTER_W-1:0] dut_new_counter;
  } seen_t;

  op_t   op_in;
  op_t   op_reg  [1:STAGES];
  seen_t seen_reg[AT_LW:STAGES];

  always_comb begin
    op_in.valid     = rst_n && in_valid;
    op_in.query     = in_query;
    op_in.write     = rst_n && in_valid && !in_query && in_update && (in_units != '0);
    op_in.bank      = in_bank;
    op_in.mode      = in_count_mode;
    op_in.index     = in_index;
    op_in.units     = in_units;
    op_in.rounding  = in_rounding;
    op_in.tag       = in_tag;
    op_in.found     = in_found;
    op_in.flag      = in_flag;
    op_in.vote_plus = in_vote_plus;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 1; s <= STAGES; s++) begin
        op_reg[s] <= '0;
      end
    end else begin
      op_reg[1] <= op_in;
      for (int s = 2; s <= STAGES; s++) begin
        op_reg[s] <= op_reg[s-1];
      end
    end
  end

  function automatic logic hits(input op_t op, input int row, input logic bank,
                                input logic [ADDR_W-1:0] addr);
    return op.bank == bank && op.index[row][IDX_W-1:LANE_W] == addr;
  endfunction

  function automatic logic [LANE_W-1:0] lane_of(input op_t op, input int row);
    return op.index[row][LANE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Maintenance ownership
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][AGE_W-1:0] op_age_reg;
  logic [BANKS-1:0][AGE_W-1:0] maint_age_reg;
  logic [BANKS-1:0][AGE_W-1:0] op_gap;
  logic [BANKS-1:0][AGE_W-1:0] maint_gap;
  logic                        maint_bank;
  logic                        maint_all_banks;
  logic                        maint_rd_en;
  logic [ADDR_W-1:0]           maint_rd_addr;
  logic                        maint_wr_en;
  logic [ADDR_W-1:0]           maint_wr_addr;
  logic [BANKS-1:0]            maint_rd_bank;
  logic [BANKS-1:0]            maint_wr_bank;

  assign maint_bank      = in_maint_bank;
  assign maint_all_banks = in_maint_all_banks;
  assign maint_rd_en     = rst_n && in_maint_rd_en;
  assign maint_rd_addr   = in_maint_rd_addr;
  assign maint_wr_en     = rst_n && in_maint_wr_en;
  assign maint_wr_addr   = in_maint_wr_addr;

  for (genvar b = 0; b < BANKS; b++) begin : g_owner
    assign maint_rd_bank[b] = maint_rd_en && maint_bank == 1'(b);
    assign maint_wr_bank[b] = maint_wr_en && (maint_all_banks || maint_bank == 1'(b));
  end

  // ages count the cycles since the last request and saturate
  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (!rst_n) begin
        op_age_reg[b]    <= '1;
        maint_age_reg[b] <= '1;
      end else begin
        op_age_reg[b]    <= (op_gap[b] == '1) ? op_gap[b] : op_gap[b] + 1'b1;
        maint_age_reg[b] <= (maint_gap[b] == '1) ? maint_gap[b] : maint_gap[b] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      op_gap[b]    = (op_in.valid && op_in.bank == 1'(b)) ? '0 : op_age_reg[b];
      maint_gap[b] = (maint_rd_bank[b] || maint_wr_bank[b]) ? '0 : maint_age_reg[b];
    end
  end

  // a maintenance write reaches the RAM one cycle after its request
  logic [BANKS-1:0]  mwrite_bank_reg;
  logic [ADDR_W-1:0] mwrite_addr_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mwrite_bank_reg <= '0;
    end else begin
      mwrite_bank_reg <= maint_wr_bank;
    end
    mwrite_addr_reg <= maint_wr_addr;
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (maint_rd_bank[b] || maint_wr_bank[b]) begin
        assume (op_gap[b] >= AGE_W'(OP_CLEAR_CYCLES));
      end
      if (op_in.valid && op_in.bank == 1'(b)) begin
        assume (maint_gap[b] >= AGE_W'(MAINT_CLEAR_CYCLES));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic [ROWS-1:0][WORD_W-1:0]   light_maint_rd_data;
  logic [BANKS-1:0][TALLY_W-1:0] light_lost0;
  logic [BANKS-1:0][TALLY_W-1:0] light_lost1;
  logic [BANKS-1:0][TALLY_W-1:0] light_rounding;
  logic                          qres_valid;
  logic                          qres_bank;
  logic                          qres_count_mode;
  logic [TAG_W-1:0]              qres_tag;
  logic                          qres_found;
  logic                          qres_flag;
  logic [UNITS_W-1:0]            qres_vote_plus;
  logic [COUNTER_W-1:0]          qres_light_min;
  logic                          stat_light_sat;

  sre_light #(
      .LIGHT_COUNTERS(LIGHT_COUNTERS)
  ) u_light (
      .clk                (clk),
      .rst_n              (rst_n),
      .lop_valid          (op_in.valid),
      .lop_query          (op_in.query),
      .lop_update         (in_update),
      .lop_bank           (op_in.bank),
      .lop_count_mode     (op_in.mode),
      .lop_index          (op_in.index),
      .lop_units          (op_in.units),
      .lop_rounding       (op_in.rounding),
      .lop_tag            (op_in.tag),
      .lop_found          (op_in.found),
      .lop_flag           (op_in.flag),
      .lop_vote_plus      (op_in.vote_plus),
      .maint_bank         (maint_bank),
      .maint_all_banks    (maint_all_banks),
      .maint_light_rd_en  (maint_rd_en),
      .maint_rd_addr      (maint_rd_addr),
      .maint_light_wr_en  (maint_wr_en),
      .maint_wr_addr      (maint_wr_addr),
      .light_maint_rd_data(light_maint_rd_data),
      .tally_clear        (in_tally_clear),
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

  // ---------------------------------------------------------------------------
  // Design taps
  // ---------------------------------------------------------------------------
  // At the formal size every row RAM is below the macro threshold and is
  // built from flops, so its array is read in place. The row presents a
  // write to the RAM, whose input registers write the array one cycle later.
  logic [ROWS-1:0][BANKS-1:0][WORDS-1:0][WORD_W-1:0] dut_mem;
  logic [ROWS-1:0][BANKS-1:0]                        dut_wr_en;
  logic [ROWS-1:0][BANKS-1:0][ADDR_W-1:0]            dut_wr_addr;
  logic [ROWS-1:0][BANKS-1:0][WORD_W-1:0]            dut_wr_data;
  logic [ROWS-1:0][BANKS-1:0]                        dut_array_wr_en;
  logic [ROWS-1:0][BANKS-1:0][ADDR_W-1:0]            dut_array_wr_addr;
  logic [ROWS-1:0][BANKS-1:0][WORD_W-1:0]            dut_array_wr_data;
  logic [ROWS-1:0][WORD_W-1:0]                       dut_base_word;
  logic [ROWS-1:0]                                   dut_lw_write;
  logic [ROWS-1:0]                                   dut_lw_bank;
  logic [ROWS-1:0][ADDR_W-1:0]                       dut_lw_addr;
  logic [ROWS-1:0][WORD_W-1:0]                       dut_lw_word;
  logic [ROWS-1:0][COUNTER_W-1:0]                    dut_lw_old;
  logic [ROWS-1:0]                                   dut_w2_write;
  logic [ROWS-1:0]                                   dut_w2_bank;
  logic [ROWS-1:0][ADDR_W-1:0]                       dut_w2_addr;
  logic [ROWS-1:0][WORD_W-1:0]                       dut_w2_word;
  logic [ROWS-1:0]                                   dut_w3_write;
  logic [ROWS-1:0]                                   dut_w3_bank;
  logic [ROWS-1:0][ADDR_W-1:0]                       dut_w3_addr;
  logic [ROWS-1:0][WORD_W-1:0]                       dut_w3_word;
  logic [ROWS-1:0]                                   dut_near_hit;
  logic [ROWS-1:0]                                   dut_far_hit;

  for (genvar r = 0; r < ROWS; r++) begin : g_tap_row
    assign dut_base_word[r] = u_light.g_row[r].u_row.base_word;
    assign dut_lw_write[r]  = u_light.g_row[r].u_row.lw_write_reg;
    assign dut_lw_bank[r]   = u_light.g_row[r].u_row.lw_bank_reg;
    assign dut_lw_addr[r]   = u_light.g_row[r].u_row.lw_addr_reg;
    assign dut_lw_word[r]   = u_light.g_row[r].u_row.lw_word_reg;
    assign dut_lw_old[r]    = u_light.g_row[r].u_row.lw_old_reg;
    assign dut_w2_write[r]  = u_light.g_row[r].u_row.w2_write_reg;
    assign dut_w2_bank[r]   = u_light.g_row[r].u_row.w2_bank_reg;
    assign dut_w2_addr[r]   = u_light.g_row[r].u_row.w2_addr_reg;
    assign dut_w2_word[r]   = u_light.g_row[r].u_row.w2_word_reg;
    assign dut_w3_write[r]  = u_light.g_row[r].u_row.w3_write_reg;
    assign dut_w3_bank[r]   = u_light.g_row[r].u_row.w3_bank_reg;
    assign dut_w3_addr[r]   = u_light.g_row[r].u_row.w3_addr_reg;
    assign dut_w3_word[r]   = u_light.g_row[r].u_row.w3_word_reg;
    assign dut_near_hit[r]  = u_light.g_row[r].u_row.la_near_hit_reg;
    assign dut_far_hit[r]   = u_light.g_row[r].u_row.la_far_hit_reg;
    for (genvar b = 0; b < BANKS; b++) begin : g_tap_bank
      assign dut_wr_en[r][b]         = u_light.g_row[r].u_row.g_bank[b].wr_en;
      assign dut_wr_addr[r][b]       = u_light.g_row[r].u_row.g_bank[b].wr_addr;
      assign dut_wr_data[r][b]       = u_light.g_row[r].u_row.g_bank[b].wr_data;
      assign dut_array_wr_en[r][b]   = u_light.g_row[r].u_row.g_bank[b].u_ram.g_flops.array_wr_en;
      assign dut_array_wr_addr[r][b] = u_light.g_row[r].u_row.g_bank[b].u_ram.g_flops.array_wr_addr;
      assign dut_array_wr_data[r][b] = u_light.g_row[r].u_row.g_bank[b].u_ram.g_flops.array_wr_data;
      for (genvar w = 0; w < WORDS; w++) begin : g_tap_word
        assign dut_mem[r][b][w] = u_light.g_row[r].u_row.g_bank[b].u_ram.g_flops.mem_reg[w];
      end
    end
  end

  logic                         unit_lw_update;
  logic                         unit_lw_query;
  logic [UNITS_W-1:0]           unit_lw_units;
  logic                         unit_lw_mode;
  logic [ROUND_W-1:0]           unit_lw_rounding;
  logic                         unit_lw_bank;
  logic [TAG_W-1:0]             unit_lw_tag;
  logic                         unit_lw_found;
  logic                         unit_lw_flag;
  logic [UNITS_W-1:0]           unit_lw_vote_plus;
  logic                         unit_tally_valid;
  logic                         unit_tally_bank;
  logic [ROWS-1:0][UNITS_W-1:0] unit_tally_lost;
  logic [ROUND_W-1:0]           unit_tally_rounding;

  assign unit_lw_update      = u_light.lw_write_reg;
  assign unit_lw_query       = u_light.lw_query_reg;
  assign unit_lw_units       = u_light.lw_units_reg;
  assign unit_lw_mode        = u_light.lw_count_mode_reg;
  assign unit_lw_rounding    = u_light.lw_rounding_reg;
  assign unit_lw_bank        = u_light.lw_bank_reg;
  assign unit_lw_tag         = u_light.lw_tag_reg;
  assign unit_lw_found       = u_light.lw_found_reg;
  assign unit_lw_flag        = u_light.lw_flag_reg;
  assign unit_lw_vote_plus   = u_light.lw_vote_plus_reg;
  assign unit_tally_valid    = u_light.tally_valid_reg;
  assign unit_tally_bank     = u_light.tally_bank_reg;
  assign unit_tally_lost[0]  = u_light.tally_lost0_reg;
  assign unit_tally_lost[1]  = u_light.tally_lost1_reg;
  assign unit_tally_rounding = u_light.tally_rounding_reg;

  logic [ROWS-1:0][WORD_W-1:0] tracked_mem;
  logic [ROWS-1:0]             tracked_request;
  logic [ROWS-1:0][WORD_W-1:0] tracked_request_data;
  logic [ROWS-1:0]             tracked_write;
  logic [ROWS-1:0][WORD_W-1:0] tracked_write_data;
  logic [ROWS-1:0][WORD_W-1:0] tracked_mem_next;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      tracked_mem[r]          = dut_mem[r][tracked_bank[r]][tracked_addr[r]];
      tracked_request[r]      = dut_wr_en[r][tracked_bank[r]] &&
                                dut_wr_addr[r][tracked_bank[r]] == tracked_addr[r];
      tracked_request_data[r] = dut_wr_data[r][tracked_bank[r]];
      tracked_write[r]        = dut_array_wr_en[r][tracked_bank[r]] &&
                                dut_array_wr_addr[r][tracked_bank[r]] == tracked_addr[r];
      tracked_write_data[r]   = dut_array_wr_data[r][tracked_bank[r]];
      tracked_mem_next[r]     = tracked_write[r] ? tracked_write_data[r] : tracked_mem[r];
    end
  end

  // ---------------------------------------------------------------------------
  // Sequential reference
  // ---------------------------------------------------------------------------
  // ref_word holds the tracked word after every update that has reached LA,
  // ref_prev the same one cycle earlier and ref_stored two cycles earlier,
  // which is what the RAM array holds. In reset all three take the array
  // word, so the model starts from the arbitrary contents of the design.
  logic [ROWS-1:0][WORD_W-1:0]    ref_word;
  logic [ROWS-1:0][WORD_W-1:0]    ref_prev;
  logic [ROWS-1:0][WORD_W-1:0]    ref_stored;
  logic [ROWS-1:0]                la_hit;
  logic [ROWS-1:0][COUNTER_W-1:0] la_old;
  logic [ROWS-1:0][COUNTER_W-1:0] la_new;
  logic [ROWS-1:0][UNITS_W-1:0]   la_lost;
  logic [ROWS-1:0][WORD_W-1:0]    la_word;
  logic [ROWS-1:0]                maint_request_hit;
  logic [ROWS-1:0]                maint_clear_hit;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      la_hit[r] = op_reg[AT_LA].valid && hits(op_reg[AT_LA], r, tracked_bank[r],
                                              tracked_addr[r]);
      la_old[r]  = counter_of(ref_word[r], op_reg[AT_LA].mode, lane_of(op_reg[AT_LA], r));
      la_new[r]  = saturated(la_old[r], op_reg[AT_LA].mode, op_reg[AT_LA].units);
      la_lost[r] = lost_units(la_old[r], op_reg[AT_LA].mode, op_reg[AT_LA].units);
      la_word[r] = with_counter(ref_word[r], op_reg[AT_LA].mode, lane_of(op_reg[AT_LA], r),
                                la_new[r]);
      maint_request_hit[r] = maint_wr_bank[tracked_bank[r]] &&
                             maint_wr_addr == tracked_addr[r];
      maint_clear_hit[r] = mwrite_bank_reg[tracked_bank[r]] &&
                           mwrite_addr_reg == tracked_addr[r];
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      if (!rst_n) begin
        ref_word[r]   <= tracked_mem_next[r];
        ref_prev[r]   <= tracked_mem_next[r];
        ref_stored[r] <= tracked_mem_next[r];
      end else if (maint_clear_hit[r]) begin
        ref_word[r]   <= '0;
        ref_prev[r]   <= '0;
        ref_stored[r] <= '0;
      end else begin
        ref_prev[r]   <= ref_word[r];
        ref_stored[r] <= ref_prev[r];
        if (op_reg[AT_LA].write && la_hit[r]) begin
          ref_word[r] <= la_word[r];
        end
      end
    end
  end

  // per-operation record, from LA on
  seen_t seen_la;

  always_comb begin
    seen_la.hit             = la_hit;
    seen_la.old_counter     = la_old;
    seen_la.lost            = la_lost;
    seen_la.dut_base_word   = dut_base_word;
    seen_la.dut_old_counter = '0;
    seen_la.dut_new_counter = '0;
  end

  // the counter the design writes, taken from the RAM port at LW
  logic [ROWS-1:0][WORD_W-1:0]    lw_dut_word;
  logic [ROWS-1:0][WORD_W-1:0]    lw_mask;
  logic [ROWS-1:0][COUNTER_W-1:0] lw_dut_counter;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      lw_dut_word[r]    = dut_wr_data[r][op_reg[AT_LW].bank];
      lw_mask[r]        = lane_mask(op_reg[AT_LW].mode, lane_of(op_reg[AT_LW], r));
      lw_dut_counter[r] = counter_of(lw_dut_word[r], op_reg[AT_LW].mode,
                                     lane_of(op_reg[AT_LW], r));
    end
  end

  always_ff @(posedge clk) begin
    seen_reg[AT_LW] <= seen_la;
    for (int s = AT_LW + 1; s <= STAGES; s++) begin
      seen_reg[s] <= seen_reg[s-1];
    end
    seen_reg[AT_LW+1].dut_old_counter <= dut_lw_old;
    seen_reg[AT_LW+1].dut_new_counter <= lw_dut_counter;
  end

  // ---------------------------------------------------------------------------
  // Forwarding and writes
  // ---------------------------------------------------------------------------
  // Every word that LA adds to or reads for a query equals the reference word
  // after all earlier updates. Every write that the row presents for the
  // tracked word comes from the update at LW or from a maintenance write, and
  // equals the reference. The array takes it one cycle later.
  logic [ROWS-1:0] lm_hit;
  logic [ROWS-1:0] lw_hit;
  logic [ROWS-1:0] w2_hit;
  logic [ROWS-1:0] w3_hit;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      lm_hit[r] = op_reg[AT_LM].valid && hits(op_reg[AT_LM], r, tracked_bank[r],
                                              tracked_addr[r]);
      lw_hit[r] = op_reg[AT_LW].write && hits(op_reg[AT_LW], r, tracked_bank[r],
                                              tracked_addr[r]);
      w2_hit[r] = op_reg[AT_LW+1].write && hits(op_reg[AT_LW+1], r, tracked_bank[r],
                                                tracked_addr[r]);
      w3_hit[r] = op_reg[AT_LW+2].write && hits(op_reg[AT_LW+2], r, tracked_bank[r],
                                                tracked_addr[r]);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        if ((op_reg[AT_LA].write || op_reg[AT_LA].query) && la_hit[r]) begin
          assert (dut_base_word[r] == ref_word[r]);
        end
        assert (tracked_request[r] == (lw_hit[r] || maint_request_hit[r]));
        if (lw_hit[r]) begin
          assert (tracked_request_data[r] == ref_word[r]);
        end
        if (maint_request_hit[r]) begin
          assert (tracked_request_data[r] == '0);
        end
        assert (tracked_write[r] == (w2_hit[r] || maint_clear_hit[r]));
        if (w2_hit[r]) begin
          assert (tracked_write_data[r] == ref_prev[r]);
        end
        if (maint_clear_hit[r]) begin
          assert (tracked_write_data[r] == '0);
        end
        // an update changes its own counter and no other
        if (op_reg[AT_LW].write) begin
          assert ((lw_dut_word[r] & ~lw_mask[r]) ==
                  (seen_reg[AT_LW].dut_base_word[r] & ~lw_mask[r]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Query result
  // ---------------------------------------------------------------------------
  op_t                            result_op;
  seen_t                          result_seen;
  logic [ROWS-1:0][COUNTER_W-1:0] result_counter;

  assign result_op   = op_reg[AT_RESULT];
  assign result_seen = seen_reg[AT_RESULT];

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      result_counter[r] = result_seen.old_counter[r];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (qres_valid == (result_op.valid && result_op.query));
      if (result_op.valid && result_op.query) begin
        assert (qres_bank == result_op.bank);
        assert (qres_count_mode == result_op.mode);
        assert (qres_tag == result_op.tag);
        assert (qres_found == result_op.found);
        assert (qres_flag == result_op.flag);
        assert (qres_vote_plus == result_op.vote_plus);
        if (result_seen.hit == '1) begin
          assert (qres_light_min == ((result_counter[1] < result_counter[0]) ?
                                     result_counter[1] : result_counter[0]));
        end
        for (int r = 0; r < ROWS; r++) begin
          if (result_seen.hit[r]) begin
            assert (qres_light_min <= result_counter[r]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation statistic
  // ---------------------------------------------------------------------------
  // The statistic pulses with the tally add, for an update that lost units in
  // at least one row.
  logic [ROWS-1:0] result_lost;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      result_lost[r] = result_seen.lost[r] != '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (!result_op.write) begin
        assert (!stat_light_sat);
      end else begin
        if (result_seen.hit == '1) begin
          assert (stat_light_sat == (result_lost != '0));
        end
        if ((result_seen.hit & result_lost) != '0) begin
          assert (stat_light_sat);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tallies and conservation
  // ---------------------------------------------------------------------------
  // The tallies are compared with their value of the cycle before, so each
  // cycle adds exactly the units of the update that reached the tally
  // register, after a clear in that cycle.
  logic [ROWS-1:0][BANKS-1:0][TALLY_W-1:0] past_lost_reg;
  logic [BANKS-1:0][TALLY_W-1:0]           past_rounding_reg;
  logic [BANKS-1:0]                        past_clear_reg;

  always_ff @(posedge clk) begin
    past_lost_reg[0]  <= light_lost0;
    past_lost_reg[1]  <= light_lost1;
    past_rounding_reg <= light_rounding;
    past_clear_reg    <= in_tally_clear;
  end

  op_t                                     tally_op;
  seen_t                                   tally_seen;
  logic [ROWS-1:0][BANKS-1:0][TALLY_W-1:0] lost_now;
  logic [ROWS-1:0][BANKS-1:0][TALLY_W-1:0] lost_base;
  logic [BANKS-1:0][TALLY_W-1:0]           rounding_base;
  logic [ROWS-1:0][TALLY_W-1:0]            lost_delta;
  logic [ROWS-1:0][TALLY_W-1:0]            counter_delta;

  assign tally_op   = op_reg[AT_TALLY];
  assign tally_seen = seen_reg[AT_TALLY];
  assign lost_now   = {light_lost1, light_lost0};

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      rounding_base[b] = past_clear_reg[b] ? '0 : past_rounding_reg[b];
      for (int r = 0; r < ROWS; r++) begin
        lost_base[r][b] = past_clear_reg[b] ? '0 : past_lost_reg[r][b];
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      lost_delta[r]    = lost_now[r][tally_op.bank] - lost_base[r][tally_op.bank];
      counter_delta[r] = TALLY_W'(tally_seen.dut_new_counter[r]) -
                         TALLY_W'(tally_seen.dut_old_counter[r]);
    end
  end

  always_comb begin
    if (age_reg == 2'd1) begin
      assert (light_lost0 == '0);
      assert (light_lost1 == '0);
      assert (light_rounding == '0);
    end
    if (settled) begin
      for (int b = 0; b < BANKS; b++) begin
        if (tally_op.write && tally_op.bank == 1'(b)) begin
          if (tally_op.mode == `SRE_COUNT_BYTES) begin
            assert (light_rounding[b] == rounding_base[b] + TALLY_W'(tally_op.rounding));
          end else begin
            assert (light_rounding[b] == rounding_base[b]);
          end
        end else begin
          assert (light_rounding[b] == rounding_base[b]);
          for (int r = 0; r < ROWS; r++) begin
            assert (lost_now[r][b] == lost_base[r][b]);
          end
        end
      end
      if (tally_op.write) begin
        for (int r = 0; r < ROWS; r++) begin
          // per-operation conservation on the design's own words and tallies
          assert (counter_delta[r] + lost_delta[r] == TALLY_W'(tally_op.units));
          if (tally_seen.hit[r]) begin
            assert (lost_delta[r] == TALLY_W'(tally_seen.lost[r]));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance reads
  // ---------------------------------------------------------------------------
  // A read returns the word that the RAM held in the cycle of the read, unless
  // a maintenance write to the same word fell in that cycle.
  localparam int MAINT_RD_LATENCY = `SRE_MAINT_RD_LATENCY;

  logic [MAINT_RD_LATENCY:1]                       mread_valid_reg;
  logic [MAINT_RD_LATENCY:1][ROWS-1:0]             mread_hit_reg;
  logic [MAINT_RD_LATENCY:2][ROWS-1:0][WORD_W-1:0] mread_word_reg;
  logic [ROWS-1:0]                                 mread_hit;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      mread_hit[r] = maint_bank == tracked_bank[r] && maint_rd_addr == tracked_addr[r] &&
                     !(maint_wr_bank[tracked_bank[r]] && maint_wr_addr == tracked_addr[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mread_valid_reg <= '0;
    end else begin
      mread_valid_reg[1] <= maint_rd_en;
      for (int s = 2; s <= MAINT_RD_LATENCY; s++) begin
        mread_valid_reg[s] <= mread_valid_reg[s-1];
      end
    end
    mread_hit_reg[1] <= mread_hit;
    for (int s = 2; s <= MAINT_RD_LATENCY; s++) begin
      mread_hit_reg[s] <= mread_hit_reg[s-1];
    end
    // the array is read one cycle after the request, and holds ref_stored then
    mread_word_reg[2] <= ref_stored;
    for (int s = 3; s <= MAINT_RD_LATENCY; s++) begin
      mread_word_reg[s] <= mread_word_reg[s-1];
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        if (mread_valid_reg[MAINT_RD_LATENCY] && mread_hit_reg[MAINT_RD_LATENCY][r]) begin
          assert (light_maint_rd_data[r] == mread_word_reg[MAINT_RD_LATENCY][r]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // Window registers that hold the tracked word agree with the reference, the
  // RAM input registers hold the write of W2 or of the maintenance channel,
  // and the array holds the reference two cycles behind. With these the
  // induction closes in a few steps.
  always_comb begin
    if (rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        assert (tracked_mem[r] == ref_stored[r]);
        assert (dut_lw_write[r] == op_reg[AT_LW].write);
        assert (dut_w2_write[r] == op_reg[AT_LW+1].write);
        assert (dut_w3_write[r] == op_reg[AT_LW+2].write);
        if (op_reg[AT_LW].write) begin
          assert (dut_lw_bank[r] == op_reg[AT_LW].bank);
          assert (dut_lw_addr[r] == op_reg[AT_LW].index[r][IDX_W-1:LANE_W]);
        end
        if (op_reg[AT_LW+1].write) begin
          assert (dut_w2_bank[r] == op_reg[AT_LW+1].bank);
          assert (dut_w2_addr[r] == op_reg[AT_LW+1].index[r][IDX_W-1:LANE_W]);
        end
        if (op_reg[AT_LW+2].write) begin
          assert (dut_w3_bank[r] == op_reg[AT_LW+2].bank);
          assert (dut_w3_addr[r] == op_reg[AT_LW+2].index[r][IDX_W-1:LANE_W]);
        end
        if (lw_hit[r]) begin
          assert (dut_lw_word[r] == ref_word[r]);
        end
        if (w2_hit[r]) begin
          assert (dut_w2_word[r] == ref_prev[r]);
        end
        if (w3_hit[r]) begin
          assert (dut_w3_word[r] == ref_stored[r]);
        end
        for (int b = 0; b < BANKS; b++) begin
          assert (dut_array_wr_en[r][b] == ((op_reg[AT_LW+1].write &&
                                             op_reg[AT_LW+1].bank == 1'(b)) ||
                                            mwrite_bank_reg[b]));
          if (mwrite_bank_reg[b]) begin
            assert (dut_array_wr_addr[r][b] == mwrite_addr_reg);
            assert (dut_array_wr_data[r][b] == '0);
          end else if (op_reg[AT_LW+1].write && op_reg[AT_LW+1].bank == 1'(b)) begin
            assert (dut_array_wr_addr[r][b] == op_reg[AT_LW+1].index[r][IDX_W-1:LANE_W]);
            assert (dut_array_wr_data[r][b] == dut_w2_word[r]);
          end
        end
        if ((op_reg[AT_LW].write || op_reg[AT_LW].query) && seen_reg[AT_LW].hit[r]) begin
          assert (dut_lw_old[r] == seen_reg[AT_LW].old_counter[r]);
        end
        if (op_reg[AT_LW].write) begin
          assert (dut_lw_old[r] == counter_of(seen_reg[AT_LW].dut_base_word[r],
                                              op_reg[AT_LW].mode, lane_of(op_reg[AT_LW], r)));
          assert (counter_of(dut_lw_word[r], op_reg[AT_LW].mode, lane_of(op_reg[AT_LW], r)) ==
                  saturated(dut_lw_old[r], op_reg[AT_LW].mode, op_reg[AT_LW].units));
          assert ((dut_lw_word[r] & ~lw_mask[r]) ==
                  (seen_reg[AT_LW].dut_base_word[r] & ~lw_mask[r]));
        end
      end
      assert (unit_lw_update == op_reg[AT_LW].write);
      assert (unit_lw_query == (op_reg[AT_LW].valid && op_reg[AT_LW].query));
      if (op_reg[AT_LW].valid) begin
        assert (unit_lw_bank == op_reg[AT_LW].bank);
        assert (unit_lw_mode == op_reg[AT_LW].mode);
      end
      if (op_reg[AT_LW].write) begin
        assert (unit_lw_units == op_reg[AT_LW].units);
        assert (unit_lw_rounding == op_reg[AT_LW].rounding);
      end
      if (op_reg[AT_LW].valid && op_reg[AT_LW].query) begin
        assert (unit_lw_tag == op_reg[AT_LW].tag);
        assert (unit_lw_found == op_reg[AT_LW].found);
        assert (unit_lw_flag == op_reg[AT_LW].flag);
        assert (unit_lw_vote_plus == op_reg[AT_LW].vote_plus);
      end
      assert (unit_tally_valid == op_reg[AT_RESULT].write);
      if (op_reg[AT_RESULT].write) begin
        assert (unit_tally_bank == op_reg[AT_RESULT].bank);
        assert (unit_tally_rounding == ((op_reg[AT_RESULT].mode == `SRE_COUNT_BYTES) ?
                                       op_reg[AT_RESULT].rounding : '0));
        for (int r = 0; r < ROWS; r++) begin
          assert (unit_tally_lost[r] == lost_units(seen_reg[AT_RESULT].dut_old_counter[r],
                                                  op_reg[AT_RESULT].mode,
                                                  op_reg[AT_RESULT].units));
          assert (seen_reg[AT_RESULT].dut_new_counter[r] ==
                  saturated(seen_reg[AT_RESULT].dut_old_counter[r], op_reg[AT_RESULT].mode,
                            op_reg[AT_RESULT].units));
          if (seen_reg[AT_RESULT].hit[r]) begin
            assert (unit_tally_lost[r] == seen_reg[AT_RESULT].lost[r]);
          end
        end
      end
      for (int s = 1; s <= STAGES; s++) begin
        if (op_reg[s].write) begin
          assert (op_reg[s].valid && !op_reg[s].query);
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 1; s <= STAGES; s++) begin
          if (op_reg[s].valid && op_reg[s].bank == 1'(b)) begin
            assert (op_age_reg[b] <= AGE_W'(s));
          end
        end
        if (mwrite_bank_reg[b]) begin
          assert (maint_age_reg[b] == AGE_W'(1));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && COVERS != 0) begin
      for (int r = 0; r < ROWS; r++) begin
        cover (op_reg[AT_LA].write && la_hit[r] && dut_near_hit[r] &&
               op_reg[AT_LA].mode == `SRE_COUNT_PACKETS);
        cover (op_reg[AT_LA].write && la_hit[r] && dut_far_hit[r] &&
               op_reg[AT_LA].mode == `SRE_COUNT_BYTES);
        // the nearest earlier write sits in W2 or in W3
        cover (lm_hit[r] && !(op_reg[AT_LA].write && la_hit[r]) && !lw_hit[r] && w2_hit[r]);
        cover (lm_hit[r] && !(op_reg[AT_LA].write && la_hit[r]) && !lw_hit[r] && !w2_hit[r] &&
               w3_hit[r]);
        // each hand-over of the tracked word at its least distance
        cover (maint_rd_en && maint_bank == tracked_bank[r] && maint_rd_addr == tracked_addr[r] &&
               op_reg[OP_CLEAR_CYCLES].write &&
               hits(op_reg[OP_CLEAR_CYCLES], r, tracked_bank[r], tracked_addr[r]));
        cover (op_in.write && hits(op_in, r, tracked_bank[r], tracked_addr[r]) &&
               maint_clear_hit[r]);
        cover (op_in.write && hits(op_in, r, tracked_bank[r], tracked_addr[r]) &&
               mread_valid_reg[1] && mread_hit_reg[1][r]);
      end
      cover (settled && tally_op.write && tally_seen.hit[0] && tally_seen.lost[0] != '0 &&
             tally_op.mode == `SRE_COUNT_PACKETS);
      cover (settled && tally_op.write && tally_seen.hit[1] && tally_seen.lost[1] != '0 &&
             tally_op.mode == `SRE_COUNT_BYTES);
      cover (settled && tally_op.write && tally_seen.hit[0] &&
             tally_seen.lost[0] > UNITS_W'(BYTE_MAX));
      cover (settled && tally_op.write && tally_seen.hit[1] && tally_seen.lost[1] != '0 &&
             past_clear_reg[tally_op.bank]);
      cover (settled && tally_op.write && tally_op.mode == `SRE_COUNT_BYTES &&
             tally_op.rounding != '0);
      cover (qres_valid && result_seen.hit == '1 && qres_light_min == PACKET_MAX);
      cover (mread_valid_reg[MAINT_RD_LATENCY] && mread_hit_reg[MAINT_RD_LATENCY][0]);
    end
  end

endmodule
