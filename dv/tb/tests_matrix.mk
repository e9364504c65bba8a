# =============================================================================
# tests_matrix.mk : tests of the matrix registers
# =============================================================================
# For each test: TB_TESTS += name, TB_SEED_name and TB_CYCLES_name.

TB_TESTS += matrix_all_words matrix_commit_race matrix_traffic

TB_SEED_matrix_all_words    := 307
TB_SEED_matrix_commit_race  := 311
TB_SEED_matrix_traffic      := 313

TB_CYCLES_matrix_all_words   := 400000
TB_CYCLES_matrix_commit_race := 700000
TB_CYCLES_matrix_traffic     := 400000
