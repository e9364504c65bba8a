// =============================================================================
// sre_epoch_checker.sv : swap, drain and maintenance checks for sre_epoch
// =============================================================================
`include "sre_defs.vh"

module sre_epoch_checker #(
    parameter int HEAVY_DEPTH    = `SRE_HEAVY_DEPTH,
    parameter int LIGHT_COUNTERS = `SRE_LIGHT_COUNTERS,
    parameter int MAINT_ADDR_W   = $clog2(LIGHT_COUNTERS / 8)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               swap_cmd,
    input logic                               armed,
    input logic [        `SRE_KEY_MODE_W-1:0] shadow_key_mode,
    input logic                               shadow_count_mode,
    input logic [          `SRE_LAMBDA_W-1:0] shadow_lambda_log2,
    input logic [                       31:0] shadow_epoch_length,
    input logic                               init_done,
    input logic                               stamp_bank,
    input logic [        `SRE_KEY_MODE_W-1:0] stamp_key_mode,
    input logic                               stamp_count_mode,
    input logic [          `SRE_LAMBDA_W-1:0] stamp_lambda_log2,
    input logic                               matrix_load,
    input logic                               config_hold,
    input logic                               commit,
    input logic                               arm_clear,
    input logic [           `SRE_EPOCH_W-1:0] epoch_number,
    input logic [             `SRE_GEN_W-1:0] generation,
    input logic                               swap_pending,
    input logic [                       31:0] active_epoch_length,
    input logic [`SRE_BANKS*`SRE_EPOCH_W-1:0] bank_epoch,
    input logic [  `SRE_BANKS*`SRE_GEN_W-1:0] bank_generation,
    input logic                               stat_record,
    input logic                               stat_filtered,
    input logic                               stat_bank,
    input logic [             `SRE_LEN_W-1:0] stat_length,
    input logic                               stat_eviction,
    input logic                               stat_heavy_bank,
    input logic [           `SRE_EPOCH_W-1:0] closed_epoch,
    input logic [           `SRE_TOTAL_W-1:0] closed_records,
    input logic [           `SRE_TOTAL_W-1:0] closed_filtered,
    input logic [           `SRE_BYTES_W-1:0] closed_bytes,
    input logic                               stat_deferred,
    input logic                               export_start,
    input logic                               export_bank,
    input logic [           `SRE_EPOCH_W-1:0] export_epoch,
    input logic [             `SRE_GEN_W-1:0] export_generation,
    input logic [        `SRE_KEY_MODE_W-1:0] export_key_mode,
    input logic                               export_count_mode,
    input logic [          `SRE_LAMBDA_W-1:0] export_lambda_log2,
    input logic [           `SRE_TOTAL_W-1:0] export_records,
    input logic [           `SRE_TOTAL_W-1:0] export_filtered,
    input logic [           `SRE_BYTES_W-1:0] export_bytes,
    input logic [           `SRE_TOTAL_W-1:0] export_evictions,
    input logic                               export_done,
    input logic                               exp_maint_bank,
    input logic                               exp_maint_heavy_rd_en,
    input logic                               exp_maint_light_rd_en,
    input logic [           MAINT_ADDR_W-1:0] exp_maint_rd_addr,
    input logic                               exp_maint_heavy_wr_en,
    input logic                               exp_maint_light_wr_en,
    input logic [           MAINT_ADDR_W-1:0] exp_maint_wr_addr,
    input logic                               maint_bank,
    input logic                               maint_all_banks,
    input logic                               maint_heavy_rd_en,
    input logic                               maint_light_rd_en,
    input logic [           MAINT_ADDR_W-1:0] maint_rd_addr,
    input logic                               maint_heavy_wr_en,
    input logic                               maint_light_wr_en,
    input logic [           MAINT_ADDR_W-1:0] maint_wr_addr
);

  localparam int DRAIN = `SRE_DRAIN_CYCLES;
  localparam int INIT_CYCLES = LIGHT_COUNTERS / 8;
  localparam int SWAP_LEAD = 2;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // past_valid masks $past across the reset edge
  logic                       past_valid;
  logic [               31:0] init_cycles;
  logic                       other_busy;
  logic                       handed;
  logic                       drained;
  logic                       deferred_seen;
  logic                       requested;
  logic [               31:0] epoch_age;
  logic [               31:0] age_now;
  logic [               31:0] request_age;
  logic                       timer_due;
  logic                       request_now;
  logic                       command_seen;
  logic                       epoch_deferred;
  logic [               31:0] closing_length;
  logic                       timer_clean;
  logic [   `SRE_TOTAL_W-1:0] model_records   [`SRE_BANKS];
  logic [   `SRE_TOTAL_W-1:0] model_filtered  [`SRE_BANKS];
  logic [   `SRE_BYTES_W-1:0] model_bytes     [`SRE_BANKS];
  logic [   `SRE_TOTAL_W-1:0] model_evictions [`SRE_BANKS];
  logic                       export_any;
  logic [            DRAIN:1] commit_history;
  logic [     `SRE_GEN_W-1:0] model_generation[`SRE_BANKS];
  logic [`SRE_KEY_MODE_W-1:0] model_key_mode  [`SRE_BANKS];
  logic                       model_count_mode[`SRE_BANKS];
  logic [  `SRE_LAMBDA_W-1:0] model_lambda    [`SRE_BANKS];

  // The timer requests SWAP_LEAD cycles before the epoch length has passed,
  // and in the first cycle of the epoch when the length is that short.
  assign age_now = commit ? 32'd0 : epoch_age;
  assign request_age = active_epoch_length > SWAP_LEAD ? active_epoch_length - SWAP_LEAD : 32'd0;
  assign timer_due = init_done && (active_epoch_length != 32'd0) && (age_now == request_age);
  assign request_now = swap_cmd || timer_due;

  // An epoch closed by its own timer request, with no command and no
  // deferral on the way, lasts exactly its length. closing_length is the
  // length before the commit cycle, which may load a new one.
  assign timer_clean = !command_seen && !epoch_deferred && closing_length != 32'd0;
  assign export_any = exp_maint_heavy_rd_en || exp_maint_light_rd_en || exp_maint_heavy_wr_en ||
      exp_maint_light_wr_en;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_history <= '0;
    end else begin
      commit_history <= {commit_history[DRAIN-1:1], commit};
    end
  end

  // configuration of each bank as seen on the stamp in its first cycle, with
  // the reset configuration for epoch 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < `SRE_BANKS; b++) begin
        model_generation[b] <= '0;
        model_key_mode[b]   <= `SRE_KEY_MODE_V4_TUPLE;
        model_count_mode[b] <= `SRE_COUNT_PACKETS;
        model_lambda[b]     <= 3'd3;
      end
    end else if (commit) begin
      model_generation[stamp_bank] <= generation;
      model_key_mode[stamp_bank]   <= stamp_key_mode;
      model_count_mode[stamp_bank] <= stamp_count_mode;
      model_lambda[stamp_bank]     <= stamp_lambda_log2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_cycles    <= '0;
      other_busy     <= 1'b0;
      handed         <= 1'b0;
      drained        <= 1'b0;
      deferred_seen  <= 1'b0;
      requested      <= 1'b0;
      epoch_age      <= '0;
      command_seen   <= 1'b0;
      epoch_deferred <= 1'b0;
      closing_length <= '0;
      for (int b = 0; b < `SRE_BANKS; b++) begin
        model_records[b]   <= '0;
        model_filtered[b]  <= '0;
        model_bytes[b]     <= '0;
        model_evictions[b] <= '0;
      end
    end else begin
      if (!init_done) begin
        init_cycles <= init_cycles + 1;
      end

      if (commit) begin
        other_busy <= 1'b1;
      end else if (export_done) begin
        other_busy <= 1'b0;
      end

      if (export_start) begin
        handed <= 1'b1;
      end else if (export_done) begin
        handed <= 1'b0;
      end

      if (export_start) begin
        drained <= 1'b1;
      end else if (commit) begin
        drained <= 1'b0;
      end

      if (commit) begin
        deferred_seen <= 1'b0;
      end else if (stat_deferred) begin
        deferred_seen <= 1'b1;
      end

      // the decide cycle consumes the request, the commit cycle may raise one
      if (config_hold && !commit) begin
        requested <= 1'b0;
      end else begin
        requested <= requested || request_now;
      end

      if (init_done) begin
        epoch_age <= age_now + 1;
      end

      closing_length <= active_epoch_length;

      // commands and deferrals of the running epoch
      if (commit) begin
        command_seen   <= swap_cmd;
        epoch_deferred <= 1'b0;
      end else begin
        command_seen   <= command_seen || swap_cmd;
        epoch_deferred <= epoch_deferred || stat_deferred;
      end

      // totals of the bank each pulse names, cleared when a bank becomes active
      for (int b = 0; b < `SRE_BANKS; b++) begin
        if (stat_record && stat_bank == b[0]) begin
          model_records[b] <= model_records[b] + 1;
          if (stat_filtered) begin
            model_filtered[b] <= model_filtered[b] + 1;
          end else begin
            model_bytes[b] <= model_bytes[b] + `SRE_BYTES_W'(stat_length);
          end
        end
        if (stat_eviction && stat_heavy_bank == b[0]) begin
          model_evictions[b] <= model_evictions[b] + 1;
        end
      end
      if (config_hold && !commit) begin
        model_records[!stamp_bank]   <= '0;
        model_filtered[!stamp_bank]  <= '0;
        model_bytes[!stamp_bank]     <= '0;
        model_evictions[!stamp_bank] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Initialization and maintenance channel
  // ---------------------------------------------------------------------------
  a_init_low_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid |-> !init_done)
  else $error("sre_epoch: init_done high in the first cycle after reset");

  a_init_length :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      init_done
  ) |-> init_cycles == INIT_CYCLES)
  else $error("sre_epoch: init_done after %0d cycles", init_cycles);

  a_init_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("sre_epoch: init_done fell");

  a_init_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> maint_all_banks && maint_light_wr_en && !maint_heavy_rd_en &&
      !maint_light_rd_en && 32'(maint_wr_addr) == init_cycles &&
      maint_heavy_wr_en == (32'(maint_wr_addr) < HEAVY_DEPTH))
  else $error("sre_epoch: initialization clear out of order at cycle %0d", init_cycles);

  a_maint_sources_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !export_any)
  else $error("sre_epoch: export maintenance request during initialization");

  a_maint_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> !maint_all_banks && maint_bank == exp_maint_bank &&
      maint_heavy_rd_en == exp_maint_heavy_rd_en && maint_light_rd_en == exp_maint_light_rd_en &&
      maint_heavy_wr_en == exp_maint_heavy_wr_en && maint_light_wr_en == exp_maint_light_wr_en &&
      (!(maint_heavy_rd_en || maint_light_rd_en) || maint_rd_addr == exp_maint_rd_addr) &&
      (!(maint_heavy_wr_en || maint_light_wr_en) || maint_wr_addr == exp_maint_wr_addr))
  else $error("sre_epoch: maintenance mux does not pass the export sweep");

  a_export_maint_inactive_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && export_any |-> exp_maint_bank != stamp_bank)
  else $error("sre_epoch: export sweep addresses the active bank");

  // ---------------------------------------------------------------------------
  // Stamp and commit
  // ---------------------------------------------------------------------------
  a_stamp_is_epoch_bit :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_bank == epoch_number[0])
  else $error("sre_epoch: stamp_bank is not the low bit of the epoch number");

  a_stamp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !commit |-> $stable(
      {
        stamp_bank,
        stamp_key_mode,
        stamp_count_mode,
        stamp_lambda_log2,
        epoch_number,
        generation,
        active_epoch_length
      }
  ))
  else $error("sre_epoch: stamp or configuration changed outside a commit");

  a_commit_advances :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      commit |-> epoch_number == $past(
      epoch_number
  ) + 1 && stamp_bank != $past(
      stamp_bank
  ))
  else $error("sre_epoch: commit without an epoch step");

  a_commit_after_init :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) commit |-> $past(init_done))
  else $error("sre_epoch: commit before initialization ended");

  a_commit_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) commit |-> !$past(other_busy))
  else $error("sre_epoch: commit into a bank that is not exported and cleared");

  a_commit_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      config_hold
  ) |-> requested)
  else $error("sre_epoch: swap started without a request");

  a_bank_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_epoch[stamp_bank*`SRE_EPOCH_W+:`SRE_EPOCH_W] == epoch_number &&
      bank_generation[stamp_bank*`SRE_GEN_W+:`SRE_GEN_W] == generation)
  else $error("sre_epoch: active bank record disagrees with the epoch number or generation");

  // ---------------------------------------------------------------------------
  // Configuration hold and arming
  // ---------------------------------------------------------------------------
  a_hold_before_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_hold && !commit |=> commit && config_hold)
  else $error("sre_epoch: config_hold without a commit in the next cycle");

  a_hold_covers_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      commit |-> config_hold && $past(
      config_hold
  ))
  else $error("sre_epoch: commit outside the config_hold window");

  a_hold_ends :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> !config_hold)
  else $error("sre_epoch: config_hold after the commit cycle");

  a_matrix_load_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n) matrix_load |-> commit)
  else $error("sre_epoch: matrix_load outside a commit");

  a_arm_clear_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) arm_clear == matrix_load)
  else $error("sre_epoch: arm_clear and matrix_load differ");

  a_arm_sampled :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) commit |-> arm_clear == $past(
      armed
  ))
  else $error("sre_epoch: arm_clear does not follow the arm bit of the decide cycle");

  a_generation_step :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      commit |-> generation == $past(
      generation
  ) + `SRE_GEN_W'(arm_clear))
  else $error("sre_epoch: generation step wrong at commit");

  a_armed_load :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      commit && arm_clear |-> stamp_key_mode == $past(
      shadow_key_mode
  ) && stamp_count_mode == $past(
      shadow_count_mode
  ) && stamp_lambda_log2 == $past(
      shadow_lambda_log2
  ) && active_epoch_length == $past(
      shadow_epoch_length
  ))
  else $error("sre_epoch: armed commit did not load the shadow configuration");

  a_unarmed_keep :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      commit && !arm_clear |-> $stable(
      {stamp_key_mode, stamp_count_mode, stamp_lambda_log2, active_epoch_length}
  ))
  else $error("sre_epoch: unarmed commit changed the configuration");

  // ---------------------------------------------------------------------------
  // Requests and deferral
  // ---------------------------------------------------------------------------
  a_deferred_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) stat_deferred |-> swap_pending)
  else $error("sre_epoch: stat_deferred without a pending swap");

  a_deferred_once :
  assert property (@(posedge clk) disable iff (!rst_n) stat_deferred |-> !deferred_seen)
  else $error("sre_epoch: second deferral before the pending swap committed");

  a_deferred_when_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_now && !swap_pending && !(config_hold && !commit) &&
      (!init_done || other_busy || commit) |=> stat_deferred && swap_pending)
  else $error("sre_epoch: blocked request not deferred");

  a_absorbed_in_decide :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_now && config_hold && !commit |=> !stat_deferred && !swap_pending)
  else $error("sre_epoch: request in the decide cycle was not absorbed");

  a_request_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_now && !swap_pending && init_done && !other_busy && !config_hold |=> config_hold)
  else $error("sre_epoch: request on a free bank did not start a swap");

  a_pending_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_pending && init_done && !other_busy && !config_hold |-> ##2 commit)
  else $error("sre_epoch: pending swap did not commit after the bank became free");

  a_timer_request :
  assert property (@(posedge clk) disable iff (!rst_n) timer_due |=> config_hold || swap_pending)
  else $error("sre_epoch: timer of length %0d did not request", active_epoch_length);

  a_timer_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      commit && timer_clean |-> epoch_age == closing_length)
  else $error("sre_epoch: timer epoch of length %0d lasted %0d cycles", closing_length, epoch_age);

  a_timer_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      commit && !command_seen |-> closing_length != 32'd0 && epoch_age >= closing_length)
  else $error("sre_epoch: commit after %0d cycles without a command", epoch_age);

  // ---------------------------------------------------------------------------
  // Drain, hand-over and totals
  // ---------------------------------------------------------------------------
  a_export_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> ##DRAIN export_start)
  else $error("sre_epoch: export_start not %0d cycles after the commit", DRAIN);

  a_export_only_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      export_start |-> commit_history[DRAIN])
  else $error("sre_epoch: export_start without a commit %0d cycles before", DRAIN);

  a_export_done_handed :
  assert property (@(posedge clk) disable iff (!rst_n) export_done |-> handed && !export_start)
  else $error("sre_epoch: export_done without a handed-over bank");

  a_export_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      export_start |-> export_bank != stamp_bank && export_epoch == epoch_number - 1 &&
      export_epoch == closed_epoch)
  else $error("sre_epoch: export_start names the wrong bank or epoch");

  a_export_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      export_start |-> export_generation == model_generation[export_bank] &&
      export_key_mode == model_key_mode[export_bank] &&
      export_count_mode == model_count_mode[export_bank] &&
      export_lambda_log2 == model_lambda[export_bank])
  else $error("sre_epoch: export configuration differs from the closed epoch's stamp");

  a_export_totals :
  assert property (@(posedge clk) disable iff (!rst_n)
      export_start |-> export_records == model_records[export_bank] &&
      export_filtered == model_filtered[export_bank] &&
      export_bytes == model_bytes[export_bank] &&
      export_evictions == model_evictions[export_bank])
  else
    $error(
        "sre_epoch: export totals %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
        export_records,
        export_filtered,
        export_bytes,
        export_evictions,
        model_records[export_bank],
        model_filtered[export_bank],
        model_bytes[export_bank],
        model_evictions[export_bank]
    );

  a_closed_totals :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained && !commit |-> closed_records == model_records[!stamp_bank] &&
      closed_filtered == model_filtered[!stamp_bank] &&
      closed_bytes == model_bytes[!stamp_bank])
  else $error("sre_epoch: closed-epoch totals differ from the pulses of the closed bank");

  a_closed_stable :
  assert property (@(posedge clk) disable iff (!rst_n) drained && !commit |=> commit || $stable(
      {closed_epoch, closed_records, closed_filtered, closed_bytes}
  ))
  else $error("sre_epoch: closed-epoch values changed after the drain");

  a_no_late_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained && !commit && stat_record |-> stat_bank == stamp_bank)
  else
    $error(
        "sre_epoch: record pulse for the closed bank after the drain %b %b %b %b",
        drained,
        stat_record,
        stat_bank,
        stamp_bank
    );

  a_no_late_evictions :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained && !commit && stat_eviction |-> stat_heavy_bank == stamp_bank)
  else $error("sre_epoch: eviction pulse for the closed bank after the drain");

  a_filtered_is_record :
  assert property (@(posedge clk) disable iff (!rst_n) stat_filtered |-> stat_record)
  else $error("sre_epoch: stat_filtered without stat_record");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) stat_deferred);

  c_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n) swap_pending && request_now);

  c_armed_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit && arm_clear);

  c_absorbed_in_decide :
  cover property (@(posedge clk) disable iff (!rst_n) request_now && config_hold && !commit);

  c_timer_commit :
  cover property (@(posedge clk) disable iff (!rst_n) timer_due && !swap_pending);

  c_timer_exact :
  cover property (@(posedge clk) disable iff (!rst_n) commit && timer_clean);

  c_short_timer :
  cover property (@(posedge clk) disable iff (!rst_n)
      timer_due && commit && active_epoch_length <= SWAP_LEAD);

endmodule

bind sre_epoch sre_epoch_checker #(
    .HEAVY_DEPTH   (HEAVY_DEPTH),
    .LIGHT_COUNTERS(LIGHT_COUNTERS)
) u_sre_epoch_checker (.*);
