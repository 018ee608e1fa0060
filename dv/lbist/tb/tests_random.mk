# ============================================================================
# tests_random.mk : logic BIST random regression on fixed seeds
# ============================================================================

# ----------------------------------------------------------------------------
# Production row, N of 1 to 3
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                 += random_prod_1
LBIST_CONFIG_random_prod_1      := 0
LBIST_SCENARIO_random_prod_1    := random_regression
LBIST_SEED_random_prod_1        := 1
LBIST_TOP_TESTS                 += random_prod_2
LBIST_CONFIG_random_prod_2      := 0
LBIST_SCENARIO_random_prod_2    := random_regression
LBIST_SEED_random_prod_2        := 2

# ----------------------------------------------------------------------------
# Test rows
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                 += random_small_1
LBIST_CONFIG_random_small_1     := 4
LBIST_SCENARIO_random_small_1   := random_regression
LBIST_SEED_random_small_1       := 1
LBIST_TOP_TESTS                 += random_small_2
LBIST_CONFIG_random_small_2     := 4
LBIST_SCENARIO_random_small_2   := random_regression
LBIST_SEED_random_small_2       := 2
LBIST_TOP_TESTS                 += random_oneflop_1
LBIST_CONFIG_random_oneflop_1   := 2
LBIST_SCENARIO_random_oneflop_1 := random_regression
LBIST_SEED_random_oneflop_1     := 1
LBIST_TOP_TESTS                 += random_e8_1
LBIST_CONFIG_random_e8_1        := 6
LBIST_SCENARIO_random_e8_1      := random_regression
LBIST_SEED_random_e8_1          := 1
LBIST_TOP_TESTS                 += random_large_1
LBIST_CONFIG_random_large_1     := 3
LBIST_SCENARIO_random_large_1   := random_regression
LBIST_SEED_random_large_1       := 1
