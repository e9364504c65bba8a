// =============================================================================
// sre_ingress_checker.sv : handshake, admission and order checks for sre_ingress
// =============================================================================

module sre_ingress_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_rec_tvalid,
    input logic         s_axis_rec_tready,
    input logic [383:0] s_axis_rec_tdata,
    input logic         s_axis_qry_tvalid,
    input logic         s_axis_qry_tready,
    input logic [143:0] s_axis_qry_tdata,
    input logic         init_done,
    input logic         stamp_bank,
    input logic [  1:0] stamp_key_mode,
    input logic         stamp_count_mode,
    input logic [  2:0] stamp_lambda_log2,
    input logic         rsp_credit_return,
    input logic         op_valid,
    input logic         op_query,
    input logic         op_bank,
    input logic [127:0] op_key,
    input logic         op_count_mode,
    input logic [  2:0] op_lambda_log2,
    input logic [ 15:0] op_increment,
    input logic [ 10:0] op_units,
    input logic [ 15:0] op_tag,
    input logic         stat_record,
    input logic         stat_filtered,
    input logic         stat_query,
    input logic         stat_bank,
    input logic [ 15:0] stat_length,
    input logic         head_valid,
    input logic         spill_valid
);

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int QUEUE_DEPTH = 2;
  localparam int QUERY_SPACING = 16;
  localparam int CREDITS = 4;
  localparam longint ISSUE_LATENCY = 2;

  logic rec_push;
  logic qry_push;
  logic stat_event;

  assign rec_push   = s_axis_rec_tvalid && s_axis_rec_tready;
  assign qry_push   = s_axis_qry_tvalid && s_axis_qry_tready;
  assign stat_event = stat_record || stat_query;

  // ---------------------------------------------------------------------------
  // Source obligations
  // ---------------------------------------------------------------------------
  m_rec_valid_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axis_rec_tvalid && !s_axis_rec_tready |=> s_axis_rec_tvalid)
  else $error("sre_ingress: record tvalid dropped before tready");

  m_rec_data_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axis_rec_tvalid && !s_axis_rec_tready |=> $stable(
      s_axis_rec_tdata
  ))
  else $error("sre_ingress: record tdata changed while stalled");

  m_qry_valid_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axis_qry_tvalid && !s_axis_qry_tready |=> s_axis_qry_tvalid)
  else $error("sre_ingress: query tvalid dropped before tready");

  m_qry_data_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axis_qry_tvalid && !s_axis_qry_tready |=> $stable(
      s_axis_qry_tdata
  ))
  else $error("sre_ingress: query tdata changed while stalled");

  m_controls_known :
  assume property (@(posedge clk) !$isunknown(
      {rst_n, s_axis_rec_tvalid, s_axis_qry_tvalid, init_done, rsp_credit_return}
  ))
  else $error("sre_ingress: unknown control input");

  // ---------------------------------------------------------------------------
  // Port admission
  // ---------------------------------------------------------------------------
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_rec_tready && !s_axis_qry_tready)
  else $error("sre_ingress: ready high during reset");

  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !s_axis_rec_tready && !s_axis_qry_tready)
  else $error("sre_ingress: ready high before initialization ended");

  a_readies_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_rec_tready, s_axis_qry_tready, op_valid, stat_record, stat_query}
  ))
  else $error("sre_ingress: unknown ready, op_valid or statistics pulse");

  // query spacing
  int qry_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qry_gap <= QUERY_SPACING;
    end else if (qry_push) begin
      qry_gap <= 1;
    end else if (qry_gap < QUERY_SPACING) begin
      qry_gap <= qry_gap + 1;
    end
  end

  a_qry_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) qry_push |-> qry_gap >= QUERY_SPACING)
  else $error("sre_ingress: query accepted %0d cycles after the previous one", qry_gap);

  // response credits
  int credits_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_out <= 0;
    end else begin
      credits_out <= credits_out + int'(qry_push) - int'(rsp_credit_return);
    end
  end

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits_out <= CREDITS)
  else $error("sre_ingress: %0d queries hold credits", credits_out);

  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_credit_return |-> credits_out > 0)
  else $error("sre_ingress: credit returned with none outstanding");

  a_qry_ready_credit :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_qry_tready |-> credits_out < CREDITS)
  else $error("sre_ingress: query ready without a free credit");

  // A query that meets every condition must not be held back.
  a_qry_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && qry_gap >= QUERY_SPACING && credits_out < CREDITS && !spill_valid
      |-> s_axis_qry_tready)
  else $error("sre_ingress: query ready withheld");

  // record rate: every low cycle of record ready after initialization is paid
  // for by one accepted query, and two never fall in one 16-cycle window
  int   rec_low_gap;
  int   rec_low_cycles;
  int   qry_accepted;

  logic init_steady;
  logic rec_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_steady <= 1'b0;
    end else begin
      init_steady <= init_done;
    end
  end

  assign rec_low = init_steady && init_done && !s_axis_rec_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_low_gap    <= QUERY_SPACING;
      rec_low_cycles <= 0;
      qry_accepted   <= 0;
    end else begin
      qry_accepted <= qry_accepted + int'(qry_push);
      if (rec_low) begin
        rec_low_gap    <= 1;
        rec_low_cycles <= rec_low_cycles + 1;
      end else if (rec_low_gap < QUERY_SPACING) begin
        rec_low_gap <= rec_low_gap + 1;
      end
    end
  end

  a_rec_low_paid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_low |-> rec_low_cycles < qry_accepted)
  else $error("sre_ingress: record ready low without an accepted query to pay for it");

  a_rec_low_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rec_low |-> rec_low_gap >= QUERY_SPACING)
  else $error("sre_ingress: record ready low twice within 16 cycles");

  // ---------------------------------------------------------------------------
  // Merge queue
  // ---------------------------------------------------------------------------
  a_spill_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid |-> head_valid)
  else $error("sre_ingress: spill entry without a head entry");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid |-> !rec_push && !qry_push)
  else $error("sre_ingress: beat accepted into a full merge queue");

  // ---------------------------------------------------------------------------
  // Order and contents
  // ---------------------------------------------------------------------------
  typedef struct {
    logic         query;
    logic [383:0] beat;
    longint       cycle;
  } entry_t;

  entry_t         expected_q          [$];
  entry_t         expected_head;
  logic           expected_any;
  longint         cycle;

  logic           stamp_bank_q;
  logic   [  1:0] stamp_key_mode_q;
  logic           stamp_count_mode_q;
  logic   [  2:0] stamp_lambda_log2_q;

  logic   [127:0] model_key;
  logic           model_counted;
  logic   [ 15:0] model_length;
  logic   [ 15:0] model_increment;
  logic   [ 10:0] model_units;

  function automatic logic [127:0] address_key(input logic [127:0] address, input logic v6);
    return v6 ? address : {80'h0, 16'hFFFF, address[31:0]};
  endfunction

  always_ff @(posedge clk) begin
    stamp_bank_q        <= stamp_bank;
    stamp_key_mode_q    <= stamp_key_mode;
    stamp_count_mode_q  <= stamp_count_mode;
    stamp_lambda_log2_q <= stamp_lambda_log2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_q.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (stat_event && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (rec_push) begin
        expected_q.push_back('{query: 1'b0, beat: s_axis_rec_tdata, cycle: cycle});
      end
      if (qry_push) begin
        expected_q.push_back('{query: 1'b1, beat: {240'h0, s_axis_qry_tdata}, cycle: cycle});
      end
    end
  end

  // record fields by the stamped modes
  always_comb begin
    logic [127:0] src;
    logic [127:0] dst;
    logic [  3:0] version;

    expected_any  = expected_q.size() != 0;
    expected_head = expected_any ? expected_q[0] : '{query: 1'b0, beat: '0, cycle: 0};

    src           = expected_head.beat[127:0];
    dst           = expected_head.beat[255:128];
    version       = expected_head.beat[315:312];
    model_length  = expected_head.beat[311:296];

    case (stamp_key_mode_q)
      2'd0: begin
        model_key = {
          24'h0,
          expected_head.beat[295:288],
          expected_head.beat[287:272],
          expected_head.beat[271:256],
          dst[31:0],
          src[31:0]
        };
        model_counted = version == 4'd4;
      end
      2'd1: begin
        model_key     = {dst[127:64], src[127:64]};
        model_counted = version == 4'd6;
      end
      2'd2: begin
        model_key     = address_key(src, version == 4'd6);
        model_counted = version == 4'd4 || version == 4'd6;
      end
      default: begin
        model_key     = address_key(dst, version == 4'd6);
        model_counted = version == 4'd4 || version == 4'd6;
      end
    endcase

    if (stamp_count_mode_q) begin
      model_increment = model_length;
      model_units     = 11'((int'(model_length) + 63) / 64);
    end else begin
      model_increment = 16'd1;
      model_units     = 11'd1;
    end
  end

  // queue entries plus the one in the operation stage
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) expected_q.size() <= QUEUE_DEPTH + 1)
  else $error("sre_ingress: %0d beats accepted and not issued", expected_q.size());

  a_stat_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stat_record && stat_query) && (!stat_filtered || stat_record))
  else $error("sre_ingress: inconsistent statistics pulses");

  a_op_has_stat :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> stat_query || (stat_record && !stat_filtered))
  else $error("sre_ingress: op_valid without its statistics pulse");

  a_issue_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_event |-> expected_any && stat_query == expected_head.query)
  else $error("sre_ingress: operation issued out of handshake order");

  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_any && expected_head.cycle <= cycle - ISSUE_LATENCY |-> stat_event)
  else $error("sre_ingress: queued operation held back");

  a_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_event |-> stat_bank == stamp_bank_q &&
      (!op_valid || (op_bank == stamp_bank_q && op_count_mode == stamp_count_mode_q &&
                     op_lambda_log2 == stamp_lambda_log2_q)))
  else $error("sre_ingress: operation not stamped from the bank state of its stage");

  a_query_contents :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_query |-> op_valid && op_query && op_key == expected_head.beat[127:0] &&
      op_tag == expected_head.beat[143:128])
  else $error("sre_ingress: query key or tag changed");

  a_record_filter :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_record |-> stat_filtered == !model_counted && op_valid == model_counted &&
      stat_length == (model_counted ? model_length : 16'd0))
  else $error("sre_ingress: record filter or length wrong");

  a_record_contents :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_record && model_counted |-> !op_query && op_key == model_key &&
      op_increment == model_increment && op_units == model_units)
  else $error("sre_ingress: record key %h or increments wrong, expected %h", op_key, model_key);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_pair_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) rec_push && qry_push);

  c_credits_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) credits_out == CREDITS && s_axis_qry_tvalid);

  c_filtered :
  cover property (@(posedge clk) disable iff (!rst_n) stat_filtered);

