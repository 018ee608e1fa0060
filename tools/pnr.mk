# ============================================================================
# pnr.mk : layout of the reduced blocks with laypnr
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
PNR_TIMEOUT    ?= 10800
PNR_MAX_CELLS  := 40000

# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------
# PNR_BLOCK selects the block, and make pnr-psn is make pnr with
# PNR_BLOCK=psn. Top, file list, top parameter, SDC and bypass reports of a
# block are those of the synthesis run of the same name in synth.mk, or of the
# run named by PNR_RUN_<block>.
PNR_BLOCK      ?= mbist

# The tables of syn/layout/include are read ahead of rtl/, and every CLUSTER
# value selects them.
PNR_INCLUDE    := syn/layout/include
PNR_CLUSTER    := 5
PNR_VALUE_mbist    = $(PNR_CLUSTER)
PNR_INCLUDES_mbist = $(PNR_INCLUDE)
PNR_CONFIG_mbist  := syn/layout/config.mk
PNR_FOLDER_mbist  := pnr
PNR_CLOCKS_mbist  := clk tck

# The scan network lays out its LAYOUT row, which keeps every unit kind of
# the production row at a quarter of its size.
PNR_VALUE_psn     := 8
PNR_INCLUDES_psn  :=
PNR_CONFIG_psn    := syn/layout_psn/config.mk
PNR_FOLDER_psn    := pnr_psn
PNR_CLOCKS_psn    := clk

# The logic BIST lays out its production row whole, as synth-lbist_prod
# synthesizes it.
PNR_RUN_lbist       := lbist_prod
PNR_VALUE_lbist      = $(SYNTH_CLUSTER_lbist_prod)
PNR_INCLUDES_lbist  :=
PNR_CONFIG_lbist    := syn/layout_lbist/config.mk
PNR_FOLDER_lbist    := pnr_lbist
PNR_CLOCKS_lbist    := clk
PNR_PRESENT_lbist   := lbist-present
PNR_PORTS_lbist     := 6_port_delays.rpt

# The self-test controller lays out its production row whole, as
# synth-stc_prod synthesizes it. Its final script also lists the exceptions
# and clear pins that the check reads (PNR_EXTRA_stc).
PNR_RUN_stc         := stc_prod
PNR_VALUE_stc        = $(SYNTH_CLUSTER_stc_prod)
PNR_INCLUDES_stc    :=
PNR_CONFIG_stc      := syn/layout_stc/config.mk
PNR_FOLDER_stc      := pnr_stc
PNR_CLOCKS_stc      := clk
PNR_PRESENT_stc     := stc-present
PNR_PORTS_stc       := 6_port_delays.rpt
PNR_EXTRA_stc       := --exceptions 6_stc_checks.rpt

PNR_RUN         = $(or $(PNR_RUN_$(PNR_BLOCK)),$(PNR_BLOCK))
PNR_TOP         = $(call synth_top,$(PNR_RUN))
PNR_LIST        = $(call synth_list,$(PNR_RUN))
PNR_PARAM       = $(call synth_param,$(PNR_RUN))
PNR_SDC         = $(call synth_sdc,$(PNR_RUN))
PNR_BYPASS      = $(call synth_bypass,$(PNR_RUN))
PNR_VALUE       = $(PNR_VALUE_$(PNR_BLOCK))
PNR_INCLUDES    = $(PNR_INCLUDES_$(PNR_BLOCK))
PNR_CONFIG      = $(PNR_CONFIG_$(PNR_BLOCK))
PNR_CLOCKS      = $(PNR_CLOCKS_$(PNR_BLOCK))
PNR_PORTS       = $(PNR_PORTS_$(PNR_BLOCK))
PNR_EXTRA       = $(PNR_EXTRA_$(PNR_BLOCK))

# ----------------------------------------------------------------------------
# Folders and netlists
# ----------------------------------------------------------------------------
PNR_DIR         = $(BUILD)/$(PNR_FOLDER_$(PNR_BLOCK))
PNR_SYNTH_DIR   = $(PNR_DIR)/synth
PNR_STAGES      = $(PNR_DIR)/stages
PNR_WORK        = $(PNR_DIR)/flow
PNR_RESULTS     = $(PNR_WORK)/results/$(PNR_PLATFORM)/$(PNR_TOP)/base
PNR_REPORTS     = $(PNR_WORK)/reports/$(PNR_PLATFORM)/$(PNR_TOP)/base
PNR_LOGS        = $(PNR_WORK)/logs/$(PNR_PLATFORM)/$(PNR_TOP)/base
PNR_NETLIST     = $(PNR_DIR)/$(PNR_TOP)_synth.v
PNR_ROUTED      = $(PNR_DIR)/$(PNR_TOP)_routed.v

PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(PNR_FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_WORK)) \
  OPENROAD_EXE=$(PNR_ROUTER_EXE) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST))

.PHONY: pnr pnr-synth pnr-flow pnr-check pnr-clean \
        pnr-psn pnr-psn-synth pnr-psn-flow pnr-psn-check pnr-psn-clean \
        pnr-lbist pnr-lbist-synth pnr-lbist-flow pnr-lbist-check pnr-lbist-clean \
        pnr-stc pnr-stc-synth pnr-stc-flow pnr-stc-check pnr-stc-clean

