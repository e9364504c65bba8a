// =============================================================================
// tb_sre_ingress.sv : unit testbench for the ingress and hash stages
// =============================================================================
module tb_sre_ingress;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int REC_W = 384;
  localparam int QRY_W = 144;
  localparam int KEY_W = 128;
  localparam int COLUMNS = 76;
  localparam int MATRIX_W = COLUMNS * KEY_W;
  localparam int MATRIX_WORDS = MATRIX_W / 32;
  localparam int INDEX_W = 9;
  localparam int CREDITS = 4;
  localparam int RESPONSE_LATENCY = 10;
  localparam int INIT_CYCLES = 30;
  localparam int WINDOW = 16;
  localparam int WARMUP = 40;

  typedef enum int {
    PH_START,
    PH_RECORDS_ONLY,
    PH_SATURATED,
    PH_RANDOM,
    PH_RSP_STALLED,
    PH_SWAPS_SATURATED,
    PH_RESET_INIT,
    PH_RESET_HELD,
    PH_DRAIN,
    PH_END
  } phase_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic               clk;
  logic               rst_n;

  logic               rec_valid;
  logic               rec_ready;
  logic [  REC_W-1:0] rec_data;
  logic               qry_valid;
  logic               qry_ready;
  logic [  QRY_W-1:0] qry_data;

  logic               init_done;
  logic               stamp_bank;
  logic [        1:0] stamp_key_mode;
  logic               stamp_count_mode;
  logic [        2:0] stamp_lambda_log2;
  logic               rsp_credit_return;
  logic               matrix_load;
  logic               matrix_write;
  logic [INDEX_W-1:0] matrix_write_index;
  logic [       31:0] matrix_write_data;
  logic [INDEX_W-1:0] matrix_read_index;
  logic [       31:0] matrix_read_data;

  logic               op_valid;
  logic               op_query;
  logic               op_bank;
  logic [  KEY_W-1:0] op_key;
  logic               op_count_mode;
  logic [        2:0] op_lambda_log2;
  logic [       15:0] op_increment;
  logic [       10:0] op_units;
  logic [       15:0] op_tag;
  logic               stat_record;
  logic               stat_filtered;
  logic               stat_query;
  logic               stat_bank;
  logic [       15:0] stat_length;

  logic               hs_valid;
  logic               hs_query;
  logic               hs_bank;
  logic [  KEY_W-1:0] hs_key;
  logic               hs_count_mode;
  logic [        2:0] hs_lambda_log2;
  logic [       15:0] hs_increment;
  logic [       10:0] hs_units;
  logic [       15:0] hs_tag;
  logic [       43:0] hs_heavy_index;
  logic [       31:0] hs_light_index;

  sre_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_rec_tvalid(rec_valid),
      .s_axis_rec_tready(rec_ready),
      .s_axis_rec_tdata (rec_data),
      .s_axis_qry_tvalid(qry_valid),
      .s_axis_qry_tready(qry_ready),
      .s_axis_qry_tdata (qry_data),
      .init_done        (init_done),
      .stamp_bank       (stamp_bank),
      .stamp_key_mode   (stamp_key_mode),
      .stamp_count_mode (stamp_count_mode),
      .stamp_lambda_log2(stamp_lambda_log2),
      .rsp_credit_return(rsp_credit_return),
      .op_valid         (op_valid),
      .op_query         (op_query),
      .op_bank          (op_bank),
      .op_key           (op_key),
      .op_count_mode    (op_count_mode),
      .op_lambda_log2   (op_lambda_log2),
      .op_increment     (op_increment),
      .op_units         (op_units),
      .op_tag           (op_tag),
      .stat_record      (stat_record),
      .stat_filtered    (stat_filtered),
      .stat_query       (stat_query),
      .stat_bank        (stat_bank),
      .stat_length      (stat_length)
  );

  sre_hash u_hash (
      .clk               (clk),
      .rst_n             (rst_n),
      .matrix_write      (matrix_write),
      .matrix_write_index(matrix_write_index),
      .matrix_write_data (matrix_write_data),
      .matrix_read_index (matrix_read_index),
      .matrix_read_data  (matrix_read_data),
      .matrix_load       (matrix_load),
      .op_valid          (op_valid),
      .op_query          (op_query),
      .op_bank           (op_bank),
      .op_key            (op_key),
      .op_count_mode     (op_count_mode),
      .op_lambda_log2    (op_lambda_log2),
      .op_increment      (op_increment),
      .op_units          (op_units),
      .op_tag            (op_tag),
      .hs_valid          (hs_valid),
      .hs_query          (hs_query),
      .hs_bank           (hs_bank),
      .hs_key            (hs_key),
      .hs_count_mode     (hs_count_mode),
      .hs_lambda_log2    (hs_lambda_log2),
      .hs_increment      (hs_increment),
      .hs_units          (hs_units),
      .hs_tag            (hs_tag),
      .hs_heavy_index    (hs_heavy_index),
      .hs_light_index    (hs_light_index)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference of the specification
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [1:0]          key_mode;
    logic                count_mode;
    logic [2:0]          lambda_log2;
    logic [MATRIX_W-1:0] matrix;
  } config_t;

  typedef struct {
    logic             query;
    logic [REC_W-1:0] beat;
    int               epoch;
  } item_t;

  typedef struct {
    logic             query;
    logic             bank;
    logic [KEY_W-1:0] key;
    logic             count_mode;
    logic [2:0]       lambda_log2;
    logic [15:0]      increment;
    logic [10:0]      light_units;
    logic [15:0]      tag;
    logic [43:0]      heavy_index;
    logic [31:0]      light_index;
  } op_t;

  // Key and filter of the Sunrise-ES Interface Specification, section 3.1,
  // written from its table.
  function automatic void record_key(input logic [315:0] beat, input logic [1:0] mode,
                                     output logic [KEY_W-1:0] key, output logic counted,
                                     output logic [15:0] length);
    logic [127:0] src = beat[127:0];
    logic [127:0] dst = beat[255:128];
    logic [ 15:0] sport = beat[271:256];
    logic [ 15:0] dport = beat[287:272];
    logic [  7:0] proto = beat[295:288];
    int           version = int'(beat[315:312]);
    length = beat[311:296];
    case (mode)
      2'd0: begin
        key     = {24'h0, proto, dport, sport, dst[31:0], src[31:0]};
        counted = version == 4;
      end
      2'd1: begin
        key     = {dst[127:64], src[127:64]};
        counted = version == 6;
      end
      2'd2: begin
        key     = version == 6 ? src : {80'h0, 16'hFFFF, src[31:0]};
        counted = version == 4 || version == 6;
      end
      default: begin
        key     = version == 6 ? dst : {80'h0, 16'hFFFF, dst[31:0]};
        counted = version == 4 || version == 6;
      end
    endcase
  endfunction

  // Bit j of an index is the parity of key AND column (Sunrise-ES Interface
  // Specification, section 7).
  function automatic logic [75:0] h3_bits(input logic [KEY_W-1:0] key,
                                          input logic [MATRIX_W-1:0] matrix);
    logic [75:0] bits;
    for (int c = 0; c < COLUMNS; c++) begin
      logic [KEY_W-1:0] column = matrix[KEY_W*c+:KEY_W];
      bits[c] = 1'b0;
      for (int b = 0; b < KEY_W; b++) bits[c] ^= key[b] & column[b];
    end
    return bits;
  endfunction

  function automatic logic [REC_W-1:0] random_beat();
    logic [REC_W-1:0] beat;
    for (int w = 0; w < REC_W / 32; w++) beat[32*w+:32] = $urandom;
    return beat;
  endfunction

  function automatic logic [REC_W-1:0] new_record();
    logic [REC_W-1:0] beat = random_beat();
    int               pick = int'($urandom_range(99));
    logic [      3:0] version;
    logic [     15:0] length;
    if (pick < 45) version = 4'd4;
    else if (pick < 90) version = 4'd6;
    else begin
      version = 4'($urandom_range(15));
      if (version == 4'd4 || version == 4'd6) version = 4'd0;
    end
    pick = int'($urandom_range(99));
    if (pick < 5) length = 16'd0;
    else if (pick < 10) length = 16'hFFFF;
    else if (pick < 15) length = 16'd64;
    else if (pick < 20) length = 16'd65;
    else if (pick < 50) length = 16'($urandom_range(1, 127));
    else length = 16'($urandom);
    beat[315:312] = version;
    beat[311:296] = length;
    return beat;
  endfunction

  function automatic logic [MATRIX_W-1:0] random_matrix();
    logic [MATRIX_W-1:0] matrix;
    for (int w = 0; w < MATRIX_WORDS; w++) matrix[32*w+:32] = $urandom;
    return matrix;
  endfunction

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  phase_t                   phase;
  int unsigned              phase_cycle;
  int unsigned              cycle;
  int unsigned              errors;

  // knobs of the current phase
  int                       rec_percent;
  int                       qry_percent;
  int                       rsp_percent;
  int                       swap_gap_min;
  int                       swap_gap_max;
  bit                       measure;

  // epoch manager model
  config_t                  epoch_config             [$];
  config_t                  shadow;
  config_t                  shadow_target;
  bit                       shadow_armed;
  int                       word_queue               [$];
  int                       epoch_now;
  int                       epoch_prev;
  int                       swap_countdown;
  bit                       wrote_last_step;
  int                       init_countdown;
  bit                       hold_init;
  bit                       init_done_prev;
  bit                       rst_n_prev;
  int unsigned              first_accesses;

  // scoreboard
  item_t                    accepted_q               [$];
  op_t                      hs_expect_q              [$];
  int                       response_due_q           [$];
  int                       last_op_epoch;
  int unsigned              tag_sequence;

  // measurements of the current phase
  int unsigned              meas_cycles;
  int unsigned              meas_records;
  int unsigned              meas_queries;
  int unsigned              meas_min_window;
  bit          [WINDOW-1:0] rec_window;
  int unsigned              window_fill;

  // totals
  int unsigned              total_records;
  int unsigned              total_queries;
  int unsigned              total_filtered;
  int unsigned              total_swaps;
  int unsigned              total_loads_with_op;
  int unsigned              total_matrix_writes;
  int unsigned              total_reads_checked;
  int unsigned              total_reads_forwarded;
  int unsigned              total_writes_before_load;

  // matrix read-back expected two cycles after the read index is driven
  bit                       read_pending             [2];
  logic        [      31:0] read_expected            [2];
  int                       read_word                [2];

  task automatic fail(input string message);
    errors++;
    $display("%0d: ERROR %s", cycle, message);
    if (errors >= 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic config_t reset_config();
    config_t cfg;
    cfg.key_mode    = 2'd0;
    cfg.count_mode  = 1'b0;
    cfg.lambda_log2 = 3'd3;
    for (int w = 0; w < MATRIX_WORDS; w++) cfg.matrix[32*w+:32] = 32'h0;
    return cfg;
  endfunction

  function automatic config_t random_config();
    config_t cfg;
    cfg.key_mode    = 2'($urandom_range(3));
    cfg.count_mode  = 1'($urandom_range(1));
    cfg.lambda_log2 = 3'($urandom_range(1, 5));
    cfg.matrix      = random_matrix();
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Phase schedule
  // ---------------------------------------------------------------------------
  function automatic int phase_length(input phase_t p);
    case (p)
      PH_START:           return 60;
      PH_RECORDS_ONLY:    return 3000;
      PH_SATURATED:       return 100000;
      PH_RANDOM:          return 60000;
      PH_RSP_STALLED:     return 10000;
      PH_SWAPS_SATURATED: return 30000;
      PH_RESET_INIT:      return 2000;
      PH_RESET_HELD:      return 2000;
      PH_DRAIN:           return 100;
      default:            return 0;
    endcase
  endfunction

  function automatic string phase_name(input phase_t p);
    case (p)
      PH_START:           return "start";
      PH_RECORDS_ONLY:    return "records only";
      PH_SATURATED:       return "both ports saturated";
      PH_RANDOM:          return "random gaps, swaps";
      PH_RSP_STALLED:     return "responses stalled";
      PH_SWAPS_SATURATED: return "saturated, swaps";
      PH_RESET_INIT:      return "reset, re-init";
      PH_RESET_HELD:      return "reset, init held";
      PH_DRAIN:           return "drain";
      default:            return "end";
    endcase
  endfunction

  task automatic set_knobs(input phase_t p);
    rec_percent  = 100;
    qry_percent  = 0;
    rsp_percent  = 100;
    swap_gap_min = 0;
    swap_gap_max = 0;
    measure      = 1'b0;
    case (p)
      PH_START: begin
        qry_percent = 100;
      end
      PH_RECORDS_ONLY: begin
        measure = 1'b1;
      end
      PH_SATURATED: begin
        qry_percent = 100;
        measure     = 1'b1;
      end
      PH_RANDOM: begin
        rec_percent  = 70;
        qry_percent  = 40;
        rsp_percent  = 50;
        swap_gap_min = 8;
        swap_gap_max = 300;
      end
      PH_RSP_STALLED: begin
        qry_percent = 100;
        rsp_percent = 0;
        measure     = 1'b1;
      end
      PH_SWAPS_SATURATED: begin
        qry_percent  = 100;
        swap_gap_min = 8;
        swap_gap_max = 64;
        measure      = 1'b1;
      end
      PH_RESET_INIT, PH_RESET_HELD: begin
        rec_percent  = 90;
        qry_percent  = 100;
        rsp_percent  = 80;
        swap_gap_min = 8;
        swap_gap_max = 100;
      end
      default: begin
        rec_percent = 0;
      end
    endcase
  endtask

  task automatic report_phase(input phase_t p);
    real rate;
    if (!measure || meas_cycles == 0) return;
    rate = real'(meas_records) / real'(meas_cycles);
    $display("phase %-22s cycles %7d records %7d queries %6d record rate %.5f min per 16 %0d",
             phase_name(p), meas_cycles, meas_records, meas_queries, rate, meas_min_window);
    case (p)
      PH_RECORDS_ONLY: begin
        if (meas_records != meas_cycles) fail("records not accepted in every cycle");
      end
      PH_SATURATED, PH_SWAPS_SATURATED: begin
        if (meas_min_window < 15) fail("fewer than 15 records in a 16-cycle window");
        if (meas_records * 16 < meas_cycles * 15 - 16) fail("record rate below 15 of 16");
        if (meas_queries * 16 + 16 < meas_cycles) fail("queries not accepted every 16 cycles");
      end
      PH_RSP_STALLED: begin
        if (meas_queries > CREDITS) fail("queries accepted beyond the credits");
        if (meas_records + CREDITS < meas_cycles) fail("stalled responses blocked records");
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    phase                    = PH_START;
    phase_cycle              = 0;
    cycle                    = 0;
    errors                   = 0;
    rst_n                    = 1'b0;
    rec_valid                = 1'b0;
    rec_data                 = '0;
    qry_valid                = 1'b0;
    qry_data                 = '0;
    init_done                = 1'b0;
    stamp_bank               = 1'b0;
    stamp_key_mode           = 2'd0;
    stamp_count_mode         = 1'b0;
    stamp_lambda_log2        = 3'd3;
    rsp_credit_return        = 1'b0;
    matrix_load              = 1'b0;
    matrix_write             = 1'b0;
    matrix_write_index       = '0;
    matrix_write_data        = '0;
    matrix_read_index        = '0;
    shadow                   = reset_config();
    shadow_target            = shadow;
    shadow_armed             = 1'b0;
    read_pending             = '{1'b0, 1'b0};
    wrote_last_step          = 1'b0;
    hold_init                = 1'b0;
    total_records            = 0;
    total_queries            = 0;
    total_filtered           = 0;
    total_swaps              = 0;
    total_loads_with_op      = 0;
    total_matrix_writes      = 0;
    total_reads_checked      = 0;
    total_reads_forwarded    = 0;
    total_writes_before_load = 0;
    first_accesses           = 0;
    init_done_prev           = 1'b0;
    rst_n_prev               = 1'b0;
    tag_sequence             = 0;
    set_knobs(PH_START);
  end

  initial forever @(posedge clk) cycle_step();

  task automatic cycle_step();
    bit    rec_push;
    bit    qry_push;
    bit    next_rst_n;
    bit    committing;
    bit    loading;
    item_t item;
    op_t   expect_op;

    // -------------------------------------------------------------------------
    // Reset of the model
    // -------------------------------------------------------------------------
    if (!rst_n) begin
      if (rec_ready || qry_ready) fail("ready during reset");
      accepted_q.delete();
      hs_expect_q.delete();
      response_due_q.delete();
      epoch_config.delete();
      epoch_config.push_back(reset_config());
      epoch_now      = 0;
      epoch_prev     = 0;
      last_op_epoch  = 0;
      swap_countdown = 0;
      init_countdown = INIT_CYCLES;
      shadow_armed   = 1'b0;
    end else begin
      rec_push = rec_valid && rec_ready;
      qry_push = qry_valid && qry_ready;
      if ((rec_ready || qry_ready) && !init_done) fail("ready before initialization");
      if (init_done && (!init_done_prev || !rst_n_prev) &&
          ((rec_valid && !rec_ready) || (qry_valid && !qry_ready))) begin
        fail("beat refused in the first cycle after reset or initialization");
      end
      first_accesses += int'(init_done && (!init_done_prev || !rst_n_prev) && rec_push);

      // -----------------------------------------------------------------------
      // Operations leaving the ingress
      // -----------------------------------------------------------------------
      if (stat_record || stat_query) begin
        int e_op;
        int e_low;
        if (accepted_q.size() == 0) begin
          fail("operation without a handshake");
        end else begin
          item  = accepted_q.pop_front();
          e_low = item.epoch > last_op_epoch ? item.epoch : last_op_epoch;
          e_op  = -1;
          for (int e = e_low; e <= epoch_prev; e++) begin
            if (1'(e) == stat_bank) begin
              if (e_op < 0) e_op = e;
              else fail("epoch of an operation is ambiguous");
            end
          end
          if (e_op < 0) begin
            fail($sformatf("stamp bank %0d outside epochs %0d to %0d", stat_bank, e_low, epoch_prev
                 ));
          end else begin
            config_t cfg;
            cfg                   = epoch_config[e_op];
            last_op_epoch         = e_op;
            expect_op.query       = item.query;
            expect_op.bank        = stat_bank;
            expect_op.count_mode  = cfg.count_mode;
            expect_op.lambda_log2 = cfg.lambda_log2;
            expect_op.tag         = item.beat[143:128];
            if (item.query) begin
              expect_op.key         = item.beat[127:0];
              expect_op.increment   = op_increment;
              expect_op.light_units = op_units;
              if (!stat_query || stat_record) fail("record issued in the place of a query");
              if (!op_valid || !op_query) fail("query missing on the operation bus");
              response_due_q.push_back(int'(cycle) + RESPONSE_LATENCY);
            end else begin
              logic        counted;
              logic [15:0] length;
              record_key(item.beat[315:0], cfg.key_mode, expect_op.key, counted, length);
              expect_op.increment   = cfg.count_mode ? length : 16'd1;
              expect_op.light_units = cfg.count_mode ? 11'((int'(length) + 63) / 64) : 11'd1;
              if (!stat_record || stat_query) fail("query issued in the place of a record");
              if (stat_filtered == counted) fail("record filter wrong");
              if (op_valid != counted) fail("filtered record on the operation bus");
              if (stat_length != (counted ? length : 16'd0)) fail("stat_length wrong");
              total_filtered += int'(!counted);
            end
            if (op_valid) begin
              logic [75:0] bits;
              bits = h3_bits(expect_op.key, cfg.matrix);
              expect_op.heavy_index = bits[43:0];
              expect_op.light_index = bits[75:44];
              if (op_query != expect_op.query || op_bank != expect_op.bank ||
                  op_key != expect_op.key || op_count_mode != expect_op.count_mode ||
                  op_lambda_log2 != expect_op.lambda_log2 ||
                  op_increment != expect_op.increment || op_units != expect_op.light_units ||
                  (item.query && op_tag != expect_op.tag)) begin
                fail($sformatf("operation mismatch: key %h expected %h", op_key, expect_op.key));
              end
              hs_expect_q.push_back(expect_op);
            end
          end
        end
      end else if (op_valid) begin
        fail("op_valid without a statistics pulse");
      end

      // -----------------------------------------------------------------------
      // Hash stage
      // -----------------------------------------------------------------------
      if (hs_valid) begin
        if (hs_expect_q.size() == 0) begin
          fail("hs_valid without an operation");
        end else begin
          expect_op = hs_expect_q.pop_front();
          if (hs_query != expect_op.query || hs_bank != expect_op.bank ||
              hs_key != expect_op.key || hs_count_mode != expect_op.count_mode ||
              hs_lambda_log2 != expect_op.lambda_log2 ||
              hs_increment != expect_op.increment || hs_units != expect_op.light_units ||
              (expect_op.query && hs_tag != expect_op.tag)) begin
            fail("hash stage fields mismatch");
          end
          if (hs_heavy_index != expect_op.heavy_index || hs_light_index != expect_op.light_index) begin
            fail($sformatf(
                 "indices %h %h expected %h %h",
                 hs_heavy_index,
                 hs_light_index,
                 expect_op.heavy_index,
                 expect_op.light_index
                 ));
          end
        end
      end
      if (hs_expect_q.size() > 1) fail("hash stage late");
      if (matrix_load && op_valid) total_loads_with_op++;

      // -----------------------------------------------------------------------
      // Matrix read-back
      // -----------------------------------------------------------------------
      if (read_pending[1]) begin
        total_reads_checked++;
        if (matrix_read_data !== read_expected[1]) begin
          fail($sformatf(
               "matrix word %0d read back %h, expected %h",
               read_word[1],
               matrix_read_data,
               read_expected[1]
               ));
        end
      end

      // -----------------------------------------------------------------------
      // Handshakes
      // -----------------------------------------------------------------------
      if (rec_push) begin
        accepted_q.push_back('{query: 1'b0, beat: rec_data, epoch: epoch_now});
        total_records++;
      end
      if (qry_push) begin
        accepted_q.push_back('{query: 1'b1, beat: {240'h0, qry_data}, epoch: epoch_now});
        total_queries++;
      end

      // -----------------------------------------------------------------------
      // Measurements
      // -----------------------------------------------------------------------
      if (measure && phase_cycle >= WARMUP) begin
        meas_cycles++;
        meas_records += int'(rec_push);
        meas_queries += int'(qry_push);
        rec_window = {rec_window[WINDOW-2:0], rec_push};
        if (window_fill < WINDOW) window_fill++;
        if (window_fill == WINDOW && $countones(rec_window) < meas_min_window) begin
          meas_min_window = $countones(rec_window);
        end
      end
    end

    init_done_prev = init_done;
    rst_n_prev     = rst_n;

    // -------------------------------------------------------------------------
    // Phase sequencing
    // -------------------------------------------------------------------------
    cycle++;
    phase_cycle++;
    if (phase_cycle >= phase_length(phase)) begin
      report_phase(phase);
      if (phase == PH_DRAIN) begin
        if (accepted_q.size() != 0 || hs_expect_q.size() != 0) fail("operations left after drain");
        $display("records %0d (filtered %0d), queries %0d, swaps %0d, loads with an operation %0d",
                 total_records, total_filtered, total_queries, total_swaps, total_loads_with_op);
        $display("accesses in the first ready cycle after reset or initialization %0d",
                 first_accesses);
        if (first_accesses < 3) fail("first-cycle accesses not exercised");
        $display("matrix writes %0d, reads checked %0d (%0d of a word written in their cycle)",
                 total_matrix_writes, total_reads_checked, total_reads_forwarded);
        $display("armed commits right after a matrix write %0d", total_writes_before_load);
        if (total_loads_with_op == 0) fail("no matrix load met an operation");
        if (total_reads_forwarded == 0) fail("no read met a write of its word");
        if (total_writes_before_load == 0) fail("no matrix write in the cycle before a load");
        if (total_reads_checked < 100000) fail("too few matrix reads checked");
        if (errors != 0) $fatal(1, "FAIL with %0d errors", errors);
        $display("PASS");
        $finish;
      end
      phase       = phase_t'(int'(phase) + 1);
      phase_cycle = 0;
      set_knobs(phase);
      meas_cycles     = 0;
      meas_records    = 0;
      meas_queries    = 0;
      meas_min_window = WINDOW;
      window_fill     = 0;
      rec_window      = '0;
    end

    // reset pulses in the reset phases: one cycle with a fresh initialization,
    // and three cycles with init_done held high so that the first cycle after
    // reset already accepts beats
    next_rst_n = 1'b1;
    if (phase == PH_START && phase_cycle < 4) next_rst_n = 1'b0;
    if (phase == PH_RESET_INIT && phase_cycle == 500) next_rst_n = 1'b0;
    if (phase == PH_RESET_HELD && phase_cycle >= 500 && phase_cycle < 503) next_rst_n = 1'b0;
    hold_init = (phase == PH_RESET_HELD);
    rst_n <= next_rst_n;

    // -------------------------------------------------------------------------
    // Epoch manager model
    // -------------------------------------------------------------------------
    epoch_prev = epoch_now;
    committing = 1'b0;
    loading = 1'b0;
    matrix_load <= 1'b0;
    if (!next_rst_n) begin
      init_done         <= hold_init ? init_done : 1'b0;
      stamp_bank        <= 1'b0;
      stamp_key_mode    <= 2'd0;
      stamp_count_mode  <= 1'b0;
      stamp_lambda_log2 <= 3'd3;
      shadow        = reset_config();
      shadow_target = shadow;
      shadow_armed  = 1'b0;
      word_queue.delete();
    end else if (rst_n) begin
      if (init_countdown > 0) init_countdown--;
      init_done <= hold_init || init_countdown == 0;
      if (swap_gap_max != 0 && init_done) begin
        if (swap_countdown == 0) begin
          swap_countdown = int'($urandom_range(swap_gap_max, swap_gap_min));
        end else begin
          swap_countdown--;
          committing = swap_countdown == 0;
        end
      end
      if (committing) begin
        config_t cfg;
        cfg = shadow_armed ? shadow : epoch_config[epoch_now];
        epoch_config.push_back(cfg);
        epoch_now++;
        total_swaps++;
        stamp_bank        <= 1'(epoch_now);
        stamp_key_mode    <= cfg.key_mode;
        stamp_count_mode  <= cfg.count_mode;
        stamp_lambda_log2 <= cfg.lambda_log2;
        matrix_load       <= shadow_armed;
        if (shadow_armed && wrote_last_step) total_writes_before_load++;
        loading = shadow_armed;
        shadow_armed = 1'b0;
      end
    end

    // -------------------------------------------------------------------------
    // Matrix port
    // -------------------------------------------------------------------------
    // A new set is written one word a cycle in random order and armed when
    // its last word is written. A word is also rewritten in the cycle before
    // an armed commit, when the load must still see it. A write is never
    // driven into the cycle of a load.
    matrix_write <= 1'b0;
    read_pending[1] = read_pending[0];
    read_expected[1] = read_expected[0];
    read_word[1] = read_word[0];
    read_pending[0] = 1'b0;
    wrote_last_step = 1'b0;
    if (next_rst_n && rst_n) begin
      int write_word;
      int read_index;
      write_word = -1;
      if (word_queue.size() == 0 && !shadow_armed) begin
        shadow_target = random_config();
        shadow.key_mode = shadow_target.key_mode;
        shadow.count_mode = shadow_target.count_mode;
        shadow.lambda_log2 = shadow_target.lambda_log2;
        for (int w = 0; w < MATRIX_WORDS; w++) word_queue.push_back(w);
        word_queue.shuffle();
      end
      if (word_queue.size() != 0 && !loading && $urandom_range(3) != 0) begin
        write_word = word_queue.pop_front();
        shadow.matrix[32*write_word+:32] = shadow_target.matrix[32*write_word+:32];
        if (word_queue.size() == 0) shadow_armed = $urandom_range(3) != 0;
      end else if (shadow_armed && !committing && swap_countdown == 1 && $urandom_range(
              1
          ) == 0) begin
        write_word = int'($urandom_range(MATRIX_WORDS - 1));
        shadow.matrix[32*write_word+:32] = $urandom;
      end
      if (write_word >= 0) begin
        matrix_write       <= 1'b1;
        matrix_write_index <= INDEX_W'(write_word);
        matrix_write_data  <= shadow.matrix[32*write_word+:32];
        wrote_last_step = 1'b1;
        total_matrix_writes++;
      end

      read_index = (write_word >= 0 && $urandom_range(3) == 0) ? write_word :
          int'($urandom_range(MATRIX_WORDS - 1));
      if (read_index == write_word) total_reads_forwarded++;
      matrix_read_index <= INDEX_W'(read_index);
      read_pending[0]  = 1'b1;
      read_expected[0] = shadow.matrix[32*read_index+:32];
      read_word[0]     = read_index;
    end else begin
      read_pending[1] = 1'b0;
    end

    // -------------------------------------------------------------------------
    // Sources and response sink
    // -------------------------------------------------------------------------
    if (!next_rst_n) begin
      rec_valid <= 1'b0;
      qry_valid <= 1'b0;
    end else begin
      if (!rec_valid || rec_ready || !rst_n) begin
        if (int'($urandom_range(99)) < rec_percent) begin
          rec_valid <= 1'b1;
          rec_data  <= new_record();
        end else begin
          rec_valid <= 1'b0;
        end
      end
      if (!qry_valid || qry_ready || !rst_n) begin
        if (int'($urandom_range(99)) < qry_percent) begin
          qry_valid <= 1'b1;
          qry_data  <= {16'(tag_sequence), $urandom, $urandom, $urandom, $urandom};
          tag_sequence++;
        end else begin
          qry_valid <= 1'b0;
        end
      end
    end

    rsp_credit_return <= 1'b0;
    if (next_rst_n && rst_n && response_due_q.size() != 0) begin
      if (response_due_q[0] <= int'(cycle) && int'($urandom_range(99)) < rsp_percent) begin
        void'(response_due_q.pop_front());
        rsp_credit_return <= 1'b1;
      end
    end
  endtask

endmodule
