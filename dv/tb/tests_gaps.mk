# =============================================================================
# tests_gaps.mk : tests of response credits and zero-length evictions
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += rsp_four_credits bytes_zero_length_evict

TB_SEED_rsp_four_credits        := 283
TB_SEED_bytes_zero_length_evict := 293

TB_CYCLES_rsp_four_credits        := 300000
TB_CYCLES_bytes_zero_length_evict := 200000