# ----------------------------------------------------------------------------
# Synthesis of the reduced geometry
# ----------------------------------------------------------------------------
# The stage folder is kept for the equivalence check of both netlists.
pnr-synth: $(or $(PNR_PRESENT_$(PNR_BLOCK)),rtl-present)
	@test -n "$(PDK_ROOT)" || { echo "FAIL pnr synthesis: PDK_ROOT is not set"; exit 1; }
	@test -f $(SYNTH_LIBERTY) || { echo "FAIL pnr synthesis: missing $(SYNTH_LIBERTY)"; exit 1; }
	@test -n "$(PNR_VALUE)" || { echo "FAIL pnr synthesis: unknown block $(PNR_BLOCK)"; exit 1; }
	@rm -rf $(PNR_SYNTH_DIR) $(PNR_STAGES) $(PNR_NETLIST) && mkdir -p $(PNR_SYNTH_DIR)
	@log=$(PNR_SYNTH_DIR)/synth.log; \
	if ! $(SYNTH) $(SYNTH_SCRIPT) top $(PNR_TOP) cluster $(PNR_VALUE) \
	       filelist $(PNR_LIST) includes "$(PNR_INCLUDES)" liberty $(SYNTH_LIBERTY) \
	       lef $(SYNTH_LEF) sdc $(PNR_SDC) threads $(SYNTH_THREADS) out $(PNR_SYNTH_DIR) \
	       param $(PNR_PARAM) bypass $(PNR_BYPASS) stages $(PNR_STAGES) > $$log 2>&1; then \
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
	cp $(PNR_SYNTH_DIR)/$(PNR_TOP).v $(PNR_NETLIST); \
	echo "PASS pnr synthesis: $$summary"

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# Every run starts from an empty flow folder, so no stage is taken from an
# earlier netlist.
pnr-flow:
	@test -n "$(PNR_FLOW_HOME)" || { echo "FAIL pnr flow: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_ROUTER_EXE)" || { echo "FAIL pnr flow: $(PNR_ROUTER) not found"; exit 1; }
	@test -f $(PNR_CONFIG) || { echo "FAIL pnr flow: missing $(PNR_CONFIG)"; exit 1; }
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
# A block that names a port report (PNR_PORTS_<block>) also fails when a port
# other than a clock lacks a minimum or a maximum delay in the final timing.
pnr-check:
	@status=0; \
	$(PYTHON) scripts/check_layout.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
	  --synth $(PNR_SYNTH_DIR)/results.rpt --time $(PNR_DIR)/flow_time.txt --clocks $(PNR_CLOCKS) $(PNR_EXTRA) || status=1; \
	if [ -n "$(PNR_PORTS)" ]; then \
	  report=$(PNR_REPORTS)/$(PNR_PORTS); \
	  ports=$$(sed -n 's/^ports \([0-9]*\)$$/\1/p' $$report 2>/dev/null); \
	  listed=$$(grep -c '^port ' $$report 2>/dev/null); \
	  no_min=$$(sed -n 's/^ports_without_min \([0-9]*\)$$/\1/p' $$report 2>/dev/null); \
	  no_max=$$(sed -n 's/^ports_without_max \([0-9]*\)$$/\1/p' $$report 2>/dev/null); \
	  if [ ! -f $$report ] || ! grep -q '^section end$$' $$report; then \
	    echo "FAIL pnr port delays: $$report is missing or incomplete"; status=1; \
	  elif [ -z "$$ports" ] || [ -z "$$no_min" ] || [ -z "$$no_max" ] || [ "$$ports" != "$$listed" ] || [ $$ports -eq 0 ]; then \
	    echo "FAIL pnr port delays: unreadable counts in $$report"; status=1; \
	  elif [ $$no_min -ne 0 ] || [ $$no_max -ne 0 ]; then \
	    echo "FAIL pnr port delays: of $$ports ports, $$no_min lack a minimum and $$no_max a maximum delay"; \
	    grep '^port .* none' $$report | head -n 10 | sed 's/^/  /'; status=1; \
	  else \
	    echo "PASS pnr port delays: minimum and maximum delays on all $$ports ports but the clock"; \
	  fi; \
	fi; \
	exit $$status

pnr:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-flow
	@$(MAKE) --no-print-directory pnr-check

pnr-clean:
	rm -rf $(PNR_DIR)

# ----------------------------------------------------------------------------
# Scan network
# ----------------------------------------------------------------------------
pnr-psn pnr-psn-synth pnr-psn-flow pnr-psn-check pnr-psn-clean:
	@$(MAKE) --no-print-directory $(subst pnr-psn,pnr,$@) PNR_BLOCK=psn

# ----------------------------------------------------------------------------
# Logic BIST
# ----------------------------------------------------------------------------
pnr-lbist pnr-lbist-synth pnr-lbist-flow pnr-lbist-check pnr-lbist-clean:
	@$(MAKE) --no-print-directory $(subst pnr-lbist,pnr,$@) PNR_BLOCK=lbist

# ----------------------------------------------------------------------------
# Self-test controller
# ----------------------------------------------------------------------------
pnr-stc pnr-stc-synth pnr-stc-flow pnr-stc-check pnr-stc-clean:
	@$(MAKE) --no-print-directory $(subst pnr-stc,pnr,$@) PNR_BLOCK=stc

# Included ahead of the main targets, so the next rule read stays the default.
.DEFAULT_GOAL :=
