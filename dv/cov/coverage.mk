# ============================================================================
# coverage.mk : Verilator runs of every test and the coverage check
# ============================================================================

# ----------------------------------------------------------------------------
# Tools and limits
# ----------------------------------------------------------------------------
COV_VERILATOR  := verilator
COV_MERGE      := verilator_coverage
COV_DIR         = $(BUILD)/coverage
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_PLAN       := doc/test_plan.rst
COV_MIN_LINE   := 90
COV_MIN_BRANCH := 90

COV_FLAGS      := --binary --timing --assert --coverage-line --coverage-user \
                  --coverage-per-instance --x-initial unique \
                  -Wno-fatal -Wno-lint -Wno-style --build-jobs 2

# The top-level testbench is built without loop unrolling and compiled at
# -O0, because its model loops, unrolled into every caller, made one C++
# function of several hundred megabytes. Its runs are slower for it, so the
# unit testbenches keep the defaults.
COV_TOP_FLAGS  := --unroll-count 1
COV_TOP_CXX    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 OBJCACHE=
COV_UNIT_FLAGS :=
COV_UNIT_CXX   := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=
COV_RUN_FLAGS  := +verilator+seed+1 +verilator+error+limit+40
COV_PASS_TEXT  := TEST PASSED

# Random start state of every register, seed in $(1), for the *_rstart_* tests
COV_RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(1)

# ----------------------------------------------------------------------------
# Builds: one for each testbench and cluster
# ----------------------------------------------------------------------------
# cluster of each case, from its first cluster line, as NAME:CLUSTER
COV_CASE_MAP      := $(shell awk 'FNR == 1 { seen = 0 } \
                       !seen && /^[[:space:]]*cluster[[:space:]:=]*[0-9]/ { \
                         name = FILENAME; sub(/.*\//, "", name); sub(/\.case$$/, "", name); \
                         sub(/^[[:space:]]*cluster[[:space:]:=]*/, ""); sub(/[^0-9].*/, ""); \
                         print name ":" $$0; seen = 1 }' $(wildcard dv/tests/cases/*.case) /dev/null)
$(foreach pair,$(COV_CASE_MAP),$(eval COV_CASE_CLUSTER_$(firstword $(subst :, ,$(pair))) := $(lastword $(subst :, ,$(pair)))))
COV_CLUSTERS      := $(sort $(foreach test,$(TOP_TESTS),$(TOP_CLUSTER_$(test))) \
                       $(foreach pair,$(COV_CASE_MAP),$(lastword $(subst :, ,$(pair)))))
COV_BUILDS        := $(COV_CLUSTERS:%=top%) $(UNIT_DIRS:%=unit_%)
COV_TESTS         := $(TOP_TESTS:%=top.%) $(CASE_NAMES:%=case.%) $(UNIT_DIRS:%=unit.%)

# The cover checkers are listed here until the testbench file list names them.
COV_TOP_FILES = -f dv/tb/files.f $(if $(shell grep -s 'dv/cov/cov.f' dv/tb/files.f),,$(addprefix -f ,$(wildcard dv/cov/cov.f)))

.PHONY: coverage coverage-results coverage-builds

# Verilator skips a build whose sources and options are unchanged, so every
# build is run and left to decide. A failed build fails the tests of its pair.
# $(1) build name, $(2) top module, $(3) sources and options, $(4) make options
define cov_build
	@mkdir -p $(COV_DIR)/build
	@log=$(COV_DIR)/build/$(1).log; \
	if timeout $(TEST_TIMEOUT) $(COV_VERILATOR) $(COV_FLAGS) --top-module $(2) $(3) \
	     -Mdir $(COV_DIR)/build/$(1) -o V$(1) -MAKEFLAGS "$(4)" > $$log 2>&1; then \
	  echo "PASS" > $(COV_DIR)/build/$(1).status; echo "built $(1)"; \
	else \
	  echo "FAIL build $(1) ($$log)" > $(COV_DIR)/build/$(1).status; \
	  echo "FAIL build $(1) ($$log)"; grep -m 10 '%Error' $$log || tail -n 5 $$log; \
	fi
endef

$(COV_DIR)/build/top%.status: FORCE
	$(call cov_build,top$*,tb_top,$(COV_TOP_FLAGS) -Idv/include -Idv/tb $(COV_TOP_FILES) -GCLUSTER=$*,$(COV_TOP_CXX))

$(COV_DIR)/build/unit_%.status: FORCE
	$(call cov_build,unit_$*,tb_$*,$(COV_UNIT_FLAGS) -f dv/unit/$*/files.f,$(COV_UNIT_CXX))

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run passes on exit code 0, the pass text in its log and no assertion
# failure or error line. Every run writes its own coverage file.
# $(1) test name, $(2) build name, $(3) plusargs
define cov_run
	@mkdir -p $(COV_DIR)/data
	@name=$(1); log=$(COV_DIR)/$$name.log; result=$(COV_DIR)/$$name.result; \
	data=$(COV_DIR)/data/$$name.dat; rm -f $$data; \
	status=$$(cat $(COV_DIR)/build/$(2).status 2>/dev/null || echo "FAIL build $(2): no status"); \
	if [ "$$status" != "PASS" ]; then \
	  echo "$$status" > $$log; line="FAIL cov.$$name: $$status"; \
	else \
	  cmd="$(COV_DIR)/build/$(2)/V$(2) $(COV_RUN_FLAGS) $(3) +verilator+coverage+file+$$data"; \
	  echo "$$cmd" > $$log; \
	  timeout $(TEST_TIMEOUT) $$cmd >> $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 124 ]; then line="FAIL cov.$$name: time-out after $(TEST_TIMEOUT) s"; \
	  elif [ $$rc -ne 0 ]; then line="FAIL cov.$$name: exit code $$rc"; \
	  elif ! grep -q "$(COV_PASS_TEXT)" $$log; then line="FAIL cov.$$name: no '$(COV_PASS_TEXT)' line in log"; \
	  elif grep -q -E '%(Error|Fatal)|Assertion failed' $$log; then line="FAIL cov.$$name: error line in log"; \
	  elif [ ! -s $$data ]; then line="FAIL cov.$$name: no coverage file"; \
	  else line="PASS cov.$$name"; fi; \
	fi; \
	echo "$$line" > $$result; echo "$$line"
