# =============================================================================
# tests_export.mk : tests of export ring, errors and resets
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += export_errors ring_full epoch_min_length ring_shutdown \
            reset_mid_traffic first_cycle counters reset_one_cycle

TB_SEED_export_errors      := 101
TB_SEED_ring_full          := 103
TB_SEED_epoch_min_length   := 107
TB_SEED_ring_shutdown      := 109
TB_SEED_reset_mid_traffic  := 113
TB_SEED_first_cycle        := 127
TB_SEED_counters           := 131
TB_SEED_reset_one_cycle    := 197

TB_CYCLES_export_errors      := 400000
TB_CYCLES_ring_full          := 500000
TB_CYCLES_epoch_min_length   := 500000
TB_CYCLES_ring_shutdown      := 400000
TB_CYCLES_reset_mid_traffic  := 300000
TB_CYCLES_first_cycle        := 200000
TB_CYCLES_counters           := 400000
TB_CYCLES_reset_one_cycle    := 200000
