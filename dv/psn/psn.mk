# ============================================================================
# psn.mk : scan network lint, elaboration and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
PSN_LIST           := rtl/psn/ast_psn.f
PSN_TOP            := ast_psn
PSN_WAIVERS        := rtl/psn/ast_psn_lint.vlt
PSN_LINT_CONFIGS   := 0 1 2 3 4 5 7 8
PSN_ELAB_CONFIGS   := 0 1 3 7 8
PSN_REFUSED_CONFIG := 6
PSN_REFUSED_TEXT   := ast_psn_config_row_breaks_a_network_limit

PSN_SOURCES = $(filter-out +% -%,$(shell cat $(PSN_LIST) 2>/dev/null))

# Verilator runs every testbench a second time, from a random start state.
PSN_VERILATOR      := verilator
PSN_VL_FLAGS       := --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint \
                      -Wno-style --build-jobs 2
PSN_VL_CXX         := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=
PSN_VL_RUN_FLAGS   := +verilator+seed+1 +verilator+rand+reset+2 +verilator+error+limit+20
PSN_VL_DIR          = $(TEST_DIR)/psn_vl

.PHONY: psn-present psn-lint psn-elab

psn-present:
	@test -f $(PSN_LIST) || { echo "missing file list $(PSN_LIST)"; exit 1; }
	@missing=0; \
	for file in $(PSN_SOURCES); do \
	  test -f $$file || { echo "missing RTL source $$file"; missing=1; }; \
	done; \
	exit $$missing

# ----------------------------------------------------------------------------
# Lint of every configuration row
# ----------------------------------------------------------------------------
psn-lint: psn-present
	@mkdir -p $(LINT_DIR)
	@status=0; \
	for config in $(PSN_LINT_CONFIGS); do \
	  log=$(LINT_DIR)/psn_verilator_config$$config.log; \
	  if $(LINT_VERILATOR) $(LINT_VERILATOR_FLAGS) $(LINT_VERILATOR_TOP) $(PSN_TOP) \
	       $(LINT_VERILATOR_PARAM)CONFIG=$$config $(PSN_WAIVERS) -f $(PSN_LIST) > $$log 2>&1 \
	     && ! grep -q '%Warning' $$log; then \
	    echo "PASS lint verilator scan network config $$config"; \
	  else \
	    echo "FAIL lint verilator scan network config $$config ($$log)"; grep -m 20 -E '%(Warning|Error)' $$log; status=1; \
	  fi; \
	  log=$(LINT_DIR)/psn_slang_config$$config.log; \
	  if $(LINT_SLANG) $(LINT_SLANG_FLAGS) $(LINT_SLANG_TOP) $(PSN_TOP) \
	       $(LINT_SLANG_PARAM)CONFIG=$$config -f $(PSN_LIST) > $$log 2>&1; then \
	    echo "PASS lint slang scan network config $$config"; \
	  else \
	    echo "FAIL lint slang scan network config $$config ($$log)"; grep -m 20 -E 'error|warning' $$log; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Synthesis lint of the production row and the rows of other word widths
# ----------------------------------------------------------------------------
psn-elab: psn-present
	@mkdir -p $(ELAB_DIR)
	@status=0; \
	for config in $(PSN_ELAB_CONFIGS); do \
	  log=$(ELAB_DIR)/psn_config$$config.log; \
	  if $(ELAB_LINT) $(ELAB_LINT_TOP) $(PSN_TOP) $(ELAB_LINT_FLAGS) \
	       $(ELAB_LINT_PARAM)CONFIG=$$config $(ELAB_LINT_LIST) $(PSN_LIST) > $$log 2>&1; then \
	    if grep -q $(ELAB_FAIL_MATCH) $$log; then \
	      echo "FAIL synthesis lint scan network config $$config: a warning of class $(ELAB_FAIL_CODES)"; \
	      grep $(ELAB_FAIL_MATCH) $$log; status=1; \
	    else \
	      echo "PASS synthesis lint scan network config $$config"; grep -i 'warning' $$log || true; \
	    fi; \
	  else \
	    echo "FAIL synthesis lint scan network config $$config ($$log)"; tail -n 30 $$log; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
