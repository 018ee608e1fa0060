# ============================================================================
# synth.mk : synthesis targets and gatesyn options
# ============================================================================

# ----------------------------------------------------------------------------
# Tool and kit
# ----------------------------------------------------------------------------
SYNTH          := gatesyn
SYNTH_SCRIPT   := tools/synth.tcl
SYNTH_STDCELL   = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SYNTH_LIBERTY   = $(SYNTH_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYNTH_LEF       = $(SYNTH_STDCELL)/lef/sg13g2_tech.lef
SYNTH_THREADS  := $(shell nproc)
SYNTH_SDC      := syn/ast_mbist.sdc
SYNTH_DIR       = $(BUILD)/synth

# ----------------------------------------------------------------------------
# Geometries
# ----------------------------------------------------------------------------
# cluster1 is the production FFT cluster. full reads the tables of
# syn/include, eight ports of 65,536 x 72 at latency 3.
SYNTH_RUNS             := cluster1 full psn lbist_prod lbist_large stc_prod stc_wide
SYNTH_CLUSTER_cluster1 := 1
SYNTH_INCLUDE_cluster1 :=
SYNTH_CLUSTER_full     := 4
SYNTH_INCLUDE_full     := syn/include

# psn is the scan network's production row.
SYNTH_CLUSTER_psn      := 0
SYNTH_INCLUDE_psn      :=
SYNTH_TOP_psn          := ast_psn
SYNTH_LIST_psn         := rtl/psn/ast_psn.f
SYNTH_PARAM_psn        := CONFIG
SYNTH_SDC_psn          := syn/ast_psn.sdc
SYNTH_BYPASS_psn       := 0

# lbist_prod is the logic BIST's production row and lbist_large its largest.
SYNTH_CLUSTER_lbist_prod  := 0
SYNTH_CLUSTER_lbist_large := 3
$(foreach run,lbist_prod lbist_large,$(eval SYNTH_INCLUDE_$(run) :=) \
  $(eval SYNTH_TOP_$(run) := ast_lbist) $(eval SYNTH_LIST_$(run) := rtl/lbist/ast_lbist.f) \
  $(eval SYNTH_PARAM_$(run) := CONFIG) $(eval SYNTH_SDC_$(run) := syn/ast_lbist.sdc) \
  $(eval SYNTH_BYPASS_$(run) := 0))

# stc_prod is the self-test controller's production row and stc_wide its
# sixteen-engine row.
SYNTH_CLUSTER_stc_prod := 0
SYNTH_CLUSTER_stc_wide := 2
$(foreach run,stc_prod stc_wide,$(eval SYNTH_INCLUDE_$(run) :=) \
  $(eval SYNTH_TOP_$(run) := ast_stc) $(eval SYNTH_LIST_$(run) := rtl/stc/ast_stc.f) \
  $(eval SYNTH_PARAM_$(run) := CONFIG) $(eval SYNTH_SDC_$(run) := syn/ast_stc.sdc) \
  $(eval SYNTH_BYPASS_$(run) := 0))

# defaults of the memory BIST's runs
synth_top    = $(or $(SYNTH_TOP_$(1)),$(RTL_TOP))
synth_list   = $(or $(SYNTH_LIST_$(1)),$(RTL_LIST))
synth_param  = $(or $(SYNTH_PARAM_$(1)),CLUSTER)
synth_sdc    = $(or $(SYNTH_SDC_$(1)),$(SYNTH_SDC))
synth_bypass = $(or $(SYNTH_BYPASS_$(1)),1)

.PHONY: synth synth-clean synth-lbist synth-stc $(SYNTH_RUNS:%=synth-%)

# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------
# The recipe fails when the tool fails, a report is missing or the worst setup
# slack is negative, so a timing fault stops make like any other check.
$(SYNTH_RUNS:%=synth-%): synth-%: rtl-present
	@test -n "$(PDK_ROOT)" || { echo "FAIL synthesis $*: PDK_ROOT is not set"; exit 1; }
	@test -f $(SYNTH_LIBERTY) || { echo "FAIL synthesis $*: missing $(SYNTH_LIBERTY)"; exit 1; }
	@test -n "$(SYNTH_CLUSTER_$*)" || { echo "FAIL synthesis $*: unknown geometry"; exit 1; }
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	@log=$(SYNTH_DIR)/$*/synth.log; \
	if ! $(SYNTH) $(SYNTH_SCRIPT) top $(call synth_top,$*) cluster $(SYNTH_CLUSTER_$*) \
	       filelist $(call synth_list,$*) includes "$(SYNTH_INCLUDE_$*)" liberty $(SYNTH_LIBERTY) \
	       lef $(SYNTH_LEF) sdc $(call synth_sdc,$*) threads $(SYNTH_THREADS) out $(SYNTH_DIR)/$* \
	       param $(call synth_param,$*) bypass $(call synth_bypass,$*) \
	       > $$log 2>&1; then \
	  echo "FAIL synthesis $*: tool error ($$log)"; grep -m 20 -E '^(ERROR|Error)' $$log; exit 1; \
	fi
	@log=$(SYNTH_DIR)/$*/synth.log; \
	if grep -q 'SV-003/include' $$log; then \
	  echo "FAIL synthesis $*: an include override was not taken ($$log)"; grep 'SV-003/include' $$log; exit 1; \
	fi; \
	if grep -q 'SDC-002' $$log; then \
	  echo "FAIL synthesis $*: a constraint was not applied ($$log)"; grep 'SDC-002' $$log; exit 1; \
	fi; \
	for bypass in $(if $(filter 1,$(call synth_bypass,$*)),func rdata); do \
	  grep -q '^Endpoint .*, slack [-0-9.]*$$' $(SYNTH_DIR)/$*/bypass_$$bypass.rpt || \
	    { echo "FAIL synthesis $*: no timed bypass path in bypass_$$bypass.rpt"; exit 1; }; \
	done; \
	grep -o '^Warning: \[[^]]*\]' $$log | sort | uniq -c | sed 's/^ */  /' || true
	@awk '/^Endpoint /{ if (name != "") print line "  depth " depth; \
	       name = $$2; gsub(",", "", name); depth = 0; line = sprintf("  %-48s", name) } \
	     /^Startpoint /{ start = $$2; gsub(",", "", start); line = line "  from " start } \
	     / -> /{ depth++ } \
	     END { if (name != "") print line "  depth " depth }' \
	  $(SYNTH_DIR)/$*/paths.rpt > $(SYNTH_DIR)/$*/worst_paths.txt
	@results=$(SYNTH_DIR)/$*/results.rpt; \
	slack=$$(sed -n 's/^worst slack //p' $$results); \
	cells=$$(sed -n 's/^cells //p' $$results); \
	area=$$(sed -n 's/^area //p' $$results); \
	failing=$$(sed -n 's/^failing endpoints //p' $(SYNTH_DIR)/$*/failing_count.rpt 2>/dev/null); \
	if [ -z "$$slack" ] || [ -z "$$cells" ] || [ -z "$$area" ] || [ -z "$$failing" ]; then \
	  echo "FAIL synthesis $*: a report lacks slack, cells, area or the failing count"; exit 1; \
	fi; \
	summary="worst setup slack $$slack ns, $$failing failing endpoints, $$cells cells, area $$area um2"; \
	for bypass in $(if $(filter 1,$(call synth_bypass,$*)),func rdata); do \
	  sed -n 's/^Endpoint \(.*\), slack \([-0-9.]*\)$$/  bypass '$$bypass': \1 slack \2/p' \
	    $(SYNTH_DIR)/$*/bypass_$$bypass.rpt; \
	done; \
	sed -n 's/^Note: \[FLOW-040\] /  layout estimate: /p' $(SYNTH_DIR)/$*/synth.log; \
	if awk -v slack="$$slack" 'BEGIN { exit !(slack + 0 >= 0) }'; then \
	  echo "PASS synthesis $*: $$summary"; \
	else \
	  echo "FAIL synthesis $*: $$summary"; cat $(SYNTH_DIR)/$*/worst_paths.txt; exit 1; \
	fi

# ----------------------------------------------------------------------------
# All geometries
# ----------------------------------------------------------------------------
synth:
	@status=0; \
	for run in $(SYNTH_RUNS); do \
	  $(MAKE) --no-print-directory synth-$$run || status=1; \
	done; \
	exit $$status

# both rows of the logic BIST
synth-lbist:
	@status=0; \
	for run in lbist_prod lbist_large; do \
	  $(MAKE) --no-print-directory synth-$$run || status=1; \
	done; \
	exit $$status

# both rows of the self-test controller
synth-stc:
	@status=0; \
	for run in stc_prod stc_wide; do \
	  $(MAKE) --no-print-directory synth-$$run || status=1; \
	done; \
	exit $$status

synth-clean:
	rm -rf $(SYNTH_DIR)

# Included ahead of the main targets, so the next rule read stays the default.
.DEFAULT_GOAL :=
