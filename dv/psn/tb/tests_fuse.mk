# ============================================================================
# tests_fuse.mk : top-level tests of the fuse controller
# ============================================================================

# ----------------------------------------------------------------------------
# Blank read-back after PROGRAM
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                          += fuse_blank_readback_small8
PSN_CONFIG_fuse_blank_readback_small8   = 1
PSN_TOP_TESTS                          += fuse_blank_readback_small16
PSN_CONFIG_fuse_blank_readback_small16  = 2

# ----------------------------------------------------------------------------
# PROGRAM timing, BUSY, DONE, FULL and refused commands
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                          += fuse_timing_small8
PSN_CONFIG_fuse_timing_small8           = 1
PSN_TOP_TESTS                          += fuse_timing_small16
PSN_CONFIG_fuse_timing_small16          = 2
PSN_TOP_TESTS                          += fuse_timing_small32
PSN_CONFIG_fuse_timing_small32          = 3
PSN_TOP_TESTS                          += fuse_timing_chain3
PSN_CONFIG_fuse_timing_chain3           = 5
PSN_TOP_TESTS                          += fuse_timing_system
PSN_CONFIG_fuse_timing_system           = 4
PSN_TOP_TESTS                          += fuse_timing_prod
PSN_CONFIG_fuse_timing_prod             = 0
