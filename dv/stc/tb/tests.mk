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

# ----------------------------------------------------------------------------
# ABORT
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += abort_hold_wait
STC_CONFIG_abort_hold_wait               := 3
STC_TOP_TESTS                            += abort_before_first_step
STC_CONFIG_abort_before_first_step       := 3
STC_TOP_TESTS                            += abort_start_edge
STC_CONFIG_abort_start_edge              := 3
STC_TOP_TESTS                            += abort_between_steps
STC_CONFIG_abort_between_steps           := 3
STC_TOP_TESTS                            += abort_end_edge
STC_CONFIG_abort_end_edge                := 3
STC_TOP_TESTS                            += abort_running
STC_CONFIG_abort_running                 := 3
STC_TOP_TESTS                            += abort_power_on
STC_CONFIG_abort_power_on                := 3
STC_TOP_TESTS                            += abort_collide
STC_CONFIG_abort_collide                 := 3
STC_TOP_TESTS                            += abort_at_grant
STC_CONFIG_abort_at_grant                := 3
STC_TOP_TESTS                            += abort_at_hold_end
STC_CONFIG_abort_at_hold_end             := 3
STC_TOP_TESTS                            += abort_at_request
STC_CONFIG_abort_at_request              := 3

# ----------------------------------------------------------------------------
# Field requests, hold handshake and period timer
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += start_keyed
STC_CONFIG_start_keyed                   := 3
STC_TOP_TESTS                            += start_before_release
STC_CONFIG_start_before_release          := 3
STC_TOP_TESTS                            += start_while_busy
STC_CONFIG_start_while_busy              := 3
STC_TOP_TESTS                            += refusal_causes
STC_CONFIG_refusal_causes                := 3
STC_TOP_TESTS                            += refusal_timer_locked
STC_CONFIG_refusal_timer_locked          := 3
STC_TOP_TESTS                            += hold_not_granted
STC_CONFIG_hold_not_granted              := 3
STC_TOP_TESTS                            += hold_stale_ack
STC_CONFIG_hold_stale_ack                := 3
STC_TOP_TESTS                            += hold_ack_drop
STC_CONFIG_hold_ack_drop                 := 3
STC_TOP_TESTS                            += timer_period_one
STC_CONFIG_timer_period_one              := 3
STC_TOP_TESTS                            += timer_period_large
STC_CONFIG_timer_period_large            := 3
STC_TOP_TESTS                            += timer_while_busy
STC_CONFIG_timer_while_busy              := 3
STC_TOP_TESTS                            += timer_meets_write
STC_CONFIG_timer_meets_write             := 3
STC_TOP_TESTS                            += start_meets_timer
STC_CONFIG_start_meets_timer             := 3
STC_TOP_TESTS                            += clear_meets_fault
STC_CONFIG_clear_meets_fault             := 3
STC_TOP_TESTS                            += irq_enables
STC_CONFIG_irq_enables                   := 3
STC_TOP_TESTS                            += counts_saturate
STC_CONFIG_counts_saturate               := 3
STC_TOP_TESTS                            += missed_meets_timer
STC_CONFIG_missed_meets_timer            := 3

# ----------------------------------------------------------------------------
# STOP
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += stop_period_one
STC_CONFIG_stop_period_one               := 3
STC_TOP_TESTS                            += stop_locked
STC_CONFIG_stop_locked                   := 3
STC_TOP_TESTS                            += stop_with_start
STC_CONFIG_stop_with_start               := 3
STC_TOP_TESTS                            += stop_idle
STC_CONFIG_stop_idle                     := 3
STC_TOP_TESTS                            += stop_before_release
STC_CONFIG_stop_before_release           := 5

# ----------------------------------------------------------------------------
# Register access and LOCK
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += access_map
STC_CONFIG_access_map                    := 3
STC_TOP_TESTS                            += shift_limit
STC_CONFIG_shift_limit                   := 3
STC_TOP_TESTS                            += lock_writes
STC_CONFIG_lock_writes                   := 3
STC_TOP_TESTS                            += reads_during_schedule
STC_CONFIG_reads_during_schedule         := 3

# ----------------------------------------------------------------------------
# Reset and por_go
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += reset_phases
STC_CONFIG_reset_phases                  := 3
STC_TOP_TESTS                            += reset_engine_running
STC_CONFIG_reset_engine_running          := 3
STC_TOP_TESTS                            += por_go_timing
STC_CONFIG_por_go_timing                 := 3

# ----------------------------------------------------------------------------
# Wide and production rows
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += wide_outcomes
STC_CONFIG_wide_outcomes                 := 2
STC_TOP_TESTS                            += prod_field
STC_CONFIG_prod_field                    := 0

# ----------------------------------------------------------------------------
# Rows with their own reset settings
# ----------------------------------------------------------------------------
STC_TOP_TESTS                            += timer_from_reset
STC_CONFIG_timer_from_reset              := 5
STC_TOP_TESTS                            += minimal_field
STC_CONFIG_minimal_field                 := 1
