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
# $(1) build name, $(2) top module, $(3) sources and options, $(4) make options,
# $(5) folder, the memory BIST's when empty
define cov_build
	@mkdir -p $(or $(5),$(COV_DIR))/build
	@log=$(or $(5),$(COV_DIR))/build/$(1).log; \
	if timeout $(TEST_TIMEOUT) $(COV_VERILATOR) $(COV_FLAGS) --top-module $(2) $(3) \
	     -Mdir $(or $(5),$(COV_DIR))/build/$(1) -o V$(1) -MAKEFLAGS "$(4)" > $$log 2>&1; then \
	  echo "PASS" > $(or $(5),$(COV_DIR))/build/$(1).status; echo "built $(if $(5),$(notdir $(5))/)$(1)"; \
	else \
	  echo "FAIL build $(1) ($$log)" > $(or $(5),$(COV_DIR))/build/$(1).status; \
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
# $(1) test name, $(2) build name, $(3) plusargs, $(4) folder, the memory
# BIST's when empty, $(5) prefix of the result name, $(6) command run first
define cov_run
	@mkdir -p $(or $(4),$(COV_DIR))/data
	@name=$(1); dir=$(or $(4),$(COV_DIR)); log=$$dir/$$name.log; result=$$dir/$$name.result; \
	data=$$dir/data/$$name.dat; rm -f $$data; : > $$log; \
	status=$$(cat $$dir/build/$(2).status 2>/dev/null || echo "FAIL build $(2): no status"); \
	if [ "$$status" != "PASS" ]; then \
	  echo "$$status" > $$log; line="FAIL cov.$(5)$$name: $$status"; \
	$(if $(strip $(6)),elif ! $(6) >> $$log 2>&1; then line="FAIL cov.$(5)$$name: case generation failed";) \
	else \
	  cmd="$$dir/build/$(2)/V$(2) $(COV_RUN_FLAGS) $(3) +verilator+coverage+file+$$data"; \
	  echo "$$cmd" >> $$log; \
	  timeout $(TEST_TIMEOUT) $$cmd >> $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 124 ]; then line="FAIL cov.$(5)$$name: time-out after $(TEST_TIMEOUT) s"; \
	  elif [ $$rc -ne 0 ]; then line="FAIL cov.$(5)$$name: exit code $$rc"; \
	  elif ! grep -q "$(COV_PASS_TEXT)" $$log; then line="FAIL cov.$(5)$$name: no '$(COV_PASS_TEXT)' line in log"; \
	  elif grep -q -E '%(Error|Fatal)|Assertion failed' $$log; then line="FAIL cov.$(5)$$name: error line in log"; \
	  elif [ ! -s $$data ]; then line="FAIL cov.$(5)$$name: no coverage file"; \
	  else line="PASS cov.$(5)$$name"; fi; \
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
# Scan network builds and runs
# ----------------------------------------------------------------------------
# The scan network's test lists are read after this file, so every list and
# prerequisite that names them is expanded a second time, once all makefiles
# are read. Each test of PSN_TOP_TESTS runs on the build of its row.
PSN_COV_DIR        = $(COV_DIR)/psn
PSN_COV_LIST      := rtl/psn/ast_psn.f
PSN_COV_EXCLUSIONS := dv/cov/psn_exclusions.txt
PSN_COV_PLAN      := doc/psn_test_plan.rst
PSN_COV_FILES      = $(addprefix -f ,$(wildcard dv/psn/cov/cov.f)) $(wildcard dv/psn/cov/psn_cov.vlt)

# The runs take seconds, so the C++ is compiled at -O0, which cuts a build's
# compile time by about a third.
PSN_COV_CXX       := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 OBJCACHE=
PSN_COV_RUN_FLAGS := +verilator+rand+reset+2

PSN_COV_TESTS      = $(PSN_UNIT_DIRS:%=unit.%) $(PSN_TOP_TESTS:%=top.%) $(PSN_SYS_TESTS:%=sys.%)
PSN_COV_RESULTS    = $(PSN_COV_TESTS:%=$(PSN_COV_DIR)/%.result)

.PHONY: coverage-psn-results
.PRECIOUS: $(PSN_COV_DIR)/build/unit_%.status $(PSN_COV_DIR)/build/top_%.status
.SECONDEXPANSION:

$(PSN_COV_DIR)/build/unit_%.status: FORCE
	$(call cov_build,unit_$*,tb_$*,-f dv/psn/unit/$*/files.f $(PSN_COV_FILES),$(PSN_COV_CXX),$(PSN_COV_DIR))

