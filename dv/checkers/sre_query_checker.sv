// =============================================================================
// sre_query_checker.sv : estimate, response stream and FIFO checks for sre_query
// =============================================================================

module sre_query_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         qres_valid,
    input logic         qres_bank,
    input logic         qres_count_mode,
    input logic [ 15:0] qres_tag,
    input logic         qres_found,
    input logic         qres_flag,
    input logic [ 35:0] qres_vote_plus,
    input logic [ 15:0] qres_light_min,
    input logic [ 63:0] bank_epoch,
    input logic [ 31:0] bank_generation,
    input logic         m_axis_rsp_tvalid,
    input logic         m_axis_rsp_tready,
    input logic [127:0] m_axis_rsp_tdata,
    input logic         rsp_credit_return,
    input logic         fifo_ready,
    input logic [  2:0] fifo_count
);

  localparam int CREDITS = 4;

  logic push;
  logic pop;

  assign push = qres_valid;
  assign pop  = m_axis_rsp_tvalid && m_axis_rsp_tready;

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {qres_valid, m_axis_rsp_tready, m_axis_rsp_tvalid, rsp_credit_return}
  ))
  else $error("sre_query: unknown control signal");

  // ---------------------------------------------------------------------------
  // Response FIFO
  // ---------------------------------------------------------------------------
  // The ingress holds at most four queries against credits, so a query
  // result must always find room.
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready)
  else $error("sre_query: query result pushed into a full response FIFO");

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) <= CREDITS)
  else $error("sre_query: %0d responses held", fifo_count);

  // ---------------------------------------------------------------------------
  // AXI4-Stream response
  // ---------------------------------------------------------------------------
  a_rsp_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_rsp_tvalid && !m_axis_rsp_tready |=> m_axis_rsp_tvalid)
  else $error("sre_query: m_axis_rsp_tvalid dropped before tready");

  a_rsp_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_rsp_tvalid && !m_axis_rsp_tready |=> $stable(
      m_axis_rsp_tdata
  ))
  else $error("sre_query: m_axis_rsp_tdata changed while stalled");

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_rsp_tvalid |-> !$isunknown(
      m_axis_rsp_tdata
  ))
  else $error("sre_query: unknown response data");

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_credit_return == pop)
  else $error("sre_query: credit return does not match the response handshake");

  // ---------------------------------------------------------------------------
  // Response contents and order
  // ---------------------------------------------------------------------------
  function automatic logic [127:0] expected_response(
      logic bank, logic mode, logic [15:0] tag, logic found, logic flag, logic [35:0] vote_plus,
      logic [15:0] light_min, logic [63:0] epochs, logic [31:0] generations);
    longint unsigned         scaled;
    logic            [ 39:0] estimate;
    logic            [127:0] rsp;
    scaled = mode ? 64 * longint'(light_min) : longint'(light_min);
    if (!found) begin
      estimate = 40'(scaled);
    end else if (flag) begin
      estimate = 40'(longint'(vote_plus) + scaled);
    end else begin
      estimate = 40'(vote_plus);
    end
    rsp         = '0;
    rsp[15:0]   = tag;
    rsp[55:16]  = estimate;
    rsp[56]     = found;
    rsp[57]     = found && flag;
    rsp[58]     = mode;
    rsp[95:64]  = epochs[32*bank+:32];
    rsp[111:96] = generations[16*bank+:16];
    return rsp;
  endfunction

  logic [127:0] expected_q    [$];
  logic [127:0] expected_head;
  logic         expected_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_q.delete();
    end else begin
      if (pop && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (push) begin
        expected_q.push_back(expected_response(
                             qres_bank,
                             qres_count_mode,
                             qres_tag,
                             qres_found,
                             qres_flag,
                             qres_vote_plus,
                             qres_light_min,
                             bank_epoch,
                             bank_generation
                             ));
      end
    end
  end

  always_comb begin
    expected_any  = expected_q.size() != 0;
    expected_head = expected_any ? expected_q[0] : '0;
  end

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_rsp_tvalid |-> expected_any && m_axis_rsp_tdata == expected_head)
  else $error("sre_query: response %h, expected %h", m_axis_rsp_tdata, expected_head);

  a_rsp_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) == expected_q.size())
  else $error("sre_query: %0d responses held, %0d expected", fifo_count, expected_q.size());

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) == CREDITS);

  c_flagged_bytes :
  cover property (@(posedge clk) disable iff (!rst_n)
      push && qres_found && qres_flag && qres_count_mode);

endmodule

bind sre_query sre_query_checker u_sre_query_checker (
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
    .m_axis_rsp_tvalid(m_axis_rsp_tvalid),
    .m_axis_rsp_tready(m_axis_rsp_tready),
    .m_axis_rsp_tdata (m_axis_rsp_tdata),
    .rsp_credit_return(rsp_credit_return),
    .fifo_ready       (fifo_ready),
    .fifo_count       (fifo_count)
);
