# ============================================================================
# lbist.mk : logic BIST lint, elaboration and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
LBIST_LIST           := rtl/lbist/ast_lbist.f
LBIST_TOP            := ast_lbist
LBIST_OCC_TOP        := ast_lbist_occ
LBIST_WAIVERS        := rtl/lbist/ast_lbist_lint.vlt
LBIST_LINT_CONFIGS   := 0 1 2 3 4 5 6
LBIST_ELAB_CONFIGS   := 0 3
LBIST_REFUSED_CONFIG := 7
LBIST_REFUSED_TEXT   := ast_lbist_config_row_breaks_a_limit

LBIST_SOURCES = $(filter-out +% -%,$(shell cat $(LBIST_LIST) 2>/dev/null))

# Verilator runs every top-level test a second time, from a random start state.
LBIST_VERILATOR     := verilator
LBIST_VL_FLAGS      := --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint \
                       -Wno-style --build-jobs 2
LBIST_VL_CXX        := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=
LBIST_VL_RUN_FLAGS  := +verilator+seed+1 +verilator+rand+reset+2 +verilator+error+limit+20
LBIST_VL_DIR         = $(TEST_DIR)/lbist_vl

.PHONY: lbist-present lbist-lint lbist-elab

lbist-present:
	@test -f $(LBIST_LIST) || { echo "missing file list $(LBIST_LIST)"; exit 1; }
	@missing=0; \
	for file in $(LBIST_SOURCES); do \
	  test -f $$file || { echo "missing RTL source $$file"; missing=1; }; \
	done; \
	exit $$missing

# ----------------------------------------------------------------------------
# Lint of every shipped row and of the clock controller
# ----------------------------------------------------------------------------
lbist-lint: lbist-present
	@mkdir -p $(LINT_DIR)
	@status=0; \
	for config in $(LBIST_LINT_CONFIGS); do \
	  log=$(LINT_DIR)/lbist_verilator_config$$config.log; \
	  if $(LINT_VERILATOR) $(LINT_VERILATOR_FLAGS) $(LINT_VERILATOR_TOP) $(LBIST_TOP) \
	       $(LINT_VERILATOR_PARAM)CONFIG=$$config $(LBIST_WAIVERS) -f $(LBIST_LIST) > $$log 2>&1 \
	     && ! grep -q '%Warning' $$log; then \
	    echo "PASS lint verilator logic BIST config $$config"; \
	  else \
	    echo "FAIL lint verilator logic BIST config $$config ($$log)"; grep -m 20 -E '%(Warning|Error)' $$log; status=1; \
	  fi; \
	  log=$(LINT_DIR)/lbist_slang_config$$config.log; \
	  if $(LINT_SLANG) $(LINT_SLANG_FLAGS) $(LINT_SLANG_TOP) $(LBIST_TOP) \
	       $(LINT_SLANG_PARAM)CONFIG=$$config -f $(LBIST_LIST) > $$log 2>&1; then \
	    echo "PASS lint slang logic BIST config $$config"; \
	  else \
	    echo "FAIL lint slang logic BIST config $$config ($$log)"; grep -m 20 -E 'error|warning' $$log; status=1; \
	  fi; \
	done; \
	log=$(LINT_DIR)/lbist_verilator_occ.log; \
	if $(LINT_VERILATOR) $(LINT_VERILATOR_FLAGS) $(LINT_VERILATOR_TOP) $(LBIST_OCC_TOP) \
	     $(LBIST_WAIVERS) -f $(LBIST_LIST) > $$log 2>&1 && ! grep -q '%Warning' $$log; then \
	  echo "PASS lint verilator logic BIST clock controller"; \
	else \
	  echo "FAIL lint verilator logic BIST clock controller ($$log)"; grep -m 20 -E '%(Warning|Error)' $$log; status=1; \
	fi; \
	exit $$status

