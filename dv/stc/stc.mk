# ============================================================================
# stc.mk : self-test controller lint, elaboration and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
STC_LIST := rtl/stc/ast_stc.f
STC_TOP  := ast_stc

STC_SOURCES = $(filter-out +% -%,$(shell cat $(STC_LIST) 2>/dev/null))

.PHONY: stc-present stc-lint stc-elab stc-test

stc-present:
	@test -f $(STC_LIST) || { echo "missing file list $(STC_LIST)"; exit 1; }
	@missing=0; \
	for file in $(STC_SOURCES); do \
	  test -f $$file || { echo "missing RTL source $$file"; missing=1; }; \
	done; \
	exit $$missing

# Lint, elaboration and the unit-level rules are filled in below this line.
stc-lint: stc-present
	@echo "FAIL lint self-test controller: no lint rule yet"; exit 1

stc-elab: stc-present
	@echo "FAIL synthesis lint self-test controller: no elaboration rule yet"; exit 1

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
STC_TESTS :=
-include dv/stc/tb/tb.mk
-include dv/stc/sys/sys.mk
ifeq ($(strip $(STC_TESTS)),)
STC_TESTS += stc.none
endif

$(TEST_DIR)/stc.none.result: FORCE
	$(call run_test,stc.none,true,no self-test controller test yet,)
