# ============================================================================
# tests_cover.mk : top-level tests written for cover points
# ============================================================================

# ----------------------------------------------------------------------------
# Field shapes in both modes, one row per word width
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                    += cover_fields_w8
PSN_CONFIG_cover_fields_w8        = 1
PSN_TOP_TESTS                    += cover_fields_w16
PSN_CONFIG_cover_fields_w16       = 2
PSN_TOP_TESTS                    += cover_fields_w32
PSN_CONFIG_cover_fields_w32       = 3

# ----------------------------------------------------------------------------
# Frame format
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                    += cover_c16_compare
PSN_CONFIG_cover_c16_compare      = 2

# ----------------------------------------------------------------------------
# Fuse list and repair host refusals
# ----------------------------------------------------------------------------
PSN_TOP_TESTS                    += cover_fuse_skips_full
PSN_CONFIG_cover_fuse_skips_full  = 5
PSN_TOP_TESTS                    += cover_fuse_skips_full_prod
PSN_CONFIG_cover_fuse_skips_full_prod = 0
PSN_TOP_TESTS                    += cover_rh_refusals
PSN_CONFIG_cover_rh_refusals      = 1
