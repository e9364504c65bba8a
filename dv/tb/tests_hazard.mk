# =============================================================================
# tests_hazard.mk : tests of heavy and light hazards, saturation
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += hazards one_bucket light_saturation vplus_saturation_bytes big_flow \
            vplus_saturation_packets

TB_SEED_hazards                := 71
TB_SEED_one_bucket             := 73
TB_SEED_light_saturation       := 79
TB_SEED_vplus_saturation_bytes := 83
TB_SEED_big_flow               := 89
TB_SEED_vplus_saturation_packets := 97

TB_CYCLES_hazards                := 600000
TB_CYCLES_one_bucket             := 400000
TB_CYCLES_light_saturation       := 300000
TB_CYCLES_vplus_saturation_bytes := 1500000
TB_CYCLES_big_flow               := 500000
TB_CYCLES_vplus_saturation_packets := 200000
