// =============================================================================
// sre_tcpm_track_checker.sv : tracker results, forwarding and init checks
// =============================================================================

`include "sre_tcpm_defs.vh"

module sre_tcpm_track_checker #(
    parameter  int TRACK_SLOTS = `SRE_TCPM_TRACK_SLOTS,
    localparam int IDX_W       = $clog2(TRACK_SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // record at the hash output
    input logic                         hs_active,
    input logic                         hs_dir,
    input logic [ `SRE_TCPM_HASH_W-1:0] hs_tag,
    input logic [            IDX_W-1:0] hs_insert_index,
    input logic [            IDX_W-1:0] hs_lookup_index,
    input logic [  `SRE_TCPM_SEQ_W-1:0] hs_end,
    input logic [  `SRE_TCPM_SEQ_W-1:0] hs_ack,
    input logic [`SRE_TCPM_STAMP_W-1:0] hs_time,
    input logic [`SRE_TCPM_BOUND_W-1:0] hs_sample_bound,

    // connection decision and results
    input logic                         cd_valid,
    input logic                         cd_insert,
    input logic                         cd_lookup,
    input logic                         cd_sample_ok,
    input logic                         kd_sample,
    input logic [`SRE_TCPM_STAMP_W-1:0] kd_rtt,
    input logic                         kd_collision,
    input logic                         track_init_done,

    // bank RAM ports, bank b at [b] and [W*b +: W]
    input logic [                   1:0] ram_rd_en,
    input logic [           2*IDX_W-1:0] ram_rd_addr,
    input logic [                   1:0] ram_wr_en,
    input logic [           2*IDX_W-1:0] ram_wr_addr,
    input logic [2*`SRE_TCPM_SLOT_W-1:0] ram_wr_data,

    // forwarding sources, window hits at KF and the record ahead at KD
    input logic [1:0] fwd_hit_young,
    input logic [1:0] fwd_hit_middle,
    input logic [1:0] fwd_hit_old,
    input logic [1:0] fwd_ahead_wrote
);

  localparam int BANKS = 2;
  localparam int SLOT_W = `SRE_TCPM_SLOT_W;
  localparam int STAMP_W = `SRE_TCPM_STAMP_W;
  localparam int TO_KD = `SRE_TCPM_HS_TO_CD;
  localparam int CYCLE_MAX = TRACK_SLOTS + 16;

  typedef struct packed {
    logic                         valid;
    logic [`SRE_TCPM_HASH_W-1:0]  tag;
    logic [`SRE_TCPM_SEQ_W-1:0]   seg_end;
    logic [`SRE_TCPM_STAMP_W-1:0] time_stamp;
  } slot_t;

  typedef struct packed {
    logic                         active;
    logic                         dir;
    logic [`SRE_TCPM_HASH_W-1:0]  tag;
    logic [IDX_W-1:0]             insert_index;
    logic [IDX_W-1:0]             lookup_index;
    logic [`SRE_TCPM_SEQ_W-1:0]   seg_end;
    logic [`SRE_TCPM_SEQ_W-1:0]   ack;
    logic [`SRE_TCPM_STAMP_W-1:0] time_stamp;
    logic [`SRE_TCPM_BOUND_W-1:0] bound;
  } rec_t;

  function automatic logic [SLOT_W-1:0] word_of(slot_t s);
    logic [SLOT_W-1:0] word;
    word                                           = '0;
    word[`SRE_TCPM_SLOT_VALID_BIT]                 = s.valid;
    word[`SRE_TCPM_SLOT_TAG_LSB+:`SRE_TCPM_HASH_W] = s.tag;
    word[`SRE_TCPM_SLOT_END_LSB+:`SRE_TCPM_SEQ_W]  = s.seg_end;
    word[`SRE_TCPM_SLOT_TIME_LSB+:STAMP_W]         = s.time_stamp;
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycles since reset and record history
  // ---------------------------------------------------------------------------
  // cycle is 0 in the first cycle with rst_n high, and hist[k] is the record
  // that was at the hash output k cycles ago
  int cycle;
  rec_t hist[1:TO_KD];
  rec_t rec_now;

  always_comb begin
    rec_now.active       = hs_active;
    rec_now.dir          = hs_dir;
    rec_now.tag          = hs_tag;
    rec_now.insert_index = hs_insert_index;
    rec_now.lookup_index = hs_lookup_index;
    rec_now.seg_end      = hs_end;
    rec_now.ack          = hs_ack;
    rec_now.time_stamp   = hs_time;
    rec_now.bound        = hs_sample_bound;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else if (cycle < CYCLE_MAX) begin
      cycle <= cycle + 1;
    end
    hist[1] <= rec_now;
    for (int k = 2; k <= TO_KD; k++) hist[k] <= hist[k-1];
  end

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  a_decision_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cd_insert || cd_lookup || cd_sample_ok) |-> cd_valid)
  else $error("sre_tcpm_track: cd_insert, cd_lookup or cd_sample_ok without cd_valid");

  a_decision_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cycle >= TO_KD |-> cd_valid == rec_kd.active)
  else $error("sre_tcpm_track: cd_valid is not the hs_active of %0d cycles before", TO_KD);

  a_active_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) hs_active |-> track_init_done)
  else $error("sre_tcpm_track: record before initialization ended");

  // The forwarded slot ages are constants, which holds only while active
  // records k cycles apart carry times k apart
  generate
    for (genvar k = 1; k <= TO_KD; k++) begin : g_time_step
      a_time_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          cycle >= k && hs_active && hist[k].active |->
          hs_time == hist[k].time_stamp + STAMP_W'(k))
      else
        $error("sre_tcpm_track: records %0d cycles apart are not %0d cycles apart in time", k, k);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  a_rtt_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !kd_sample |-> kd_rtt == '0)
  else $error("sre_tcpm_track: kd_rtt %0d without kd_sample", kd_rtt);

  a_sample_cause :
  assert property (@(posedge clk) disable iff (!rst_n) kd_sample |-> cycle >= 1 && $past(
      cd_valid && cd_lookup && cd_sample_ok
  ))
  else $error("sre_tcpm_track: kd_sample without cd_lookup and cd_sample_ok");

  a_collision_cause :
  assert property (@(posedge clk) disable iff (!rst_n) kd_collision |-> cycle >= 1 && $past(
      cd_valid && cd_insert
  ))
  else $error("sre_tcpm_track: kd_collision without cd_insert");

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------
  a_init_done_level :
  assert property (@(posedge clk) disable iff (!rst_n) track_init_done == (cycle >= TRACK_SLOTS))
  else $error("sre_tcpm_track: track_init_done is %b in cycle %0d", track_init_done, cycle);

  generate
    for (genvar b = 0; b < BANKS; b++) begin : g_init_checks
      a_init_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          cycle < TRACK_SLOTS |-> ram_wr_en[b] && !ram_rd_en[b] &&
          32'(ram_wr_addr[IDX_W*b+:IDX_W]) == cycle && ram_wr_data[SLOT_W*b+:SLOT_W] == '0)
      else
        $error("sre_tcpm_track: bank %0d access other than the init write in cycle %0d", b, cycle);

      a_read_issue :
      assert property (@(posedge clk) disable iff (!rst_n)
          cycle >= 1 |-> ram_rd_en[b] == hist[1].active && (!ram_rd_en[b] ||
          ram_rd_addr[IDX_W*b+:IDX_W] ==
          (hist[1].dir == 1'(b) ? hist[1].insert_index : hist[1].lookup_index)))
      else $error("sre_tcpm_track: bank %0d read does not follow the record at the hash output", b);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sequential mirror
  // ---------------------------------------------------------------------------
  // The mirror applies each record at KD to both banks one at a time, in
  // record order, so it holds what every later record must see whatever the
  // distance. It is cleared once per reset, because initialization ends
  // before the first record.
  slot_t               mirror          [BANKS][TRACK_SLOTS];
  bit                  mirror_cleared;

  rec_t                rec_kd;
  slot_t               lookup_slot;
  logic                insert_valid;
  logic  [STAMP_W-1:0] lookup_age;
  logic  [STAMP_W-1:0] insert_age;
  logic                lookup_live;
  logic                insert_live;
  logic                lookup_equal;
  logic                exp_match;
  logic                exp_sample;
  logic                exp_collision;
  logic                exp_stale;
  logic                exp_dead_insert;
  logic                exp_cleared;

  always_comb begin
    rec_kd          = hist[TO_KD];
    lookup_slot     = mirror[!rec_kd.dir][rec_kd.lookup_index];
    insert_valid    = mirror[rec_kd.dir][rec_kd.insert_index].valid;
    lookup_age      = rec_kd.time_stamp - lookup_slot.time_stamp;
    insert_age      = rec_kd.time_stamp - mirror[rec_kd.dir][rec_kd.insert_index].time_stamp;
    lookup_live     = lookup_slot.valid && ({1'b0, lookup_age} < rec_kd.bound);
    insert_live     = insert_valid && ({1'b0, insert_age} < rec_kd.bound);
    lookup_equal    = lookup_slot.tag == rec_kd.tag && lookup_slot.seg_end == rec_kd.ack;
    exp_match       = cd_valid && cd_lookup && lookup_live && lookup_equal;
    exp_sample      = exp_match && cd_sample_ok;
    exp_collision   = cd_valid && cd_insert && insert_live;
    exp_stale       = cd_valid && cd_lookup && lookup_slot.valid && lookup_equal && !lookup_live;
    exp_dead_insert = cd_valid && cd_insert && insert_valid && !insert_live;
    exp_cleared     = cd_valid && cd_lookup && !lookup_slot.valid;
  end

  logic               exp_sample_d1;
  logic [STAMP_W-1:0] exp_rtt_d1;
  logic               exp_collision_d1;
  logic [  BANKS-1:0] exp_write_d1;
  logic [  IDX_W-1:0] exp_addr_d1      [BANKS];
  logic [ SLOT_W-1:0] exp_data_d1      [BANKS];
  logic               checked_d1;

  always_ff @(posedge clk) begin
    slot_t inserted;
    inserted.valid      = 1'b1;
    inserted.tag        = rec_kd.tag;
    inserted.seg_end    = rec_kd.seg_end;
    inserted.time_stamp = rec_kd.time_stamp;

    if (!rst_n) begin
      if (!mirror_cleared) begin
        foreach (mirror[b, i]) mirror[b][i] <= '0;
      end
      mirror_cleared <= 1'b1;
      checked_d1     <= 1'b0;
    end else begin
      mirror_cleared <= 1'b0;
      checked_d1     <= cycle >= TO_KD;
      if (cycle >= TO_KD) begin
        if (exp_match) begin
          mirror[!rec_kd.dir][rec_kd.lookup_index] <= '0;
        end
        if (cd_valid && cd_insert) begin
          mirror[rec_kd.dir][rec_kd.insert_index] <= inserted;
        end
      end
    end

    exp_sample_d1    <= exp_sample;
    exp_rtt_d1       <= exp_sample ? lookup_age : '0;
    exp_collision_d1 <= exp_collision;
    for (int b = 0; b < BANKS; b++) begin
      if (rec_kd.dir == 1'(b)) begin
        exp_write_d1[b] <= cd_valid && cd_insert;
        exp_addr_d1[b]  <= rec_kd.insert_index;
        exp_data_d1[b]  <= word_of(inserted);
      end else begin
        exp_write_d1[b] <= exp_match;
        exp_addr_d1[b]  <= rec_kd.lookup_index;
        exp_data_d1[b]  <= '0;
      end
    end
  end

  a_sample_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_d1 |-> kd_sample == exp_sample_d1 && kd_rtt == exp_rtt_d1)
  else
    $error(
        "sre_tcpm_track: sample %b rtt %0d, sequential order gives %b rtt %0d",
        kd_sample,
        kd_rtt,
        exp_sample_d1,
        exp_rtt_d1
    );

  a_collision_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked_d1 |-> kd_collision == exp_collision_d1)
  else
    $error(
        "sre_tcpm_track: collision %b, sequential order gives %b", kd_collision, exp_collision_d1
    );

  generate
    for (genvar b = 0; b < BANKS; b++) begin : g_write_checks
      a_write_sequential :
      assert property (@(posedge clk) disable iff (!rst_n)
          checked_d1 && cycle >= TRACK_SLOTS |-> ram_wr_en[b] == exp_write_d1[b] &&
          (!ram_wr_en[b] || ram_wr_addr[IDX_W*b+:IDX_W] == exp_addr_d1[b] &&
           ram_wr_data[SLOT_W*b+:SLOT_W] == exp_data_d1[b]))
      else $error("sre_tcpm_track: bank %0d write differs from the sequential update", b);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // A match k cycles after its insert is served by the record ahead (k = 1),
  // by the write window (k = 2 to 4) or by the RAM
  c_match_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) kd_sample && kd_rtt == 41'd1);

  c_match_young :
  cover property (@(posedge clk) disable iff (!rst_n) kd_sample && kd_rtt == 41'd2);

  c_match_middle :
  cover property (@(posedge clk) disable iff (!rst_n) kd_sample && kd_rtt == 41'd3);

  c_match_old :
  cover property (@(posedge clk) disable iff (!rst_n) kd_sample && kd_rtt == 41'd4);

  c_match_ram :
  cover property (@(posedge clk) disable iff (!rst_n) kd_sample && kd_rtt > 41'd4);

  c_match_no_sample :
  cover property (@(posedge clk) disable iff (!rst_n) cycle >= TO_KD && exp_match && !cd_sample_ok);

  c_collision :
  cover property (@(posedge clk) disable iff (!rst_n) kd_collision);

  c_sample_and_collision :
  cover property (@(posedge clk) disable iff (!rst_n) kd_sample && kd_collision);

  c_age_out :
  cover property (@(posedge clk) disable iff (!rst_n) cycle >= TO_KD && exp_stale);

  c_insert_over_dead :
  cover property (@(posedge clk) disable iff (!rst_n) cycle >= TO_KD && exp_dead_insert);

  // A lookup that finds its slot freed by a recent match, from each source
  logic [BANKS-1:0] src_young;
  logic [BANKS-1:0] src_middle;
  logic [BANKS-1:0] src_old;

  always_ff @(posedge clk) begin
    src_young  <= fwd_hit_young;
    src_middle <= fwd_hit_middle & ~fwd_hit_young;
    src_old    <= fwd_hit_old & ~fwd_hit_middle & ~fwd_hit_young;
  end

  generate
    for (genvar b = 0; b < BANKS; b++) begin : g_freed_covers
      logic lookup_here;

      assign lookup_here = cycle >= TO_KD && exp_cleared && rec_kd.dir != 1'(b);

      c_freed_ahead :
      cover property (@(posedge clk) disable iff (!rst_n) lookup_here && fwd_ahead_wrote[b]);

      c_freed_young :
      cover property (@(posedge clk) disable iff (!rst_n)
          lookup_here && !fwd_ahead_wrote[b] && src_young[b]);

      c_freed_middle :
      cover property (@(posedge clk) disable iff (!rst_n)
          lookup_here && !fwd_ahead_wrote[b] && src_middle[b]);

      c_freed_old :
      cover property (@(posedge clk) disable iff (!rst_n)
          lookup_here && !fwd_ahead_wrote[b] && src_old[b]);
    end
  endgenerate

endmodule

bind sre_tcpm_track sre_tcpm_track_checker #(
    .TRACK_SLOTS(TRACK_SLOTS)
) u_sre_tcpm_track_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hs_active(hs_active),
    .hs_dir(hs_dir),
    .hs_tag(hs_tag),
    .hs_insert_index(hs_insert_index),
    .hs_lookup_index(hs_lookup_index),
    .hs_end(hs_end),
    .hs_ack(hs_ack),
    .hs_time(hs_time),
    .hs_sample_bound(hs_sample_bound),
    .cd_valid(cd_valid),
    .cd_insert(cd_insert),
    .cd_lookup(cd_lookup),
    .cd_sample_ok(cd_sample_ok),
    .kd_sample(kd_sample),
    .kd_rtt(kd_rtt),
    .kd_collision(kd_collision),
    .track_init_done(track_init_done),
    .ram_rd_en({g_bank[1].rd_en, g_bank[0].rd_en}),
    .ram_rd_addr({g_bank[1].rd_addr, g_bank[0].rd_addr}),
    .ram_wr_en({g_bank[1].wr_en, g_bank[0].wr_en}),
    .ram_wr_addr({g_bank[1].wr_addr, g_bank[0].wr_addr}),
    .ram_wr_data({g_bank[1].wr_data, g_bank[0].wr_data}),
    .fwd_hit_young({g_bank[1].hit_young, g_bank[0].hit_young}),
    .fwd_hit_middle({g_bank[1].hit_middle, g_bank[0].hit_middle}),
    .fwd_hit_old({g_bank[1].hit_old, g_bank[0].hit_old}),
    .fwd_ahead_wrote({g_bank[1].kd_ahead_wrote_reg, g_bank[0].kd_ahead_wrote_reg})
);
