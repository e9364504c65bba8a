// =============================================================================
// sre_tb_axil.svh : AXI4-Lite register driver and port monitor
// =============================================================================

typedef class sre_tb_scoreboard;

// order in which the two channels of a write are offered
typedef enum int {
  AXIL_TOGETHER,
  AXIL_AW_FIRST,
  AXIL_W_FIRST
} sre_tb_axil_order_t;

// How one access is driven. delay is the number of idle cycles before the
// first valid, gap the number of cycles from the first valid of a write to
// the second, and hold the number of cycles the response stays valid with
// its ready low.
typedef struct {
  sre_tb_axil_order_t order;
  int unsigned        delay;
  int unsigned        gap;
  int unsigned        hold;
  bit                 forward;
} sre_tb_axil_plan_t;

// cycles of one access as the scoreboard counts them, -1 where not seen
typedef struct {
  longint      offer;
  longint      aw;
  longint      w;
  longint      ar;
  longint      response_valid;
  longint      response;
  bit [1:0]    resp;
  int unsigned data;
} sre_tb_axil_timing_t;

// CFG_MODE, CFG_EPOCH_LEN or a matrix word, at its word address
function automatic bit is_shadow(int unsigned address, int unsigned matrix_words);
  return address[1:0] == 2'b00 && (address == reg_cfg_mode || address == reg_cfg_epoch_len ||
      address >= reg_matrix_base && address < reg_matrix_base + 4 * matrix_words);
endfunction

