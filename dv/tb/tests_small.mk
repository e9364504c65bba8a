# =============================================================================
# tests_small.mk : top-level tests at a reduced size
# =============================================================================
# These run on a second build of tb_top with TB_SMALL_PARAMS. Test small_<name>
# runs the body of test <name>, except small_random (random_100k) and
# small_export (export_errors). For each test: TB_SEED_name and TB_CYCLES_name.

TB_SMALL_PARAMS := -GHEAVY_TABLES=4 -GHEAVY_DEPTH=128 -GLIGHT_COUNTERS=1024

TB_SMALL_TESTS  := small_smoke small_count_modes small_random small_export \
                   small_first_cycle small_swap_in_flight small_vplus_saturation_packets

TB_SEED_small_smoke                    := 211
TB_SEED_small_count_modes              := 223
TB_SEED_small_random                   := 227
TB_SEED_small_export                   := 229
TB_SEED_small_first_cycle              := 233
TB_SEED_small_swap_in_flight           := 239
TB_SEED_small_vplus_saturation_packets := 241

TB_CYCLES_small_smoke                    := 100000
TB_CYCLES_small_count_modes              := 200000
TB_CYCLES_small_random                   := 1000000
TB_CYCLES_small_export                   := 400000
TB_CYCLES_small_first_cycle              := 200000
TB_CYCLES_small_swap_in_flight           := 400000
TB_CYCLES_small_vplus_saturation_packets := 200000
