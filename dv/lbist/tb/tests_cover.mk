# ============================================================================
# tests_cover.mk : logic BIST tests written for the cover points
# ============================================================================

# ----------------------------------------------------------------------------
# ABORT and dropped words in a compression run
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                     += cover_compress_abort
LBIST_CONFIG_cover_compress_abort   := 4
