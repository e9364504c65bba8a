// =============================================================================
// sre_tb_stream.svh : stream sources with random gaps and response sink
// =============================================================================

// -----------------------------------------------------------------------------
// Source
// -----------------------------------------------------------------------------
// Offers one beat at a time. While idle it starts a beat with a chance of
// rate_percent per cycle, and now and then pauses for up to pause_max cycles.
// Data lines carry noise while tvalid is low.
class sre_tb_source #(
    parameter int WIDTH = 384
);
  virtual sre_tb_stream_if #(WIDTH)             vif;
  virtual sre_tb_ctl_if                         ctl;
  sre_tb_rng                                    rng;

  bit                               [WIDTH-1:0] queue         [$];
  int unsigned                                  rate_percent       = 100;
  int unsigned                                  pause_permille     = 0;
  int unsigned                                  pause_max          = 100;
  longint                                       sent;

  // set while idle to hand the port to another driver
  bit                                           external           = 1'b0;

  local bit                                     active;
  local int unsigned                            pause;

  function new(virtual sre_tb_stream_if #(WIDTH) vif, virtual sre_tb_ctl_if ctl,
               longint unsigned seed);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(seed);
  endfunction

  function bit idle();
    return queue.size() == 0 && !active;
  endfunction

  function bit [WIDTH-1:0] noise();
    bit [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 64) value = (value << 64) | WIDTH'(rng.next64());
    return value;
  endfunction

  task run();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    forever begin
      @(posedge vif.clk);
      if (!ctl.rst_n) begin
        active = 1'b0;
        vif.tvalid <= 1'b0;
        continue;
      end

      if (external && !active) continue;

      // handshake at this edge
      if (active && vif.tready) begin
        void'(queue.pop_front());
        sent++;
        active = 1'b0;
      end

      // next beat
      if (!active && pause > 0) begin
        pause--;
      end else if (!active && queue.size() > 0) begin
        if (pause_permille > 0 && rng.below(1000) < pause_permille) begin
          pause = rng.range(1, pause_max);
        end else if (rng.chance(rate_percent)) begin
          active = 1'b1;
        end
      end

      vif.tvalid <= active;
      if (active) vif.tdata <= queue[0];
      else if (rng.chance(25)) vif.tdata <= noise();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Response sink
// -----------------------------------------------------------------------------
// Drives tready at random with ready_percent and stalls now and then for up
// to stall_max cycles. Responses are checked by the scoreboard monitor.
class sre_tb_sink;
  virtual sre_tb_stream_if #(128) vif;
  virtual sre_tb_ctl_if ctl;
  sre_tb_rng rng;

  int unsigned ready_percent = 70;
  int unsigned stall_permille = 2;
  int unsigned stall_max = 300;

  // tready held low while set
  bit hold = 1'b0;

  local int unsigned stall;

  function new(virtual sre_tb_stream_if #(128) vif, virtual sre_tb_ctl_if ctl,
               longint unsigned seed);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(seed);
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (hold) begin
        vif.tready <= 1'b0;
      end else if (stall > 0) begin
        stall--;
        vif.tready <= 1'b0;
      end else if (rng.below(1000) < stall_permille) begin
        stall = rng.range(1, stall_max);
        vif.tready <= 1'b0;
      end else begin
        vif.tready <= rng.chance(ready_percent);
      end
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Lockstep driver
// -----------------------------------------------------------------------------
// Drives the record and query ports together from a list of steps while both
// sources are external. A step offers a record, a query or both, and the next
// step starts at the edge where every beat of the step has been taken, so
// records of consecutive steps go back to back. A step marked aligned first
// waits until the 16-cycle query spacing allows its query, so that a record
// and a query offered together can be taken in the same cycle.
typedef struct {
  bit         has_record;
  bit [383:0] record;
  bit         has_query;
  bit [143:0] query;
  bit         aligned;
  int         kind;
} sre_tb_step_t;

class sre_tb_lockstep;
  virtual sre_tb_stream_if #(384) rec_vif;
  virtual sre_tb_stream_if #(144) qry_vif;
  virtual sre_tb_ctl_if           ctl;

  // outcome of every step with a query: 0 record first in the same cycle,
  // 1 query in a later cycle than the record, 2 query before the record,
  // 3 query alone
  int                             order           [$];
  longint                         last_query_cycle     = -1000;

  function new(virtual sre_tb_stream_if #(384) rec_vif, virtual sre_tb_stream_if #(144) qry_vif,
               virtual sre_tb_ctl_if ctl);
    this.rec_vif = rec_vif;
    this.qry_vif = qry_vif;
    this.ctl     = ctl;
  endfunction

  task run(sre_tb_step_t steps[$], int unsigned limit);
    int unsigned waited;
    order.delete();
    foreach (steps[i]) begin
      bit     record_open;
      bit     query_open;
      longint record_cycle;
      longint query_cycle;

      // query spacing
      if (steps[i].has_query && steps[i].aligned) begin
        rec_vif.tvalid <= 1'b0;
        qry_vif.tvalid <= 1'b0;
        while (ctl.cycle + 1 < last_query_cycle + 16) @(posedge ctl.clk);
      end

      record_open = steps[i].has_record;
      query_open  = steps[i].has_query;
      rec_vif.tvalid <= record_open;
      qry_vif.tvalid <= query_open;
      if (record_open) rec_vif.tdata <= steps[i].record;
      if (query_open) qry_vif.tdata <= steps[i].query;
      waited = 0;
      while (record_open || query_open) begin
        @(posedge ctl.clk);
        if (record_open && rec_vif.tready) begin
          record_open  = 1'b0;
          record_cycle = ctl.cycle;
          rec_vif.tvalid <= 1'b0;
        end
        if (query_open && qry_vif.tready) begin
          query_open       = 1'b0;
          query_cycle      = ctl.cycle;
          last_query_cycle = ctl.cycle;
          qry_vif.tvalid <= 1'b0;
        end
        if (++waited > limit) $fatal(1, "lockstep step %0d not taken in %0d cycles", i, limit);
      end
      if (steps[i].has_query) begin
        if (!steps[i].has_record) order.push_back(3);
        else if (record_cycle == query_cycle) order.push_back(0);
        else if (record_cycle < query_cycle) order.push_back(1);
        else order.push_back(2);
      end
    end
    rec_vif.tvalid <= 1'b0;
    qry_vif.tvalid <= 1'b0;
  endtask
endclass
