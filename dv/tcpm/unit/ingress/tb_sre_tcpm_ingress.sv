// =============================================================================
// tb_sre_tcpm_ingress.sv : unit testbench for the monitor ingress and hash
// =============================================================================
module tb_sre_tcpm_ingress;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int REC_W = 384;
  localparam int USER_W = 96;
  localparam int TUPLE_W = 289;
  localparam int SLOT_IN_W = 64;
  localparam int BOUND_W = 42;
  localparam int FIELDS_W = 1 + 1 + 128 + 16 + 128 + 16 + 8 + 32 + 32 + 16 + 32 + 1 + 48 + 42 + 42;
  localparam int HASHES = 3;
  localparam int POOL = 48;
  localparam int INIT_CYCLES = 40;

  // every count below must be reached for a pass
  localparam int MIN_TCP_RECORDS = 100000;
  localparam int MIN_OTHER_RECORDS = 5000;
  localparam int MIN_KIND_RECORDS = 500;
  localparam int MIN_RESETS = 20;
  localparam int MIN_FIRST_ACCESSES = 5;

  localparam logic [63:0] SPLITMIX_SEED = 64'h7463706D68617368;
  localparam logic [63:0] SPLITMIX_GAMMA = 64'h9E3779B97F4A7C15;
  localparam logic [63:0] SPLITMIX_MIX1 = 64'hBF58476D1CE4E5B9;
  localparam logic [63:0] SPLITMIX_MIX2 = 64'h94D049BB133111EB;

  typedef enum int {
    PH_START,
    PH_FULL_RATE,
    PH_RANDOM,
    PH_DRAIN,
    PH_END
  } phase_t;

  // endpoint patterns of generated records
  typedef enum int {
    KIND_FRESH,
    KIND_FORWARD,
    KIND_REVERSED,
    KIND_EQUAL,
    KIND_SAME_ADDRESS,
    KIND_NEAR_ADDRESS,
    KIND_REPEAT,
    KIND_COUNT
  } kind_t;

  // Sizes of the three hash instances: the default, and both extremes.
  function automatic int conn_entries_of(input int hash_index);
    case (hash_index)
      0:       return 4096;
      1:       return 16;
      default: return 65536;
    endcase
  endfunction

  function automatic int track_slots_of(input int hash_index);
    case (hash_index)
      0:       return 4096;
      1:       return 65536;
      default: return 16;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                clk;
  logic                rst_n;

  logic                rec_valid;
  logic                rec_ready;
  logic [   REC_W-1:0] rec_data;
  logic [  USER_W-1:0] rec_user;
  logic                init_done;
  logic                ctl_enable;
  logic [ BOUND_W-1:0] ctl_idle_bound;
  logic [ BOUND_W-1:0] ctl_sample_bound;

  logic                in_valid;
  logic                in_tcp;
  logic                in_active;
  logic                in_v6;
  logic                in_dir;
  logic [       127:0] in_lo_addr;
  logic [        15:0] in_lo_port;
  logic [       127:0] in_hi_addr;
  logic [        15:0] in_hi_port;
  logic [         7:0] in_flags;
  logic [        31:0] in_seq;
  logic [        31:0] in_ack;
  logic [        15:0] in_payload;
  logic [        31:0] in_end;
  logic                in_data;
  logic [        47:0] in_time;
  logic [ BOUND_W-1:0] in_idle_bound;
  logic [ BOUND_W-1:0] in_sample_bound;

  // outputs of every hash unit, packed
  logic [         2:0] hash_controls    [HASHES];
  logic [FIELDS_W-1:0] hash_fields      [HASHES];
  logic [        31:0] hash_tag         [HASHES];
  logic [        15:0] hash_conn_index  [HASHES];
  logic [        13:0] hash_signature   [HASHES];
  logic [        15:0] hash_insert      [HASHES];
  logic [        15:0] hash_lookup      [HASHES];

  sre_tcpm_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_rec_tvalid(rec_valid),
      .s_axis_rec_tready(rec_ready),
      .s_axis_rec_tdata (rec_data),
      .s_axis_rec_tuser (rec_user),
      .init_done        (init_done),
      .ctl_enable       (ctl_enable),
      .ctl_idle_bound   (ctl_idle_bound),
      .ctl_sample_bound (ctl_sample_bound),
      .in_valid         (in_valid),
      .in_tcp           (in_tcp),
      .in_active        (in_active),
      .in_v6            (in_v6),
      .in_dir           (in_dir),
      .in_lo_addr       (in_lo_addr),
      .in_lo_port       (in_lo_port),
      .in_hi_addr       (in_hi_addr),
      .in_hi_port       (in_hi_port),
      .in_flags         (in_flags),
      .in_seq           (in_seq),
      .in_ack           (in_ack),
      .in_payload       (in_payload),
      .in_end           (in_end),
      .in_data          (in_data),
      .in_time          (in_time),
      .in_idle_bound    (in_idle_bound),
      .in_sample_bound  (in_sample_bound)
  );

  for (genvar hash_index = 0; hash_index < HASHES; hash_index++) begin : g_hash
    localparam int CONN_ENTRIES = conn_entries_of(hash_index);
    localparam int TRACK_SLOTS = track_slots_of(hash_index);
    localparam int CI = $clog2(CONN_ENTRIES);
    localparam int SI = $clog2(TRACK_SLOTS);

    logic          hs_valid;
    logic          hs_tcp;
    logic          hs_active;
    logic          hs_v6;
    logic          hs_dir;
    logic [ 127:0] hs_lo_addr;
    logic [  15:0] hs_lo_port;
    logic [ 127:0] hs_hi_addr;
    logic [  15:0] hs_hi_port;
    logic [   7:0] hs_flags;
    logic [  31:0] hs_seq;
    logic [  31:0] hs_ack;
    logic [  15:0] hs_payload;
    logic [  31:0] hs_end;
    logic          hs_data;
    logic [  47:0] hs_time;
    logic [  41:0] hs_idle_bound;
    logic [  41:0] hs_sample_bound;
    logic [  31:0] hs_tag;
    logic [CI-1:0] hs_conn_index;
    logic [  13:0] hs_signature;
    logic [SI-1:0] hs_insert_index;
    logic [SI-1:0] hs_lookup_index;

    sre_tcpm_hash #(
        .CONN_ENTRIES(CONN_ENTRIES),
        .TRACK_SLOTS (TRACK_SLOTS)
    ) u_hash (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_valid       (in_valid),
        .in_tcp         (in_tcp),
        .in_active      (in_active),
        .in_v6          (in_v6),
        .in_dir         (in_dir),
        .in_lo_addr     (in_lo_addr),
        .in_lo_port     (in_lo_port),
        .in_hi_addr     (in_hi_addr),
        .in_hi_port     (in_hi_port),
        .in_flags       (in_flags),
        .in_seq         (in_seq),
        .in_ack         (in_ack),
        .in_payload     (in_payload),
        .in_end         (in_end),
        .in_data        (in_data),
        .in_time        (in_time),
        .in_idle_bound  (in_idle_bound),
        .in_sample_bound(in_sample_bound),
        .hs_valid       (hs_valid),
        .hs_tcp         (hs_tcp),
        .hs_active      (hs_active),
        .hs_v6          (hs_v6),
        .hs_dir         (hs_dir),
        .hs_lo_addr     (hs_lo_addr),
        .hs_lo_port     (hs_lo_port),
        .hs_hi_addr     (hs_hi_addr),
        .hs_hi_port     (hs_hi_port),
        .hs_flags       (hs_flags),
        .hs_seq         (hs_seq),
        .hs_ack         (hs_ack),
        .hs_payload     (hs_payload),
        .hs_end         (hs_end),
        .hs_data        (hs_data),
        .hs_time        (hs_time),
        .hs_idle_bound  (hs_idle_bound),
        .hs_sample_bound(hs_sample_bound),
        .hs_tag         (hs_tag),
        .hs_conn_index  (hs_conn_index),
        .hs_signature   (hs_signature),
        .hs_insert_index(hs_insert_index),
        .hs_lookup_index(hs_lookup_index)
    );

    assign hash_controls[hash_index] = {hs_valid, hs_tcp, hs_active};
    assign hash_fields[hash_index] = {
      hs_v6,
      hs_dir,
      hs_lo_addr,
      hs_lo_port,
      hs_hi_addr,
      hs_hi_port,
      hs_flags,
      hs_seq,
      hs_ack,
      hs_payload,
      hs_end,
      hs_data,
      hs_time,
      hs_idle_bound,
      hs_sample_bound
    };
    assign hash_tag[hash_index] = hs_tag;
    assign hash_conn_index[hash_index] = 16'(hs_conn_index);
    assign hash_signature[hash_index] = hs_signature;
    assign hash_insert[hash_index] = 16'(hs_insert_index);
    assign hash_lookup[hash_index] = 16'(hs_lookup_index);
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference of the specification
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               v6;
    logic               dir;
    logic [127:0]       lo_addr;
    logic [15:0]        lo_port;
    logic [127:0]       hi_addr;
    logic [15:0]        hi_port;
    logic [7:0]         flags;
    logic [31:0]        seq;
    logic [31:0]        ack;
    logic [15:0]        payload;
    logic [31:0]        seg_end;
    logic               data;
    logic [47:0]        time_stamp;
    logic [BOUND_W-1:0] idle_bound;
    logic [BOUND_W-1:0] sample_bound;
  } fields_t;

  typedef struct {
    logic        valid;
    logic        tcp;
    logic        active;
    fields_t     fields;
    logic [31:0] tag;
    logic [15:0] insert_slot;
    logic [15:0] lookup_slot;
  } stage_t;

  typedef struct {
    logic               valid;
    logic [REC_W-1:0]   data;
    logic [USER_W-1:0]  user;
    logic [47:0]        time_stamp;
    logic               enable;
    logic [BOUND_W-1:0] idle_bound;
    logic [BOUND_W-1:0] sample_bound;
  } accepted_t;

  logic [31:0] conn_column[  TUPLE_W];
  logic [15:0] slot_column[SLOT_IN_W];

  // splitmix64 draw
  function automatic logic [63:0] splitmix_draw(inout logic [63:0] state);
    logic [63:0] z;
    state = state + SPLITMIX_GAMMA;
    z     = (state ^ (state >> 30)) * SPLITMIX_MIX1;
    z     = (z ^ (z >> 27)) * SPLITMIX_MIX2;
    return z ^ (z >> 31);
  endfunction

  task automatic draw_columns();
    logic [63:0] state;
    logic [63:0] first;
    logic [63:0] second;

    // published splitmix64 outputs from state 0
    state  = 64'h0;
    first  = splitmix_draw(state);
    second = splitmix_draw(state);
    if (first != 64'hE220A8397B1DCDAF || second != 64'h6E789E6AA1B965F4) begin
      $fatal(1, "splitmix64 of the testbench does not match its published outputs");
    end

    state = SPLITMIX_SEED;
    for (int j = 0; j < TUPLE_W; j++) conn_column[j] = 32'(splitmix_draw(state));
    for (int j = 0; j < SLOT_IN_W; j++) slot_column[j] = 16'(splitmix_draw(state));
  endtask

  // H3 hashes
  function automatic logic [31:0] conn_hash(input logic [TUPLE_W-1:0] tuple);
    logic [31:0] hash = '0;
    for (int j = 0; j < TUPLE_W; j++) if (tuple[j]) hash ^= conn_column[j];
    return hash;
  endfunction

  function automatic logic [15:0] slot_hash(input logic [31:0] tag, input logic [31:0] value);
    logic [SLOT_IN_W-1:0] vector = {value, tag};
    logic [         15:0] hash = '0;
    for (int j = 0; j < SLOT_IN_W; j++) if (vector[j]) hash ^= slot_column[j];
    return hash;
  endfunction

  // filter, endpoints, direction, segment end and stamps
  function automatic stage_t ingress_ref(input accepted_t rec);
    stage_t         result;
    logic   [127:0] src = rec.data[127:0];
    logic   [127:0] dst = rec.data[255:128];
    logic   [ 15:0] sport = rec.data[271:256];
    logic   [ 15:0] dport = rec.data[287:272];
    logic   [  7:0] proto = rec.data[295:288];
    logic   [  3:0] version = rec.data[315:312];
    logic           syn;
    logic           fin;

    result.valid  = rec.valid;
    result.tcp    = rec.valid && (version == 4'd4 || version == 4'd6) && proto == 8'd6;
    result.active = result.tcp && rec.enable;

    if (version != 4'd6) begin
      src[127:32] = '0;
      dst[127:32] = '0;
    end

    result.fields.v6  = version == 4'd6;
    result.fields.dir = {src, sport} > {dst, dport};
    if (result.fields.dir) begin
      result.fields.lo_addr = dst;
      result.fields.lo_port = dport;
      result.fields.hi_addr = src;
      result.fields.hi_port = sport;
    end else begin
      result.fields.lo_addr = src;
      result.fields.lo_port = sport;
      result.fields.hi_addr = dst;
      result.fields.hi_port = dport;
    end

    result.fields.seq = rec.user[31:0];
    result.fields.ack = rec.user[63:32];
    result.fields.payload = rec.user[79:64];
    result.fields.flags = rec.user[87:80];
    fin = result.fields.flags[0];
    syn = result.fields.flags[1];
    result.fields.seg_end = result.fields.seq + 32'(result.fields.payload) + 32'(syn) + 32'(fin);
    result.fields.data = result.fields.payload != 16'd0 || syn || fin;
    result.fields.time_stamp = rec.time_stamp;
    result.fields.idle_bound = rec.idle_bound;
    result.fields.sample_bound = rec.sample_bound;
    result.tag = '0;
    result.insert_slot = '0;
    result.lookup_slot = '0;
    return result;
  endfunction

  function automatic stage_t hash_ref(input stage_t rec);
    stage_t               result = rec;
    logic   [TUPLE_W-1:0] tuple;
    tuple = {
      rec.fields.v6, rec.fields.hi_port, rec.fields.hi_addr, rec.fields.lo_port, rec.fields.lo_addr
    };
    result.tag = conn_hash(tuple);
    result.insert_slot = slot_hash(result.tag, rec.fields.seg_end);
    result.lookup_slot = slot_hash(result.tag, rec.fields.ack);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Record generator
  // ---------------------------------------------------------------------------
  typedef struct {
    logic         v6;
    logic [127:0] addr_a;
    logic [15:0]  port_a;
    logic [127:0] addr_b;
    logic [15:0]  port_b;
  } connection_t;

  connection_t              pool      [      POOL];
  logic        [ REC_W-1:0] last_data;
  logic        [USER_W-1:0] last_user;
  int unsigned              kind_made [KIND_COUNT];

  function automatic logic [127:0] random_128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic connection_t random_connection();
    connection_t connection;
    connection.v6     = 1'($urandom_range(1));
    connection.addr_a = random_128();
    connection.addr_b = $urandom_range(3) == 0 ? connection.addr_a : random_128();
    connection.port_a = 16'($urandom);
    connection.port_b = 16'($urandom);
    return connection;
  endfunction

  // An IPv4 address keeps only its low 32 bits, so the upper bits carry junk.
  function automatic logic [127:0] place_address(input logic [127:0] address, input logic v6);
    logic [127:0] placed = random_128();
    if (v6) return address;
    placed[31:0] = address[31:0];
    return placed;
  endfunction

  task automatic new_record(output logic [REC_W-1:0] data, output logic [USER_W-1:0] user);
    int                 pick;
    kind_t              kind;
    connection_t        connection;
    logic               v6;
    logic        [ 3:0] version;
    logic        [ 7:0] proto;
    logic        [15:0] payload;
    logic        [31:0] seq;
    logic        [31:0] ack;
    logic        [ 7:0] flags;
    logic        [31:0] seg_end;

    data = {random_128(), random_128(), random_128()};
    user = {$urandom, $urandom, $urandom};

    pick = int'($urandom_range(99));
    if (pick < 15) kind = KIND_FRESH;
    else if (pick < 45) kind = KIND_FORWARD;
    else if (pick < 70) kind = KIND_REVERSED;
    else if (pick < 77) kind = KIND_EQUAL;
    else if (pick < 84) kind = KIND_SAME_ADDRESS;
    else if (pick < 91) kind = KIND_NEAR_ADDRESS;
    else kind = KIND_REPEAT;
    kind_made[kind]++;

    if (kind == KIND_REPEAT) begin
      data = last_data;
      user = last_user;
      return;
    end

    // endpoints
    connection = pool[$urandom_range(POOL-1)];
    if (kind == KIND_FRESH) connection = random_connection();
    v6 = connection.v6;
    case (kind)
      KIND_EQUAL: begin
        connection.addr_b = connection.addr_a;
        connection.port_b = connection.port_a;
      end
      KIND_SAME_ADDRESS: begin
        connection.addr_b = connection.addr_a;
        connection.port_b = connection.port_a + 16'($urandom_range(2)) - 16'd1;
      end
      KIND_NEAR_ADDRESS: begin
        connection.addr_b = connection.addr_a;
        connection.port_b = connection.port_a;
        if ($urandom_range(1) == 0) connection.addr_b[0] = !connection.addr_b[0];
        else if (v6) connection.addr_b[127] = !connection.addr_b[127];
        else connection.addr_b[31] = !connection.addr_b[31];
      end
      default: ;
    endcase
    if (kind == KIND_REVERSED) begin
      data[127:0]   = place_address(connection.addr_b, v6);
      data[255:128] = place_address(connection.addr_a, v6);
      data[271:256] = connection.port_b;
      data[287:272] = connection.port_a;
    end else begin
      data[127:0]   = place_address(connection.addr_a, v6);
      data[255:128] = place_address(connection.addr_b, v6);
      data[271:256] = connection.port_a;
      data[287:272] = connection.port_b;
    end

    // version and protocol
    version = v6 ? 4'd6 : 4'd4;
    proto   = 8'd6;
    pick    = int'($urandom_range(99));
    if (pick < 5) begin
      proto = 8'($urandom_range(255));
      if (proto == 8'd6) proto = 8'd17;
    end else if (pick < 10) begin
      version = 4'($urandom_range(15));
      if (version == 4'd4 || version == 4'd6) version = 4'd0;
    end
    data[295:288] = proto;
    data[315:312] = version;

    // TCP fields
    pick          = int'($urandom_range(99));
    if (pick < 30) payload = 16'd0;
    else if (pick < 40) payload = 16'hFFFF;
    else if (pick < 60) payload = 16'($urandom_range(1, 1460));
    else payload = 16'($urandom);
    seq = $urandom;
    if ($urandom_range(9) == 0) seq = 32'hFFFF_0000 | 32'($urandom_range(16'hFFFF));
    flags = 8'($urandom);
    if ($urandom_range(3) == 0) flags[1:0] = 2'b11;
    seg_end     = seq + 32'(payload) + 32'(flags[1]) + 32'(flags[0]);
    ack         = $urandom_range(4) == 0 ? seg_end : $urandom;
    user[31:0]  = seq;
    user[63:32] = ack;
    user[79:64] = payload;
    user[87:80] = flags;

    if ($urandom_range(199) == 0) pool[$urandom_range(POOL-1)] = random_connection();
    last_data = data;
    last_user = user;
  endtask

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  phase_t             phase;
  int unsigned        phase_cycle;
  int unsigned        cycle;
  int unsigned        errors;
  bit                 checking;

  // knobs of the current phase
  int                 rec_percent;
  int                 gap_percent;
  int                 reset_permille;

  // reset and initialization sequencing
  int                 reset_left;
  int                 init_left;
  bit                 hold_init;
  bit                 rst_n_prev;
  bit                 init_done_prev;

  // pipeline of the reference
  logic        [47:0] clock_counter;
  accepted_t          at_in0;
  stage_t             expect_in;
  stage_t             expect_hs;

  // totals
  int unsigned        accepted;
  int unsigned        full_rate_cycles;
  int unsigned        full_rate_accepted;
  int unsigned        tcp_checked;
  int unsigned        other_checked;
  int unsigned        hash_checked         [HASHES];
  int unsigned        resets;
  int unsigned        after_reset_accesses;
  int unsigned        after_init_accesses;
  int unsigned        equal_endpoints;
  int unsigned        v4_reversed;
  int unsigned        v6_reversed;

  task automatic fail(input string message);
    errors++;
    $display("%0d: ERROR %s", cycle, message);
    if (errors >= 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic string phase_name(input phase_t p);
    case (p)
      PH_START:     return "start";
      PH_FULL_RATE: return "full rate";
      PH_RANDOM:    return "gaps, init and resets";
      PH_DRAIN:     return "drain";
      default:      return "end";
    endcase
  endfunction

  function automatic int phase_length(input phase_t p);
    case (p)
      PH_START:     return 200;
      PH_FULL_RATE: return 60000;
      PH_RANDOM:    return 120000;
      PH_DRAIN:     return 20;
      default:      return 0;
    endcase
  endfunction

  task automatic set_knobs(input phase_t p);
    rec_percent    = 100;
    gap_percent    = 0;
    reset_permille = 0;
    case (p)
      PH_RANDOM: begin
        rec_percent    = 75;
        gap_percent    = 1;
        reset_permille = 1;
      end
      PH_DRAIN: rec_percent = 0;
      default:  ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic string field_diff(input fields_t actual, input fields_t expected);
    string names = "";
    if (actual.v6 != expected.v6) names = {names, " v6"};
    if (actual.dir != expected.dir) names = {names, " dir"};
    if (actual.lo_addr != expected.lo_addr) names = {names, " lo_addr"};
    if (actual.lo_port != expected.lo_port) names = {names, " lo_port"};
    if (actual.hi_addr != expected.hi_addr) names = {names, " hi_addr"};
    if (actual.hi_port != expected.hi_port) names = {names, " hi_port"};
    if (actual.flags != expected.flags) names = {names, " flags"};
    if (actual.seq != expected.seq) names = {names, " seq"};
    if (actual.ack != expected.ack) names = {names, " ack"};
    if (actual.payload != expected.payload) names = {names, " payload"};
    if (actual.seg_end != expected.seg_end) names = {names, " end"};
    if (actual.data != expected.data) names = {names, " data"};
    if (actual.time_stamp != expected.time_stamp) names = {names, " time"};
    if (actual.idle_bound != expected.idle_bound) names = {names, " idle_bound"};
    if (actual.sample_bound != expected.sample_bound) names = {names, " sample_bound"};
    return names;
  endfunction

  task automatic check_ingress();
    fields_t actual;
    actual = '{
        v6: in_v6,
        dir: in_dir,
        lo_addr: in_lo_addr,
        lo_port: in_lo_port,
        hi_addr: in_hi_addr,
        hi_port: in_hi_port,
        flags: in_flags,
        seq: in_seq,
        ack: in_ack,
        payload: in_payload,
        seg_end: in_end,
        data: in_data,
        time_stamp: in_time,
        idle_bound: in_idle_bound,
        sample_bound: in_sample_bound
    };

    if ({in_valid, in_tcp, in_active} != {expect_in.valid, expect_in.tcp, expect_in.active}) begin
      fail($sformatf(
           "in valid, tcp, active %b%b%b, expected %b%b%b",
           in_valid,
           in_tcp,
           in_active,
           expect_in.valid,
           expect_in.tcp,
           expect_in.active
           ));
    end else if (expect_in.tcp) begin
      if (actual != expect_in.fields) begin
        fail({"in fields of a TCP record differ:", field_diff(actual, expect_in.fields)});
      end
      tcp_checked++;
      equal_endpoints += int'({in_lo_addr, in_lo_port} == {in_hi_addr, in_hi_port});
      v4_reversed += int'(!in_v6 && in_dir);
      v6_reversed += int'(in_v6 && in_dir);
    end else if (expect_in.valid) begin
      if ({in_time, in_idle_bound, in_sample_bound} != {
              expect_in.fields.time_stamp, expect_in.fields.idle_bound, expect_in.fields.sample_bound
          }) begin
        fail($sformatf(
             "in time %0d or bounds of a record wrong, expected time %0d",
             in_time,
             expect_in.fields.time_stamp
             ));
      end
      other_checked++;
    end
  endtask

  task automatic check_hash(input int hash_index);
    int ci = $clog2(conn_entries_of(hash_index));
    int si = $clog2(track_slots_of(hash_index));
    logic [15:0] conn_mask = 16'((32'd1 << ci) - 1);
    logic [15:0] slot_mask = 16'((32'd1 << si) - 1);

    if (hash_controls[hash_index] != {expect_hs.valid, expect_hs.tcp, expect_hs.active}) begin
      fail($sformatf(
           "hash %0d valid, tcp, active %b, expected %b%b%b",
           hash_index,
           hash_controls[hash_index],
           expect_hs.valid,
           expect_hs.tcp,
           expect_hs.active
           ));
    end else if (expect_hs.tcp) begin
      if (hash_fields[hash_index] != expect_hs.fields) begin
        fail($sformatf(
             "hash %0d fields differ:%s",
             hash_index,
             field_diff(
                 hash_fields[hash_index], expect_hs.fields
             )
             ));
      end
      if (hash_tag[hash_index] != expect_hs.tag ||
          hash_conn_index[hash_index] != (expect_hs.tag[15:0] & conn_mask) ||
          hash_signature[hash_index] != expect_hs.tag[29:16] ||
          hash_insert[hash_index] != (expect_hs.insert_slot & slot_mask) ||
          hash_lookup[hash_index] != (expect_hs.lookup_slot & slot_mask)) begin
        fail($sformatf(
             "hash %0d tag %h index %h signature %h slots %h %h, expected tag %h slots %h %h",
             hash_index,
             hash_tag[hash_index],
             hash_conn_index[hash_index],
             hash_signature[hash_index],
             hash_insert[hash_index],
             hash_lookup[hash_index],
             expect_hs.tag,
             expect_hs.insert_slot & slot_mask,
             expect_hs.lookup_slot & slot_mask
             ));
      end
      hash_checked[hash_index]++;
    end else if (expect_hs.valid) begin
      if (hash_fields[hash_index][131:0] != expect_hs.fields[131:0]) begin
        fail($sformatf("hash %0d time or bounds of a record wrong", hash_index));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    draw_columns();
    for (int k = 0; k < int'(KIND_COUNT); k++) kind_made[k] = 0;
    for (int i = 0; i < POOL; i++) pool[i] = random_connection();
    new_record(last_data, last_user);

    phase                = PH_START;
    phase_cycle          = 0;
    cycle                = 0;
    errors               = 0;
    checking             = 1'b0;
    rst_n                = 1'b0;
    rec_valid            = 1'b0;
    rec_data             = '0;
    rec_user             = '0;
    init_done            = 1'b0;
    ctl_enable           = 1'b0;
    ctl_idle_bound       = '0;
    ctl_sample_bound     = '0;
    reset_left           = 4;
    init_left            = INIT_CYCLES;
    hold_init            = 1'b0;
    rst_n_prev           = 1'b0;
    init_done_prev       = 1'b0;
    clock_counter        = '0;
    accepted             = 0;
    full_rate_cycles     = 0;
    full_rate_accepted   = 0;
    tcp_checked          = 0;
    other_checked        = 0;
    resets               = 0;
    after_reset_accesses = 0;
    after_init_accesses  = 0;
    equal_endpoints      = 0;
    v4_reversed          = 0;
    v6_reversed          = 0;
    for (int i = 0; i < HASHES; i++) hash_checked[i] = 0;
    set_knobs(PH_START);
  end

  initial forever @(posedge clk) cycle_step();

  task automatic cycle_step();
    bit        push;
    bit        next_rst_n;
    bit        next_init_done;
    accepted_t captured;

    // -------------------------------------------------------------------------
    // Port and outputs of the cycle that ends
    // -------------------------------------------------------------------------
    push = rec_valid && rec_ready;
    if (rec_ready != (rst_n && init_done)) begin
      fail($sformatf("tready %b with rst_n %b and init_done %b", rec_ready, rst_n, init_done));
    end
    if (checking) begin
      check_ingress();
      for (int i = 0; i < HASHES; i++) check_hash(i);
    end
    if (push) begin
      accepted++;
      after_reset_accesses += int'(!rst_n_prev);
      after_init_accesses += int'(rst_n_prev && !init_done_prev);
    end
    if (phase == PH_FULL_RATE) begin
      full_rate_cycles++;
      full_rate_accepted += int'(push);
    end

    // -------------------------------------------------------------------------
    // Reference pipeline
    // -------------------------------------------------------------------------
    captured = '{
        valid: push,
        data: rec_data,
        user: rec_user,
        time_stamp: clock_counter,
        enable: ctl_enable,
        idle_bound: ctl_idle_bound,
        sample_bound: ctl_sample_bound
    };
    if (!rst_n) begin
      at_in0.valid     = 1'b0;
      expect_in.valid  = 1'b0;
      expect_in.tcp    = 1'b0;
      expect_in.active = 1'b0;
      expect_hs.valid  = 1'b0;
      expect_hs.tcp    = 1'b0;
      expect_hs.active = 1'b0;
      clock_counter    = '0;
      checking         = 1'b1;
    end else begin
      expect_hs = expect_in.tcp ? hash_ref(expect_in) : expect_in;
      expect_in = ingress_ref(at_in0);
      at_in0    = captured;
      clock_counter++;
    end
    rst_n_prev     = rst_n;
    init_done_prev = init_done;

    // -------------------------------------------------------------------------
    // Phase sequencing
    // -------------------------------------------------------------------------
    cycle++;
    phase_cycle++;
    if (phase_cycle >= phase_length(phase)) begin
      if (phase == PH_DRAIN) finish_test();
      phase       = phase_t'(int'(phase) + 1);
      phase_cycle = 0;
      set_knobs(phase);
    end

    // -------------------------------------------------------------------------
    // Reset and initialization
    // -------------------------------------------------------------------------
    // Half of the resets keep init_done high, so that the first cycle after
    // them already takes a record. The others restart initialization.
    if (reset_left == 0 && int'($urandom_range(999)) < reset_permille) begin
      reset_left = int'($urandom_range(3, 1));
      hold_init  = $urandom_range(1) == 1 && init_done;
      init_left  = hold_init ? 0 : int'($urandom_range(60, 1));
      resets++;
    end
    next_rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;

    next_init_done = init_done;
    if (!next_rst_n) begin
      next_init_done = hold_init;
    end else if (init_left > 0) begin
      init_left--;
      next_init_done = 1'b0;
    end else if (!init_done) begin
      next_init_done = 1'b1;
    end else if (int'($urandom_range(99)) < gap_percent) begin
      init_left      = int'($urandom_range(40, 1));
      next_init_done = 1'b0;
    end
    rst_n            <= next_rst_n;
    init_done        <= next_init_done;

    // -------------------------------------------------------------------------
    // Control values change in every cycle
    // -------------------------------------------------------------------------
    ctl_enable       <= $urandom_range(3) != 0;
    ctl_idle_bound   <= {10'($urandom), $urandom};
    ctl_sample_bound <= {10'($urandom), $urandom};

    // -------------------------------------------------------------------------
    // Record source
    // -------------------------------------------------------------------------
    // A held record stays until its handshake. Between records, and during
    // reset, the bus carries junk.
    if (!rec_valid || push || !rst_n || !next_rst_n) begin
      logic [ REC_W-1:0] data;
      logic [USER_W-1:0] user;
      bit                offer;
      offer = int'($urandom_range(99)) < rec_percent;
      // a record waits at the end of every reset and initialization
      if (phase != PH_DRAIN && (!next_rst_n || next_init_done != init_done)) offer = 1'b1;
      if (offer) begin
        new_record(data, user);
      end else begin
        data = {random_128(), random_128(), random_128()};
        user = {$urandom, $urandom, $urandom};
      end
      rec_valid <= offer;
      rec_data  <= data;
      rec_user  <= user;
    end
  endtask

  task automatic finish_test();
    $display("records %0d accepted, %0d TCP and %0d others checked at the ingress", accepted,
             tcp_checked, other_checked);
    $display("TCP records checked at each hash: %0d %0d %0d", hash_checked[0], hash_checked[1],
             hash_checked[2]);
    $display("full rate: %0d records in %0d cycles", full_rate_accepted, full_rate_cycles);
    $display("resets %0d, first-cycle records after reset %0d and after initialization %0d",
             resets, after_reset_accesses, after_init_accesses);
    $display("equal endpoints %0d, reversed IPv4 %0d and IPv6 %0d", equal_endpoints, v4_reversed,
             v6_reversed);
    for (int k = 0; k < int'(KIND_COUNT); k++) begin
      if (kind_made[k] < MIN_KIND_RECORDS)
        fail($sformatf("endpoint pattern %0d made %0d times", k, kind_made[k]));
    end

    if (full_rate_accepted != full_rate_cycles) fail("a record was refused at full rate");
    if (tcp_checked < MIN_TCP_RECORDS) fail("too few TCP records checked at the ingress");
    if (other_checked < MIN_OTHER_RECORDS) fail("too few other records checked");
    for (int i = 0; i < HASHES; i++) begin
      if (hash_checked[i] < MIN_TCP_RECORDS)
        fail($sformatf("too few records checked at hash %0d", i));
    end
    if (resets < MIN_RESETS) fail("too few resets");
    if (after_reset_accesses < MIN_FIRST_ACCESSES) fail("too few records right after reset");
    if (after_init_accesses < MIN_FIRST_ACCESSES)
      fail("too few records right after initialization");
    if (equal_endpoints < MIN_KIND_RECORDS || v4_reversed < MIN_KIND_RECORDS ||
        v6_reversed < MIN_KIND_RECORDS) begin
      fail("too few equal or reversed endpoints checked");
    end
    if (errors != 0) $fatal(1, "FAIL with %0d errors", errors);
    $display("PASS");
    $finish;
  endtask

endmodule
