// =============================================================================
// sre_tcpm_track.v : segment tracker, two banks with forwarding
// =============================================================================
`include "sre_tcpm_defs.vh"

module sre_tcpm_track #(
    parameter TRACK_SLOTS = `SRE_TCPM_TRACK_SLOTS
) (
    input wire clk,
    input wire rst_n,

    // record at the hash output
    input wire                           hs_active,
    input wire                           hs_dir,
    input wire [   `SRE_TCPM_HASH_W-1:0] hs_tag,
    input wire [$clog2(TRACK_SLOTS)-1:0] hs_insert_index,
    input wire [$clog2(TRACK_SLOTS)-1:0] hs_lookup_index,
    input wire [    `SRE_TCPM_SEQ_W-1:0] hs_end,
    input wire [    `SRE_TCPM_SEQ_W-1:0] hs_ack,
    input wire [  `SRE_TCPM_STAMP_W-1:0] hs_time,
    input wire [  `SRE_TCPM_BOUND_W-1:0] hs_sample_bound,

    // connection decision of the same record
    input wire cd_valid,
    input wire cd_insert,
    input wire cd_lookup,
    input wire cd_sample_ok,

    output wire                         kd_sample,
    output wire [`SRE_TCPM_STAMP_W-1:0] kd_rtt,
    output wire                         kd_collision,
    output wire                         track_init_done
);

  localparam SLOT_IDX_W = $clog2(TRACK_SLOTS);
  localparam TAG_W = `SRE_TCPM_HASH_W;
  localparam SEQ_W = `SRE_TCPM_SEQ_W;
  localparam STAMP_W = `SRE_TCPM_STAMP_W;
  localparam BOUND_W = `SRE_TCPM_BOUND_W;
  localparam SLOT_W = `SRE_TCPM_SLOT_W;
  localparam USED_W = `SRE_TCPM_SLOT_USED_W;
  localparam VALID_BIT = `SRE_TCPM_SLOT_VALID_BIT;
  localparam TAG_LSB = `SRE_TCPM_SLOT_TAG_LSB;
  localparam END_LSB = `SRE_TCPM_SLOT_END_LSB;
  localparam TIME_LSB = `SRE_TCPM_SLOT_TIME_LSB;
  localparam COMPARE_W = END_LSB + SEQ_W;
  localparam BANKS = 2;

  localparam SLOTS_SUPPORTED = (TRACK_SLOTS >= (1 << `SRE_TCPM_SIZE_LOG2_MIN)) &&
      (TRACK_SLOTS <= (1 << `SRE_TCPM_SIZE_LOG2_MAX)) && ((TRACK_SLOTS & (TRACK_SLOTS - 1)) == 0);

  // Slot ages of the forwarding sources. Records never stall after ingress, so
  // a slot inserted by the record k places ahead is exactly k cycles old.
  localparam [STAMP_W-1:0] AGE_AHEAD = 1;
  localparam [STAMP_W-1:0] AGE_YOUNG = 2;
  localparam [STAMP_W-1:0] AGE_MIDDLE = 3;
  localparam [STAMP_W-1:0] AGE_OLD = 4;
  localparam [BOUND_W-1:0] BOUND_AHEAD = 1;

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  // An unsupported size instantiates a module that does not exist, so that
  // simulation, lint and synthesis all stop at elaboration.
  generate
    if (!SLOTS_SUPPORTED) begin : g_unsupported_size
      sre_tcpm_track_slots_unsupported u_unsupported_size ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------
  // init_index_reg is the word cleared in the current cycle. The KW registers
  // of both banks load the next word one cycle ahead.
  reg  [SLOT_IDX_W-1:0] init_index_reg;
  reg                   init_done_reg;
  wire [SLOT_IDX_W-1:0] init_index_next;
  wire                  init_write_next;

  assign init_index_next = init_index_reg + 1'b1;
  assign init_write_next = !init_done_reg && !(&init_index_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      init_index_reg <= {SLOT_IDX_W{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (!init_done_reg) begin
      init_index_reg <= init_index_next;
      init_done_reg  <= &init_index_reg;
    end
  end

  assign track_init_done = init_done_reg;

  // ---------------------------------------------------------------------------
  // KR: read issue
  // ---------------------------------------------------------------------------
  reg               kr_active_reg;
  reg               kr_dir_reg;
  reg [  TAG_W-1:0] kr_tag_reg;
  reg [  SEQ_W-1:0] kr_end_reg;
  reg [  SEQ_W-1:0] kr_ack_reg;
  reg [STAMP_W-1:0] kr_time_reg;
  reg [BOUND_W-1:0] kr_bound_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kr_active_reg <= 1'b0;
    end else begin
      kr_active_reg <= hs_active;
    end
  end

  always @(posedge clk) begin
    kr_dir_reg   <= hs_dir;
    kr_tag_reg   <= hs_tag;
    kr_end_reg   <= hs_end;
    kr_ack_reg   <= hs_ack;
    kr_time_reg  <= hs_time;
    kr_bound_reg <= hs_sample_bound;
  end

  // ---------------------------------------------------------------------------
  // KM: read in flight
  // ---------------------------------------------------------------------------
  reg               km_dir_reg;
  reg [  TAG_W-1:0] km_tag_reg;
  reg [  SEQ_W-1:0] km_end_reg;
  reg [  SEQ_W-1:0] km_ack_reg;
  reg [STAMP_W-1:0] km_time_reg;
  reg [BOUND_W-1:0] km_bound_reg;

  always @(posedge clk) begin
    km_dir_reg   <= kr_dir_reg;
    km_tag_reg   <= kr_tag_reg;
    km_end_reg   <= kr_end_reg;
    km_ack_reg   <= kr_ack_reg;
    km_time_reg  <= kr_time_reg;
    km_bound_reg <= kr_bound_reg;
  end

  // ---------------------------------------------------------------------------
  // KF: forwarding, in the cycle of the connection decision
  // ---------------------------------------------------------------------------
  reg               kf_dir_reg;
  reg [  TAG_W-1:0] kf_tag_reg;
  reg [  SEQ_W-1:0] kf_end_reg;
  reg [  SEQ_W-1:0] kf_ack_reg;
  reg [STAMP_W-1:0] kf_time_reg;
  reg [BOUND_W-1:0] kf_bound_reg;

  always @(posedge clk) begin
    kf_dir_reg   <= km_dir_reg;
    kf_tag_reg   <= km_tag_reg;
    kf_end_reg   <= km_end_reg;
    kf_ack_reg   <= km_ack_reg;
    kf_time_reg  <= km_time_reg;
    kf_bound_reg <= km_bound_reg;
  end

  // ---------------------------------------------------------------------------
  // KD: insert and match
  // ---------------------------------------------------------------------------
  reg               kd_dir_reg;
  reg [  TAG_W-1:0] kd_tag_reg;
  reg [  SEQ_W-1:0] kd_end_reg;
  reg [STAMP_W-1:0] kd_time_reg;
  reg [BOUND_W-1:0] kd_bound_reg;

  // Compares against the slot that the record ahead inserts, made at KF while
  // that record is at KD
  reg               kd_ahead_dir_reg;
  reg               kd_ahead_equal_reg;
  reg               kd_ahead_live_reg;

  always @(posedge clk) begin
    kd_dir_reg         <= kf_dir_reg;
    kd_tag_reg         <= kf_tag_reg;
    kd_end_reg         <= kf_end_reg;
    kd_time_reg        <= kf_time_reg;
    kd_bound_reg       <= kf_bound_reg;
    kd_ahead_dir_reg   <= kd_dir_reg;
    kd_ahead_equal_reg <= (kd_tag_reg == kf_tag_reg) && (kd_end_reg == kf_ack_reg);
    kd_ahead_live_reg  <= (kf_bound_reg > BOUND_AHEAD);
  end

  // inserted slot
  reg [USED_W-1:0] insert_word;

  always @(*) begin
    insert_word                    = {USED_W{1'b0}};
    insert_word[VALID_BIT]         = 1'b1;
    insert_word[TAG_LSB+:TAG_W]    = kd_tag_reg;
    insert_word[END_LSB+:SEQ_W]    = kd_end_reg;
    insert_word[TIME_LSB+:STAMP_W] = kd_time_reg;
  end

  wire do_insert;
  wire do_lookup;

  assign do_insert = cd_valid && cd_insert;
  assign do_lookup = cd_valid && cd_lookup;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  wire [        BANKS-1:0] bank_live;
  wire [        BANKS-1:0] bank_match;
  wire [BANKS*STAMP_W-1:0] bank_age;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam BANK_ID = bank;

      reg  [SLOT_IDX_W-1:0] kr_index_reg;
      reg  [SLOT_IDX_W-1:0] km_index_reg;
      reg  [SLOT_IDX_W-1:0] kf_index_reg;
      reg  [SLOT_IDX_W-1:0] kd_index_reg;
      reg                   kf_hit_ahead_reg;
      reg                   kf_hit_young_reg;
      reg                   kf_hit_middle_reg;
      reg                   kf_hit_old_reg;
      reg                   kd_base_valid_reg;
      reg                   kd_base_equal_reg;
      reg  [   STAMP_W-1:0] kd_base_age_reg;
      reg                   kd_ahead_wrote_reg;

      // Write window. KW is the write now at the RAM port, W1 and W2 the writes
      // of the two cycles before. Together they hold every write that the read
      // of the record now at KF missed, including the one that met it on the
      // same edge. W1 and W2 keep only the fields that a lookup compares.
      reg                   kw_write_reg;
      reg  [SLOT_IDX_W-1:0] kw_index_reg;
      reg  [    USED_W-1:0] kw_word_reg;
      reg                   w1_write_reg;
      reg  [SLOT_IDX_W-1:0] w1_index_reg;
      reg  [ COMPARE_W-1:0] w1_word_reg;
      reg                   w2_write_reg;
      reg  [ COMPARE_W-1:0] w2_word_reg;

      wire                  rd_en;
      wire [SLOT_IDX_W-1:0] rd_addr;
      wire [    SLOT_W-1:0] rd_data;
      wire                  wr_en;
      wire [SLOT_IDX_W-1:0] wr_addr;
      wire [    SLOT_W-1:0] wr_data;

      // -----------------------------------------------------------------------
      // Index pipeline
      // -----------------------------------------------------------------------
      // The insert index goes to bank d and the lookup index to the other bank,
      // before the connection decision says which operation the record makes.
      always @(posedge clk) begin
        kr_index_reg <= (hs_dir == BANK_ID[0]) ? hs_insert_index : hs_lookup_index;
        km_index_reg <= kr_index_reg;
        kf_index_reg <= km_index_reg;
        kd_index_reg <= kf_index_reg;
      end

      // -----------------------------------------------------------------------
      // Window hits, one stage ahead of KF
      // -----------------------------------------------------------------------
      // Each record ahead is matched on its index here and qualified at KF by
      // its write, which for the two nearest is still being decided now.
      always @(posedge clk) begin
        kf_hit_ahead_reg  <= (km_index_reg == kf_index_reg);
        kf_hit_young_reg  <= (km_index_reg == kd_index_reg);
        kf_hit_middle_reg <= (km_index_reg == kw_index_reg);
        kf_hit_old_reg    <= (km_index_reg == w1_index_reg);
      end

      // -----------------------------------------------------------------------
      // KF: youngest window write or RAM word
      // -----------------------------------------------------------------------
      wire                 hit_young;
      wire                 hit_middle;
      wire                 hit_old;
      wire [COMPARE_W-1:0] base_word;
      wire [  STAMP_W-1:0] ram_age;
      wire [  STAMP_W-1:0] base_age;
      wire                 base_equal;
      wire                 unused_rd_bits;

      assign hit_young = kf_hit_young_reg && kw_write_reg;
      assign hit_middle = kf_hit_middle_reg && w1_write_reg;
      assign hit_old = kf_hit_old_reg && w2_write_reg;

      assign base_word = hit_young ? kw_word_reg[COMPARE_W-1:0] :
          hit_middle ? w1_word_reg : hit_old ? w2_word_reg : rd_data[COMPARE_W-1:0];

      assign ram_age = kf_time_reg - rd_data[TIME_LSB+:STAMP_W];
      assign base_age = hit_young ? AGE_YOUNG :
          hit_middle ? AGE_MIDDLE : hit_old ? AGE_OLD : ram_age;

      assign base_equal = (base_word[TAG_LSB+:TAG_W] == kf_tag_reg) &&
          (base_word[END_LSB+:SEQ_W] == kf_ack_reg);

      // reserved slot bits are written as zero
      assign unused_rd_bits = ^rd_data[SLOT_W-1:USED_W];

      always @(posedge clk) begin
        kd_base_valid_reg <= base_word[VALID_BIT];
        kd_base_equal_reg <= base_equal;
        kd_base_age_reg   <= base_age;
      end

      // -----------------------------------------------------------------------
      // KD: view, match and write
      // -----------------------------------------------------------------------
      // The record ahead writes either its inserted slot, whose compares were
      // made at KF, or a cleared slot. The loop back into kd_ahead_wrote_reg
      // is selection only, because the age compare works on registered values.
      wire insert_here;
      wire base_live;
      wire ahead_live;
      wire view_equal;
      wire write_next;

      assign insert_here = (kd_dir_reg == BANK_ID[0]);
      assign base_live = kd_base_valid_reg && ({1'b0, kd_base_age_reg} < kd_bound_reg);
      assign ahead_live = (kd_ahead_dir_reg == BANK_ID[0]) && kd_ahead_live_reg;

      assign bank_live[bank] = kd_ahead_wrote_reg ? ahead_live : base_live;
      assign view_equal = kd_ahead_wrote_reg ? kd_ahead_equal_reg : kd_base_equal_reg;
      assign bank_match[bank] = bank_live[bank] && view_equal;
      assign bank_age[bank*STAMP_W+:STAMP_W] = kd_ahead_wrote_reg ? AGE_AHEAD : kd_base_age_reg;

      assign write_next = insert_here ? do_insert : (do_lookup && bank_match[bank]);

      always @(posedge clk) begin
        if (!rst_n) begin
          kd_ahead_wrote_reg <= 1'b0;
        end else begin
          kd_ahead_wrote_reg <= kf_hit_ahead_reg && write_next;
        end
      end

      // -----------------------------------------------------------------------
      // KW and write window
      // -----------------------------------------------------------------------
      // The init pass runs through the KW registers, so every RAM write pin is
      // driven straight from a flop. The inserted word is masked during the
      // pass because the KD fields behind it are not reset.
      wire insert_word_here;

      assign insert_word_here = insert_here && !init_write_next;

      always @(posedge clk) begin
        if (!rst_n) begin
          kw_write_reg <= 1'b1;
          kw_index_reg <= {SLOT_IDX_W{1'b0}};
          kw_word_reg  <= {USED_W{1'b0}};
          w1_write_reg <= 1'b0;
          w2_write_reg <= 1'b0;
        end else begin
          kw_write_reg <= init_write_next || write_next;
          kw_index_reg <= init_write_next ? init_index_next : kd_index_reg;
          kw_word_reg  <= insert_word_here ? insert_word : {USED_W{1'b0}};
          w1_write_reg <= kw_write_reg;
          w2_write_reg <= w1_write_reg;
        end
      end

      always @(posedge clk) begin
        w1_index_reg <= kw_index_reg;
        w1_word_reg  <= kw_word_reg[COMPARE_W-1:0];
        w2_word_reg  <= w1_word_reg;
      end

      // -----------------------------------------------------------------------
      // Bank RAM
      // -----------------------------------------------------------------------
      assign rd_en   = kr_active_reg;
      assign rd_addr = kr_index_reg;
      assign wr_en   = kw_write_reg;
      assign wr_addr = kw_index_reg;
      assign wr_data = {{(SLOT_W - USED_W) {1'b0}}, kw_word_reg};

      sre_ram_1r1w #(
          .DEPTH(TRACK_SLOTS),
          .WIDTH(SLOT_W)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // Bank d takes the insert and the other bank the lookup
  wire               lookup_match;
  wire [STAMP_W-1:0] lookup_age;
  wire               insert_live;
  wire               sample_next;

  assign lookup_match = kd_dir_reg ? bank_match[0] : bank_match[1];
  assign lookup_age   = kd_dir_reg ? bank_age[0+:STAMP_W] : bank_age[STAMP_W+:STAMP_W];
  assign insert_live  = kd_dir_reg ? bank_live[1] : bank_live[0];
  assign sample_next  = do_lookup && cd_sample_ok && lookup_match;

  reg               sample_reg;
  reg [STAMP_W-1:0] rtt_reg;
  reg               collision_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_reg    <= 1'b0;
      rtt_reg       <= {STAMP_W{1'b0}};
      collision_reg <= 1'b0;
    end else begin
      sample_reg    <= sample_next;
      rtt_reg       <= sample_next ? lookup_age : {STAMP_W{1'b0}};
      collision_reg <= do_insert && insert_live;
    end
  end

  assign kd_sample    = sample_reg;
  assign kd_rtt       = rtt_reg;
  assign kd_collision = collision_reg;

endmodule
