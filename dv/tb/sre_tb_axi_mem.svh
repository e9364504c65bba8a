// =============================================================================
// sre_tb_axi_mem.svh : AXI4 write-slave memory with protocol checks
// =============================================================================

// -----------------------------------------------------------------------------
// Memory
// -----------------------------------------------------------------------------
// Sparse store of 64-byte beats. awready, wready and the write response come
// after random delays, write data may run ahead of its address, and a chosen
// burst can be answered with SLVERR or DECERR (its data is then discarded).
// Every response carries a random BID, which the design must ignore.
// Every beat written is counted, so the scoreboard can tell a missing or a
// repeated write from a correct one.
class sre_tb_axi_mem;
  virtual sre_tb_axi_if vif;
  virtual sre_tb_ctl_if ctl;
  sre_tb_rng rng;

  typedef struct {
    bit [63:0] address;
    bit [7:0]  length;
    longint    number;
  } burst_t;

  typedef struct {
    bit [1:0] resp;
    bit [3:0] id;
    longint   due;
  } response_t;

  // storage, keyed by address / 64
  bit                [511:0] data[longint unsigned];
  int unsigned               writes[longint unsigned];

  // delays
  int unsigned               aw_ready_percent                         = 60;
  int unsigned               w_ready_percent                          = 75;
  int unsigned               b_delay_min                              = 0;
  int unsigned               b_delay_max                              = 40;
  int unsigned               w_ahead_max                              = 128;

  // error injection by burst number or by burst start address
  bit                [  1:0] inject_by_number[longint];
  bit                [  1:0] inject_by_address[longint unsigned];

  // statistics and failures
  longint                    bursts;
  longint                    beats;
  longint                    error_responses;
  longint                    responses_with_id;
  int unsigned               max_outstanding;
  int unsigned               protocol_errors;

  local burst_t              aw_queue                            [$];
  local bit          [511:0] w_data_queue                        [$];
  local bit                  w_last_queue                        [$];
  local response_t           b_queue                             [$];
  local int unsigned         beat_in_burst;
  local bit          [  1:0] burst_resp;
  local bit                  aw_ready;
  local bit                  w_ready;
  local bit                  b_valid;
  local bit                  aw_waiting;
  local burst_t              aw_held;
  local bit                  w_waiting;
  local bit          [511:0] w_held;
  local bit                  w_held_last;

  function new(virtual sre_tb_axi_if vif, virtual sre_tb_ctl_if ctl, longint unsigned seed);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(seed);
  endfunction

  function void protocol_error(string text);
    protocol_errors++;
    $display("ERROR [%0d] AXI4 protocol: %s", ctl.cycle, text);
  endfunction

  function void clear_state();
    aw_queue.delete();
    w_data_queue.delete();
    w_last_queue.delete();
    b_queue.delete();
    beat_in_burst = 0;
    burst_resp = 2'b00;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    b_valid = 1'b0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------
  function void accept_address();
    burst_t        burst;
    bit     [63:0] last_byte;
    burst.address = vif.awaddr;
    burst.length  = vif.awlen;
    burst.number  = bursts++;

    if (vif.awid != 4'h0) protocol_error($sformatf("awid %0h", vif.awid));
    if (vif.awlen > 8'd63) protocol_error($sformatf("awlen %0d above 63", vif.awlen));
    if (vif.awsize != 3'd6) protocol_error($sformatf("awsize %0d", vif.awsize));
    if (vif.awburst != 2'd1) protocol_error($sformatf("awburst %0d", vif.awburst));
    if (vif.awlock != 1'b0) protocol_error("awlock set");
    if (vif.awcache != 4'b0011) protocol_error($sformatf("awcache %04b", vif.awcache));
    if (vif.awprot != 3'd0) protocol_error($sformatf("awprot %0d", vif.awprot));
    if (vif.awaddr[5:0] != 6'd0)
      protocol_error($sformatf("awaddr 0x%016h not 64-byte aligned", vif.awaddr));
    last_byte = vif.awaddr + 64 * (64'(vif.awlen) + 1) - 1;
    if (last_byte[63:12] != vif.awaddr[63:12])
      protocol_error($sformatf(
                     "burst at 0x%016h of %0d beats crosses 4 KiB", vif.awaddr, vif.awlen + 1));
    aw_queue.push_back(burst);
  endfunction

  // ---------------------------------------------------------------------------
  // Data matched to addresses in order
  // ---------------------------------------------------------------------------
  function void retire_beats();
    while (aw_queue.size() > 0 && w_data_queue.size() > 0) begin
      burst_t                  burst;
      bit              [511:0] beat;
      bit                      last;
      longint unsigned         index;
      burst = aw_queue[0];
      beat  = w_data_queue.pop_front();
      last  = w_last_queue.pop_front();

      if (beat_in_burst == 0) begin
        burst_resp = 2'b00;
        if (inject_by_number.exists(burst.number)) burst_resp = inject_by_number[burst.number];
        if (inject_by_address.exists(burst.address)) begin
          burst_resp = inject_by_address[burst.address];
          inject_by_address.delete(burst.address);
        end
      end

      index = (burst.address >> 6) + longint'(beat_in_burst);
      if (burst_resp == 2'b00) begin
        data[index] = beat;
        if (writes.exists(index)) writes[index]++;
        else writes[index] = 1;
      end
      beats++;

      if (last != (beat_in_burst == int'(burst.length)))
        protocol_error($sformatf(
                       "wlast %0d on beat %0d of burst at 0x%016h (awlen %0d)",
                       last,
                       beat_in_burst,
                       burst.address,
                       burst.length
                       ));
      if (beat_in_burst == int'(burst.length)) begin
        response_t response;
        response.resp = burst_resp;
        response.id   = 4'(rng.below(16));
        response.due  = ctl.cycle + longint'(rng.range(b_delay_min, b_delay_max));
        if (burst_resp != 2'b00) error_responses++;
        b_queue.push_back(response);
        void'(aw_queue.pop_front());
        beat_in_burst = 0;
      end else begin
        beat_in_burst++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  task run();
    clear_state();
    drive();
    forever begin
      @(posedge vif.clk);
      if (!ctl.rst_n) begin
        clear_state();
        drive();
        continue;
      end

      // stability of a pending address or data beat
      if (aw_waiting) begin
        if (!vif.awvalid) protocol_error("awvalid dropped before awready");
        else if (vif.awaddr != aw_held.address || vif.awlen != aw_held.length)
          protocol_error("write address changed before awready");
      end
      if (w_waiting) begin
        if (!vif.wvalid) protocol_error("wvalid dropped before wready");
        else if (vif.wdata != w_held || vif.wlast != w_held_last)
          protocol_error("write data changed before wready");
      end
      aw_waiting = vif.awvalid && !aw_ready;
      aw_held.address = vif.awaddr;
      aw_held.length = vif.awlen;
      w_waiting = vif.wvalid && !w_ready;
      w_held = vif.wdata;
      w_held_last = vif.wlast;

      // handshakes at this edge
      if (vif.awvalid && aw_ready) accept_address();
      if (vif.wvalid && w_ready) begin
        if (vif.wstrb != '1) protocol_error($sformatf("wstrb %016h", vif.wstrb));
        w_data_queue.push_back(vif.wdata);
        w_last_queue.push_back(vif.wlast);
      end
      if (b_valid && vif.bready) begin
        if (b_queue[0].id != 4'h0) responses_with_id++;
        void'(b_queue.pop_front());
        b_valid = 1'b0;
      end
      retire_beats();
      if (aw_queue.size() + b_queue.size() > max_outstanding)
        max_outstanding = aw_queue.size() + b_queue.size();

      // next cycle
      aw_ready = rng.chance(aw_ready_percent);
      w_ready  = rng.chance(w_ready_percent) && w_data_queue.size() < w_ahead_max;
      if (!b_valid && b_queue.size() > 0 && b_queue[0].due <= ctl.cycle) b_valid = 1'b1;
      drive();
    end
  endtask

  local task drive();
    vif.awready <= aw_ready;
    vif.wready  <= w_ready;
    vif.bvalid  <= b_valid;
    vif.bresp   <= b_valid ? b_queue[0].resp : 2'(rng.below(4));
    vif.bid     <= b_valid ? b_queue[0].id : 4'(rng.below(16));
  endtask

  // ---------------------------------------------------------------------------
  // Access for checks
  // ---------------------------------------------------------------------------
  function bit [511:0] beat_at(bit [63:0] address);
    longint unsigned index;
    index = address >> 6;
    return data.exists(index) ? data[index] : '0;
  endfunction

  function int unsigned writes_at(bit [63:0] address);
    longint unsigned index;
    index = address >> 6;
    return writes.exists(index) ? writes[index] : 0;
  endfunction

  // forgets a checked beat, so that a later pass must write it again
  function void forget(bit [63:0] address);
    longint unsigned index;
    index = address >> 6;
    data.delete(index);
    writes.delete(index);
  endfunction

  // beats written in [first, first + size)
  function int unsigned written_in(bit [63:0] first, bit [63:0] size);
    int unsigned count;
    count = 0;
    foreach (writes[index]) if (index >= (first >> 6) && index < ((first + size) >> 6)) count++;
    return count;
  endfunction

  // contents, injections and error count forgotten, as at a reset of the
  // memory side
  function void drop_contents();
    data.delete();
    writes.delete();
    inject_by_number.delete();
    inject_by_address.delete();
    error_responses = 0;
  endfunction

  function bit quiet();
    return aw_queue.size() == 0 && w_data_queue.size() == 0 && b_queue.size() == 0 && !b_valid;
  endfunction
endclass
