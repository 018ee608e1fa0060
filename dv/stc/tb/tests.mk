# ============================================================================
# tests.mk : self-test controller top-level tests and their rows
# ============================================================================

# ----------------------------------------------------------------------------
# Power-on schedule of every row
# ----------------------------------------------------------------------------
STC_TOP_TESTS            += por_prod
STC_CONFIG_por_prod      := 0
STC_TOP_TESTS            += por_minimal
STC_CONFIG_por_minimal   := 1
STC_TOP_TESTS            += por_wide
STC_CONFIG_por_wide      := 2
STC_TOP_TESTS            += por_test
STC_CONFIG_por_test      := 3
STC_TOP_TESTS            += por_slow
STC_CONFIG_por_slow      := 4
STC_TOP_TESTS            += por_timer
STC_CONFIG_por_timer     := 5
