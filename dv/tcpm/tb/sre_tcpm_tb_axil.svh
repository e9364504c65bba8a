// =============================================================================
// sre_tcpm_tb_axil.svh : AXI4-Lite register master
// =============================================================================

localparam bit [1:0] AXIL_OKAY = 2'b00;
localparam bit [1:0] AXIL_SLVERR = 2'b10;

// a reset ended the access before its response
localparam bit [1:0] AXIL_ABORTED = 2'b11;

// -----------------------------------------------------------------------------
// Master
// -----------------------------------------------------------------------------
// A write holds the write channels and a read the read channel, so one write
// and one read can run together. Each task is called right after a rising
// edge. The planned forms wait the given number of cycles before each valid
// and before each response ready, and the plain forms draw those delays.
class sre_tcpm_tb_axil;
  virtual sre_tcpm_tb_axil_if vif;
  virtual sre_tcpm_tb_ctl_if  ctl;
  sre_tcpm_tb_rng             rng;

  int unsigned                timeout        = 200;
  int unsigned                max_delay      = 3;
  longint                     writes;
  longint                     reads;

  // cycles of the last planned access, -1 where not seen
  longint                     last_aw;
  longint                     last_w;
  longint                     last_ar;
  longint                     last_response;

  local bit                   write_busy;
  local bit                   read_busy;
  local int unsigned          resets;
  local bit                   held;

  function new(virtual sre_tcpm_tb_axil_if vif, virtual sre_tcpm_tb_ctl_if ctl,
               longint unsigned seed);
    this.vif = vif;
    this.ctl = ctl;
    rng      = new(seed);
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

  // Drops every valid and ready of the master for a reset. An access that
  // resumes at the same edge sees the count change and drives nothing more,
  // and one started during the reset waits for reset_release.
  task reset_abort();
    resets++;
    held       = 1'b1;
    write_busy = 1'b0;
    read_busy  = 1'b0;
    idle_bus();
  endtask

  function void reset_release();
    held = 1'b0;
  endfunction

  local function bit in_reset(int unsigned resets_at_start);
    return ctl.rst_n !== 1'b1 || resets != resets_at_start;
  endfunction

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  task write_plan(int unsigned address, int unsigned data, int unsigned aw_delay,
                  int unsigned w_delay, int unsigned b_delay, output bit [1:0] resp);
    int unsigned elapsed;
    bit          aw_done;
    bit          w_done;
    bit          b_done;
    int unsigned start;

    while (write_busy || held) @(posedge vif.clk);
    write_busy = 1'b1;
    start      = resets;
    last_aw    = -1;
    last_w     = -1;
    resp       = AXIL_ABORTED;
    aw_done    = 1'b0;
    w_done     = 1'b0;
    b_done     = 1'b0;
    elapsed    = 0;

    // address and data, wstrb and awprot are ignored by the slave
    vif.awaddr <= 12'(address);
    vif.awprot <= 3'(rng.below(8));
    vif.wdata  <= data;
    vif.wstrb  <= 4'(rng.below(16));
    vif.bready <= 1'b0;
    while (!(aw_done && w_done)) begin
      vif.awvalid <= !aw_done && elapsed >= aw_delay;
      vif.wvalid  <= !w_done && elapsed >= w_delay;
      @(posedge vif.clk);
      if (in_reset(start)) break;
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        last_aw = ctl.cycle;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        last_w = ctl.cycle;
      end
      elapsed++;
      if (elapsed > timeout + aw_delay + w_delay)
        $fatal(1, "AXI4-Lite write to 0x%03h not accepted", address);
    end
    if (!in_reset(start)) begin
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
    end

    // response
    elapsed = 0;
    while (aw_done && w_done && !b_done) begin
      vif.bready <= elapsed >= b_delay;
      @(posedge vif.clk);
      if (in_reset(start)) break;
      if (vif.bvalid && vif.bready) begin
        b_done        = 1'b1;
        resp          = vif.bresp;
        last_response = ctl.cycle;
      end
      elapsed++;
      if (elapsed > timeout + b_delay)
        $fatal(1, "AXI4-Lite write to 0x%03h has no response", address);
    end
    vif.bready <= 1'b0;
    if (b_done) writes++;
    if (!in_reset(start)) write_busy = 1'b0;
  endtask

  task write(int unsigned address, int unsigned data, output bit [1:0] resp);
    int unsigned aw_delay;
    int unsigned w_delay;
    aw_delay = rng.below(max_delay + 1);
    w_delay  = rng.below(max_delay + 1);
    if (rng.chance(50)) aw_delay = 0;
    else w_delay = 0;
    write_plan(address, data, aw_delay, w_delay, rng.below(max_delay + 1), resp);
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  task read_plan(int unsigned address, int unsigned ar_delay, int unsigned r_delay,
                 output int unsigned data, output bit [1:0] resp);
    int unsigned elapsed;
    bit          ar_done;
    bit          r_done;
    int unsigned start;

    while (read_busy || held) @(posedge vif.clk);
    read_busy = 1'b1;
    start     = resets;
    last_ar   = -1;
    resp      = AXIL_ABORTED;
    data      = 0;
    ar_done   = 1'b0;
    r_done    = 1'b0;
    elapsed   = 0;

    vif.araddr <= 12'(address);
    vif.arprot <= 3'(rng.below(8));
    vif.rready <= 1'b0;
    while (!ar_done) begin
      vif.arvalid <= elapsed >= ar_delay;
      @(posedge vif.clk);
      if (in_reset(start)) break;
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        last_ar = ctl.cycle;
      end
      elapsed++;
      if (elapsed > timeout + ar_delay) $fatal(1, "AXI4-Lite read of 0x%03h not accepted", address);
    end
    if (!in_reset(start)) vif.arvalid <= 1'b0;

    elapsed = 0;
    while (ar_done && !r_done) begin
      vif.rready <= elapsed >= r_delay;
      @(posedge vif.clk);
      if (in_reset(start)) break;
      if (vif.rvalid && vif.rready) begin
        r_done        = 1'b1;
        data          = vif.rdata;
        resp          = vif.rresp;
        last_response = ctl.cycle;
      end
      elapsed++;
      if (elapsed > timeout + r_delay)
        $fatal(1, "AXI4-Lite read of 0x%03h has no response", address);
    end
    vif.rready <= 1'b0;
    if (r_done) reads++;
    if (!in_reset(start)) read_busy = 1'b0;
  endtask

  task read(int unsigned address, output int unsigned data, output bit [1:0] resp);
    read_plan(address, rng.below(max_delay + 1), rng.below(max_delay + 1), data, resp);
  endtask
endclass
