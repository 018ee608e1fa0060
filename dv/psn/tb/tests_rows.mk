# ============================================================================
# tests_rows.mk : top-level tests of the scan-only row
# ============================================================================

# ----------------------------------------------------------------------------
# SCANONLY (CONFIG 7)
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                   += regs_scanonly
PSN_CONFIG_regs_scanonly         = 7
PSN_TOP_TESTS                   += scan_faulty_scanonly
PSN_CONFIG_scan_faulty_scanonly  = 7
PSN_TOP_TESTS                   += fuse_scanonly
PSN_CONFIG_fuse_scanonly         = 7
