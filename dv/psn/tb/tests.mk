# ============================================================================
# tests.mk : top-level tests of the scan network and their rows
# ============================================================================

# ----------------------------------------------------------------------------
# Register access
# ----------------------------------------------------------------------------
PSN_TOP_TESTS      += regs_small8
PSN_CONFIG_regs_small8 = 1
PSN_TOP_TESTS      += regs_small16
PSN_CONFIG_regs_small16 = 2
PSN_TOP_TESTS      += regs_small32
PSN_CONFIG_regs_small32 = 3
PSN_TOP_TESTS      += regs_prod
PSN_CONFIG_regs_prod = 0
PSN_TOP_TESTS      += regs_system
PSN_CONFIG_regs_system = 4
PSN_TOP_TESTS      += regs_chain3
PSN_CONFIG_regs_chain3 = 5
PSN_TOP_TESTS      += regs_gaps
PSN_CONFIG_regs_gaps = 2

# ----------------------------------------------------------------------------
# Scan patterns
# ----------------------------------------------------------------------------
PSN_TOP_TESTS      += scan_unload
PSN_CONFIG_scan_unload = 2
PSN_TOP_TESTS      += scan_compare_good
PSN_CONFIG_scan_compare_good = 3
PSN_TOP_TESTS      += scan_compare_faulty
PSN_CONFIG_scan_compare_faulty = 1
PSN_TOP_TESTS      += scan_gaps
PSN_CONFIG_scan_gaps = 2
PSN_TOP_TESTS      += scan_restart
PSN_CONFIG_scan_restart = 2
PSN_TOP_TESTS      += scan_disabled_host
PSN_CONFIG_scan_disabled_host = 1
PSN_TOP_TESTS      += scan_busy
PSN_CONFIG_scan_busy = 2
PSN_TOP_TESTS      += scan_prod
PSN_CONFIG_scan_prod = 0
PSN_TOP_TESTS      += pr3_capture_too_short
PSN_CONFIG_pr3_capture_too_short = 1
PSN_TOP_TESTS      += pr3_capture_long_enough
PSN_CONFIG_pr3_capture_long_enough = 1

# ----------------------------------------------------------------------------
# Errors and recovery
# ----------------------------------------------------------------------------
PSN_TOP_TESTS      += err_crc_resync
PSN_CONFIG_err_crc_resync = 1
PSN_TOP_TESTS      += err_opcode
PSN_CONFIG_err_opcode = 2
PSN_TOP_TESTS      += err_bcast_read
PSN_CONFIG_err_bcast_read = 3
PSN_TOP_TESTS      += err_absent
PSN_CONFIG_err_absent = 2
PSN_TOP_TESTS      += err_length
PSN_CONFIG_err_length = 1
PSN_TOP_TESTS      += err_write_ro
PSN_CONFIG_err_write_ro = 2
PSN_TOP_TESTS      += err_field
PSN_CONFIG_err_field = 2
PSN_TOP_TESTS      += err_format
PSN_CONFIG_err_format = 3
PSN_TOP_TESTS      += err_sh_cmd
PSN_CONFIG_err_sh_cmd = 1

# ----------------------------------------------------------------------------
# Reset and stream order at the root
# ----------------------------------------------------------------------------
PSN_TOP_TESTS      += reset_mid_packet
PSN_CONFIG_reset_mid_packet = 2
PSN_TOP_TESTS      += reset_first_words
PSN_CONFIG_reset_first_words = 1
PSN_TOP_TESTS      += pr4_stream_in_load
PSN_CONFIG_pr4_stream_in_load = 3
PSN_TOP_TESTS      += pr1_status_clear_b2b
PSN_CONFIG_pr1_status_clear_b2b = 1
PSN_TOP_TESTS      += pr1_status_clear_gap
PSN_CONFIG_pr1_status_clear_gap = 1
PSN_TOP_TESTS      += pr1_frame_scan_b2b
PSN_CONFIG_pr1_frame_scan_b2b = 2
PSN_TOP_TESTS      += pr1_frame_scan_gap
PSN_CONFIG_pr1_frame_scan_gap = 2

# ----------------------------------------------------------------------------
# Scan host corners
# ----------------------------------------------------------------------------
PSN_TOP_TESTS      += scan_clear_between
PSN_CONFIG_scan_clear_between = 2
PSN_TOP_TESTS      += scan_high_offset
PSN_CONFIG_scan_high_offset = 3
PSN_TOP_TESTS      += scan_disable_ends_sequence
PSN_CONFIG_scan_disable_ends_sequence = 1
PSN_TOP_TESTS      += scan_fail_count_saturates
PSN_CONFIG_scan_fail_count_saturates = 5
PSN_TOP_TESTS      += reset_mid_scan
PSN_CONFIG_reset_mid_scan = 2
PSN_TOP_TESTS      += scan_status_t3
PSN_CONFIG_scan_status_t3 = 3

# ----------------------------------------------------------------------------
# Random packet mixes
# ----------------------------------------------------------------------------
PSN_TOP_TESTS      += random_mix_small8
PSN_CONFIG_random_mix_small8 = 1
PSN_TOP_TESTS      += random_mix_small16
PSN_CONFIG_random_mix_small16 = 2
PSN_TOP_TESTS      += random_mix_small32
PSN_CONFIG_random_mix_small32 = 3
PSN_TOP_TESTS      += random_mix_prod
PSN_CONFIG_random_mix_prod = 0

# ----------------------------------------------------------------------------
# Other word widths and the reset release edge
# ----------------------------------------------------------------------------
PSN_TOP_TESTS      += pr1_status_clear_b2b_w32
PSN_CONFIG_pr1_status_clear_b2b_w32 = 3
PSN_TOP_TESTS      += pr1_frame_scan_b2b_w32
PSN_CONFIG_pr1_frame_scan_b2b_w32 = 3
PSN_TOP_TESTS      += err_crc_resync_w16
PSN_CONFIG_err_crc_resync_w16 = 2
PSN_TOP_TESTS      += err_crc_resync_w32
PSN_CONFIG_err_crc_resync_w32 = 3
PSN_TOP_TESTS      += reset_release_quiet
PSN_CONFIG_reset_release_quiet = 1
PSN_TOP_TESTS      += reset_release_drop
PSN_CONFIG_reset_release_drop = 1
PSN_TOP_TESTS      += scan_format_lowered
PSN_CONFIG_scan_format_lowered = 2
PSN_TOP_TESTS      += scan_reset_format
PSN_CONFIG_scan_reset_format = 2
