# ============================================================================
# sys.mk : self-test controller system test with the real engines
# ============================================================================

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
# The power-on schedule of the TEST row over two memory BISTs (one with
# stuck-at cells), the logic BIST's MINIMAL row and a third memory BIST,
# started from the scan network's repair_done, then one field schedule.
STC_SYS_TESTS := por_field
STC_SYS_LBIST := 1

STC_TESTS += $(STC_SYS_TESTS:%=stc.sys.%) $(call stc_vl_runs,$(STC_SYS_TESTS:%=stc.vsys.%))

STC_SYS_CORE    = $(PYTHON) dv/stc/sys/gen_sys_core.py --config $(STC_SYS_LBIST) --out $(1)
STC_SYS_MISSING = $(if $(wildcard dv/stc/sys/files.f),,dv/stc/sys/files.f is missing)

# ----------------------------------------------------------------------------
# Simulator run
# ----------------------------------------------------------------------------
$(TEST_DIR)/stc.sys.%.result: FORCE
	$(call run_test,stc.sys.$*,sh -c '$(call STC_SYS_CORE,$(TEST_DIR)/stc/sys/$*) && $(SIM) $(SIM_FILELIST) dv/stc/sys/files.f $(SIM_TOP) tb_stc_sys $(SIM_FLAGS) +case_dir=$(TEST_DIR)/stc/sys/$*',$(STC_SYS_MISSING),$(SIM_PASS_TEXT))

# ----------------------------------------------------------------------------
# Verilator build and run
# ----------------------------------------------------------------------------
$(STC_VL_DIR)/sys.status: FORCE
	@mkdir -p $(STC_VL_DIR)
	@log=$(STC_VL_DIR)/sys.log; \
	if timeout $(TEST_TIMEOUT) $(STC_VERILATOR) $(STC_VL_FLAGS) --top-module tb_stc_sys \
	     -f dv/stc/sys/files.f -Mdir $(STC_VL_DIR)/sys -o Vsys \
	     -MAKEFLAGS "$(STC_VL_CXX)" > $$log 2>&1; then \
	  echo "PASS" > $@; \
	else \
	  echo "FAIL build sys ($$log)" > $@; \
	fi

$(TEST_DIR)/stc.vsys.%.result: $(STC_VL_DIR)/sys.status FORCE
	$(call run_test,stc.vsys.$*,sh -c 'status=$$(cat $(STC_VL_DIR)/sys.status 2>/dev/null || echo "FAIL build: no status"); \
	  if [ "$$status" != PASS ]; then echo "$$status"; exit 1; fi; \
	  $(call STC_SYS_CORE,$(TEST_DIR)/stc/vsys/$*) && \
	  $(STC_VL_DIR)/sys/Vsys $(STC_VL_RUN_FLAGS) +case_dir=$(TEST_DIR)/stc/vsys/$*',$(STC_SYS_MISSING),$(SIM_PASS_TEXT))