$(PSN_COV_DIR)/build/top_%.status: FORCE
	$(call cov_build,top_$*,tb_psn,-f dv/psn/tb/files.f $(PSN_COV_FILES) -GCONFIG=$*,$(PSN_COV_CXX),$(PSN_COV_DIR))

$(PSN_COV_DIR)/build/sys.status: FORCE
	$(call cov_build,sys,tb_psn_sys,-Idv/include -f dv/psn/sys/files.f $(PSN_COV_FILES),$(PSN_COV_CXX),$(PSN_COV_DIR))

$(PSN_COV_DIR)/unit.%.result: $(PSN_COV_DIR)/build/unit_%.status FORCE
	$(call cov_run,unit.$*,unit_$*,$(PSN_COV_RUN_FLAGS),$(PSN_COV_DIR),psn.)

$(PSN_COV_DIR)/top.%.result: $$(PSN_COV_DIR)/build/top_$$(or $$(PSN_CONFIG_$$*),-without-row).status FORCE
	$(call cov_run,top.$*,top_$(or $(PSN_CONFIG_$*),-without-row),$(PSN_COV_RUN_FLAGS) +case_dir=$(PSN_COV_DIR)/case/$*,$(PSN_COV_DIR),psn.,$(call PSN_GEN,$*,$(PSN_COV_DIR)/case/$*))

$(PSN_COV_DIR)/sys.%.result: $(PSN_COV_DIR)/build/sys.status FORCE
	$(call cov_run,sys.$*,sys,$(PSN_COV_RUN_FLAGS) $(PSN_SYS_ARGS_$*),$(PSN_COV_DIR),psn.)

coverage-psn-results: $$(PSN_COV_RESULTS)

# ----------------------------------------------------------------------------
# Logic BIST builds and runs
# ----------------------------------------------------------------------------
# The logic BIST's lists are also read after this file. Every top-level test
# that Verilator can run (all but LBIST_SIM_ONLY) runs on the build of its
# row, from a case folder of its own, and each unit testbench once.
LBIST_COV_DIR        = $(COV_DIR)/lbist
LBIST_COV_LIST      := rtl/lbist/ast_lbist.f
LBIST_COV_EXCLUSIONS := dv/cov/lbist_exclusions.txt
LBIST_COV_PLAN      := doc/lbist_test_plan.rst
LBIST_COV_FILES      = $(addprefix -f ,$(wildcard dv/lbist/cov/cov.f)) $(wildcard dv/lbist/cov/lbist_cov.vlt)
LBIST_COV_CXX       := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 OBJCACHE=
LBIST_COV_RUN_FLAGS := +verilator+rand+reset+2

LBIST_COV_TESTS      = $(LBIST_UNIT_DIRS:%=unit.%) $(LBIST_VL_TESTS:%=top.%)
LBIST_COV_RESULTS    = $(LBIST_COV_TESTS:%=$(LBIST_COV_DIR)/%.result)

.PHONY: coverage-lbist-results
.PRECIOUS: $(LBIST_COV_DIR)/build/unit_%.status $(LBIST_COV_DIR)/build/top_%.status

$(LBIST_COV_DIR)/build/unit_%.status: FORCE
	$(call cov_build,unit_$*,tb_$*,-f dv/lbist/unit/$*/files.f $(LBIST_COV_FILES),$(LBIST_COV_CXX),$(LBIST_COV_DIR))

$(LBIST_COV_DIR)/build/top_%.status: FORCE
	$(call cov_build,top_$*,tb_lbist,-f dv/lbist/tb/files.f $(LBIST_COV_FILES) -GCONFIG=$*,$(LBIST_COV_CXX),$(LBIST_COV_DIR))

$(LBIST_COV_DIR)/unit.%.result: $(LBIST_COV_DIR)/build/unit_%.status FORCE
	$(call cov_run,unit.$*,unit_$*,$(LBIST_COV_RUN_FLAGS),$(LBIST_COV_DIR),lbist.)

$(LBIST_COV_DIR)/top.%.result: $$(LBIST_COV_DIR)/build/top_$$(or $$(LBIST_CONFIG_$$*),-without-row).status FORCE
	$(call cov_run,top.$*,top_$(or $(LBIST_CONFIG_$*),-without-row),$(LBIST_COV_RUN_FLAGS) +case_dir=$(LBIST_COV_DIR)/case/$*,$(LBIST_COV_DIR),lbist.,$(call LBIST_GEN,$*,$(LBIST_COV_DIR)/case/$*))

coverage-lbist-results: $$(LBIST_COV_RESULTS)

# ----------------------------------------------------------------------------
# Self-test controller builds and runs
# ----------------------------------------------------------------------------
# The self-test controller's lists are also read after this file. Every
# top-level test runs on the build of its row, from a case folder of its
# own, and each unit testbench and system test once.
STC_COV_DIR        = $(COV_DIR)/stc
STC_COV_LIST      := rtl/stc/ast_stc.f
STC_COV_EXCLUSIONS := dv/cov/stc_exclusions.txt
STC_COV_PLAN      := doc/stc_test_plan.rst
STC_COV_FILES      = $(addprefix -f ,$(wildcard dv/stc/cov/cov.f)) $(wildcard dv/stc/cov/stc_cov.vlt)
# The top-level runs take seconds, so their builds are compiled at -O0. The
# engine port's bench runs for minutes at -O0 and seconds at -O1, so the unit
# builds keep -O1.
STC_COV_CXX       := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 OBJCACHE=
STC_COV_UNIT_CXX  := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=
STC_COV_RUN_FLAGS := +verilator+rand+reset+2

STC_COV_TESTS      = $(STC_UNIT_DIRS:%=unit.%) $(STC_TOP_TESTS:%=top.%) $(STC_SYS_TESTS:%=sys.%)
STC_COV_RESULTS    = $(STC_COV_TESTS:%=$(STC_COV_DIR)/%.result)

.PHONY: coverage-stc-results
.PRECIOUS: $(STC_COV_DIR)/build/unit_%.status $(STC_COV_DIR)/build/top_%.status

$(STC_COV_DIR)/build/unit_%.status: FORCE
	$(call cov_build,unit_$*,tb_$*,-f dv/stc/unit/$*/files.f $(STC_COV_FILES),$(STC_COV_UNIT_CXX),$(STC_COV_DIR))

$(STC_COV_DIR)/build/top_%.status: FORCE
	$(call cov_build,top_$*,tb_stc,-f dv/stc/tb/files.f $(STC_COV_FILES) -GCONFIG=$*,$(STC_COV_CXX),$(STC_COV_DIR))

$(STC_COV_DIR)/build/sys.status: FORCE
	$(call cov_build,sys,tb_stc_sys,-f dv/stc/sys/files.f $(STC_COV_FILES) $(wildcard dv/stc/cov/stc_sys_cov.vlt),$(STC_COV_CXX),$(STC_COV_DIR))

$(STC_COV_DIR)/unit.%.result: $(STC_COV_DIR)/build/unit_%.status FORCE
	$(call cov_run,unit.$*,unit_$*,$(STC_COV_RUN_FLAGS),$(STC_COV_DIR),stc.)

$(STC_COV_DIR)/top.%.result: $$(STC_COV_DIR)/build/top_$$(or $$(STC_CONFIG_$$*),-without-row).status FORCE
	$(call cov_run,top.$*,top_$(or $(STC_CONFIG_$*),-without-row),$(STC_COV_RUN_FLAGS) +case_dir=$(STC_COV_DIR)/case/$*,$(STC_COV_DIR),stc.,$(call STC_GEN,$*,$(STC_COV_DIR)/case/$*))

$(STC_COV_DIR)/sys.%.result: $(STC_COV_DIR)/build/sys.status FORCE
	$(call cov_run,sys.$*,sys,$(STC_COV_RUN_FLAGS) +case_dir=$(STC_COV_DIR)/case/sys_$*,$(STC_COV_DIR),stc.,$(call STC_SYS_CORE,$(STC_COV_DIR)/case/sys_$*))

coverage-stc-results: $$(STC_COV_RESULTS)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
# Each block's runs are merged on their own and checked against the block's
# file list, exclusions and test plan. $(1) block, $(2) folder, $(3) runs,
# $(4) result prefix, $(5) file list, $(6) exclusions, $(7) plan
define cov_report
	for name in $(3); do \
	  cat $(2)/$$name.result 2>/dev/null || echo "FAIL cov.$(4)$$name: no result"; \
	done > $(2)/results.txt; \
	bash scripts/test_summary.sh $(2)/results.txt $(KNOWN_FAILURES) || status=1; \
	files=""; \
	for name in $(3); do \
	  data=$(2)/data/$$name.dat; \
	  if [ -s $$data ]; then files="$$files $$data"; \
	  elif grep -q "^cov.$(4)$$name " $(KNOWN_FAILURES); then \
	    echo "known cov.$(4)$$name: no coverage file, its run is left out of the figures"; \
	  else echo "FAIL coverage $(1): no coverage file from $(4)$$name"; status=1; fi; \
	done; \
	if [ -z "$$files" ]; then \
	  echo "FAIL coverage $(1): no coverage file to merge"; status=1; \
	elif ! $(COV_MERGE) --write $(2)/merged.dat $$files > $(2)/merge.log 2>&1; then \
	  echo "FAIL coverage $(1): merge failed ($(2)/merge.log)"; tail -n 5 $(2)/merge.log; status=1; \
	else \
	  $(PYTHON) scripts/coverage_report.py $(2)/merged.dat --block $(1) --rtl-list $(5) \
	    --exclusions $(6) --plan $(7) \
	    --min-line $(COV_MIN_LINE) --min-branch $(COV_MIN_BRANCH) > $(2)/report.txt 2>&1 \
	    || status=1; \
	  cat $(2)/report.txt; \
	fi
endef

LBIST_COV_CLEAN = $(LBIST_COV_DIR)/*.result $(LBIST_COV_DIR)/results.txt $(LBIST_COV_DIR)/data \
                  $(LBIST_COV_DIR)/merged.dat $(LBIST_COV_DIR)/case
lbist_cov_report = echo "logic BIST coverage"; \
	$(call cov_report,lbist,$(LBIST_COV_DIR),$(LBIST_COV_TESTS),lbist.,$(LBIST_COV_LIST),$(LBIST_COV_EXCLUSIONS),$(LBIST_COV_PLAN))

STC_COV_CLEAN = $(STC_COV_DIR)/*.result $(STC_COV_DIR)/results.txt $(STC_COV_DIR)/data \
                $(STC_COV_DIR)/merged.dat $(STC_COV_DIR)/case
stc_cov_report = echo "self-test controller coverage"; \
	$(call cov_report,stc,$(STC_COV_DIR),$(STC_COV_TESTS),stc.,$(STC_COV_LIST),$(STC_COV_EXCLUSIONS),$(STC_COV_PLAN))

# Every block's builds and runs share one make call, so -j fills every core.
# The self-test controller's runs are listed first, so that its system build
# is not left to the end.
coverage:
	@mkdir -p $(COV_DIR) $(PSN_COV_DIR) $(LBIST_COV_DIR) $(STC_COV_DIR)
	@rm -rf $(COV_DIR)/*.result $(COV_DIR)/results.txt $(COV_DIR)/data $(COV_DIR)/merged.dat \
	  $(PSN_COV_DIR)/*.result $(PSN_COV_DIR)/results.txt $(PSN_COV_DIR)/data $(PSN_COV_DIR)/merged.dat \
	  $(LBIST_COV_CLEAN) $(STC_COV_CLEAN)
	@$(MAKE) --no-print-directory -k coverage-stc-results coverage-results coverage-psn-results \
	  coverage-lbist-results
	@status=0; \
	echo "memory BIST coverage"; \
	$(call cov_report,mbist,$(COV_DIR),$(COV_TESTS),,$(RTL_LIST),$(COV_EXCLUSIONS),$(COV_PLAN)); \
	echo "scan network coverage"; \
	$(call cov_report,psn,$(PSN_COV_DIR),$(PSN_COV_TESTS),psn.,$(PSN_COV_LIST),$(PSN_COV_EXCLUSIONS),$(PSN_COV_PLAN)); \
	$(lbist_cov_report); \
	$(stc_cov_report); \
	if [ $$status -ne 0 ]; then echo "FAIL coverage"; fi; \
	exit $$status

# The logic BIST's part alone
.PHONY: coverage-lbist
coverage-lbist:
	@mkdir -p $(LBIST_COV_DIR)
	@rm -rf $(LBIST_COV_CLEAN)
	@$(MAKE) --no-print-directory -k coverage-lbist-results
	@status=0; \
	$(lbist_cov_report); \
	if [ $$status -ne 0 ]; then echo "FAIL coverage"; fi; \
	exit $$status

# The self-test controller's part alone
.PHONY: coverage-stc
coverage-stc:
	@mkdir -p $(STC_COV_DIR)
	@rm -rf $(STC_COV_CLEAN)
	@$(MAKE) --no-print-directory -k coverage-stc-results
	@status=0; \
	$(stc_cov_report); \
	if [ $$status -ne 0 ]; then echo "FAIL coverage"; fi; \
	exit $$status