# ----------------------------------------------------------------------------
# Synthesis lint of the production and largest rows
# ----------------------------------------------------------------------------
lbist-elab: lbist-present
	@mkdir -p $(ELAB_DIR)
	@status=0; \
	for config in $(LBIST_ELAB_CONFIGS); do \
	  log=$(ELAB_DIR)/lbist_config$$config.log; \
	  if $(ELAB_LINT) $(ELAB_LINT_TOP) $(LBIST_TOP) $(ELAB_LINT_FLAGS) \
	       $(ELAB_LINT_PARAM)CONFIG=$$config $(ELAB_LINT_LIST) $(LBIST_LIST) > $$log 2>&1; then \
	    if grep -q $(ELAB_FAIL_MATCH) $$log; then \
	      echo "FAIL synthesis lint logic BIST config $$config: a warning of class $(ELAB_FAIL_CODES)"; \
	      grep $(ELAB_FAIL_MATCH) $$log; status=1; \
	    else \
	      echo "PASS synthesis lint logic BIST config $$config"; grep -i 'warning' $$log || true; \
	    fi; \
	  else \
	    echo "FAIL synthesis lint logic BIST config $$config ($$log)"; tail -n 30 $$log; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
# Each top-level test sets LBIST_CONFIG_<name>. A test in LBIST_SIM_ONLY
# needs four-state values and has no Verilator run. A test can run a scenario
# of another name, LBIST_SCENARIO_<name>, from the seed LBIST_SEED_<name>.
LBIST_TOP_TESTS :=
LBIST_SIM_ONLY  :=
-include dv/lbist/tb/tests.mk
-include dv/lbist/tb/tests_cover.mk
-include dv/lbist/tb/tests_random.mk
-include dv/lbist/model/model.mk

LBIST_VERILATOR_RUNS ?= 1
lbist_vl_runs = $(if $(filter 1,$(LBIST_VERILATOR_RUNS)),$(1))
LBIST_VL_TESTS = $(filter-out $(LBIST_SIM_ONLY),$(LBIST_TOP_TESTS))

