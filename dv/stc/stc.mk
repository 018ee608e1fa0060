# ============================================================================
# stc.mk : self-test controller lint, elaboration and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
STC_LIST           := rtl/stc/ast_stc.f
STC_TOP            := ast_stc
STC_WAIVERS        := rtl/stc/ast_stc_lint.vlt
STC_LINT_CONFIGS   := 0 1 2 3 4 5
STC_ELAB_CONFIGS   := 0 2
STC_REFUSED_CONFIG := 6
STC_REFUSED_TEXT   := ast_stc_config_row_breaks_a_limit

STC_SOURCES = $(filter-out +% -%,$(shell cat $(STC_LIST) 2>/dev/null))

# Verilator runs every test a second time, from a random start state.
STC_VERILATOR     := verilator
STC_VL_FLAGS      := --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint \
                     -Wno-style --build-jobs 2
STC_VL_CXX        := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=
STC_VL_RUN_FLAGS  := +verilator+seed+1 +verilator+rand+reset+2 +verilator+error+limit+20
STC_VL_DIR         = $(TEST_DIR)/stc_vl

.PHONY: stc-present stc-lint stc-elab stc-test

stc-present:
	@test -f $(STC_LIST) || { echo "missing file list $(STC_LIST)"; exit 1; }
	@missing=0; \
	for file in $(STC_SOURCES); do \
	  test -f $$file || { echo "missing RTL source $$file"; missing=1; }; \
	done; \
	exit $$missing

# ----------------------------------------------------------------------------
# Lint of every shipped row
# ----------------------------------------------------------------------------
stc-lint: stc-present
	@mkdir -p $(LINT_DIR)
	@status=0; \
	for config in $(STC_LINT_CONFIGS); do \
	  log=$(LINT_DIR)/stc_verilator_config$$config.log; \
	  if $(LINT_VERILATOR) $(LINT_VERILATOR_FLAGS) $(LINT_VERILATOR_TOP) $(STC_TOP) \
	       $(LINT_VERILATOR_PARAM)CONFIG=$$config $(STC_WAIVERS) -f $(STC_LIST) > $$log 2>&1 \
	     && ! grep -q '%Warning' $$log; then \
	    echo "PASS lint verilator self-test controller config $$config"; \
	  else \
	    echo "FAIL lint verilator self-test controller config $$config ($$log)"; \
	    grep -m 20 -E '%(Warning|Error)' $$log; status=1; \
	  fi; \
	  log=$(LINT_DIR)/stc_slang_config$$config.log; \
	  if $(LINT_SLANG) $(LINT_SLANG_FLAGS) $(LINT_SLANG_TOP) $(STC_TOP) \
	       $(LINT_SLANG_PARAM)CONFIG=$$config -f $(STC_LIST) > $$log 2>&1; then \
	    echo "PASS lint slang self-test controller config $$config"; \
	  else \
	    echo "FAIL lint slang self-test controller config $$config ($$log)"; \
	    grep -m 20 -E 'error|warning' $$log; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Synthesis lint of the production and widest rows
# ----------------------------------------------------------------------------
stc-elab: stc-present
	@mkdir -p $(ELAB_DIR)
	@status=0; \
	for config in $(STC_ELAB_CONFIGS); do \
	  log=$(ELAB_DIR)/stc_config$$config.log; \
	  if $(ELAB_LINT) $(ELAB_LINT_TOP) $(STC_TOP) $(ELAB_LINT_FLAGS) \
	       $(ELAB_LINT_PARAM)CONFIG=$$config $(ELAB_LINT_LIST) $(STC_LIST) > $$log 2>&1; then \
	    if grep -q $(ELAB_FAIL_MATCH) $$log; then \
	      echo "FAIL synthesis lint self-test controller config $$config: a warning of class $(ELAB_FAIL_CODES)"; \
	      grep $(ELAB_FAIL_MATCH) $$log; status=1; \
	    else \
	      echo "PASS synthesis lint self-test controller config $$config"; grep -i 'warning' $$log || true; \
	    fi; \
	  else \
	    echo "FAIL synthesis lint self-test controller config $$config ($$log)"; tail -n 30 $$log; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
