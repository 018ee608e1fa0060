# ============================================================================
# mutants.mk : mutation runs of the RTL against the tests
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
MUTANT_SCRIPT  := scripts/mutants.py
MUTANT_JOBS    ?= 6
# The slowest kill, m02 by the cycle watchdog of 3,000,000 edges, took 29 to
# 58 s, so the wall-clock limit leaves room for a loaded machine.
MUTANT_TIMEOUT ?= 300

# Units whose rows run in CI, each added once its own tests pass
MUTANT_CI_UNITS ?= addr_gen apb_regs collar element_rom fail_fifo lookahead mbist order_file \
                   prog_check sequencer tdr transparent

.PHONY: mutants mutants-changed mutants-ci

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
mutants: rtl-present
	$(PYTHON) $(MUTANT_SCRIPT) run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

mutants-changed: rtl-present
	$(PYTHON) $(MUTANT_SCRIPT) run --changed --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

mutants-ci: rtl-present
	$(PYTHON) $(MUTANT_SCRIPT) check --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --units "$(MUTANT_CI_UNITS)"
