// =============================================================================
// sre_tcpm_tb_pkg.sv : TCP monitor testbench classes
// =============================================================================
// Interface signals are read through virtual interfaces the linter cannot
// follow, base class methods leave arguments unused, constructor arguments
// share the names of the members they set, register addresses of the shared
// header are 12-bit constants passed as words, and the package holds several
// classes per file.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off DECLFILENAME */

`include "sre_tcpm_defs.vh"

package sre_tcpm_tb_pkg;

  `include "sre_tcpm_model_dpi.svh"

  // ===========================================================================
  // Seeded random source
  // ===========================================================================
  // A splitmix64 generator keeps every stream reproducible from the test seed
  // and independent of the simulator's own random state.
  class sre_tcpm_tb_rng;
    local bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h7463_706D_7462_0001;
    endfunction

    function bit [63:0] next64();
      bit [63:0] z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function bit [31:0] next32();
      bit [63:0] value;
      value = next64();
      return value[63:32];
    endfunction

    function bit [127:0] next128();
      return {next64(), next64()};
    endfunction

    // uniform in 0 .. n-1
    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return int'(next64() % 64'(n));
    endfunction

    // uniform in low .. high
    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // ===========================================================================
  // Stimulus and checker base classes
  // ===========================================================================
  // next is called once per cycle in which the driver can present a record,
  // with now the cycle of that record's handshake. It returns 0 for an idle
  // cycle.
  virtual class sre_tcpm_source;
    pure virtual function bit next(longint now, output bit [383:0] tdata, output bit [95:0] tuser);
  endclass

  // accepted sees every record handshake with its time, event_out every event
  // handshake, and finish returns the error count of the end-of-test checks.
  virtual class sre_tcpm_listener;
    pure virtual function void accepted(longint now, bit [383:0] tdata, bit [95:0] tuser);
    pure virtual function void event_out(bit [511:0] evt);
    pure virtual function int finish();
  endclass

  // ===========================================================================
  // Records and events
  // ===========================================================================
  localparam bit [7:0] TCP_FIN = 8'h01 << `SRE_TCPM_FLAG_FIN;
  localparam bit [7:0] TCP_SYN = 8'h01 << `SRE_TCPM_FLAG_SYN;
  localparam bit [7:0] TCP_RST = 8'h01 << `SRE_TCPM_FLAG_RST;
  localparam bit [7:0] TCP_PSH = 8'h01 << `SRE_TCPM_FLAG_PSH;
  localparam bit [7:0] TCP_ACK = 8'h01 << `SRE_TCPM_FLAG_ACK;
  localparam bit [7:0] TCP_URG = 8'h01 << `SRE_TCPM_FLAG_URG;

  localparam int COUNTERS = `SRE_TCPM_COUNTERS;
  localparam longint unsigned MASK48 = 64'hFFFF_FFFF_FFFF;
  localparam longint unsigned MASK41 = 64'h1FF_FFFF_FFFF;

  // record fields of the Sunrise-ES record
  localparam int REC_SRC_LSB = 0;
  localparam int REC_DST_LSB = 128;
  localparam int REC_SPORT_LSB = 256;
  localparam int REC_DPORT_LSB = 272;
  localparam int REC_PROTO_LSB = 288;
  localparam int REC_VERSION_LSB = 312;

  // One connection as the testbench sees it, endpoint a is the client
  typedef struct {
    bit         v6;
    bit [127:0] a_addr;
    bit [15:0]  a_port;
    bit [127:0] b_addr;
    bit [15:0]  b_port;
  } sre_tcpm_tb_conn_t;

  // A record with noise in every bit that the monitor ignores: the length
  // field, the reserved bits and the upper 96 bits of IPv4 addresses.
  function automatic bit [383:0] tcpm_record(bit [3:0] version, bit [127:0] src, bit [127:0] dst,
                                             bit [15:0] sport, bit [15:0] dport, bit [7:0] proto,
                                             bit [383:0] noise);
    bit [383:0] rec;
    rec = noise;
    if (version == 4'd4) begin
      src[127:32] = noise[127:32];
      dst[127:32] = noise[255:160];
    end
    rec[REC_SRC_LSB+:128]   = src;
    rec[REC_DST_LSB+:128]   = dst;
    rec[REC_SPORT_LSB+:16]  = sport;
    rec[REC_DPORT_LSB+:16]  = dport;
    rec[REC_PROTO_LSB+:8]   = proto;
    rec[REC_VERSION_LSB+:4] = version;
    return rec;
  endfunction

  function automatic bit [95:0] tcpm_user(bit [31:0] seq, bit [31:0] ack, bit [15:0] payload,
                                          bit [7:0] flags, bit [7:0] reserved);
    bit [95:0] user;
    user                              = '0;
    user[`SRE_TCPM_USER_SEQ_LSB+:32]  = seq;
    user[`SRE_TCPM_USER_ACK_LSB+:32]  = ack;
    user[`SRE_TCPM_USER_LEN_LSB+:16]  = payload;
    user[`SRE_TCPM_USER_FLAGS_LSB+:8] = flags;
    user[95:88]                       = reserved;
    return user;
  endfunction

  function automatic bit is_tcp_record(bit [383:0] rec);
    bit [3:0] version;
    version = rec[REC_VERSION_LSB+:4];
    return (version == 4'd4 || version == 4'd6) && rec[REC_PROTO_LSB+:8] == `SRE_TCPM_PROTO_TCP;
  endfunction

  // address as the monitor reads it
  function automatic bit [127:0] used_address(bit v6, bit [127:0] address);
    return v6 ? address : {96'h0, address[31:0]};
  endfunction

  // direction of a record sent from endpoint a, 0 when a is the lower one
  function automatic bit conn_direction(sre_tcpm_tb_conn_t conn, bit from_b);
    bit [143:0] a_end;
    bit [143:0] b_end;
    a_end = {used_address(conn.v6, conn.a_addr), conn.a_port};
    b_end = {used_address(conn.v6, conn.b_addr), conn.b_port};
    return from_b ? b_end > a_end : a_end > b_end;
  endfunction

  // canonical tuple vector of the connection hash
  function automatic bit [`SRE_TCPM_TUPLE_W-1:0] conn_tuple(sre_tcpm_tb_conn_t conn);
    bit [143:0] a_end;
    bit [143:0] b_end;
    bit [143:0] low;
    bit [143:0] high;
    a_end = {used_address(conn.v6, conn.a_addr), conn.a_port};
    b_end = {used_address(conn.v6, conn.b_addr), conn.b_port};
    low   = a_end <= b_end ? a_end : b_end;
    high  = a_end <= b_end ? b_end : a_end;
    return {conn.v6, high[15:0], high[143:16], low[15:0], low[143:16]};
  endfunction

  function automatic bit [31:0] conn_tag(sre_tcpm_tb_conn_t conn);
    return sre_tcpm_model_conn_hash(conn_tuple(conn));
  endfunction

  // event fields
  function automatic bit evt_retransmit(bit [511:0] evt);
    return evt[`SRE_TCPM_EVT_RETX_BIT];
  endfunction

  function automatic bit evt_sample(bit [511:0] evt);
    return evt[`SRE_TCPM_EVT_SAMPLE_BIT];
  endfunction

  function automatic longint evt_time(bit [511:0] evt);
    return longint'(evt[`SRE_TCPM_EVT_TIME_LSB+:48]);
  endfunction

  function automatic longint evt_rtt(bit [511:0] evt);
    return longint'(evt[`SRE_TCPM_EVT_RTT_LSB+:48]);
  endfunction

  function automatic bit [31:0] evt_seq(bit [511:0] evt);
    return evt[`SRE_TCPM_EVT_SEQ_LSB+:32];
  endfunction

  function automatic bit [31:0] evt_acked(bit [511:0] evt);
    return evt[`SRE_TCPM_EVT_ACKED_LSB+:32];
  endfunction

  function automatic string evt_text(bit [511:0] evt);
    return $sformatf(
        "time %0d dir %0d retx %0d (seq %08h len %0d) sample %0d (acked %08h rtt %0d) ports %0d>%0d",
        evt_time(
            evt
        ),
        evt[`SRE_TCPM_EVT_DIR_BIT],
        evt_retransmit(
            evt
        ),
        evt_seq(
            evt
        ),
        evt[`SRE_TCPM_EVT_LEN_LSB+:16],
        evt_sample(
            evt
        ),
        evt_acked(
            evt
        ),
        evt_rtt(
            evt
        ),
        evt[`SRE_TCPM_EVT_SPORT_LSB+:16],
        evt[`SRE_TCPM_EVT_DPORT_LSB+:16]
    );
  endfunction

  // ===========================================================================
  // Cover strobes
  // ===========================================================================
  // Points that only the reference model or the scoreboard can tell are
  // raised for one rising edge and read by the cover module.
  localparam int COVER_RESTART = 0;
  localparam int COVER_REPLACE = 1;
  localparam int COVER_UNTRACKED = 2;
  localparam int COVER_DUP_ACK = 3;
  localparam int COVER_COLLISION = 4;
  localparam int COVER_DROP = 5;
  localparam int COVER_FIFO_FULL = 6;
  localparam int COVER_RESET_TRAFFIC = 7;
  localparam int COVER_WRITE_TRAFFIC = 8;
  localparam int COVER_DISABLED_TCP = 9;
  localparam int COVER_RECORD_AT_INIT = 10;
  localparam int COVER_LATENCY = 11;
  localparam int COVER_STROBES = 12;

  typedef bit [COVER_STROBES-1:0] cover_strobes_t;

  cover_strobes_t cover_strobe;

  `include "sre_tcpm_tb_axil.svh"
  `include "sre_tcpm_tb_scoreboard.svh"
  `include "sre_tcpm_tb_env.svh"
  `include "sre_tcpm_tb_traffic.svh"
  `include "sre_tcpm_tb_truth.svh"
  `include "sre_tcpm_tb_tests_traffic.svh"
  `include "sre_tcpm_tb_tests.svh"
  `include "sre_tcpm_tb_tests_rules.svh"
  `include "sre_tcpm_tb_tests_periphery.svh"

  // ===========================================================================
  // Test dispatch
  // ===========================================================================
  // small_<name> runs test <name> on the reduced-size build. A name that no
  // group here knows goes to the traffic tests.
  task automatic run_test(sre_tcpm_tb_env env, string name, longint unsigned seed);
    string                      body;
    bit                         found;
    sre_tcpm_tb_tests           tests;
    sre_tcpm_tb_tests_rules     rules;
    sre_tcpm_tb_tests_periphery periphery;

    body = name;
    if (name.len() > 6 && name.substr(0, 5) == "small_") begin
      body = name.substr(6, name.len() - 1);
      if (env.default_size())
        $fatal(1, "%s runs at a reduced size, and this build has the default size", name);
    end
    if (sre_tcpm_tb_tests::knows(body)) begin
      tests = new(env, seed);
      tests.run(body);
    end else if (sre_tcpm_tb_tests_rules::knows(body)) begin
      rules = new(env, seed);
      rules.run(body);
    end else if (sre_tcpm_tb_tests_periphery::knows(body)) begin
      periphery = new(env, seed);
      periphery.run(body);
    end else begin
      run_traffic_test(env, name, found);
      if (!found) $fatal(1, "unknown test %s", name);
    end
  endtask

endpackage

/* verilator lint_on DECLFILENAME */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on VARHIDDEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
