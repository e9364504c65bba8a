# =============================================================================
# tests_axil.mk : tests of the AXI4-Lite slave
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += axil_write_order axil_back_to_back axil_resp_hold axil_read_write_race \
            axil_first_cycle axil_commit_holdoff axil_misaligned_shadow

TB_SEED_axil_write_order     := 151
TB_SEED_axil_back_to_back    := 157
TB_SEED_axil_resp_hold       := 163
TB_SEED_axil_read_write_race := 167
TB_SEED_axil_first_cycle     := 173
TB_SEED_axil_commit_holdoff  := 179
TB_SEED_axil_misaligned_shadow := 181

TB_CYCLES_axil_write_order     := 200000
TB_CYCLES_axil_back_to_back    := 200000
TB_CYCLES_axil_resp_hold       := 200000
TB_CYCLES_axil_read_write_race := 200000
TB_CYCLES_axil_first_cycle     := 300000
TB_CYCLES_axil_commit_holdoff  := 700000
TB_CYCLES_axil_misaligned_shadow := 500000
