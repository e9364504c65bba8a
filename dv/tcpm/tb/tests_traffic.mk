# =============================================================================
# tests_traffic.mk : TCP traffic tests against the ground truth
# =============================================================================
# For each test: its seed and its watchdog limit in cycles.
TCPM_TRAFFIC_TESTS := traffic_bulk traffic_mixed traffic_karn_wrap traffic_reset_recovery

TCPM_SEED_traffic_bulk             := 211
TCPM_SEED_traffic_mixed            := 223
TCPM_SEED_traffic_karn_wrap        := 227
TCPM_SEED_traffic_reset_recovery   := 229

TCPM_CYCLES_traffic_bulk           := 400000
TCPM_CYCLES_traffic_mixed          := 400000
TCPM_CYCLES_traffic_karn_wrap      := 400000
TCPM_CYCLES_traffic_reset_recovery := 400000
