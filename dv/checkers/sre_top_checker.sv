// =============================================================================
// sre_top_checker.sv : response order and estimate bound at the sre_top ports
// =============================================================================

`include "sre_defs.vh"

module sre_top_checker #(
    parameter int HEAVY_TABLES   = 4,
    parameter int HEAVY_DEPTH    = 2048,
    parameter int LIGHT_COUNTERS = 65536,
    parameter int RSP_LATENCY    = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_rec_tvalid,
    input logic         s_axis_rec_tready,
    input logic [383:0] s_axis_rec_tdata,
    input logic         s_axis_qry_tvalid,
    input logic         s_axis_qry_tready,
    input logic [143:0] s_axis_qry_tdata,
    input logic         m_axis_rsp_tvalid,
    input logic         m_axis_rsp_tready,
    input logic [127:0] m_axis_rsp_tdata,
    input logic [ 11:0] s_axil_awaddr,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [  1:0] s_axil_wdata,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic         s_axil_arready,
    input logic         s_axil_rvalid,
    input logic         m_axi_awvalid,
    input logic         m_axi_wvalid,
    input logic         m_axi_wlast,
    input logic         m_axi_bready,

    // operation at HR, its bucket write and its light words and tallies
    input logic         hs_valid,
    input logic         hs_query,
    input logic         hs_bank,
    input logic         hs_count_mode,
    input logic [ 15:0] hs_increment,
    input logic         hd_old_valid,
    input logic [ 35:0] hd_old_vote_plus,
    input logic         hw_write,
    input logic [ 35:0] hw_vote_plus,
    input logic [127:0] la_base_word,
    input logic [  1:0] lw_write,
    input logic [127:0] lw_word,
    input logic [  1:0] tally_clear,
    input logic [ 95:0] light_lost0,
    input logic [ 95:0] light_lost1,
    input logic [ 95:0] light_rounding
);

  localparam int CREDITS = 4;
  localparam logic [11:0] REG_CFG_MODE = 12'h020;
  localparam longint unsigned PACKET_LIMIT = 255;
  localparam longint unsigned BYTE_LIMIT = 64 * 65535;

  // ---------------------------------------------------------------------------
  // Handshakes and fields
  // ---------------------------------------------------------------------------
  logic rec_hs;
  logic qry_hs;
  logic rsp_hs;

  assign rec_hs = s_axis_rec_tvalid && s_axis_rec_tready;
  assign qry_hs = s_axis_qry_tvalid && s_axis_qry_tready;
  assign rsp_hs = m_axis_rsp_tvalid && m_axis_rsp_tready;

  logic [15:0] rsp_tag;
  logic [39:0] rsp_estimate;
  logic        rsp_found;
  logic        rsp_flag;
  logic        rsp_count_mode;
  logic [31:0] rsp_epoch;
  logic [15:0] rsp_generation;

  assign rsp_tag        = m_axis_rsp_tdata[15:0];
  assign rsp_estimate   = m_axis_rsp_tdata[55:16];
  assign rsp_found      = m_axis_rsp_tdata[56];
  assign rsp_flag       = m_axis_rsp_tdata[57];
  assign rsp_count_mode = m_axis_rsp_tdata[58];
  assign rsp_epoch      = m_axis_rsp_tdata[95:64];
  assign rsp_generation = m_axis_rsp_tdata[111:96];

  // key of a record under a key mode, and whether that mode counts it
  function automatic logic [127:0] record_key(input logic [295:0] rec, input logic [3:0] version,
                                              input int key_mode);
    logic [127:0] src;
    logic [127:0] dst;
    src = rec[127:0];
    dst = rec[255:128];
    case (key_mode)
      0: return {24'h0, rec[295:288], rec[287:272], rec[271:256], dst[31:0], src[31:0]};
      1: return {dst[127:64], src[127:64]};
      2: return (version == 4'd6) ? src : {80'h0, 16'hFFFF, src[31:0]};
      default: return (version == 4'd6) ? dst : {80'h0, 16'hFFFF, dst[31:0]};
    endcase
  endfunction

  function automatic bit record_counted(input logic [3:0] version, input int key_mode);
    case (key_mode)
      0: return version == 4'd4;
      1: return version == 4'd6;
      default: return version == 4'd4 || version == 4'd6;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow key mode, seen through the register writes
  // ---------------------------------------------------------------------------
  // A write takes effect somewhere between its address and data handshakes
  // and its response, so during that time both the old and the new key mode
  // count as possible.
  logic [11:0] aw_q     [$];
  logic [ 1:0] w_q      [$];
  logic        write_held;
  logic [11:0] write_addr;
  logic [ 1:0] write_mode;
  int          shadow_mode;
  logic [ 3:0] possible_modes;
  logic [ 3:0] window_modes;

  always_comb begin
    possible_modes = 4'(1 << shadow_mode);
    if (write_held && write_addr == REG_CFG_MODE) begin
      possible_modes |= 4'(1 << write_mode);
    end
  end

  // ---------------------------------------------------------------------------
  // Operation stream in acceptance order
  // ---------------------------------------------------------------------------
  typedef struct {
    bit             query;
    logic [383:0]   record;
  } event_t;

  typedef struct {
    logic [15:0]    tag;
    logic [127:0]   key;
    longint         accepted;
    logic [3:0]     modes;
  } query_t;

  event_t           events_q  [$];
  query_t           queries_q [$];
  longint           cycle;

  // key mode of each configuration generation, -1 where it cannot be told
  int               generation_mode   [int];

  // ghost counts of the tracked epoch, per key
  longint unsigned  ghost             [logic [127:0]];
  bit               tracking;
  int               tracked_epoch;
  int               tracked_mode;
  int               previous_epoch;

  // result of the last response handshake, checked in the next cycle
  logic             underestimate_reg;
  logic             unexpected_reg;
  logic             order_reg;
  longint unsigned  failed_ghost;
  logic [39:0]      failed_estimate;
  logic [127:0]     failed_key;
  logic [15:0]      failed_tag;
  logic [15:0]      expected_tag;

  // counts for the end-of-run summary
  longint           responses;
  longint           bounded;
  longint           bounded_nonzero;

  task automatic reset_state();
    aw_q.delete();
    w_q.delete();
    events_q.delete();
    queries_q.delete();
    generation_mode.delete();
    ghost.delete();
    write_held        = 1'b0;
    write_addr        = '0;
    write_mode        = '0;
    shadow_mode       = 0;
    window_modes      = 4'b0001;
    generation_mode[0] = 0;
    tracking          = 1'b1;
    tracked_epoch     = 0;
    tracked_mode      = 0;
    previous_epoch    = 0;
    cycle             = 0;
  endtask

  initial begin
    responses       = 0;
    bounded         = 0;
    bounded_nonzero = 0;
  end

  initial reset_state();

  // ---------------------------------------------------------------------------
  // Supported sizes
  // ---------------------------------------------------------------------------
  function automatic bit power_of_two(int value);
    return value > 0 && (value & (value - 1)) == 0;
  endfunction

  initial begin
    if (!((HEAVY_TABLES == 2 || HEAVY_TABLES == 4) && power_of_two(HEAVY_DEPTH) &&
          HEAVY_DEPTH >= 4 && HEAVY_DEPTH <= 2048 && power_of_two(LIGHT_COUNTERS) &&
          LIGHT_COUNTERS >= 64 && LIGHT_COUNTERS <= 65536 && LIGHT_COUNTERS >= 8 * HEAVY_DEPTH))
      $fatal(1, "sre_top: unsupported sizes %0d/%0d/%0d", HEAVY_TABLES, HEAVY_DEPTH,
             LIGHT_COUNTERS);
  end

  // records accepted before the query at the head, in acceptance order
  task automatic take_records(output logic [383:0] records[$]);
    records.delete();
    while (events_q.size() != 0) begin
      event_t item;
      item = events_q.pop_front();
      if (item.query) begin
        break;
      end
      records.push_back(item.record);
    end
  endtask

  // Records between two queries answered in the same epoch are certainly in
  // that epoch, because stamps follow acceptance order. Records before the
  // first answer of a new epoch may fall on either side of the swap and are
  // left out, so the ghost count stays a lower bound.
  task automatic answer(input query_t query);
    logic    [383:0] records[$];
    longint unsigned count;
    longint unsigned limit;
    int              epoch;
    int              generation;
    bit              excused;

    take_records(records);
    epoch      = int'(rsp_epoch);
    generation = int'(rsp_generation);
    if (!generation_mode.exists(generation)) begin
      generation_mode[generation] = ($countones(query.modes) == 1) ? $clog2(query.modes) : -1;
    end

    if (epoch == previous_epoch) begin
      if (tracking && tracked_epoch == epoch) begin
        foreach (records[i]) begin
          if (record_counted(records[i][315:312], tracked_mode)) begin
            logic [127:0] key;
            key = record_key(records[i][295:0], records[i][315:312], tracked_mode);
            if (!ghost.exists(key)) begin
              ghost[key] = 0;
            end
            ghost[key] += rsp_count_mode ? longint'(records[i][311:296]) : 1;
          end
        end
      end
    end else begin
      ghost.delete();
      tracked_epoch = epoch;
      tracked_mode  = generation_mode[generation];
      tracking      = tracked_mode >= 0;
    end
    previous_epoch = epoch;

    if (tracking && tracked_epoch == epoch) begin
      count   = ghost.exists(query.key) ? ghost[query.key] : 0;
      bounded++;
      if (count != 0) begin
        bounded_nonzero++;
      end
      limit   = rsp_count_mode ? BYTE_LIMIT : PACKET_LIMIT;
      // a light minimum at the counter maximum may hide lost units
      excused = (!rsp_found || rsp_flag) && longint'(rsp_estimate) >= limit;
      if (longint'(rsp_estimate) < count && !excused) begin
        underestimate_reg <= 1'b1;
        failed_ghost      <= count;
        failed_estimate   <= rsp_estimate;
        failed_key        <= query.key;
        failed_tag        <= query.tag;
      end
    end
  endtask

  task automatic observe();
    underestimate_reg <= 1'b0;
    unexpected_reg    <= 1'b0;
    order_reg         <= 1'b0;
    if (!rst_n) begin
      reset_state();
    end else begin
      cycle <= cycle + 1;

      // register writes
      if (s_axil_awvalid && s_axil_awready) begin
        aw_q.push_back(s_axil_awaddr);
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_q.push_back(s_axil_wdata[1:0]);
      end
      if (!write_held && aw_q.size() != 0 && w_q.size() != 0) begin
        write_held = 1'b1;
        write_addr = aw_q.pop_front();
        write_mode = w_q.pop_front();
      end
      if (s_axil_bvalid && s_axil_bready && write_held) begin
        if (write_addr == REG_CFG_MODE && s_axil_bresp == 2'b00) begin
          shadow_mode = int'(write_mode);
        end
        write_held = 1'b0;
      end

      // operations, record first in a shared cycle
      if (rec_hs) begin
        events_q.push_back('{query: 1'b0, record: s_axis_rec_tdata});
      end
      if (qry_hs) begin
        events_q.push_back('{query: 1'b1, record: '0});
        queries_q.push_back('{
            tag: s_axis_qry_tdata[143:128],
            key: s_axis_qry_tdata[127:0],
            accepted: cycle,
            modes: window_modes | possible_modes
        });
        window_modes = possible_modes;
      end else begin
        window_modes |= possible_modes;
      end

      // the stamp of a query may fall two cycles after its handshake
      foreach (queries_q[i]) begin
        if (cycle - queries_q[i].accepted <= 2) begin
          queries_q[i].modes |= possible_modes;
        end
      end

      // responses
      if (rsp_hs) begin
        if (queries_q.size() == 0) begin
          unexpected_reg <= 1'b1;
        end else begin
          query_t head;
          head = queries_q.pop_front();
          responses++;
          if (head.tag != rsp_tag) begin
            order_reg    <= 1'b1;
            expected_tag <= head.tag;
          end
          answer(head);
        end
      end
    end
  endtask

  always_ff @(posedge clk) observe();

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic head_valid;
  longint head_age;

  always_comb begin
    head_valid = queries_q.size() != 0;
    head_age   = head_valid ? cycle - queries_q[0].accepted : 0;
  end

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !unexpected_reg)
  else $error("sre_top: response with tag %h and no query held", rsp_tag);

  a_rsp_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_reg)
  else $error("sre_top: response out of order, expected tag %h", expected_tag);

  a_rsp_credits :
  assert property (@(posedge clk) disable iff (!rst_n) queries_q.size() <= CREDITS)
  else $error("sre_top: %0d queries held, more than the credits", queries_q.size());

  a_rsp_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && head_age > longint'(RSP_LATENCY) |-> m_axis_rsp_tvalid)
  else $error("sre_top: query %h accepted %0d cycles ago has no response", queries_q[0].tag,
              head_age);

  a_rsp_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_rsp_tvalid |->
      m_axis_rsp_tdata[63:59] == '0 && m_axis_rsp_tdata[127:112] == '0)
  else $error("sre_top: reserved response bits set in %h", m_axis_rsp_tdata);

  a_no_underestimate :
  assert property (@(posedge clk) disable iff (!rst_n) !underestimate_reg)
  else $error("sre_top: query %h for key %h estimated %0d, at least %0d counted", failed_tag,
              failed_key, failed_estimate, failed_ghost);

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !m_axis_rsp_tvalid && !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid && !m_axi_wvalid
      && !m_axi_wlast && !m_axi_bready && !s_axis_rec_tready && !s_axis_qry_tready
      && !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("sre_top: a valid, ready or last output is high while rst_n is low");

  final begin
    $display("sre_top_checker: %0d responses in order, %0d bounded by ghost counts, %0d nonzero",
             responses, bounded, bounded_nonzero);
  end

  // ---------------------------------------------------------------------------
  // Row sum change of a record
  // ---------------------------------------------------------------------------
  // Each record must change every row's counters plus lost tally, scaled to
  // bytes in byte mode, minus the rounding tally, plus the vote+ of its bucket
  // by exactly its increment. Changes are taken as the pipeline makes them,
  // vote+ against the bucket the decision used, counters against the word the
  // add used, and tallies against their value before the add.
  localparam int ROW_SUM_LAST = 10;
  localparam longint TALLY_MASK = (64'd1 << 48) - 1;

  typedef struct {
    bit          valid;
    bit          query;
    bit          bank;
    bit          bytes;
    longint      increment;
    bit          old_valid;
    longint      old_vote_plus;
    longint      heavy_change;
    longint      base_sum[2];
    longint      light_change[2];
    logic [47:0] lost_before[2];
    logic [47:0] rounding_before;
  } row_op_t;

  row_op_t row_hist[0:ROW_SUM_LAST];

  function automatic longint word_sum(logic [63:0] word, bit bytes);
    longint sum;
    sum = 0;
    for (int lane = 0; lane < (bytes ? 4 : 8); lane++) begin
      sum += bytes ? longint'(word[16*lane+:16]) : longint'(word[8*lane+:8]);
    end
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    row_op_t issued;
    issued = row_hist[0];
    issued.valid     = rst_n && hs_valid;
    issued.query     = hs_query;
    issued.bank      = hs_bank;
    issued.bytes     = hs_count_mode;
    issued.increment = longint'(hs_increment);
    row_hist[0] <= issued;
    for (int k = 1; k <= ROW_SUM_LAST; k++) begin
      row_hist[k] <= row_hist[k-1];
    end
    row_hist[3].old_valid     <= hd_old_valid;
    row_hist[3].old_vote_plus <= longint'(hd_old_vote_plus);
    row_hist[4].heavy_change  <= !hw_write ? 0 :
        longint'(hw_vote_plus) - (row_hist[3].old_valid ? row_hist[3].old_vote_plus : 0);
    for (int r = 0; r < 2; r++) begin
      row_hist[8].base_sum[r]     <= word_sum(la_base_word[64*r+:64], row_hist[7].bytes);
      row_hist[9].light_change[r] <= !lw_write[r] ? 0 :
          word_sum(lw_word[64*r+:64], row_hist[8].bytes) - row_hist[8].base_sum[r];
    end
    row_hist[10].lost_before[0]  <= tally_clear[row_hist[9].bank] ? 48'd0 :
        light_lost0[48*row_hist[9].bank+:48];
    row_hist[10].lost_before[1]  <= tally_clear[row_hist[9].bank] ? 48'd0 :
        light_lost1[48*row_hist[9].bank+:48];
    row_hist[10].rounding_before <= tally_clear[row_hist[9].bank] ? 48'd0 :
        light_rounding[48*row_hist[9].bank+:48];
    if (!rst_n) begin
      for (int k = 0; k <= ROW_SUM_LAST; k++) begin
        row_hist[k].valid <= 1'b0;
      end
    end
  end

  row_op_t     row_done;
  logic [ 1:0] row_conserved;
  logic [47:0] rounding_change;

  always_comb begin
    logic [47:0] lost_now[2];
    row_done        = row_hist[ROW_SUM_LAST];
    lost_now[0]     = light_lost0[48*row_done.bank+:48];
    lost_now[1]     = light_lost1[48*row_done.bank+:48];
    rounding_change = light_rounding[48*row_done.bank+:48] - row_done.rounding_before;
    for (int r = 0; r < 2; r++) begin
      longint        light_side;
      logic   [47:0] lost_change;
      lost_change = lost_now[r] - row_done.lost_before[r];
      light_side = row_done.light_change[r] + longint'(lost_change);
      row_conserved[r] = (((row_done.bytes ? light_side * 64 : light_side) -
                           longint'(rounding_change) + row_done.heavy_change) & TALLY_MASK) ==
          (row_done.increment & TALLY_MASK);
    end
  end

  a_row_sum_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_done.valid && !row_done.query |-> &row_conserved)
  else
    $error(
        "sre_top: record of increment %0d changes rows %b by other amounts (vote+ %0d, counters %0d %0d, rounding %0d)",
        row_done.increment,
        ~row_conserved,
        row_done.heavy_change,
        row_done.light_change[0],
        row_done.light_change[1],
        rounding_change
    );

  a_row_sum_query :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_done.valid && row_done.query |-> row_done.heavy_change == 0 &&
          row_done.light_change[0] == 0 && row_done.light_change[1] == 0)
  else $error("sre_top: query changes a bucket or a counter");

  c_row_sum_eviction :
  cover property (@(posedge clk) disable iff (!rst_n)
      row_done.valid && !row_done.query && row_done.bytes && row_done.heavy_change < 0);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_rsp_tracked :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_hs && tracking && rsp_found);

  c_reset_under_valid :
  cover property (@(posedge clk) rst_n ##1 !rst_n && $past(
      m_axis_rsp_tvalid || s_axil_bvalid || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid
  ));

  c_rsp_credits_full :
  cover property (@(posedge clk) disable iff (!rst_n) queries_q.size() == CREDITS);

endmodule

bind sre_top sre_top_checker #(
    .HEAVY_TABLES  (HEAVY_TABLES),
    .HEAVY_DEPTH   (HEAVY_DEPTH),
    .LIGHT_COUNTERS(LIGHT_COUNTERS)
) u_sre_top_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_rec_tvalid(s_axis_rec_tvalid),
    .s_axis_rec_tready(s_axis_rec_tready),
    .s_axis_rec_tdata (s_axis_rec_tdata),
    .s_axis_qry_tvalid(s_axis_qry_tvalid),
    .s_axis_qry_tready(s_axis_qry_tready),
    .s_axis_qry_tdata (s_axis_qry_tdata),
    .m_axis_rsp_tvalid(m_axis_rsp_tvalid),
    .m_axis_rsp_tready(m_axis_rsp_tready),
    .m_axis_rsp_tdata (m_axis_rsp_tdata),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wdata     (s_axil_wdata[1:0]),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rvalid    (s_axil_rvalid),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_bready     (m_axi_bready),
    .hs_valid         (hs_valid),
    .hs_query         (hs_query),
    .hs_bank          (hs_bank),
    .hs_count_mode    (hs_count_mode),
    .hs_increment     (hs_increment),
    .hd_old_valid     (|(u_heavy.u_decide.target & u_heavy.u_decide.occupied)),
    .hd_old_vote_plus (u_heavy.u_decide.target_vote_plus),
    .hw_write         (|u_heavy.hw_table_reg),
    .hw_vote_plus     (u_heavy.hw_word_reg[`SRE_BKT_VPLUS_LSB+:`SRE_VOTE_W]),
    .la_base_word     ({u_light.g_row[1].u_row.base_word, u_light.g_row[0].u_row.base_word}),
    .lw_write         ({u_light.g_row[1].u_row.lw_write_reg, u_light.g_row[0].u_row.lw_write_reg}),
    .lw_word          ({u_light.g_row[1].u_row.lw_word_reg, u_light.g_row[0].u_row.lw_word_reg}),
    .tally_clear      (tally_clear),
    .light_lost0      (light_lost0),
    .light_lost1      (light_lost1),
    .light_rounding   (light_rounding)
);
