# =============================================================================
# tests_soak.mk : random tests kept on soak seeds
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += heavy_rules_lambda32_packets cfg_rewrite_commit_quotas counters_ipv4_pool

TB_SEED_heavy_rules_lambda32_packets   := 3001
TB_SEED_cfg_rewrite_commit_quotas      := 3001
TB_SEED_counters_ipv4_pool             := 6104

TB_CYCLES_heavy_rules_lambda32_packets := 300000
TB_CYCLES_cfg_rewrite_commit_quotas    := 800000
TB_CYCLES_counters_ipv4_pool           := 400000
