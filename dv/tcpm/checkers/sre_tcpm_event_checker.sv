// =============================================================================
// sre_tcpm_event_checker.sv : event build, drop and order checks
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_event_checker #(
    parameter int EVT_DEPTH = `SRE_TCPM_EVT_DEPTH
) (
    input logic         clk,
    input logic         rst_n,
    input logic         hs_valid,
    input logic         hs_v6,
    input logic         hs_dir,
    input logic [127:0] hs_lo_addr,
    input logic [ 15:0] hs_lo_port,
    input logic [127:0] hs_hi_addr,
    input logic [ 15:0] hs_hi_port,
    input logic [ 47:0] hs_time,
    input logic [ 31:0] hs_seq,
    input logic [ 15:0] hs_payload,
    input logic [ 31:0] hs_ack,
    input logic         cd_retrans,
    input logic         kd_sample,
    input logic [ 40:0] kd_rtt,
    input logic         m_axis_evt_tvalid,
    input logic         m_axis_evt_tready,
    input logic [511:0] m_axis_evt_tdata,
    input logic         evt_dropped,
    input logic         offer,
    input logic         fifo_ready,
    input logic [511:0] event_word
);

  // ---------------------------------------------------------------------------
  // Reference event
  // ---------------------------------------------------------------------------
  // The record is kept from the hash output for five cycles, and the event is
  // built again from the field positions of the event layout.
  localparam int DELAY = 5;
  localparam int FILL_W = $clog2(EVT_DEPTH) + 1;

  typedef struct packed {
    logic         valid;
    logic         v6;
    logic         dir;
    logic [127:0] lo_addr;
    logic [15:0]  lo_port;
    logic [127:0] hi_addr;
    logic [15:0]  hi_port;
    logic [47:0]  time_stamp;
    logic [31:0]  seq;
    logic [15:0]  payload;
    logic [31:0]  ack;
  } record_t;

  // The valid bit of the record only steers when the event is expected
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [511:0] build_event(record_t record, logic retransmit, logic sample,
                                               logic [40:0] rtt);
    logic [511:0] beat;
    beat = '0;
    beat[127:0] = record.dir ? record.hi_addr : record.lo_addr;
    beat[255:128] = record.dir ? record.lo_addr : record.hi_addr;
    beat[271:256] = record.dir ? record.hi_port : record.lo_port;
    beat[287:272] = record.dir ? record.lo_port : record.hi_port;
    beat[291:288] = record.v6 ? 4'd6 : 4'd4;
    beat[292] = record.dir;
    beat[293] = retransmit;
    beat[294] = sample;
    beat[367:320] = record.time_stamp;
    if (retransmit) begin
      beat[383:368] = record.payload;
      beat[415:384] = record.seq;
    end
    if (sample) begin
      beat[447:416] = record.ack;
      beat[495:448] = {7'd0, rtt};
    end
    return beat;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                 past_valid;
  record_t              record_pipe     [DELAY];
  logic                 retrans_delayed;
  logic                 expected_offer;
  logic    [     511:0] expected_event;
  logic                 push;
  logic                 pop;
  logic    [FILL_W-1:0] fill;
  logic    [     511:0] expected_q      [    $];

  assign expected_offer = retrans_delayed || kd_sample;
  assign expected_event = build_event(record_pipe[DELAY-1], retrans_delayed, kd_sample, kd_rtt);

  // fill level as the specification counts it
  assign push = expected_offer && fill < FILL_W'(EVT_DEPTH);
  assign pop = m_axis_evt_tvalid && m_axis_evt_tready;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
    retrans_delayed <= rst_n && cd_retrans;
    record_pipe[0] <= '{
        valid: rst_n && hs_valid,
        v6: hs_v6,
        dir: hs_dir,
        lo_addr: hs_lo_addr,
        lo_port: hs_lo_port,
        hi_addr: hs_hi_addr,
        hi_port: hs_hi_port,
        time_stamp: hs_time,
        seq: hs_seq,
        payload: hs_payload,
        ack: hs_ack
    };
    for (int stage = 1; stage < DELAY; stage++) begin
      record_pipe[stage] <= record_pipe[stage-1];
      if (!rst_n) begin
        record_pipe[stage].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
      expected_q.delete();
    end else begin
      fill <= fill + FILL_W'(push) - FILL_W'(pop);
      if (pop && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (push) begin
        expected_q.push_back(expected_event);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Offer
  // ---------------------------------------------------------------------------
  a_offer_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) offer == expected_offer)
  else $error("sre_tcpm_event: offer %0d, expected %0d", offer, expected_offer);

  a_offer_of_record :
  assert property (@(posedge clk) disable iff (!rst_n) offer |-> record_pipe[DELAY-1].valid)
  else $error("sre_tcpm_event: event offered for a bubble");

  a_event_word :
  assert property (@(posedge clk) disable iff (!rst_n) offer |-> event_word == expected_event)
  else $error("sre_tcpm_event: event built as %h, expected %h", event_word, expected_event);

  // ---------------------------------------------------------------------------
  // Drops
  // ---------------------------------------------------------------------------
  a_ready_at_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_ready == (fill < FILL_W'(EVT_DEPTH)))
  else $error("sre_tcpm_event: FIFO ready %0d at fill level %0d", fifo_ready, fill);

  a_drop_when_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) evt_dropped == $past(
      offer && !fifo_ready
  ))
  else $error("sre_tcpm_event: evt_dropped %0d does not follow a refused offer", evt_dropped);

  // ---------------------------------------------------------------------------
  // Event stream
  // ---------------------------------------------------------------------------
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_evt_tvalid)
  else $error("sre_tcpm_event: tvalid high during reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axis_evt_tvalid, evt_dropped}
  ))
  else $error("sre_tcpm_event: unknown tvalid or evt_dropped");

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_evt_tvalid && !m_axis_evt_tready |=> m_axis_evt_tvalid && $stable(
      m_axis_evt_tdata
  ))
  else $error("sre_tcpm_event: event dropped or changed before tready");

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> expected_q.size() != 0 && m_axis_evt_tdata == expected_q[0])
  else $error("sre_tcpm_event: event %h left out of order or was never written", m_axis_evt_tdata);

  // With the FIFO empty the event is on the stream three cycles after its
  // offer, which is 11 cycles after the record handshake.
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && fill == '0 |=> !m_axis_evt_tvalid ##1 !m_axis_evt_tvalid ##1 m_axis_evt_tvalid &&
      m_axis_evt_tdata == $past(
      expected_event, 3
  ))
  else $error("sre_tcpm_event: event from an empty FIFO not on the stream three cycles later");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_retransmit_only :
  cover property (@(posedge clk) disable iff (!rst_n) offer && retrans_delayed && !kd_sample);

  c_sample_only :
  cover property (@(posedge clk) disable iff (!rst_n) offer && !retrans_delayed && kd_sample);

  c_both_results :
  cover property (@(posedge clk) disable iff (!rst_n) offer && retrans_delayed && kd_sample);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) offer ##1 offer);

  c_empty_latency :
  cover property (@(posedge clk) disable iff (!rst_n) push && fill == '0 && m_axis_evt_tready);

  c_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      (m_axis_evt_tvalid && !m_axis_evt_tready) [* 4]);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill == FILL_W'(EVT_DEPTH));

  c_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) offer && !fifo_ready);

endmodule

bind sre_tcpm_event sre_tcpm_event_checker #(
    .EVT_DEPTH(EVT_DEPTH)
) u_sre_tcpm_event_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .hs_valid         (hs_valid),
    .hs_v6            (hs_v6),
    .hs_dir           (hs_dir),
    .hs_lo_addr       (hs_lo_addr),
    .hs_lo_port       (hs_lo_port),
    .hs_hi_addr       (hs_hi_addr),
    .hs_hi_port       (hs_hi_port),
    .hs_time          (hs_time),
    .hs_seq           (hs_seq),
    .hs_payload       (hs_payload),
    .hs_ack           (hs_ack),
    .cd_retrans       (cd_retrans),
    .kd_sample        (kd_sample),
    .kd_rtt           (kd_rtt),
    .m_axis_evt_tvalid(m_axis_evt_tvalid),
    .m_axis_evt_tready(m_axis_evt_tready),
    .m_axis_evt_tdata (m_axis_evt_tdata),
    .evt_dropped      (evt_dropped),
    .offer            (offer),
    .fifo_ready       (fifo_ready),
    .event_word       (event_word)
);