LBIST_UNIT_DIRS := $(patsubst dv/lbist/unit/%/,%,$(wildcard dv/lbist/unit/*/))

LBIST_TESTS := $(LBIST_UNIT_DIRS:%=lbist.unit.%) $(call lbist_vl_runs,$(LBIST_UNIT_DIRS:%=lbist.vunit.%)) \
               $(LBIST_TOP_TESTS:%=lbist.top.%) $(call lbist_vl_runs,$(LBIST_VL_TESTS:%=lbist.vtop.%)) \
               lbist.model.pytest lbist.model.tables lbist.model.regs_header lbist.elab.refused
ifeq ($(strip $(LBIST_TOP_TESTS)),)
LBIST_TESTS += lbist.top.none
endif

LBIST_GEN     = $(PYTHON) dv/lbist/model/gen_case.py --test $(or $(LBIST_SCENARIO_$(1)),$(1)) \
                --config $(LBIST_CONFIG_$(1)) $(if $(LBIST_SEED_$(1)),--seed $(LBIST_SEED_$(1))) --out $(2)
LBIST_TB_MISS = $(if $(wildcard dv/lbist/tb/files.f),,dv/lbist/tb/files.f is missing )$(if $(LBIST_CONFIG_$(1)),,LBIST_CONFIG_$(1) is not set)

# ----------------------------------------------------------------------------
# Simulator runs
# ----------------------------------------------------------------------------
# The design's registers start from random values, except in a test of
# LBIST_SIM_ONLY, whose X values must pass through the design in four states.
LBIST_SIM_SEED = 1
lbist_sim_init = $(if $(filter $(1),$(LBIST_SIM_ONLY)),,$(call SIM_RANDOM_INIT,$(LBIST_SIM_SEED)))

# SIM_RANDOM_INIT takes its module from RTL_TOP, which these runs point at
# the logic BIST.
$(TEST_DIR)/lbist.top.%.result: RTL_TOP = $(LBIST_TOP)
$(TEST_DIR)/lbist.top.%.result: FORCE
	$(call run_test,lbist.top.$*,sh -c '$(call LBIST_GEN,$*,$(TEST_DIR)/lbist/sim/$*) && $(SIM) $(SIM_FILELIST) dv/lbist/tb/files.f $(SIM_TOP) tb_lbist $(SIM_PARAM)CONFIG=$(LBIST_CONFIG_$*) $(SIM_FLAGS) $(call lbist_sim_init,$*) $(LBIST_SIM_ARGS_$*) +case_dir=$(TEST_DIR)/lbist/sim/$*',$(call LBIST_TB_MISS,$*),$(SIM_PASS_TEXT))

# ----------------------------------------------------------------------------
# Verilator builds and runs
# ----------------------------------------------------------------------------
# One build per configuration row serves every test of it; its status file,
# not an older binary, tells the runs whether it succeeded.
$(LBIST_VL_DIR)/top_%.status: FORCE
	@mkdir -p $(LBIST_VL_DIR)
	@log=$(LBIST_VL_DIR)/top_$*.log; \
	if timeout $(TEST_TIMEOUT) $(LBIST_VERILATOR) $(LBIST_VL_FLAGS) --top-module tb_lbist \
	     -f dv/lbist/tb/files.f -GCONFIG=$* -Mdir $(LBIST_VL_DIR)/top_$* -o Vtop_$* \
	     -MAKEFLAGS "$(LBIST_VL_CXX)" > $$log 2>&1; then \
	  echo "PASS" > $@; \
	else \
	  echo "FAIL build top_$* ($$log)" > $@; \
	fi

$(TEST_DIR)/lbist.vtop.%.result: FORCE
	$(call run_test,lbist.vtop.$*,sh -c 'status=$$(cat $(LBIST_VL_DIR)/top_$(LBIST_CONFIG_$*).status 2>/dev/null || echo "FAIL build: no status"); \
	  if [ "$$status" != PASS ]; then echo "$$status"; exit 1; fi; \
	  $(call LBIST_GEN,$*,$(TEST_DIR)/lbist/vl/$*) && \
	  $(LBIST_VL_DIR)/top_$(LBIST_CONFIG_$*)/Vtop_$(LBIST_CONFIG_$*) $(LBIST_VL_RUN_FLAGS) \
	  +case_dir=$(TEST_DIR)/lbist/vl/$*',$(call LBIST_TB_MISS,$*),$(SIM_PASS_TEXT))

$(foreach test,$(LBIST_VL_TESTS),$(eval $(TEST_DIR)/lbist.vtop.$(test).result: $(LBIST_VL_DIR)/top_$(LBIST_CONFIG_$(test)).status))

# ----------------------------------------------------------------------------
# Model, tables, header and the refused row
# ----------------------------------------------------------------------------
$(TEST_DIR)/lbist.model.pytest.result: FORCE
	$(call run_test,lbist.model.pytest,$(PYTEST) dv/lbist/model,$(if $(wildcard dv/lbist/model/test_*.py),,dv/lbist/model holds no tests),)

$(TEST_DIR)/lbist.model.tables.result: FORCE
	$(call run_test,lbist.model.tables,$(PYTHON) scripts/gen_lbist_cfg.py --check,,PASS lbist configuration tables)

$(TEST_DIR)/lbist.model.regs_header.result: FORCE
	$(call run_test,lbist.model.regs_header,sh -c '$(PYTHON) scripts/gen_lbist_regs_h.py -o $(TEST_DIR)/ast_lbist_regs.h && diff -u sw/ast_lbist_regs.h $(TEST_DIR)/ast_lbist_regs.h',$(if $(wildcard scripts/gen_lbist_regs_h.py),,scripts/gen_lbist_regs_h.py is missing),)

# A row with CH above 2^(K-1) must stop elaboration and name the limit.
$(TEST_DIR)/lbist.elab.refused.result: FORCE
	$(call run_test,lbist.elab.refused,sh -c '! $(LINT_SLANG) $(LINT_SLANG_TOP) $(LBIST_TOP) $(LINT_SLANG_PARAM)CONFIG=$(LBIST_REFUSED_CONFIG) -f $(LBIST_LIST) && echo refused as expected',,$(LBIST_REFUSED_TEXT))

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
$(TEST_DIR)/lbist.unit.%.result: FORCE
	$(call run_test,lbist.unit.$*,$(SIM) $(SIM_FILELIST) dv/lbist/unit/$*/files.f $(SIM_TOP) tb_$* $(SIM_FLAGS),$(if $(wildcard dv/lbist/unit/$*/files.f),,dv/lbist/unit/$*/files.f is missing),$(SIM_PASS_TEXT))

$(LBIST_VL_DIR)/unit_%.status: FORCE
	@mkdir -p $(LBIST_VL_DIR)
	@log=$(LBIST_VL_DIR)/unit_$*.log; \
	if timeout $(TEST_TIMEOUT) $(LBIST_VERILATOR) $(LBIST_VL_FLAGS) --top-module tb_$* \
	     -f dv/lbist/unit/$*/files.f -Mdir $(LBIST_VL_DIR)/unit_$* -o Vunit_$* \
	     -MAKEFLAGS "$(LBIST_VL_CXX)" > $$log 2>&1; then \
	  echo "PASS" > $@; \
	else \
	  echo "FAIL build unit_$* ($$log)" > $@; \
	fi

$(TEST_DIR)/lbist.vunit.%.result: $(LBIST_VL_DIR)/unit_%.status FORCE
	$(call run_test,lbist.vunit.$*,sh -c 'status=$$(cat $(LBIST_VL_DIR)/unit_$*.status 2>/dev/null || echo "FAIL build: no status"); \
	  if [ "$$status" != PASS ]; then echo "$$status"; exit 1; fi; \
	  $(LBIST_VL_DIR)/unit_$*/Vunit_$* $(LBIST_VL_RUN_FLAGS)',,$(SIM_PASS_TEXT))

$(TEST_DIR)/lbist.top.none.result: FORCE
	$(call run_test,lbist.top.none,true,no top-level test in dv/lbist/tb/tests.mk,)

# ----------------------------------------------------------------------------
# Logic BIST tests alone
# ----------------------------------------------------------------------------
.PHONY: lbist-test lbist-test-results
lbist-test-results: $(LBIST_TESTS:%=$(TEST_DIR)/%.result)

lbist-test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(LBIST_TESTS:%=$(TEST_DIR)/%.result) $(TEST_DIR)/lbist_results.txt
	@$(MAKE) --no-print-directory -k lbist-test-results
	@for name in $(LBIST_TESTS); do \
	  cat $(TEST_DIR)/$$name.result 2>/dev/null || echo "FAIL $$name: no result"; \
	done > $(TEST_DIR)/lbist_results.txt
	@bash scripts/test_summary.sh $(TEST_DIR)/lbist_results.txt $(KNOWN_FAILURES)

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Units whose rows run in CI, each added once its own tests pass
LBIST_MUTANT_CI_UNITS ?= lbist_regs lbist_ctrl lbist_prpg lbist_phase_shift lbist_compactor \
                         lbist_misr lbist_clock_gate lbist_occ lbist reset_sync sync
LBIST_MUTANT_TIMEOUT  ?= 300

.PHONY: mutants-lbist mutants-lbist-ci
mutants-lbist: lbist-present
	$(PYTHON) $(MUTANT_SCRIPT) --block lbist run --jobs $(MUTANT_JOBS) --timeout $(LBIST_MUTANT_TIMEOUT)

mutants-lbist-ci: lbist-present
	$(PYTHON) $(MUTANT_SCRIPT) --block lbist check --jobs $(MUTANT_JOBS) --timeout $(LBIST_MUTANT_TIMEOUT) \
	  --units "$(LBIST_MUTANT_CI_UNITS)"
