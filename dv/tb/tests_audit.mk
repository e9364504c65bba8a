# =============================================================================
# tests_audit.mk : tests of reset gating, slot claims and strobes
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += reset_held_valids claim_latch ring_below_two axil_wstrb

TB_SEED_reset_held_valids   := 251
TB_SEED_claim_latch         := 257
TB_SEED_ring_below_two      := 263
TB_SEED_axil_wstrb          := 269

TB_CYCLES_reset_held_valids := 400000
TB_CYCLES_claim_latch       := 600000
TB_CYCLES_ring_below_two    := 500000
TB_CYCLES_axil_wstrb        := 300000