function automatic sre_tb_axil_plan_t axil_plan(sre_tb_axil_order_t order = AXIL_TOGETHER,
                                                int unsigned gap = 0, int unsigned hold = 0,
                                                int unsigned delay = 0, bit forward = 1'b1);
  sre_tb_axil_plan_t plan;
  plan.order   = order;
  plan.delay   = delay;
  plan.gap     = gap;
  plan.hold    = hold;
  plan.forward = forward;
  return plan;
endfunction

// -----------------------------------------------------------------------------
// Driver
// -----------------------------------------------------------------------------
// write and read run one access at a time through a lock on both channels.
// Address and data of a write start with a random skew, and bready and rready
// come after random delays. write_plan and read_plan lock only their own
// channels, so a read and a write can run together, and follow a plan
// exactly. Every write that ends with OKAY is passed to the scoreboard.
class sre_tb_axil;
  virtual sre_tb_axil_if vif;
  virtual sre_tb_ctl_if  ctl;
  sre_tb_rng             rng;
  sre_tb_scoreboard      scoreboard;

  int unsigned           timeout        = 2000;
  int unsigned           max_delay      = 3;
  longint                writes;
  longint                reads;

  // inputs toggled inside each cycle while set
  bit                    glitch_on      = 1'b0;
  longint                glitch_cycles;
  int unsigned           glitch_faults;

  local bit              write_locked;
  local bit              read_locked;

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

  // ---------------------------------------------------------------------------
  // Channel locks
  // ---------------------------------------------------------------------------
  task claim(bit write_side, bit read_side);
    while (write_side && write_locked || read_side && read_locked) @(posedge vif.clk);
    if (write_side) write_locked = 1'b1;
    if (read_side) read_locked = 1'b1;
  endtask

  function void free(bit write_side, bit read_side);
    if (write_side) write_locked = 1'b0;
    if (read_side) read_locked = 1'b0;
  endfunction

  local task acquire();
    claim(1'b1, 1'b1);
  endtask

  local task release_bus();
    free(1'b1, 1'b1);
  endtask

  // reset drops any access in progress
  task reset_abort();
    free(1'b1, 1'b1);
    idle_bus();
  endtask

  local function void report(string text);
    if (scoreboard != null) scoreboard.fail(text);
    else $display("ERROR [%0d] %s", ctl.cycle, text);
  endfunction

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

  // ---------------------------------------------------------------------------
  // Planned accesses
  // ---------------------------------------------------------------------------
  // Called right after a clock edge, the first valid is seen in the next
  // cycle after plan.delay idle cycles. A call made right after the response
  // handshake of the previous access offers the next one back to back.
  local function void timing_clear(ref sre_tb_axil_timing_t timing);
    timing.offer          = -1;
    timing.aw             = -1;
    timing.w              = -1;
    timing.ar             = -1;
    timing.response_valid = -1;
    timing.response       = -1;
    timing.resp           = 2'b00;
    timing.data           = 0;
  endfunction

  task write_plan(int unsigned address, int unsigned data, sre_tb_axil_plan_t plan,
                  output sre_tb_axil_timing_t timing);
    claim(1'b1, 1'b0);
    write_unlocked(address, data, plan, timing);
    free(1'b1, 1'b0);
  endtask

  task read_plan(int unsigned address, sre_tb_axil_plan_t plan, output sre_tb_axil_timing_t timing);
    claim(1'b0, 1'b1);
    read_unlocked(address, plan, timing);
    free(1'b0, 1'b1);
  endtask

  // the caller holds the write channels
  task write_unlocked(int unsigned address, int unsigned data, sre_tb_axil_plan_t plan,
                      output sre_tb_axil_timing_t timing);
    int unsigned elapsed;
    int unsigned aw_start;
    int unsigned w_start;
    bit          aw_done;
    bit          w_done;
    longint      now;

    timing_clear(timing);
    aw_start = plan.delay + (plan.order == AXIL_W_FIRST ? plan.gap : 0);
    w_start  = plan.delay + (plan.order == AXIL_AW_FIRST ? plan.gap : 0);
    aw_done  = 1'b0;
    w_done   = 1'b0;
    elapsed  = 0;

    vif.awaddr <= 12'(address);
    vif.awprot <= 3'(rng.below(8));
    vif.wdata  <= data;
    vif.wstrb  <= 4'hF;
    vif.bready <= plan.hold == 0;
    while (!(aw_done && w_done)) begin
      vif.awvalid <= !aw_done && elapsed >= aw_start;
      vif.wvalid  <= !w_done && elapsed >= w_start;
      @(posedge vif.clk);
      now = ctl.cycle;
      if (timing.offer < 0 && (vif.awvalid || vif.wvalid)) timing.offer = now;
      if (vif.awvalid && vif.awready) begin
        aw_done   = 1'b1;
        timing.aw = now;
      end
      if (vif.wvalid && vif.wready) begin
        w_done   = 1'b1;
        timing.w = now;
      end
      if (vif.bvalid && timing.response_valid < 0) timing.response_valid = now;
      if (++elapsed > timeout + plan.delay + plan.gap)
        $fatal(1, "AXI4-Lite write to 0x%03h not accepted", address);
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    response(plan.hold, 1'b1, address, timing);
    writes++;
    if (timing.resp == 2'b00 && plan.forward && scoreboard != null)
      scoreboard.csr_write(address, data);
  endtask

  // the caller holds the read channels
  task read_unlocked(int unsigned address, sre_tb_axil_plan_t plan,
                     output sre_tb_axil_timing_t timing);
    int unsigned elapsed;
    longint      now;

    timing_clear(timing);
    elapsed = 0;
    vif.araddr <= 12'(address);
    vif.arprot <= 3'(rng.below(8));
    vif.rready <= plan.hold == 0;
    forever begin
      vif.arvalid <= elapsed >= plan.delay;
      @(posedge vif.clk);
      now = ctl.cycle;
      if (timing.offer < 0 && vif.arvalid) timing.offer = now;
      if (vif.rvalid && timing.response_valid < 0) timing.response_valid = now;
      if (vif.arvalid && vif.arready) begin
        timing.ar = now;
        break;
      end
      if (++elapsed > timeout + plan.delay)
        $fatal(1, "AXI4-Lite read of 0x%03h not accepted", address);
    end
    vif.arvalid <= 1'b0;
    response(plan.hold, 1'b0, address, timing);
    reads++;
  endtask

  // B or R channel, ready held low for hold cycles of valid
  local task response(int unsigned hold, bit write_side, int unsigned address,
                      ref sre_tb_axil_timing_t timing);
    int unsigned waited;
    longint      now;
    bit          valid;
    bit          ready;

    waited = 0;
    forever begin
      @(posedge vif.clk);
      now   = ctl.cycle;
      valid = write_side ? vif.bvalid : vif.rvalid;
      ready = write_side ? vif.bready : vif.rready;
      if (valid) begin
        if (timing.response_valid < 0) timing.response_valid = now;
        if (ready) break;
        if (now - timing.response_valid + 1 >= longint'(hold)) begin
          if (write_side) vif.bready <= 1'b1;
          else vif.rready <= 1'b1;
        end
      end
      if (++waited > timeout + hold)
        $fatal(
            1, "AXI4-Lite %s 0x%03h has no response", write_side ? "write to" : "read of", address
        );
    end
    timing.response = now;
    if (write_side) begin
      timing.resp = vif.bresp;
      vif.bready <= 1'b0;
    end else begin
      timing.resp = vif.rresp;
      timing.data = vif.rdata;
      vif.rready <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Readies against inputs within a cycle
  // ---------------------------------------------------------------------------
  // While glitch_on is set, every input of the slave is inverted or redrawn
  // in the middle of the high clock phase and restored before the falling
  // edge. No output of the slave may move meanwhile, because none may follow
  // an input combinationally. The edge values are untouched.
  task glitch_run();
    forever begin
      bit [ 2:0] ready_before;
      bit [37:0] response_before;
      bit [ 2:0] ready_after;
      bit [37:0] response_after;
      bit [11:0] awaddr;
      bit [ 2:0] awprot;
      bit        awvalid;
      bit [31:0] wdata;
      bit [ 3:0] wstrb;
      bit        wvalid;
      bit        bready;
      bit [11:0] araddr;
      bit [ 2:0] arprot;
      bit        arvalid;
      bit        rready;

      @(posedge vif.clk);
      if (!glitch_on || ctl.rst_n !== 1'b1) continue;
      #0.4;
      ready_before    = {vif.awready, vif.wready, vif.arready};
      response_before = {vif.bvalid, vif.bresp, vif.rvalid, vif.rresp, vif.rdata};
      awaddr          = vif.awaddr;
      awprot          = vif.awprot;
      awvalid         = vif.awvalid;
      wdata           = vif.wdata;
      wstrb           = vif.wstrb;
      wvalid          = vif.wvalid;
      bready          = vif.bready;
      araddr          = vif.araddr;
      arprot          = vif.arprot;
      arvalid         = vif.arvalid;
      rready          = vif.rready;

      vif.awaddr      = 12'(rng.next32());
      vif.awprot      = ~awprot;
      vif.awvalid     = ~awvalid;
      vif.wdata       = rng.next32();
      vif.wstrb       = ~wstrb;
      vif.wvalid      = ~wvalid;
      vif.bready      = ~bready;
      vif.araddr      = 12'(rng.next32());
      vif.arprot      = ~arprot;
      vif.arvalid     = ~arvalid;
      vif.rready      = ~rready;
      #0.5;
      ready_after    = {vif.awready, vif.wready, vif.arready};
      response_after = {vif.bvalid, vif.bresp, vif.rvalid, vif.rresp, vif.rdata};

      vif.awaddr     = awaddr;
      vif.awprot     = awprot;
      vif.awvalid    = awvalid;
      vif.wdata      = wdata;
      vif.wstrb      = wstrb;
      vif.wvalid     = wvalid;
      vif.bready     = bready;
      vif.araddr     = araddr;
      vif.arprot     = arprot;
      vif.arvalid    = arvalid;
      vif.rready     = rready;
      glitch_cycles++;
      if (ready_after !== ready_before || response_after !== response_before) begin
        glitch_faults++;
        if (glitch_faults <= 4)
          report($sformatf(
                 "s_axil outputs follow inputs within cycle %0d: awready/wready/arready %03b -> %03b, bvalid/bresp/rvalid/rresp/rdata %010h -> %010h",
                 ctl.cycle,
                 ready_before,
                 ready_after,
                 response_before,
                 response_after
                 ));
      end
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Port monitor
// -----------------------------------------------------------------------------
// Checks the slave at its ports against the access steps of the register
// section. A ready is high exactly while its channel holds nothing, so a
// write is held from the cycle after its later handshake and answered two
// cycles after that (up to four more for a shadow register held off by a
// commit). A read answers two cycles after its address handshake at the
// earliest, responses hold until taken and nothing is answered twice or
// without a request. The first cycle after reset has every ready low.
class sre_tb_axil_monitor;
  virtual sre_tb_axil_if        vif;
  virtual sre_tb_ctl_if         ctl;
  sre_tb_scoreboard             scoreboard;

  // a CLOSED register read within 16 cycles of a commit waits for them
  int unsigned                  read_slack          = 20;
  int unsigned                  matrix_words        = 304;
  int unsigned                  shadow_slack        = 4;

  // statistics
  longint                       writes;
  longint                       reads;
  longint                       writes_aw_first;
  longint                       writes_w_first;
  longint                       writes_together;
  longint                       writes_held;
  longint                       reads_late;
  longint                       b_held_cycles;
  longint                       r_held_cycles;
  longint                       same_cycle_pairs;
  longint                       first_cycle_checks;
  int unsigned                  max_write_delay;
  int unsigned                  max_read_delay;
  int unsigned                  faults;

  local bit                     running;
  local bit                     in_reset;
  local bit                     aw_held;
  local bit                     w_held;
  local bit              [11:0] write_address;
  local longint                 aw_cycle;
  local longint                 w_cycle;
  local bit                     b_seen;
  local bit              [ 1:0] b_resp;
  local bit                     ar_held;
  local bit              [11:0] read_address;
  local longint                 ar_cycle;
  local bit                     r_seen;
  local bit              [33:0] r_payload;

  function new(virtual sre_tb_axil_if vif, virtual sre_tb_ctl_if ctl, sre_tb_scoreboard scoreboard);
    this.vif        = vif;
    this.ctl        = ctl;
    this.scoreboard = scoreboard;
    in_reset        = 1'b1;
  endfunction

  local function void fault(string text);
    faults++;
    if (faults <= 8) scoreboard.fail({"s_axil: ", text});
  endfunction

  task start();
    if (running) return;
    running = 1'b1;
    fork
      run();
    join_none
  endtask

  local task run();
    forever begin
      longint now;
      longint slack;
      @(posedge vif.clk);
      now = ctl.cycle;

      // reset and the first cycle after it
      if (ctl.rst_n !== 1'b1) begin
        in_reset = 1'b1;
        aw_held  = 1'b0;
        w_held   = 1'b0;
        ar_held  = 1'b0;
        b_seen   = 1'b0;
        r_seen   = 1'b0;
        continue;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        first_cycle_checks++;
        if (vif.awready || vif.wready || vif.arready)
          fault($sformatf(
                "awready/wready/arready %b%b%b in the first cycle after reset",
                vif.awready,
                vif.wready,
                vif.arready
                ));
      end else begin
        if (vif.awready !== !aw_held)
          fault($sformatf(
                "awready %b in cycle %0d with %0s write address held",
                vif.awready,
                now,
                aw_held ? "a" : "no"
                ));
        if (vif.wready !== !w_held)
          fault(
              $sformatf(
              "wready %b in cycle %0d with %0s write data held", vif.wready, now, w_held ? "" : "no"
              ));
        if (vif.arready !== !ar_held)
          fault($sformatf(
                "arready %b in cycle %0d with %0s read held", vif.arready, now, ar_held ? "a" : "no"
                ));
      end

      // write response
      slack = is_shadow(32'(write_address), matrix_words) ? longint'(shadow_slack) : 0;
      if (vif.bvalid) begin
        if (!(aw_held && w_held)) fault($sformatf("bvalid in cycle %0d without a write", now));
        else begin
          longint due;
          due = (aw_cycle > w_cycle ? aw_cycle : w_cycle) + 3;
          if (!b_seen) begin
            b_seen = 1'b1;
            b_resp = vif.bresp;
            if (now < due)
              fault(
                  $sformatf(
                  "write to 0x%03h answered in cycle %0d, before cycle %0d", write_address, now, due
                  ));
            if (now > due) writes_held++;
            if (now > due + slack)
              fault(
                  $sformatf(
                  "write to 0x%03h answered in cycle %0d, due in cycle %0d", write_address, now, due
                  ));
            if (now - due > longint'(max_write_delay)) max_write_delay = int'(now - due);
          end else if (vif.bresp !== b_resp) begin
            fault($sformatf("bresp changed in cycle %0d before bready", now));
          end
          if (vif.bresp !== 2'b00 && vif.bresp !== 2'b10)
            fault($sformatf("bresp %0d in cycle %0d", vif.bresp, now));
          if (!vif.bready) b_held_cycles++;
        end
      end else if (aw_held && w_held) begin
        longint due;
        due = (aw_cycle > w_cycle ? aw_cycle : w_cycle) + 3;
        if (b_seen) fault($sformatf("bvalid dropped in cycle %0d before bready", now));
        else if (now > due + slack)
          fault(
              $sformatf(
              "write to 0x%03h not answered in cycle %0d, due in cycle %0d", write_address, now, due
              ));
      end

      // read response
      if (vif.rvalid) begin
        if (!ar_held) fault($sformatf("rvalid in cycle %0d without a read", now));
        else begin
          if (!r_seen) begin
            r_seen    = 1'b1;
            r_payload = {vif.rresp, vif.rdata};
            if (now < ar_cycle + 2)
              fault($sformatf(
                    "read of 0x%03h answered in cycle %0d, taken in cycle %0d",
                    read_address,
                    now,
                    ar_cycle
                    ));
            if (now > ar_cycle + 2) reads_late++;
            if (now - ar_cycle - 2 > longint'(max_read_delay))
              max_read_delay = int'(now - ar_cycle - 2);
          end else if ({vif.rresp, vif.rdata} !== r_payload) begin
            fault($sformatf("rdata or rresp changed in cycle %0d before rready", now));
          end
          if (vif.rresp !== 2'b00 && vif.rresp !== 2'b10)
            fault($sformatf("rresp %0d in cycle %0d", vif.rresp, now));
          if (!vif.rready) r_held_cycles++;
        end
      end else if (ar_held) begin
        if (r_seen) fault($sformatf("rvalid dropped in cycle %0d before rready", now));
        else if (now > ar_cycle + 2 + longint'(read_slack))
          fault($sformatf(
                "read of 0x%03h not answered in cycle %0d, taken in cycle %0d",
                read_address,
                now,
                ar_cycle
                ));
      end

      // handshakes of this cycle, effective from the next
      if (vif.bvalid && vif.bready && aw_held && w_held) begin
        aw_held = 1'b0;
        w_held  = 1'b0;
        b_seen  = 1'b0;
        writes++;
      end
      if (vif.rvalid && vif.rready && ar_held) begin
        ar_held = 1'b0;
        r_seen  = 1'b0;
        reads++;
      end
      if (vif.awvalid && vif.awready) begin
        if (aw_held) fault($sformatf("write address taken in cycle %0d while one is held", now));
        aw_held       = 1'b1;
        aw_cycle      = now;
        write_address = vif.awaddr;
      end
      if (vif.wvalid && vif.wready) begin
        if (w_held) fault($sformatf("write data taken in cycle %0d while data is held", now));
        w_held  = 1'b1;
        w_cycle = now;
      end
      if (vif.arvalid && vif.arready) begin
        if (ar_held) fault($sformatf("read address taken in cycle %0d while a read is held", now));
        ar_held      = 1'b1;
        ar_cycle     = now;
        read_address = vif.araddr;
      end
      if (aw_held && w_held && (aw_cycle == now || w_cycle == now)) begin
        if (aw_cycle < w_cycle) writes_aw_first++;
        else if (w_cycle < aw_cycle) writes_w_first++;
        else writes_together++;
        if (ar_held && ar_cycle == now) same_cycle_pairs++;
      end
    end
  endtask

  function string summary();
    return $sformatf(
        "%0d writes (%0d address first, %0d data first, %0d together, %0d held off), %0d reads (%0d answered late, %0d cycles at most), %0d/%0d cycles with B/R held, %0d read and write handshakes in one cycle, %0d first cycles after reset, %0d faults",
        writes,
        writes_aw_first,
        writes_w_first,
        writes_together,
        writes_held,
        reads,
        reads_late,
        max_read_delay,
        b_held_cycles,
        r_held_cycles,
        same_cycle_pairs,
        first_cycle_checks,
        faults
    );
  endfunction
endclass
