# =============================================================================
# tests_epoch.mk : tests of epochs, swaps, configuration and queries
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += qry_saturated rec_idle_rate rsp_stall query_evict swap_in_flight \
            cfg_rewrite cfg_commit_race export_disabled epoch_length \
            swap_timer_same_cycle swap_commit_cycle commit_read

TB_SEED_qry_saturated           := 101
TB_SEED_rec_idle_rate           := 103
TB_SEED_rsp_stall               := 107
TB_SEED_query_evict             := 109
TB_SEED_swap_in_flight          := 113
TB_SEED_cfg_rewrite             := 127
TB_SEED_cfg_commit_race         := 131
TB_SEED_export_disabled         := 137
TB_SEED_epoch_length            := 139
TB_SEED_swap_timer_same_cycle   := 181
TB_SEED_swap_commit_cycle       := 191
TB_SEED_commit_read             := 193

TB_CYCLES_qry_saturated         := 400000
TB_CYCLES_rec_idle_rate         := 400000
TB_CYCLES_rsp_stall             := 200000
TB_CYCLES_query_evict           := 300000
TB_CYCLES_swap_in_flight        := 400000
TB_CYCLES_cfg_rewrite           := 800000
TB_CYCLES_cfg_commit_race       := 600000
TB_CYCLES_export_disabled       := 600000
TB_CYCLES_epoch_length          := 600000
TB_CYCLES_swap_timer_same_cycle := 400000
TB_CYCLES_swap_commit_cycle     := 400000
TB_CYCLES_commit_read           := 200000