PSN_UNIT_DIRS := $(patsubst dv/psn/unit/%/,%,$(wildcard dv/psn/unit/*/))
PSN_TOP_TESTS :=
PSN_SYS_TESTS :=
-include dv/psn/tb/tests.mk
-include dv/psn/tb/tests_repair.mk
-include dv/psn/tb/tests_fuse.mk
-include dv/psn/tb/tests_capture.mk
-include dv/psn/tb/tests_cover.mk
-include dv/psn/tb/tests_rows.mk
-include dv/psn/tb/tests_gate.mk
-include dv/psn/sys/tests.mk

PSN_TOP_CONFIGS := $(sort $(foreach test,$(PSN_TOP_TESTS),$(PSN_CONFIG_$(test))))

# PSN_VERILATOR_RUNS=0 leaves out the Verilator runs, for a caller that has
# just run every one of these tests under Verilator in make coverage.
PSN_VERILATOR_RUNS ?= 1
psn_vl_runs = $(if $(filter 1,$(PSN_VERILATOR_RUNS)),$(1))

PSN_TESTS := $(PSN_UNIT_DIRS:%=psn.unit.%) $(call psn_vl_runs,$(PSN_UNIT_DIRS:%=psn.vunit.%)) \
             $(PSN_TOP_TESTS:%=psn.top.%) $(call psn_vl_runs,$(PSN_TOP_TESTS:%=psn.vtop.%)) \
             $(PSN_SYS_TESTS:%=psn.sys.%) $(call psn_vl_runs,$(PSN_SYS_TESTS:%=psn.vsys.%)) \
             psn.model.pytest psn.model.regs_header psn.elab.refused
ifeq ($(PSN_UNIT_DIRS),)
PSN_TESTS += psn.unit.none
endif
ifeq ($(strip $(PSN_TOP_TESTS)),)
PSN_TESTS += psn.top.none
endif
ifeq ($(strip $(PSN_SYS_TESTS)),)
PSN_TESTS += psn.sys.none
endif

PSN_GEN     = $(PYTHON) dv/psn/model/gen_case.py --test $(1) --config $(PSN_CONFIG_$(1)) --out $(2)
PSN_TB_MISS = $(if $(wildcard dv/psn/tb/files.f),,dv/psn/tb/files.f is missing )$(if $(PSN_CONFIG_$(1)),,PSN_CONFIG_$(1) is not set)

# ----------------------------------------------------------------------------
# Simulator runs
# ----------------------------------------------------------------------------
$(TEST_DIR)/psn.unit.%.result: FORCE
	$(call run_test,psn.unit.$*,$(SIM) $(SIM_FILELIST) dv/psn/unit/$*/files.f $(SIM_TOP) tb_$* $(SIM_FLAGS),$(if $(wildcard dv/psn/unit/$*/files.f),,dv/psn/unit/$*/files.f is missing),$(SIM_PASS_TEXT))

$(TEST_DIR)/psn.top.%.result: FORCE
	$(call run_test,psn.top.$*,sh -c '$(call PSN_GEN,$*,$(TEST_DIR)/psn/sim/$*) && $(SIM) $(SIM_FILELIST) dv/psn/tb/files.f $(SIM_TOP) tb_psn $(SIM_PARAM)CONFIG=$(PSN_CONFIG_$*) $(SIM_FLAGS) +case_dir=$(TEST_DIR)/psn/sim/$*',$(call PSN_TB_MISS,$*),$(SIM_PASS_TEXT))

$(TEST_DIR)/psn.sys.%.result: FORCE
	$(call run_test,psn.sys.$*,$(SIM) $(SIM_INCDIR) dv/include $(SIM_FILELIST) dv/psn/sys/files.f $(SIM_TOP) tb_psn_sys $(SIM_FLAGS) $(PSN_SYS_ARGS_$*),$(if $(wildcard dv/psn/sys/files.f),,dv/psn/sys/files.f is missing),$(SIM_PASS_TEXT))

# ----------------------------------------------------------------------------
# Verilator builds and runs
# ----------------------------------------------------------------------------
# One build per testbench and configuration row serves every test of it.
# Every build is run and left to decide whether it is up to date, and its
# status file, not an older binary, tells the runs whether it succeeded.
# $(1) build name, $(2) top module, $(3) sources and options
define psn_vl_build
	@mkdir -p $(PSN_VL_DIR)
	@log=$(PSN_VL_DIR)/$(1).log; \
	if timeout $(TEST_TIMEOUT) $(PSN_VERILATOR) $(PSN_VL_FLAGS) --top-module $(2) $(3) \
	     -Mdir $(PSN_VL_DIR)/$(1) -o V$(1) -MAKEFLAGS "$(PSN_VL_CXX)" > $$log 2>&1; then \
	  echo "PASS" > $(PSN_VL_DIR)/$(1).status; \
	else \
	  echo "FAIL build $(1) ($$log)" > $(PSN_VL_DIR)/$(1).status; \
	fi
endef

# $(1) test name, $(2) build name, $(3) command before the run, $(4) plusargs
define psn_vl_run
	$(call run_test,$(1),sh -c 'status=$$(cat $(PSN_VL_DIR)/$(2).status 2>/dev/null || echo "FAIL build $(2): no status"); \
	  if [ "$$status" != PASS ]; then echo "$$status"; exit 1; fi; \
	  $(3) $(PSN_VL_DIR)/$(2)/V$(2) $(PSN_VL_RUN_FLAGS) $(4)',,$(SIM_PASS_TEXT))
endef

$(PSN_VL_DIR)/unit_%.status: FORCE
	$(call psn_vl_build,unit_$*,tb_$*,-f dv/psn/unit/$*/files.f)

$(PSN_VL_DIR)/top_%.status: FORCE
	$(call psn_vl_build,top_$*,tb_psn,-f dv/psn/tb/files.f -GCONFIG=$*)

$(PSN_VL_DIR)/sys.status: FORCE
	$(call psn_vl_build,sys,tb_psn_sys,-Idv/include -f dv/psn/sys/files.f)

$(TEST_DIR)/psn.vunit.%.result: FORCE
	$(call psn_vl_run,psn.vunit.$*,unit_$*,,)

$(TEST_DIR)/psn.vtop.%.result: FORCE
	$(call psn_vl_run,psn.vtop.$*,top_$(PSN_CONFIG_$*),$(call PSN_GEN,$*,$(TEST_DIR)/psn/vl/$*) &&,+case_dir=$(TEST_DIR)/psn/vl/$*)

$(TEST_DIR)/psn.vsys.%.result: FORCE
	$(call psn_vl_run,psn.vsys.$*,sys,,$(PSN_SYS_ARGS_$*))

# each run waits for the build of its pair
$(foreach unit,$(PSN_UNIT_DIRS),$(eval $(TEST_DIR)/psn.vunit.$(unit).result: $(PSN_VL_DIR)/unit_$(unit).status))
$(foreach test,$(PSN_TOP_TESTS),$(eval $(TEST_DIR)/psn.vtop.$(test).result: $(PSN_VL_DIR)/top_$(PSN_CONFIG_$(test)).status))
$(foreach test,$(PSN_SYS_TESTS),$(eval $(TEST_DIR)/psn.vsys.$(test).result: $(PSN_VL_DIR)/sys.status))

# ----------------------------------------------------------------------------
# Model tests and the refused row
# ----------------------------------------------------------------------------
$(TEST_DIR)/psn.model.pytest.result: FORCE
	$(call run_test,psn.model.pytest,$(PYTEST) dv/psn/model,$(if $(wildcard dv/psn/model/test_*.py),,dv/psn/model holds no tests),)

$(TEST_DIR)/psn.model.regs_header.result: FORCE
	$(call run_test,psn.model.regs_header,sh -c '$(PYTHON) scripts/gen_psn_regs_h.py -o $(TEST_DIR)/ast_psn_regs.h && diff -u sw/ast_psn_regs.h $(TEST_DIR)/ast_psn_regs.h',,)

# A row with more than 30 nodes must stop elaboration and name the limit.
$(TEST_DIR)/psn.elab.refused.result: FORCE
	$(call run_test,psn.elab.refused,sh -c '! $(LINT_SLANG) $(LINT_SLANG_TOP) $(PSN_TOP) $(LINT_SLANG_PARAM)CONFIG=$(PSN_REFUSED_CONFIG) -f $(PSN_LIST) && echo refused as expected',,$(PSN_REFUSED_TEXT))

$(TEST_DIR)/psn.unit.none.result: FORCE
	$(call run_test,psn.unit.none,true,no unit test folder in dv/psn/unit,)

$(TEST_DIR)/psn.top.none.result: FORCE
	$(call run_test,psn.top.none,true,no top-level test in dv/psn/tb/tests.mk,)

$(TEST_DIR)/psn.sys.none.result: FORCE
	$(call run_test,psn.sys.none,true,no system test in dv/psn/sys/tests.mk,)

# ----------------------------------------------------------------------------
# Scan network tests alone
# ----------------------------------------------------------------------------
.PHONY: psn-test psn-test-results
psn-test-results: $(PSN_TESTS:%=$(TEST_DIR)/%.result)

psn-test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(PSN_TESTS:%=$(TEST_DIR)/%.result) $(TEST_DIR)/psn_results.txt
	@$(MAKE) --no-print-directory -k psn-test-results
	@for name in $(PSN_TESTS); do \
	  cat $(TEST_DIR)/$$name.result 2>/dev/null || echo "FAIL $$name: no result"; \
	done > $(TEST_DIR)/psn_results.txt
	@bash scripts/test_summary.sh $(TEST_DIR)/psn_results.txt $(KNOWN_FAILURES)

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Units whose rows run in CI, each added once its own tests pass
PSN_MUTANT_CI_UNITS ?= psn_ingress psn_root_regs psn_egress psn_node psn_field psn_scan_host \
                       psn_repair_host psn_bira psn_bira_sub psn_fuse psn_fuse_unpack psn_fuse_inject \
                       psn_fuse_pgm psn reset_sync

# The equivalence proof of m26 on a row with every repair host shape takes
# 60 to 90 s on a loaded machine, so the scan network's runs allow 300 s.
PSN_MUTANT_TIMEOUT ?= 300

.PHONY: mutants-psn mutants-psn-ci
mutants-psn: psn-present
	$(PYTHON) $(MUTANT_SCRIPT) --block psn run --jobs $(MUTANT_JOBS) --timeout $(PSN_MUTANT_TIMEOUT)

mutants-psn-ci: psn-present
	$(PYTHON) $(MUTANT_SCRIPT) --block psn check --jobs $(MUTANT_JOBS) --timeout $(PSN_MUTANT_TIMEOUT) \
	  --units "$(PSN_MUTANT_CI_UNITS)"
