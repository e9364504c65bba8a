# =============================================================================
# tests_epoch.mk : tests of epochs, swaps, configuration and queries
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.