# The included files add the top-level and system tests to STC_TESTS.
STC_VERILATOR_RUNS ?= 1
stc_vl_runs = $(if $(filter 1,$(STC_VERILATOR_RUNS)),$(1))

STC_UNIT_DIRS := $(patsubst dv/stc/unit/%/,%,$(wildcard dv/stc/unit/*/))

STC_TESTS := $(STC_UNIT_DIRS:%=stc.unit.%) $(call stc_vl_runs,$(STC_UNIT_DIRS:%=stc.vunit.%)) \
             stc.model.tables stc.model.regs_header stc.elab.refused
-include dv/stc/tb/tb.mk
-include dv/stc/sys/sys.mk

# ----------------------------------------------------------------------------
# Tables, header and the refused row
# ----------------------------------------------------------------------------
$(TEST_DIR)/stc.model.tables.result: FORCE
	$(call run_test,stc.model.tables,$(PYTHON) scripts/gen_stc_cfg.py --check,,PASS stc configuration rows)

$(TEST_DIR)/stc.model.regs_header.result: FORCE
	$(call run_test,stc.model.regs_header,sh -c '$(PYTHON) scripts/gen_stc_regs_h.py -o $(TEST_DIR)/ast_stc_regs.h && diff -u sw/ast_stc_regs.h $(TEST_DIR)/ast_stc_regs.h',$(if $(wildcard scripts/gen_stc_regs_h.py),,scripts/gen_stc_regs_h.py is missing),)

# A row with NE above 16 must stop elaboration and name the limit.
$(TEST_DIR)/stc.elab.refused.result: FORCE
	$(call run_test,stc.elab.refused,sh -c '! $(LINT_SLANG) $(LINT_SLANG_TOP) $(STC_TOP) $(LINT_SLANG_PARAM)CONFIG=$(STC_REFUSED_CONFIG) -f $(STC_LIST) && echo refused as expected',,$(STC_REFUSED_TEXT))

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
$(TEST_DIR)/stc.unit.%.result: FORCE
	$(call run_test,stc.unit.$*,$(SIM) $(SIM_FILELIST) dv/stc/unit/$*/files.f $(SIM_TOP) tb_$* $(SIM_FLAGS),$(if $(wildcard dv/stc/unit/$*/files.f),,dv/stc/unit/$*/files.f is missing),$(SIM_PASS_TEXT))

$(STC_VL_DIR)/unit_%.status: FORCE
	@mkdir -p $(STC_VL_DIR)
	@log=$(STC_VL_DIR)/unit_$*.log; \
	if timeout $(TEST_TIMEOUT) $(STC_VERILATOR) $(STC_VL_FLAGS) --top-module tb_$* \
	     -f dv/stc/unit/$*/files.f -Mdir $(STC_VL_DIR)/unit_$* -o Vunit_$* \
	     -MAKEFLAGS "$(STC_VL_CXX)" > $$log 2>&1; then \
	  echo "PASS" > $@; \
	else \
	  echo "FAIL build unit_$* ($$log)" > $@; \
	fi

$(TEST_DIR)/stc.vunit.%.result: $(STC_VL_DIR)/unit_%.status FORCE
	$(call run_test,stc.vunit.$*,sh -c 'status=$$(cat $(STC_VL_DIR)/unit_$*.status 2>/dev/null || echo "FAIL build: no status"); \
	  if [ "$$status" != PASS ]; then echo "$$status"; exit 1; fi; \
	  $(STC_VL_DIR)/unit_$*/Vunit_$* $(STC_VL_RUN_FLAGS)',,$(SIM_PASS_TEXT))

# ----------------------------------------------------------------------------
# Self-test controller tests alone
# ----------------------------------------------------------------------------
.PHONY: stc-test-results
stc-test-results: $(STC_TESTS:%=$(TEST_DIR)/%.result)

stc-test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(STC_TESTS:%=$(TEST_DIR)/%.result) $(TEST_DIR)/stc_results.txt
	@$(MAKE) --no-print-directory -k stc-test-results
	@for name in $(STC_TESTS); do \
	  cat $(TEST_DIR)/$$name.result 2>/dev/null || echo "FAIL $$name: no result"; \
	done > $(TEST_DIR)/stc_results.txt
	@bash scripts/test_summary.sh $(TEST_DIR)/stc_results.txt $(KNOWN_FAILURES)
