# =============================================================================
# tests_accuracy.mk : tests of accuracy on Zipf traces
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.
