# ============================================================================
# mutants.mk : self-test controller mutant runs
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# Units whose rows run in the check, each added once its own tests pass
STC_MUTANT_CI_UNITS ?= stc_regs stc_seq stc_engine stc_timer stc
STC_MUTANT_TIMEOUT  ?= 300

.PHONY: mutants-stc mutants-stc-ci

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
mutants-stc: stc-present
	$(PYTHON) $(MUTANT_SCRIPT) --block stc run --jobs $(MUTANT_JOBS) --timeout $(STC_MUTANT_TIMEOUT)

mutants-stc-ci: stc-present
	$(PYTHON) $(MUTANT_SCRIPT) --block stc check --jobs $(MUTANT_JOBS) --timeout $(STC_MUTANT_TIMEOUT) \
	  --units "$(STC_MUTANT_CI_UNITS)"