endef

top_build  = top$(or $(TOP_CLUSTER_$(1)),-without-cluster)
case_build = top$(or $(COV_CASE_CLUSTER_$(1)),-without-cluster)

$(COV_DIR)/top.%.result: SIM_RANDOM_INIT = $(COV_RANDOM_INIT)
$(COV_DIR)/top.%.result: FORCE
	$(call cov_run,top.$*,$(call top_build,$*),$(TOP_ARGS_$*))

$(COV_DIR)/case.%.result: FORCE
	$(call cov_run,case.$*,$(call case_build,$*),+case=dv/tests/cases/$*)

$(COV_DIR)/unit.%.result: FORCE
	$(call cov_run,unit.$*,unit_$*,)

# each run waits for the build of its pair
$(foreach test,$(TOP_TESTS),$(eval $(COV_DIR)/top.$(test).result: $(COV_DIR)/build/$(call top_build,$(test)).status))
$(foreach test,$(CASE_NAMES),$(eval $(COV_DIR)/case.$(test).result: $(COV_DIR)/build/$(call case_build,$(test)).status))
$(foreach unit,$(UNIT_DIRS),$(eval $(COV_DIR)/unit.$(unit).result: $(COV_DIR)/build/unit_$(unit).status))

coverage-builds: $(COV_BUILDS:%=$(COV_DIR)/build/%.status)

coverage-results: $(COV_TESTS:%=$(COV_DIR)/%.result)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
coverage:
	@mkdir -p $(COV_DIR)
	@rm -rf $(COV_DIR)/*.result $(COV_DIR)/results.txt $(COV_DIR)/data $(COV_DIR)/merged.dat
	@$(MAKE) --no-print-directory -k coverage-results
	@for name in $(COV_TESTS); do \
	  cat $(COV_DIR)/$$name.result 2>/dev/null || echo "FAIL cov.$$name: no result"; \
	done > $(COV_DIR)/results.txt
	@status=0; \
	bash scripts/test_summary.sh $(COV_DIR)/results.txt $(KNOWN_FAILURES) || status=1; \
	files=""; \
	for name in $(COV_TESTS); do \
	  data=$(COV_DIR)/data/$$name.dat; \
	  if [ -s $$data ]; then files="$$files $$data"; \
	  elif grep -q "^cov.$$name " $(KNOWN_FAILURES); then \
	    echo "known cov.$$name: no coverage file, its run is left out of the figures"; \
	  else echo "FAIL coverage: no coverage file from $$name"; status=1; fi; \
	done; \
	if [ -z "$$files" ]; then \
	  echo "FAIL coverage: no coverage file to merge"; exit 1; \
	fi; \
	if ! $(COV_MERGE) --write $(COV_DIR)/merged.dat $$files > $(COV_DIR)/merge.log 2>&1; then \
	  echo "FAIL coverage: merge failed ($(COV_DIR)/merge.log)"; tail -n 5 $(COV_DIR)/merge.log; exit 1; \
	fi; \
	$(PYTHON) scripts/coverage_report.py $(COV_DIR)/merged.dat --rtl-list $(RTL_LIST) \
	  --exclusions $(COV_EXCLUSIONS) --plan $(COV_PLAN) \
	  --min-line $(COV_MIN_LINE) --min-branch $(COV_MIN_BRANCH) > $(COV_DIR)/report.txt 2>&1 \
	  || status=1; \
	cat $(COV_DIR)/report.txt; \
	if [ $$status -ne 0 ]; then echo "FAIL coverage"; fi; \
	exit $$status
