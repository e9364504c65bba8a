# =============================================================================
# tests_export.mk : tests of export ring, errors and resets
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.
