# ============================================================================
# pnr.mk : layout of the reduced block with laypnr
# ============================================================================

# ----------------------------------------------------------------------------
# Tool and flow
# ----------------------------------------------------------------------------
# The OpenROAD flow scripts run with laypnr in place of openroad. FLOW_HOME is
# the flow's own folder, set by the machine.
PNR_ROUTER     := laypnr
PNR_ROUTER_EXE  = $(shell command -v $(PNR_ROUTER))
PNR_FLOW_HOME  ?= $(FLOW_HOME)
PNR_PLATFORM   := ihp-sg13g2
PNR_CONFIG     := syn/layout/config.mk
PNR_TIMEOUT    ?= 10800

# ----------------------------------------------------------------------------
# Reduced geometry
# ----------------------------------------------------------------------------
# The tables of syn/layout/include are read ahead of rtl/, and every CLUSTER
# value selects them. Synthesis over PNR_MAX_CELLS cells fails the run.
PNR_INCLUDE    := syn/layout/include
PNR_CLUSTER    := 5
PNR_MAX_CELLS  := 40000

# ----------------------------------------------------------------------------
# Folders and netlists
# ----------------------------------------------------------------------------
PNR_DIR         = $(BUILD)/pnr
PNR_SYNTH_DIR   = $(PNR_DIR)/synth
PNR_STAGES      = $(PNR_DIR)/stages
PNR_WORK        = $(PNR_DIR)/flow
PNR_RESULTS     = $(PNR_WORK)/results/$(PNR_PLATFORM)/$(RTL_TOP)/base
PNR_REPORTS     = $(PNR_WORK)/reports/$(PNR_PLATFORM)/$(RTL_TOP)/base
PNR_LOGS        = $(PNR_WORK)/logs/$(PNR_PLATFORM)/$(RTL_TOP)/base
PNR_NETLIST     = $(PNR_DIR)/$(RTL_TOP)_synth.v
PNR_ROUTED      = $(PNR_DIR)/$(RTL_TOP)_routed.v

PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(PNR_FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_WORK)) \
  OPENROAD_EXE=$(PNR_ROUTER_EXE) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST))

.PHONY: pnr pnr-synth pnr-flow pnr-check pnr-clean

# ----------------------------------------------------------------------------
# Synthesis of the reduced geometry
# ----------------------------------------------------------------------------
# The stage folder is kept for the equivalence check of both netlists.
pnr-synth: rtl-present
	@test -n "$(PDK_ROOT)" || { echo "FAIL pnr synthesis: PDK_ROOT is not set"; exit 1; }
	@test -f $(SYNTH_LIBERTY) || { echo "FAIL pnr synthesis: missing $(SYNTH_LIBERTY)"; exit 1; }
	@rm -rf $(PNR_SYNTH_DIR) $(PNR_STAGES) $(PNR_NETLIST) && mkdir -p $(PNR_SYNTH_DIR)
	@log=$(PNR_SYNTH_DIR)/synth.log; \
	if ! $(SYNTH) $(SYNTH_SCRIPT) top $(RTL_TOP) cluster $(PNR_CLUSTER) \
	       filelist $(RTL_LIST) includes "$(PNR_INCLUDE)" liberty $(SYNTH_LIBERTY) \
	       lef $(SYNTH_LEF) sdc $(SYNTH_SDC) threads $(SYNTH_THREADS) out $(PNR_SYNTH_DIR) \
	       stages $(PNR_STAGES) > $$log 2>&1; then \
	  echo "FAIL pnr synthesis: tool error ($$log)"; grep -m 20 -E '^(ERROR|Error)' $$log; exit 1; \
	fi; \
	if grep -q 'SV-003/include' $$log; then \
	  echo "FAIL pnr synthesis: an include override was not taken ($$log)"; exit 1; \
	fi; \
	if grep -q 'SDC-002' $$log; then \
	  echo "FAIL pnr synthesis: a constraint was not applied ($$log)"; grep 'SDC-002' $$log; exit 1; \
	fi
	@results=$(PNR_SYNTH_DIR)/results.rpt; \
	cells=$$(sed -n 's/^cells //p' $$results); \
	area=$$(sed -n 's/^area //p' $$results); \
	slack=$$(sed -n 's/^worst slack //p' $$results); \
	if [ -z "$$cells" ] || [ -z "$$area" ] || [ -z "$$slack" ]; then \
	  echo "FAIL pnr synthesis: $$results lacks cells, area or slack"; exit 1; \
	fi; \
	summary="$$cells cells, area $$area um2, worst setup slack $$slack ns before layout"; \
	if [ $$cells -ge $(PNR_MAX_CELLS) ]; then \
	  echo "FAIL pnr synthesis: $$summary, over $(PNR_MAX_CELLS) cells"; exit 1; \
	fi; \
	cp $(PNR_SYNTH_DIR)/$(RTL_TOP).v $(PNR_NETLIST); \
	echo "PASS pnr synthesis: $$summary"

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# Every run starts from an empty flow folder, so no stage is taken from an
# earlier netlist.
pnr-flow:
	@test -n "$(PNR_FLOW_HOME)" || { echo "FAIL pnr flow: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_ROUTER_EXE)" || { echo "FAIL pnr flow: $(PNR_ROUTER) not found"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "FAIL pnr flow: missing $(PNR_NETLIST)"; exit 1; }
	@rm -rf $(PNR_WORK) $(PNR_ROUTED) && mkdir -p $(PNR_WORK)
	@log=$(PNR_DIR)/flow.log; start=$$(date +%s); \
	timeout $(PNR_TIMEOUT) $(PNR_FLOW) finish > $$log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "flow seconds $$seconds" > $(PNR_DIR)/flow_time.txt; \
	if [ $$rc -eq 124 ]; then \
	  echo "FAIL pnr flow: time-out after $(PNR_TIMEOUT) s ($$log)"; exit 1; \
	elif [ $$rc -ne 0 ]; then \
	  echo "FAIL pnr flow: exit code $$rc after $$seconds s ($$log)"; tail -n 30 $$log; exit 1; \
	fi; \
	cp $(PNR_RESULTS)/6_final.v $(PNR_ROUTED); \
	echo "PASS pnr flow: finished in $$seconds s"

# ----------------------------------------------------------------------------
# Layout checks
# ----------------------------------------------------------------------------
pnr-check:
	@$(PYTHON) scripts/check_layout.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
	  --synth $(PNR_SYNTH_DIR)/results.rpt --time $(PNR_DIR)/flow_time.txt

pnr:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-flow
	@$(MAKE) --no-print-directory pnr-check

pnr-clean:
	rm -rf $(PNR_DIR)

# Included ahead of the main targets, so the next rule read stays the default.
.DEFAULT_GOAL :=
