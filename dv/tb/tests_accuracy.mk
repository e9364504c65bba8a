# =============================================================================
# tests_accuracy.mk : tests of accuracy on Zipf traces
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name. The seed
# draws the matrices, and the traces take theirs from the trace list.
TB_ACCURACY_TESTS := accuracy_s08 accuracy_s10 accuracy_s12
TB_TESTS          += $(TB_ACCURACY_TESTS)

TB_SEED_accuracy_s08   := 71
TB_SEED_accuracy_s10   := 73
TB_SEED_accuracy_s12   := 79

TB_CYCLES_accuracy_s08 := 2400000
TB_CYCLES_accuracy_s10 := 2400000
TB_CYCLES_accuracy_s12 := 2400000
