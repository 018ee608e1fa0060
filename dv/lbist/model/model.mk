# ============================================================================
# model.mk : logic BIST reference model targets
# ============================================================================

# ----------------------------------------------------------------------------
# Encoding figure of the production row
# ----------------------------------------------------------------------------
# Not part of make test. Fails when the reset-I share is below the budget.
LBIST_ENCODING_CONFIG := 0
LBIST_ENCODING_CUBES  := 2000
LBIST_ENCODING_CARE   := 1.0
LBIST_ENCODING_SEED   := 1
LBIST_ENCODING_TARGET := 99.0

.PHONY: lbist-encoding
lbist-encoding:
	$(PYTHON) dv/lbist/model/measure_encoding.py --config $(LBIST_ENCODING_CONFIG) \
	  --cubes $(LBIST_ENCODING_CUBES) --care $(LBIST_ENCODING_CARE) \
	  --seed $(LBIST_ENCODING_SEED) --target $(LBIST_ENCODING_TARGET)
