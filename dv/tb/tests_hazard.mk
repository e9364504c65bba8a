# =============================================================================
# tests_hazard.mk : tests of heavy and light hazards, saturation
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.
