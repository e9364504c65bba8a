// =============================================================================
// sre_tb_axil.svh : AXI4-Lite register driver
// =============================================================================

typedef class sre_tb_scoreboard;

// -----------------------------------------------------------------------------
// Driver
// -----------------------------------------------------------------------------
// One access at a time, shared by every thread through a lock. Address and
// data of a write start with a random skew, and bready and rready come after
// random delays. Every write that ends with OKAY is passed to the scoreboard.
class sre_tb_axil;
  virtual sre_tb_axil_if vif;
  virtual sre_tb_ctl_if  ctl;
  sre_tb_rng             rng;
  sre_tb_scoreboard      scoreboard;

  int unsigned           timeout     = 2000;
  int unsigned           max_delay   = 3;
  longint                writes;
  longint                reads;

  local bit              locked;

  function new(virtual sre_tb_axil_if vif, virtual sre_tb_ctl_if ctl, longint unsigned seed);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(seed);
  endfunction

  task idle_bus();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
  endtask

  local task acquire();
    while (locked) @(posedge vif.clk);
    locked = 1'b1;
  endtask

  local task release_bus();
    locked = 1'b0;
  endtask

  // reset drops any access in progress
  task reset_abort();
    locked = 1'b0;
    idle_bus();
  endtask

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  task write(int unsigned address, int unsigned data, output bit [1:0] resp);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned b_delay;
    int unsigned waited;
    bit          aw_done;
    bit          w_done;

    acquire();
    aw_delay = rng.below(max_delay + 1);
    w_delay  = rng.below(max_delay + 1);
    if (rng.chance(50)) aw_delay = 0;
    else w_delay = 0;
    b_delay = rng.below(max_delay + 1);
    aw_done = 1'b0;
    w_done  = 1'b0;
    waited  = 0;

    // address and data channels
    vif.awaddr <= 12'(address);
    vif.awprot <= 3'(rng.below(8));
    vif.wdata  <= data;
    vif.wstrb  <= 4'hF;
    while (!(aw_done && w_done)) begin
      vif.awvalid <= !aw_done && aw_delay == 0;
      vif.wvalid  <= !w_done && w_delay == 0;
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) aw_done = 1'b1;
      if (vif.wvalid && vif.wready) w_done = 1'b1;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (++waited > timeout) $fatal(1, "AXI4-Lite write to 0x%03h not accepted", address);
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;

    // response channel
    waited = 0;
    forever begin
      vif.bready <= b_delay == 0;
      @(posedge vif.clk);
      if (vif.bready && vif.bvalid) break;
      if (b_delay > 0) b_delay--;
      if (++waited > timeout) $fatal(1, "AXI4-Lite write to 0x%03h has no response", address);
    end
    resp = vif.bresp;
    vif.bready <= 1'b0;
    writes++;
    if (resp == 2'b00 && scoreboard != null) scoreboard.csr_write(address, data);
    release_bus();
  endtask

  task write_ok(int unsigned address, int unsigned data);
    bit [1:0] resp;
    write(address, data, resp);
    if (resp != 2'b00)
      $fatal(1, "AXI4-Lite write 0x%08h to 0x%03h answered %0d", data, address, resp);
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  task read(int unsigned address, output int unsigned data, output bit [1:0] resp);
    int unsigned ar_delay;
    int unsigned r_delay;
    int unsigned waited;

    acquire();
    ar_delay = rng.below(max_delay + 1);
    r_delay  = rng.below(max_delay + 1);
    waited   = 0;

    vif.araddr <= 12'(address);
    vif.arprot <= 3'(rng.below(8));
    forever begin
      vif.arvalid <= ar_delay == 0;
      @(posedge vif.clk);
      if (vif.arvalid && vif.arready) break;
      if (ar_delay > 0) ar_delay--;
      if (++waited > timeout) $fatal(1, "AXI4-Lite read of 0x%03h not accepted", address);
    end
    vif.arvalid <= 1'b0;

    waited = 0;
    forever begin
      vif.rready <= r_delay == 0;
      @(posedge vif.clk);
      if (vif.rready && vif.rvalid) break;
      if (r_delay > 0) r_delay--;
      if (++waited > timeout) $fatal(1, "AXI4-Lite read of 0x%03h has no response", address);
    end
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
    reads++;
    release_bus();
  endtask

  task read_ok(int unsigned address, output int unsigned data);
    bit [1:0] resp;
    read(address, data, resp);
    if (resp != 2'b00) $fatal(1, "AXI4-Lite read of 0x%03h answered %0d", address, resp);
  endtask

  // 48-bit counter, low word first
  task read_counter(int n, output longint unsigned value);
    int unsigned low;
    int unsigned high;
    read_ok(reg_counter[n], low);
    read_ok(reg_counter[n] + 4, high);
    value = {16'h0, high[15:0], low};
  endtask
endclass
