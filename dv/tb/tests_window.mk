# =============================================================================
# tests_window.mk : test of the light forwarding window
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += light_window

TB_SEED_light_window   := 317

TB_CYCLES_light_window := 300000
