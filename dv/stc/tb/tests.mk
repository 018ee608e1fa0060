# ============================================================================
# tests.mk : self-test controller top-level tests and their rows
# ============================================================================

# ----------------------------------------------------------------------------
# Power-on schedule of every row
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += por_prod
STC_CONFIG_por_prod                      := 0
STC_TOP_TESTS                            += por_minimal
STC_CONFIG_por_minimal                   := 1
STC_TOP_TESTS                            += por_wide
STC_CONFIG_por_wide                      := 2
STC_TOP_TESTS                            += por_test
STC_CONFIG_por_test                      := 3
STC_TOP_TESTS                            += por_slow
STC_CONFIG_por_slow                      := 4
STC_TOP_TESTS                            += por_timer
STC_CONFIG_por_timer                     := 5

# ----------------------------------------------------------------------------
# Outcomes on critical and non-critical steps
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += outcome_fail
STC_CONFIG_outcome_fail                  := 3
STC_TOP_TESTS                            += outcome_refused_high
STC_CONFIG_outcome_refused_high          := 3
STC_TOP_TESTS                            += outcome_refused_pulse
STC_CONFIG_outcome_refused_pulse         := 3
STC_TOP_TESTS                            += outcome_busy
STC_CONFIG_outcome_busy                  := 3
STC_TOP_TESTS                            += outcome_timeout
STC_CONFIG_outcome_timeout               := 3
STC_TOP_TESTS                            += outcome_pass_late
STC_CONFIG_outcome_pass_late             := 3
STC_TOP_TESTS                            += timeout_edge
STC_CONFIG_timeout_edge                  := 3

# ----------------------------------------------------------------------------
# HUNG, BUSY and stale done
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += hung_later_step
STC_CONFIG_hung_later_step               := 3
STC_TOP_TESTS                            += hung_read
STC_CONFIG_hung_read                     := 3
STC_TOP_TESTS                            += sr1_stale_timeout
STC_CONFIG_sr1_stale_timeout             := 3
STC_TOP_TESTS                            += sr1_busy_own_run
STC_CONFIG_sr1_busy_own_run              := 3
STC_TOP_TESTS                            += sr1_engine_reset
STC_CONFIG_sr1_engine_reset              := 3
STC_TOP_TESTS                            += sr1_accept_window
STC_CONFIG_sr1_accept_window             := 3

# ----------------------------------------------------------------------------
# Stop-on-fail
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += sof_stop
STC_CONFIG_sof_stop                      := 3
STC_TOP_TESTS                            += sof_noncrit_left
STC_CONFIG_sof_noncrit_left              := 3
STC_TOP_TESTS                            += por_sof_fail
STC_CONFIG_por_sof_fail                  := 3

# ----------------------------------------------------------------------------
# Consecutive steps on one engine
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += sr5_shared_engine
STC_CONFIG_sr5_shared_engine             := 3
STC_TOP_TESTS                            += sr5_slow_engine
STC_CONFIG_sr5_slow_engine               := 4
