# =============================================================================
# tests_ring.mk : tests of the export ring registers
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += axil_ring_reset_read

TB_SEED_axil_ring_reset_read   := 281
TB_CYCLES_axil_ring_reset_read := 400000