endmodule

bind sre_ingress sre_ingress_checker u_sre_ingress_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_rec_tvalid(s_axis_rec_tvalid),
    .s_axis_rec_tready(s_axis_rec_tready),
    .s_axis_rec_tdata (s_axis_rec_tdata),
    .s_axis_qry_tvalid(s_axis_qry_tvalid),
    .s_axis_qry_tready(s_axis_qry_tready),
    .s_axis_qry_tdata (s_axis_qry_tdata),
    .init_done        (init_done),
    .stamp_bank       (stamp_bank),
    .stamp_key_mode   (stamp_key_mode),
    .stamp_count_mode (stamp_count_mode),
    .stamp_lambda_log2(stamp_lambda_log2),
    .rsp_credit_return(rsp_credit_return),
    .op_valid         (op_valid),
    .op_query         (op_query),
    .op_bank          (op_bank),
    .op_key           (op_key),
    .op_count_mode    (op_count_mode),
    .op_lambda_log2   (op_lambda_log2),
    .op_increment     (op_increment),
    .op_units         (op_units),
    .op_tag           (op_tag),
    .stat_record      (stat_record),
    .stat_filtered    (stat_filtered),
    .stat_query       (stat_query),
    .stat_bank        (stat_bank),
    .stat_length      (stat_length),
    .head_valid       (head_valid_reg),
    .spill_valid      (spill_valid_reg)
);
