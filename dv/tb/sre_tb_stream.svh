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
      if (stall > 0) begin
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
