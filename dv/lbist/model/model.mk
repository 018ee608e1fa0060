# ============================================================================
# model.mk : logic BIST reference model targets
# ============================================================================

# ----------------------------------------------------------------------------
# Encoding figures of the production and largest rows
# ----------------------------------------------------------------------------
# Not part of make test. Fails when the production row's reset-I share is
# below the budget. The largest row has no budget and is measured at its
# reset I only.
LBIST_ENCODING_CONFIG       := 0
LBIST_ENCODING_LARGE_CONFIG := 3
LBIST_ENCODING_CUBES        := 2000
LBIST_ENCODING_CARE         := 1.0
LBIST_ENCODING_SEED         := 1
LBIST_ENCODING_TARGET       := 99.0

.PHONY: lbist-encoding
lbist-encoding:
	$(PYTHON) dv/lbist/model/measure_encoding.py --config $(LBIST_ENCODING_CONFIG) \
	  --cubes $(LBIST_ENCODING_CUBES) --care $(LBIST_ENCODING_CARE) \
	  --seed $(LBIST_ENCODING_SEED) --target $(LBIST_ENCODING_TARGET)
	$(PYTHON) dv/lbist/model/measure_encoding.py --config $(LBIST_ENCODING_LARGE_CONFIG) \
	  --cubes $(LBIST_ENCODING_CUBES) --care $(LBIST_ENCODING_CARE) \
	  --seed $(LBIST_ENCODING_SEED) --reset-only

# ----------------------------------------------------------------------------
# Compression runs of encoded cubes
# ----------------------------------------------------------------------------
LBIST_TOP_TESTS                     += compress_prod
LBIST_CONFIG_compress_prod          := 0
LBIST_TOP_TESTS                     += compress_e1
LBIST_CONFIG_compress_e1            := 5
LBIST_TOP_TESTS                     += compress_e8
LBIST_CONFIG_compress_e8            := 6
LBIST_TOP_TESTS                     += compress_gaps
LBIST_CONFIG_compress_gaps          := 4
LBIST_TOP_TESTS                     += compress_overrun
LBIST_CONFIG_compress_overrun       := 4
LBIST_TOP_TESTS                     += compress_init_zero
LBIST_CONFIG_compress_init_zero     := 4
LBIST_TOP_TESTS                     += compress_init_max
LBIST_CONFIG_compress_init_max      := 4
LBIST_TOP_TESTS                     += compress_x_fourstate
LBIST_CONFIG_compress_x_fourstate   := 4
LBIST_TOP_TESTS                     += compress_then_selftest
LBIST_CONFIG_compress_then_selftest := 4
LBIST_TOP_TESTS                     += compress_reset_load
LBIST_CONFIG_compress_reset_load    := 4

# four-state X source, simulator only
LBIST_SIM_ONLY                      += compress_x_fourstate
