# ============================================================================
# Makefile : lint, elaboration, tests and formal proofs
# ============================================================================

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/signoff.mk

# ----------------------------------------------------------------------------
# Design and folders
# ----------------------------------------------------------------------------
RTL_LIST      := rtl/ast_mbist.f
RTL_TOP       := ast_mbist
LINT_WAIVERS  := rtl/ast_lint.vlt
LINT_CLUSTERS := 0 1 2 3
ELAB_CLUSTER  := 1

BUILD         := build
LINT_DIR      := $(BUILD)/lint
ELAB_DIR      := $(BUILD)/elab
TEST_DIR      := $(BUILD)/test
FORMAL_DIR    := $(BUILD)/formal

TEST_TIMEOUT   ?= 600
FORMAL_TIMEOUT ?= 1800
KNOWN_FAILURES := dv/known_failures.txt
REGS_HEADER    := sw/ast_mbist_regs.h

RTL_SOURCES = $(filter-out +% -%,$(shell cat $(RTL_LIST) 2>/dev/null))

# RTL of every block and the geometry tables that replace rtl/cfg
FORMAT_FILES = $(sort $(wildcard rtl/*.v rtl/*.vh rtl/cfg/*.vh rtl/psn/*.v rtl/psn/*.vh \
                 rtl/psn/cfg/*.vh rtl/lbist/*.v rtl/lbist/*.vh rtl/lbist/cfg/*.vh rtl/stc/*.v rtl/stc/*.vh rtl/stc/cfg/*.vh syn/include/*.vh syn/layout/include/*.vh dv/include/*.vh))

.PHONY: all lint elab test formal header clean rtl-present format-check test-results formal-results FORCE
all: lint test elab

# ----------------------------------------------------------------------------
# Source check
# ----------------------------------------------------------------------------
rtl-present:
	@test -f $(RTL_LIST) || { echo "missing file list $(RTL_LIST)"; exit 1; }
	@missing=0; \
	for file in $(RTL_SOURCES); do \
	  test -f $$file || { echo "missing RTL source $$file"; missing=1; }; \
	done; \
	exit $$missing

# ----------------------------------------------------------------------------
# Format check
# ----------------------------------------------------------------------------
format-check:
	@command -v $(FORMAT) > /dev/null || { echo "FAIL format: $(FORMAT) not found"; exit 1; }
	@test -f rtl/verible_format.flags || { echo "FAIL format: missing rtl/verible_format.flags"; exit 1; }
	@changed=0; \
	for file in $(FORMAT_FILES); do \
	  $(FORMAT) $(FORMAT_FLAGS) $$file > /dev/null 2>&1 || { echo "  not formatted: $$file"; changed=$$((changed + 1)); }; \
	done; \
	if [ $$changed -eq 0 ]; then echo "PASS format of $(words $(FORMAT_FILES)) RTL files"; \
	else echo "FAIL format: $$changed of $(words $(FORMAT_FILES)) RTL files"; exit 1; fi

# ----------------------------------------------------------------------------
# Lint of every production cluster
# ----------------------------------------------------------------------------
lint: rtl-present
	@mkdir -p $(LINT_DIR)
	@status=0; \
	$(MAKE) --no-print-directory format-check || status=1; \
	for cluster in $(LINT_CLUSTERS); do \
	  log=$(LINT_DIR)/verilator_cluster$$cluster.log; \
	  if $(LINT_VERILATOR) $(LINT_VERILATOR_FLAGS) $(LINT_VERILATOR_TOP) $(RTL_TOP) \
	       $(LINT_VERILATOR_PARAM)CLUSTER=$$cluster $(LINT_WAIVERS) -f $(RTL_LIST) > $$log 2>&1 \
	     && ! grep -q '%Warning' $$log; then \
	    echo "PASS lint verilator cluster $$cluster"; \
	  else \
	    echo "FAIL lint verilator cluster $$cluster ($$log)"; grep -m 20 -E '%(Warning|Error)' $$log; status=1; \
	  fi; \
	  log=$(LINT_DIR)/slang_cluster$$cluster.log; \
	  if $(LINT_SLANG) $(LINT_SLANG_FLAGS) $(LINT_SLANG_TOP) $(RTL_TOP) \
	       $(LINT_SLANG_PARAM)CLUSTER=$$cluster -f $(RTL_LIST) > $$log 2>&1; then \
	    echo "PASS lint slang cluster $$cluster"; \
	  else \
	    echo "FAIL lint slang cluster $$cluster ($$log)"; grep -m 20 -E 'error|warning' $$log; status=1; \
	  fi; \
	done; \
	$(MAKE) --no-print-directory psn-lint || status=1; \
	$(MAKE) --no-print-directory lbist-lint || status=1; \
	$(MAKE) --no-print-directory stc-lint || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Synthesis lint of the largest cluster
# ----------------------------------------------------------------------------
# Cluster 1 has eight ports, so every collar and group path is built.
elab: rtl-present
	@mkdir -p $(ELAB_DIR)
	@log=$(ELAB_DIR)/cluster$(ELAB_CLUSTER).log; \
	status=0; \
	if $(ELAB_LINT) $(ELAB_LINT_TOP) $(RTL_TOP) $(ELAB_LINT_FLAGS) \
	     $(ELAB_LINT_PARAM)CLUSTER=$(ELAB_CLUSTER) $(ELAB_LINT_LIST) $(RTL_LIST) > $$log 2>&1; then \
	  echo "PASS synthesis lint cluster $(ELAB_CLUSTER)"; grep -i 'warning' $$log || true; \
	  if grep -q $(ELAB_FAIL_MATCH) $$log; then \
	    echo "FAIL synthesis lint cluster $(ELAB_CLUSTER): a warning of class $(ELAB_FAIL_CODES)"; status=1; \
	  fi; \
	else \
	  echo "FAIL synthesis lint cluster $(ELAB_CLUSTER) ($$log)"; tail -n 30 $$log; status=1; \
	fi; \
	$(MAKE) --no-print-directory psn-elab || status=1; \
	$(MAKE) --no-print-directory lbist-elab || status=1; \
	$(MAKE) --no-print-directory stc-elab || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
UNIT_DIRS  := $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))
CASE_NAMES := $(patsubst dv/tests/cases/%.case,%,$(wildcard dv/tests/cases/*.case))
TOP_TESTS  :=
-include dv/tb/tests.mk
include dv/mutants/mutants.mk
include dv/cov/coverage.mk
include dv/psn/psn.mk
include dv/lbist/lbist.mk
include dv/stc/stc.mk
include dv/stc/mutants/mutants.mk

ALL_TESTS := $(UNIT_DIRS:%=unit.%) $(TOP_TESTS:%=top.%) $(CASE_NAMES:%=case.%) \
             model.pytest model.ca_rules model.misr_poly model.regs_header
ALL_TESTS += $(PSN_TESTS)
ALL_TESTS += $(LBIST_TESTS)
ALL_TESTS += $(STC_TESTS)
ifeq ($(UNIT_DIRS),)
ALL_TESTS += unit.none
endif
ifeq ($(strip $(TOP_TESTS)),)
ALL_TESTS += top.none
endif
ifeq ($(CASE_NAMES),)
ALL_TESTS += case.none
endif

TB_MISSING   = $(if $(wildcard dv/tb/files.f),,dv/tb/files.f is missing )
case_cluster = $(shell sed -n 's/^[[:space:]]*cluster[[:space:]:=]*\([0-9][0-9]*\).*/\1/p' dv/tests/cases/$(1).case | head -n 1)

# ----------------------------------------------------------------------------
# Test recipes
# ----------------------------------------------------------------------------
# Each recipe writes one result line and never stops make, so every test runs.
# $(1) test name, $(2) command, $(3) reason it cannot run (empty if it can),
# $(4) text the log must hold (empty for none)
define run_test
	@mkdir -p $(TEST_DIR)
	@log=$(TEST_DIR)/$(1).log; result=$(TEST_DIR)/$(1).result; \
	if [ -n "$(strip $(3))" ]; then \
	  echo "$(strip $(3))" > $$log; line="FAIL $(1): $(strip $(3))"; \
	else \
	  echo "$(2)" > $$log; \
	  timeout $(TEST_TIMEOUT) $(2) >> $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 124 ]; then line="FAIL $(1): time-out after $(TEST_TIMEOUT) s"; \
	  elif [ $$rc -eq 127 ]; then line="FAIL $(1): command not found"; \
	  elif [ $$rc -ne 0 ]; then line="FAIL $(1): exit code $$rc"; \
	  elif [ -n "$(4)" ] && ! grep -q "$(4)" $$log; then line="FAIL $(1): no '$(4)' line in log"; \
	  else line="PASS $(1)"; fi; \
	fi; \
	echo "$$line" > $$result; echo "$$line"
endef

$(TEST_DIR)/unit.%.result: FORCE
	$(call run_test,unit.$*,$(SIM) $(SIM_FILELIST) dv/unit/$*/files.f $(SIM_TOP) tb_$* $(SIM_FLAGS),$(if $(wildcard dv/unit/$*/files.f),,dv/unit/$*/files.f is missing),$(SIM_PASS_TEXT))

$(TEST_DIR)/top.%.result: FORCE
	$(call run_test,top.$*,$(SIM) $(SIM_INCDIR) dv/include $(SIM_FILELIST) dv/tb/files.f $(SIM_TOP) tb_top $(SIM_PARAM)CLUSTER=$(TOP_CLUSTER_$*) $(SIM_FLAGS) $(TOP_ARGS_$*),$(TB_MISSING)$(if $(TOP_CLUSTER_$*),,TOP_CLUSTER_$* is not set),$(SIM_PASS_TEXT))

$(TEST_DIR)/case.%.result: FORCE
	$(call run_test,case.$*,$(SIM) $(SIM_INCDIR) dv/include $(SIM_FILELIST) dv/tb/files.f $(SIM_TOP) tb_top $(SIM_PARAM)CLUSTER=$(call case_cluster,$*) $(SIM_FLAGS) +case=dv/tests/cases/$*,$(TB_MISSING)$(if $(call case_cluster,$*),,dv/tests/cases/$*.case has no cluster line),$(SIM_PASS_TEXT))

$(TEST_DIR)/model.pytest.result: FORCE
	$(call run_test,model.pytest,$(PYTEST) dv/model,$(if $(wildcard dv/model/*.py),,dv/model holds no Python files),)

$(TEST_DIR)/model.ca_rules.result: FORCE
	$(call run_test,model.ca_rules,$(PYTHON) scripts/check_ca_rules.py,$(if $(wildcard scripts/check_ca_rules.py),,scripts/check_ca_rules.py is missing),)

$(TEST_DIR)/model.misr_poly.result: FORCE
	$(call run_test,model.misr_poly,$(PYTHON) scripts/check_misr_poly.py,$(if $(wildcard scripts/check_misr_poly.py),,scripts/check_misr_poly.py is missing),)

$(TEST_DIR)/model.regs_header.result: FORCE
	$(call run_test,model.regs_header,sh -c '$(PYTHON) scripts/gen_regs_h.py -o $(TEST_DIR)/ast_mbist_regs.h && diff -u $(REGS_HEADER) $(TEST_DIR)/ast_mbist_regs.h',,)

$(TEST_DIR)/unit.none.result: FORCE
	$(call run_test,unit.none,true,no unit test folder in dv/unit,)

$(TEST_DIR)/top.none.result: FORCE
	$(call run_test,top.none,true,$(if $(wildcard dv/tb/tests.mk),dv/tb/tests.mk names no test,dv/tb/tests.mk is missing),)

$(TEST_DIR)/case.none.result: FORCE
	$(call run_test,case.none,true,no case file in dv/tests/cases,)

# ----------------------------------------------------------------------------
# Test run and summary
# ----------------------------------------------------------------------------
test-results: $(ALL_TESTS:%=$(TEST_DIR)/%.result)

test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/*.result $(TEST_DIR)/results.txt
	@$(MAKE) --no-print-directory -k test-results
	@for name in $(ALL_TESTS); do \
	  cat $(TEST_DIR)/$$name.result 2>/dev/null || echo "FAIL $$name: no result"; \
	done > $(TEST_DIR)/results.txt
	@bash scripts/test_summary.sh $(TEST_DIR)/results.txt $(KNOWN_FAILURES)

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
FORMAL_JOBS  := $(wildcard dv/formal/*/*.sby)
FORMAL_NAMES := $(foreach job,$(FORMAL_JOBS),$(notdir $(patsubst %/,%,$(dir $(job))))_$(basename $(notdir $(job))))

# One job file may hold several tasks, and every one must report PASS.
$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@job=$$(for candidate in $(FORMAL_JOBS); do \
	  [ "$$(basename $$(dirname $$candidate))_$$(basename $$candidate .sby)" = "$*" ] && echo $$candidate; \
	done); \
	log=$(CURDIR)/$(FORMAL_DIR)/$*.log; \
	( cd $$(dirname $$job) && timeout $(FORMAL_TIMEOUT) $(FORMAL) $(FORMAL_FLAGS) \
	    $(FORMAL_PREFIX) $(CURDIR)/$(FORMAL_DIR)/$* $$(basename $$job) ) > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -qF '$(FORMAL_PASS)' $$log \
	   && [ $$(grep -F '$(FORMAL_DONE)' $$log | grep -cvF '$(FORMAL_PASS)') -eq 0 ]; then \
	  line="PASS formal $*"; \
	elif [ $$rc -eq 124 ]; then \
	  line="FAIL formal $*: time-out after $(FORMAL_TIMEOUT) s"; \
	else \
	  line="FAIL formal $*: exit code $$rc"; \
	fi; \
	echo "$$line" > $@; echo "$$line"; grep -F '$(FORMAL_DONE)' $$log | grep -vF '$(FORMAL_PASS)' || true

formal-results: $(FORMAL_NAMES:%=$(FORMAL_DIR)/%.result)

formal:
	@test -n "$(FORMAL_JOBS)" || { echo "FAIL formal: no job in dv/formal/*/*.sby"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.result
	@$(MAKE) --no-print-directory -k formal-results
	@failed=0; \
	for name in $(FORMAL_NAMES); do \
	  grep -q '^PASS' $(FORMAL_DIR)/$$name.result 2>/dev/null || failed=$$((failed + 1)); \
	done; \
	echo "$$(( $(words $(FORMAL_NAMES)) - failed )) passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# ----------------------------------------------------------------------------
# Fault detection statistics of the reference model
# ----------------------------------------------------------------------------
# Fails when decoder-open detection of any group is below 95 %.
fault-stats:
	$(PYTHON) dv/model/fault_stats.py

# ----------------------------------------------------------------------------
# Register header
# ----------------------------------------------------------------------------
header:
	$(PYTHON) scripts/gen_regs_h.py -o $(REGS_HEADER)

clean:
	rm -rf $(LINT_DIR) $(ELAB_DIR) $(TEST_DIR) $(FORMAL_DIR)

FORCE:
