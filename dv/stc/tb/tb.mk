# ============================================================================
# tb.mk : self-test controller top-level tests against the model
# ============================================================================

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
# Each top-level test sets STC_CONFIG_<name>. The model writes its case into
# the build folder when the test runs.
STC_TOP_TESTS :=
-include dv/stc/tb/tests.mk
-include dv/stc/tb/tests_random.mk

STC_TESTS += $(STC_TOP_TESTS:%=stc.top.%) $(call stc_vl_runs,$(STC_TOP_TESTS:%=stc.vtop.%)) \
             stc.model.pytest

STC_GEN     = $(PYTHON) dv/stc/model/gen_case.py --test $(1) --config $(STC_CONFIG_$(1)) --out $(2)
STC_TB_MISS = $(if $(wildcard dv/stc/tb/files.f),,dv/stc/tb/files.f is missing )$(if $(STC_CONFIG_$(1)),,STC_CONFIG_$(1) is not set)

# ----------------------------------------------------------------------------
# Simulator runs
# ----------------------------------------------------------------------------
# The design's registers start from a random two-state value.
STC_SIM_SEED = 1

$(TEST_DIR)/stc.top.%.result: RTL_TOP = $(STC_TOP)
$(TEST_DIR)/stc.top.%.result: FORCE
	$(call run_test,stc.top.$*,sh -c '$(call STC_GEN,$*,$(TEST_DIR)/stc/sim/$*) && $(SIM) $(SIM_FILELIST) dv/stc/tb/files.f $(SIM_TOP) tb_stc $(SIM_PARAM)CONFIG=$(STC_CONFIG_$*) $(SIM_FLAGS) $(call SIM_RANDOM_INIT,$(STC_SIM_SEED)) +case_dir=$(TEST_DIR)/stc/sim/$*',$(call STC_TB_MISS,$*),$(SIM_PASS_TEXT))

# ----------------------------------------------------------------------------
# Verilator builds and runs
# ----------------------------------------------------------------------------
# One build per configuration row serves every test of it; its status file,
# not an older binary, tells the runs whether it succeeded.
$(STC_VL_DIR)/top_%.status: FORCE
	@mkdir -p $(STC_VL_DIR)
	@log=$(STC_VL_DIR)/top_$*.log; \
	if timeout $(TEST_TIMEOUT) $(STC_VERILATOR) $(STC_VL_FLAGS) --top-module tb_stc \
	     -f dv/stc/tb/files.f -GCONFIG=$* -Mdir $(STC_VL_DIR)/top_$* -o Vtop_$* \
	     -MAKEFLAGS "$(STC_VL_CXX)" > $$log 2>&1; then \
	  echo "PASS" > $@; \
	else \
	  echo "FAIL build top_$* ($$log)" > $@; \
	fi

$(TEST_DIR)/stc.vtop.%.result: FORCE
	$(call run_test,stc.vtop.$*,sh -c 'status=$$(cat $(STC_VL_DIR)/top_$(STC_CONFIG_$*).status 2>/dev/null || echo "FAIL build: no status"); \
	  if [ "$$status" != PASS ]; then echo "$$status"; exit 1; fi; \
	  $(call STC_GEN,$*,$(TEST_DIR)/stc/vl/$*) && \
	  $(STC_VL_DIR)/top_$(STC_CONFIG_$*)/Vtop_$(STC_CONFIG_$*) $(STC_VL_RUN_FLAGS) \
	  +case_dir=$(TEST_DIR)/stc/vl/$*',$(call STC_TB_MISS,$*),$(SIM_PASS_TEXT))

$(foreach test,$(STC_TOP_TESTS),$(eval $(TEST_DIR)/stc.vtop.$(test).result: $(STC_VL_DIR)/top_$(STC_CONFIG_$(test)).status))

# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
$(TEST_DIR)/stc.model.pytest.result: FORCE
	$(call run_test,stc.model.pytest,$(PYTEST) dv/stc/model,$(if $(wildcard dv/stc/model/test_*.py),,dv/stc/model holds no tests),)
