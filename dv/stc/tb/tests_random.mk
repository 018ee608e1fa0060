# ============================================================================
# tests_random.mk : self-test controller random tests and their rows
# ============================================================================

# ----------------------------------------------------------------------------
# Main test row, three seeds
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += random_test_1
STC_CONFIG_random_test_1                 := 3
STC_TOP_TESTS                            += random_test_2
STC_CONFIG_random_test_2                 := 3
STC_TOP_TESTS                            += random_test_3
STC_CONFIG_random_test_3                 := 3

# ----------------------------------------------------------------------------
# Slow engine, sixteen engines, the timer from reset and one engine
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += random_slow_1
STC_CONFIG_random_slow_1                 := 4
STC_TOP_TESTS                            += random_wide_1
STC_CONFIG_random_wide_1                 := 2
STC_TOP_TESTS                            += random_timer_1
STC_CONFIG_random_timer_1                := 5
STC_TOP_TESTS                            += random_minimal_1
STC_CONFIG_random_minimal_1              := 1

# ----------------------------------------------------------------------------
# Production row, two seeds
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += random_prod_1
STC_CONFIG_random_prod_1                 := 0
STC_TOP_TESTS                            += random_prod_2
STC_CONFIG_random_prod_2                 := 0
