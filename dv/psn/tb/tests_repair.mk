# ============================================================================
# tests_repair.mk : top-level tests of the memory repair flow
# ============================================================================

# ----------------------------------------------------------------------------
# Whole flow
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                  += rep_flow_small8
PSN_CONFIG_rep_flow_small8      = 1
PSN_TOP_TESTS                  += rep_flow_small16
PSN_CONFIG_rep_flow_small16     = 2
PSN_TOP_TESTS                  += rep_flow_small32
PSN_CONFIG_rep_flow_small32     = 3
PSN_TOP_TESTS                  += rep_flow_system
PSN_CONFIG_rep_flow_system      = 4

# ----------------------------------------------------------------------------
# Analysis
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                  += rep_random_maps
PSN_CONFIG_rep_random_maps      = 1
PSN_TOP_TESTS                  += rep_second_insertion
PSN_CONFIG_rep_second_insertion = 1
PSN_TOP_TESTS                  += rep_full_rate
PSN_CONFIG_rep_full_rate        = 1
PSN_TOP_TESTS                  += rep_cmd_meets_event
PSN_CONFIG_rep_cmd_meets_event  = 1
PSN_TOP_TESTS                  += rep_unrepairable
PSN_CONFIG_rep_unrepairable     = 1

# ----------------------------------------------------------------------------
# Fuses
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                  += rep_fuse_full
PSN_CONFIG_rep_fuse_full        = 5
PSN_TOP_TESTS                  += rep_verify_fail_data
PSN_CONFIG_rep_verify_fail_data = 1
PSN_TOP_TESTS                  += rep_verify_fail_valid
PSN_CONFIG_rep_verify_fail_valid = 1
PSN_TOP_TESTS                  += rep_reset_mid_load
PSN_CONFIG_rep_reset_mid_load   = 1
PSN_TOP_TESTS                  += rep_reset_mid_program
PSN_CONFIG_rep_reset_mid_program = 1
PSN_TOP_TESTS                  += rep_reload_appended
PSN_CONFIG_rep_reload_appended  = 2
PSN_TOP_TESTS                  += rep_load_bound_small8
PSN_CONFIG_rep_load_bound_small8 = 1
PSN_TOP_TESTS                  += rep_load_bound_prod
PSN_CONFIG_rep_load_bound_prod  = 0

# ----------------------------------------------------------------------------
# Status timing
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                  += rep_status_timing_small8
PSN_CONFIG_rep_status_timing_small8 = 1
PSN_TOP_TESTS                  += rep_status_timing_small32
PSN_CONFIG_rep_status_timing_small32 = 3

# ----------------------------------------------------------------------------
# Held LO halves
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                  += rep_held_halves_small8
PSN_CONFIG_rep_held_halves_small8 = 1
PSN_TOP_TESTS                  += rep_held_halves_prod
PSN_CONFIG_rep_held_halves_prod = 0

# ----------------------------------------------------------------------------
# Commands refused while busy
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                  += rep_refused_busy
PSN_CONFIG_rep_refused_busy     = 1
