# ============================================================================
# tests.mk : logic BIST top-level tests and their rows
# ============================================================================

# ----------------------------------------------------------------------------
# Good core on each row
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += good_small
LBIST_CONFIG_good_small           := 4
LBIST_TOP_TESTS                   += good_minimal
LBIST_CONFIG_good_minimal         := 1
LBIST_TOP_TESTS                   += good_e1
LBIST_CONFIG_good_e1              := 5
LBIST_TOP_TESTS                   += good_e8
LBIST_CONFIG_good_e8              := 6
LBIST_TOP_TESTS                   += good_large
LBIST_CONFIG_good_large           := 3

# ----------------------------------------------------------------------------
# Short runs of the production row, also on its netlist
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += selftest_prod
LBIST_CONFIG_selftest_prod        := 0
LBIST_TOP_TESTS                   += selftest_prod_fail
LBIST_CONFIG_selftest_prod_fail   := 0

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += shift_delay
LBIST_CONFIG_shift_delay          := 4
LBIST_TOP_TESTS                   += capture_setup
LBIST_CONFIG_capture_setup        := 4
LBIST_TOP_TESTS                   += capture_pulses
LBIST_CONFIG_capture_pulses       := 4
LBIST_TOP_TESTS                   += patterns_one
LBIST_CONFIG_patterns_one         := 4
LBIST_TOP_TESTS                   += patterns_many
LBIST_CONFIG_patterns_many        := 1
LBIST_TOP_TESTS                   += load_lchain
LBIST_CONFIG_load_lchain          := 4
LBIST_TOP_TESTS                   += load_oneflop
LBIST_CONFIG_load_oneflop         := 2

# ----------------------------------------------------------------------------
# Read-back and outputs during a run
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += reads_during_run
LBIST_CONFIG_reads_during_run     := 4
LBIST_TOP_TESTS                   += selftest_ch_out
LBIST_CONFIG_selftest_ch_out      := 4

# ----------------------------------------------------------------------------
# Stuck-at faults
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += stuck_small_a
LBIST_CONFIG_stuck_small_a        := 4
LBIST_TOP_TESTS                   += stuck_small_b
LBIST_CONFIG_stuck_small_b        := 4
LBIST_TOP_TESTS                   += stuck_minimal
LBIST_CONFIG_stuck_minimal        := 1
LBIST_TOP_TESTS                   += stuck_e1
LBIST_CONFIG_stuck_e1             := 5
LBIST_TOP_TESTS                   += stuck_e8
LBIST_CONFIG_stuck_e8             := 6
LBIST_TOP_TESTS                   += stuck_large
LBIST_CONFIG_stuck_large          := 3
LBIST_TOP_TESTS                   += stuck_oneflop
LBIST_CONFIG_stuck_oneflop        := 2

# ----------------------------------------------------------------------------
# Transition faults, P = 2 against P = 1
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += transition_rise
LBIST_CONFIG_transition_rise      := 4
LBIST_TOP_TESTS                   += transition_fall
LBIST_CONFIG_transition_fall      := 4

# ----------------------------------------------------------------------------
# Errors in two chains a few shifts apart
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += two_chain_errors
LBIST_CONFIG_two_chain_errors     := 4

# ----------------------------------------------------------------------------
# X sources
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += x_masked
LBIST_CONFIG_x_masked             := 4
LBIST_TOP_TESTS                   += x_spread_masked
LBIST_CONFIG_x_spread_masked      := 4
LBIST_TOP_TESTS                   += x_spread_unmasked
LBIST_CONFIG_x_spread_unmasked    := 4
LBIST_TOP_TESTS                   += x_fourstate_masked
LBIST_CONFIG_x_fourstate_masked   := 4
LBIST_TOP_TESTS                   += x_fourstate_unmasked
LBIST_CONFIG_x_fourstate_unmasked := 4

# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += regs_small
LBIST_CONFIG_regs_small           := 4
LBIST_TOP_TESTS                   += regs_minimal
LBIST_CONFIG_regs_minimal         := 1
LBIST_TOP_TESTS                   += regs_large
LBIST_CONFIG_regs_large           := 3

# ----------------------------------------------------------------------------
# Settings check
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += refuse_causes
LBIST_CONFIG_refuse_causes        := 4
LBIST_TOP_TESTS                   += refuse_short_load
LBIST_CONFIG_refuse_short_load    := 4

# ----------------------------------------------------------------------------
# Writes around and during a run
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += write_before_start
LBIST_CONFIG_write_before_start   := 4
LBIST_TOP_TESTS                   += busy_writes
LBIST_CONFIG_busy_writes          := 4

# ----------------------------------------------------------------------------
# Power-on start
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += por_release
LBIST_CONFIG_por_release          := 4
LBIST_TOP_TESTS                   += por_after_writes
LBIST_CONFIG_por_after_writes     := 4
LBIST_TOP_TESTS                   += por_collision
LBIST_CONFIG_por_collision        := 4

# ----------------------------------------------------------------------------
# ABORT
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += abort_load
LBIST_CONFIG_abort_load           := 4
LBIST_TOP_TESTS                   += abort_capture
LBIST_CONFIG_abort_capture        := 4
LBIST_TOP_TESTS                   += abort_entry
LBIST_CONFIG_abort_entry          := 4
LBIST_TOP_TESTS                   += abort_after_por
LBIST_CONFIG_abort_after_por      := 4
LBIST_TOP_TESTS                   += abort_exit
LBIST_CONFIG_abort_exit           := 4

# ----------------------------------------------------------------------------
# Reset during a run
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += reset_load
LBIST_CONFIG_reset_load           := 4
LBIST_TOP_TESTS                   += reset_capture
LBIST_CONFIG_reset_capture        := 4

# ----------------------------------------------------------------------------
# Reset runs with the row's GOLDEN
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                   += golden_minimal
LBIST_CONFIG_golden_minimal       := 1
LBIST_TOP_TESTS                   += golden_oneflop
LBIST_CONFIG_golden_oneflop       := 2
LBIST_TOP_TESTS                   += golden_large
LBIST_CONFIG_golden_large         := 3
LBIST_TOP_TESTS                   += golden_small
LBIST_CONFIG_golden_small         := 4
LBIST_TOP_TESTS                   += golden_e1
LBIST_CONFIG_golden_e1            := 5
LBIST_TOP_TESTS                   += golden_e8
LBIST_CONFIG_golden_e8            := 6

# four-state X sources, simulator only
LBIST_SIM_ONLY                    += x_fourstate_masked x_fourstate_unmasked
