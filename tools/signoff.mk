# ============================================================================
# signoff.mk : equivalence check and gate-level simulation
# ============================================================================

# ----------------------------------------------------------------------------
# Equivalence checker
# ----------------------------------------------------------------------------
EQUIV          := eqcheck
EQUIV_BUDGET_S := 1800
EQUIV_THREADS  := 4
EQUIV_DIR       = $(BUILD)/equiv

# A run synthesizes its geometry again, with the stage folder that guides the
# checker and the reference written from the same reading of the sources. The
# netlist is byte for byte that of the synthesis target of the same geometry.
EQUIV_RUNS             := cluster1 full layout psn-layout lbist-layout stc-layout
EQUIV_DEFAULT_RUNS     := cluster1 full
EQUIV_CLUSTER_cluster1 := 1
EQUIV_INCLUDE_cluster1 :=
EQUIV_CLUSTER_full     := 4
EQUIV_INCLUDE_full     := syn/include
EQUIV_CLUSTER_layout    = $(PNR_VALUE_mbist)
EQUIV_INCLUDE_layout    = $(PNR_INCLUDES_mbist)

# psn-layout is the scan network's layout row. Its top, file list, top
# parameter and SDC are those of the synthesis run psn, and it has one clock.
EQUIV_CLUSTER_psn-layout = $(PNR_VALUE_psn)
EQUIV_INCLUDE_psn-layout = $(PNR_INCLUDES_psn)
EQUIV_BLOCK_psn-layout  := psn
EQUIV_CLOCKS_psn-layout := clk

# lbist-layout is the logic BIST's production row, which pnr-lbist lays out
# whole. It is the synthesis run lbist_prod with the stage folder and the
# reference added.
EQUIV_CLUSTER_lbist-layout = $(PNR_VALUE_lbist)
EQUIV_INCLUDE_lbist-layout = $(PNR_INCLUDES_lbist)
EQUIV_BLOCK_lbist-layout   = $(PNR_RUN_lbist)
EQUIV_CLOCKS_lbist-layout := clk

# stc-layout is the self-test controller's production row, which pnr-stc lays
# out whole. It is the synthesis run stc_prod with the stage folder and the
# reference added.
EQUIV_CLUSTER_stc-layout = $(PNR_VALUE_stc)
EQUIV_INCLUDE_stc-layout = $(PNR_INCLUDES_stc)
EQUIV_BLOCK_stc-layout   = $(PNR_RUN_stc)
EQUIV_CLOCKS_stc-layout := clk

# block of a run in synth.mk terms, and its clocks
equiv_block  = $(EQUIV_BLOCK_$(1))
equiv_top    = $(call synth_top,$(call equiv_block,$(1)))
equiv_clocks = $(or $(EQUIV_CLOCKS_$(1)),clk tck)

# Layout run whose netlist equiv-routed replaces, by layout block
EQUIV_ROUTED_RUN_mbist := layout
EQUIV_ROUTED_RUN_psn   := psn-layout
EQUIV_ROUTED_RUN_lbist := lbist-layout
EQUIV_ROUTED_RUN_stc   := stc-layout

# Netlist to prove in place of the run's own. equiv-routed, equiv-psn-routed,
# equiv-lbist-routed and equiv-stc-routed prove the routed netlists of the
# layouts, and any other can be given as
#   make equiv-layout EQUIV_NETLIST=<netlist of the reduced geometry>
EQUIV_NETLIST ?=

# Cells without function that the router may add. Only those found in the
# netlist are ignored, so the pass line names exactly what was left out.
EQUIV_PHYSICAL_CELLS := sg13g2_fill_1 sg13g2_fill_2 sg13g2_fill_4 sg13g2_fill_8 \
                        sg13g2_decap_4 sg13g2_decap_8 sg13g2_antennanp

.PHONY: equiv equiv-routed equiv-psn-routed equiv-lbist-routed equiv-stc-routed $(EQUIV_RUNS:%=equiv-%)

# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------
# The checker refuses inputs in its working folder and paths through links,
# so it runs in the real run folder with every input one folder below. Only
# exit 0 passes. A difference, no answer within the budget, a refused input
# or a time-out fails. With more than one clock the control rule is off, so
# glitches on clocks and resets are not checked.
$(EQUIV_RUNS:%=equiv-%): equiv-%: rtl-present
	@test -n "$(PDK_ROOT)" || { echo "FAIL equivalence $*: PDK_ROOT is not set"; exit 1; }
	@test -n "$(EQUIV_CLUSTER_$*)" || { echo "FAIL equivalence $*: no CLUSTER for this geometry"; exit 1; }
	@test -f $(SYNTH_LIBERTY) || { echo "FAIL equivalence $*: missing $(SYNTH_LIBERTY)"; exit 1; }
	@test -z "$(EQUIV_NETLIST)" || test -f "$(EQUIV_NETLIST)" || \
	  { echo "FAIL equivalence $*: missing netlist $(EQUIV_NETLIST)"; exit 1; }
	@rm -rf $(EQUIV_DIR)/$* && mkdir -p $(EQUIV_DIR)/$*/in
	@dir=$(EQUIV_DIR)/$*; start=$$(date +%s); \
	if ! $(SYNTH) $(SYNTH_SCRIPT) top $(call equiv_top,$*) cluster $(EQUIV_CLUSTER_$*) \
	       filelist $(call synth_list,$(call equiv_block,$*)) includes "$(EQUIV_INCLUDE_$*)" \
	       liberty $(SYNTH_LIBERTY) lef $(SYNTH_LEF) sdc $(call synth_sdc,$(call equiv_block,$*)) \
	       threads $(EQUIV_THREADS) out $$dir/in param $(call synth_param,$(call equiv_block,$*)) \
	       bypass $(call synth_bypass,$(call equiv_block,$*)) \
	       stages $$dir/in/stages reference $$dir/in/ref.v > $$dir/synth.log 2>&1; then \
	  echo "FAIL equivalence $*: synthesis error ($$dir/synth.log)"; grep -m 20 -E '^(ERROR|Error)' $$dir/synth.log; exit 1; \
	fi; \
	if grep -q 'SV-003/include' $$dir/synth.log; then \
	  echo "FAIL equivalence $*: an include override was not taken ($$dir/synth.log)"; exit 1; \
	fi; \
	for file in ref.v ref.v.boxes ref.v.findings $(call equiv_top,$*).v stages/hints.lec; do \
	  test -s $$dir/in/$$file || { echo "FAIL equivalence $*: synthesis wrote no $$file"; exit 1; }; \
	done; \
	if [ -n "$(EQUIV_NETLIST)" ]; then \
	  cp $(EQUIV_NETLIST) $$dir/in/candidate.v; ignored=""; \
	  for cell in $(EQUIV_PHYSICAL_CELLS); do \
	    grep -q "^ *$$cell " $$dir/in/candidate.v && ignored="$$ignored $$cell"; \
	  done; \
	  echo "netlist $(EQUIV_NETLIST)" > $$dir/candidate.txt; \
	else \
	  cp $$dir/in/$(call equiv_top,$*).v $$dir/in/candidate.v; ignored=""; \
	  echo "netlist synthesized in this run" > $$dir/candidate.txt; \
	fi; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/candidate.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(call equiv_top,$*)'"; \
	  echo "verilog_design2_top: '$(call equiv_top,$*)'"; \
	  echo "liberty_files: ['$(SYNTH_LIBERTY)']"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$$(printf "'%s', " $(call equiv_clocks,$*) | sed 's/, $$//')]"; \
	  $(if $(word 2,$(call equiv_clocks,$*)),echo "control_rule: off";) \
	  if [ -n "$$ignored" ]; then echo "ignored_cells: [$$(echo $$ignored | sed 's/ /, /g')]"; fi; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(EQUIV_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_BUDGET_S)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	} > $$dir/job.yaml; \
	( cd $$dir && timeout $$(( $(EQUIV_BUDGET_S) + 300 )) $(EQUIV) --config job.yaml ) > $$dir/eqcheck.out 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	verdict=$$(grep -h 'Verdict:' $$dir/eqcheck.out | tail -n 1 | sed 's/.*Verdict: //'); \
	grep -E '^(x|z|undriven|latch|full_case|parallel_case|init|stop) ' $$dir/in/ref.v.findings | \
	  sed 's/^/  reference finding: /' | sort | uniq -c | sed 's/^ */  /' || true; \
	case $$rc in \
	  0) echo "PASS equivalence $* in $$seconds s: $$verdict";; \
	  1) echo "FAIL equivalence $*: not equivalent ($$dir/eqcheck.out): $$verdict";; \
	  2) echo "FAIL equivalence $*: no answer ($$dir/eqcheck.out): $$verdict";; \
	  124) echo "FAIL equivalence $*: time-out after $$seconds s";; \
	  *) echo "FAIL equivalence $*: exit code $$rc ($$dir/eqcheck.out): $$verdict";; \
	esac; \
	head -n 1 $$dir/candidate.txt | sed 's/^/  /'; \
	[ $$rc -eq 0 ]

# ----------------------------------------------------------------------------
# Default proofs
# ----------------------------------------------------------------------------
equiv:
	@status=0; \
	for run in $(EQUIV_DEFAULT_RUNS); do \
	  $(MAKE) --no-print-directory equiv-$$run || status=1; \
	done; \
	exit $$status

# The routed netlist of the block PNR_BLOCK, against the run that synthesizes
# its layout geometry.
equiv-routed: run = $(EQUIV_ROUTED_RUN_$(PNR_BLOCK))
equiv-routed:
	@test -n "$(run)" || { echo "FAIL equivalence routed: no layout run for block $(PNR_BLOCK)"; exit 1; }
	@test -n "$(PNR_ROUTED)" || { echo "FAIL equivalence routed: PNR_ROUTED is not set"; exit 1; }
	@test -f "$(PNR_ROUTED)" || { echo "FAIL equivalence routed: missing $(PNR_ROUTED), run the layout first"; exit 1; }
	@$(MAKE) --no-print-directory equiv-$(run) EQUIV_NETLIST=$(PNR_ROUTED); status=$$?; \
	if [ -f $(EQUIV_DIR)/$(run)/in/$(PNR_TOP).v ] && ! cmp -s $(PNR_NETLIST) $(EQUIV_DIR)/$(run)/in/$(PNR_TOP).v; then \
	  echo "  note: the layout started from another netlist than this synthesis, so the RTL changed after the layout"; \
	fi; \
	exit $$status

equiv-psn-routed:
	@$(MAKE) --no-print-directory equiv-routed PNR_BLOCK=psn

equiv-lbist-routed:
	@$(MAKE) --no-print-directory equiv-routed PNR_BLOCK=lbist

equiv-stc-routed:
	@$(MAKE) --no-print-directory equiv-routed PNR_BLOCK=stc

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# The testbench runs on a synthesized netlist of a test geometry, from unknown
# values in every cell, with the kit's cell models and without their timing.
GATE_SIM_FLAGS  := -nospecify --timescale 1ns/1ps
GATE_CELL_MODELS = $(SYNTH_STDCELL)/verilog/sg13g2_stdcell.v $(SYNTH_STDCELL)/verilog/sg13g2_udp.v
GATE_FILELIST   := dv/tb/files_gate.f
GATE_DIR         = $(BUILD)/gate

# Each item is a top test (test:NAME) or a case of dv/tests/cases (case:NAME).
# A case with an event file (NAME.evt) also compares the fail events seen at
# the pins with the model's event log (+events), as the RTL events tests do.
GATE_RUNS          := g2 mix8
GATE_CLUSTER_g2    := 6
GATE_ITEMS_g2      := test:reset_known test:por_6 case:g2_marchc_mixed case:g2_final_read_lat3 \
                      case:g2_stuckcol_rerun case:g2_rerun_split
GATE_CLUSTER_mix8  := 4
GATE_ITEMS_mix8    := test:reset_known test:por_4 case:mix8_allports_stop test:bypass

.PHONY: gate-test $(GATE_RUNS:%=gate-%)

$(GATE_RUNS:%=gate-%): gate-%: rtl-present
	@test -n "$(PDK_ROOT)" || { echo "FAIL gate $*: PDK_ROOT is not set"; exit 1; }
	@rm -rf $(GATE_DIR)/$* && mkdir -p $(GATE_DIR)/$*
	@dir=$(GATE_DIR)/$*; \
	if ! $(SYNTH) $(SYNTH_SCRIPT) top $(RTL_TOP) cluster $(GATE_CLUSTER_$*) \
	       filelist $(RTL_LIST) includes dv/include liberty $(SYNTH_LIBERTY) \
	       lef $(SYNTH_LEF) sdc $(SYNTH_SDC) threads $(EQUIV_THREADS) out $$dir \
	       > $$dir/synth.log 2>&1; then \
	  echo "FAIL gate $*: synthesis error ($$dir/synth.log)"; grep -m 20 -E '^(ERROR|Error)' $$dir/synth.log; exit 1; \
	fi; \
	if grep -q 'SV-003/include' $$dir/synth.log; then \
	  echo "FAIL gate $*: an include override was not taken ($$dir/synth.log)"; exit 1; \
	fi; \
	sed 's/^module $(RTL_TOP)(/module $(RTL_TOP)_netlist(/' $$dir/$(RTL_TOP).v > $$dir/$(RTL_TOP)_netlist.v; \
	grep -q '^module $(RTL_TOP)_netlist(' $$dir/$(RTL_TOP)_netlist.v || \
	  { echo "FAIL gate $*: no module $(RTL_TOP) in the netlist"; exit 1; }; \
	sed -n 's/^Note: \[FLOW-040\] \([0-9]* cells\).*/  netlist of cluster $(GATE_CLUSTER_$*): \1/p' $$dir/synth.log; \
	status=0; \
	for item in $(GATE_ITEMS_$*); do \
	  kind=$${item%%:*}; name=$${item#*:}; log=$$dir/$$kind.$$name.log; \
	  if [ $$kind = case ]; then args=+case=dv/tests/cases/$$name; else args=+test=$$name; fi; \
	  events=0; \
	  if [ $$kind = case ] && [ -f dv/tests/cases/$$name.evt ]; then args="$$args +events"; events=1; fi; \
	  timeout $(TEST_TIMEOUT) $(SIM) $(SIM_FILELIST) $(GATE_FILELIST) $$dir/$(RTL_TOP)_netlist.v \
	    $(GATE_CELL_MODELS) $(GATE_SIM_FLAGS) $(SIM_TOP) tb_top $(SIM_PARAM)CLUSTER=$(GATE_CLUSTER_$*) \
	    $(SIM_FLAGS) $$args > $$log 2>&1; rc=$$?; \
	  compared=$$(sed -n 's/.*: \([0-9]*\) fail events compared with the model.*/\1/p' $$log | head -n 1); \
	  if [ $$rc -eq 0 ] && [ $$events -eq 1 ] && [ -z "$$compared" ]; then \
	    echo "FAIL gate $*.$$kind.$$name: no event log comparison in $$log"; status=1; \
	  elif [ $$rc -eq 0 ] && grep -q '$(SIM_PASS_TEXT)' $$log; then \
	    echo "PASS gate $*.$$kind.$$name$${compared:+, $$compared fail events compared with the model}"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "FAIL gate $*.$$kind.$$name: time-out after $(TEST_TIMEOUT) s ($$log)"; status=1; \
	  else \
	    echo "FAIL gate $*.$$kind.$$name: exit code $$rc ($$log)"; grep -m 5 -E 'error|Error' $$log; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation of the scan network
# ----------------------------------------------------------------------------
# The layout row is synthesized as synth-psn synthesizes the production row.
# Each test is a top-level test of that row, and its case is written by the
# model as for the RTL run.
GATE_PSN_CONFIG   := 8
GATE_PSN_FILELIST := dv/psn/tb/files_gate.f
GATE_PSN_TESTS    := gate_layout
GATE_PSN_DIR       = $(GATE_DIR)/psn

.PHONY: gate-psn

gate-psn: psn-present
	@test -n "$(PDK_ROOT)" || { echo "FAIL gate psn: PDK_ROOT is not set"; exit 1; }
	@test -f $(SYNTH_LIBERTY) || { echo "FAIL gate psn: missing $(SYNTH_LIBERTY)"; exit 1; }
	@rm -rf $(GATE_PSN_DIR) && mkdir -p $(GATE_PSN_DIR)
	@dir=$(GATE_PSN_DIR); \
	if ! $(SYNTH) $(SYNTH_SCRIPT) top $(PSN_TOP) cluster $(GATE_PSN_CONFIG) \
	       filelist $(PSN_LIST) includes "" liberty $(SYNTH_LIBERTY) \
	       lef $(SYNTH_LEF) sdc $(SYNTH_SDC_psn) threads $(EQUIV_THREADS) out $$dir \
	       param $(SYNTH_PARAM_psn) bypass 0 > $$dir/synth.log 2>&1; then \
	  echo "FAIL gate psn: synthesis error ($$dir/synth.log)"; grep -m 20 -E '^(ERROR|Error)' $$dir/synth.log; exit 1; \
	fi; \
	sed 's/^module $(PSN_TOP)(/module $(PSN_TOP)_netlist(/' $$dir/$(PSN_TOP).v > $$dir/$(PSN_TOP)_netlist.v; \
	grep -q '^module $(PSN_TOP)_netlist(' $$dir/$(PSN_TOP)_netlist.v || \
	  { echo "FAIL gate psn: no module $(PSN_TOP) in the netlist"; exit 1; }; \
	sed -n 's/^Note: \[FLOW-040\] \([0-9]* cells\).*/  netlist of row $(GATE_PSN_CONFIG): \1/p' $$dir/synth.log; \
	status=0; \
	for item in $(foreach test,$(GATE_PSN_TESTS),$(test):$(PSN_CONFIG_$(test))); do \
	  name=$${item%%:*}; config=$${item#*:}; log=$$dir/top.$$name.log; case=$$dir/case/$$name; \
	  if [ "$$config" != "$(GATE_PSN_CONFIG)" ]; then \
	    echo "FAIL gate psn.top.$$name: written for row '$$config', the netlist is row $(GATE_PSN_CONFIG)"; status=1; continue; \
	  fi; \
	  if ! $(PYTHON) dv/psn/model/gen_case.py --test $$name --config $$config --out $$case > $$log 2>&1; then \
	    echo "FAIL gate psn.top.$$name: the model wrote no case ($$log)"; tail -n 5 $$log; status=1; continue; \
	  fi; \
	  timeout $(TEST_TIMEOUT) $(SIM) $(SIM_FILELIST) $(GATE_PSN_FILELIST) $$dir/$(PSN_TOP)_netlist.v \
	    $(GATE_CELL_MODELS) $(GATE_SIM_FLAGS) $(SIM_TOP) tb_psn $(SIM_PARAM)CONFIG=$$config \
	    $(SIM_FLAGS) +case_dir=$$case >> $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '$(SIM_PASS_TEXT)' $$log; then \
	    echo "PASS gate psn.top.$$name: $$(grep -m 1 'checks, 0 failed' $$log | sed 's/^tb_psn: //')"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "FAIL gate psn.top.$$name: time-out after $(TEST_TIMEOUT) s ($$log)"; status=1; \
	  else \
	    echo "FAIL gate psn.top.$$name: exit code $$rc ($$log)"; grep -m 5 -E 'error|Error|ERROR|FATAL' $$log; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation of the logic BIST
# ----------------------------------------------------------------------------
# The production row is synthesized as synth-lbist_prod synthesizes it. The
# testbench sets CONFIG on the design, which the netlist lacks, so the module
# line of a copy gets a CONFIG parameter of the netlist's own row and nothing
# else changes. A run must start with unknown outputs, and the testbench
# compares every output pin with the model from cycle 1, so an output left
# unknown by the reset fails the run.
GATE_LBIST_RUN      := lbist_prod
GATE_LBIST_CONFIG    = $(SYNTH_CLUSTER_$(GATE_LBIST_RUN))
GATE_LBIST_FILELIST := dv/lbist/tb/files_gate.f
GATE_LBIST_TESTS    := compress_prod selftest_prod selftest_prod_fail
GATE_LBIST_DIR       = $(GATE_DIR)/lbist
GATE_LBIST_X_START  := design outputs at time 0 unknown

.PHONY: gate-lbist

gate-lbist: lbist-present
	@test -n "$(PDK_ROOT)" || { echo "FAIL gate lbist: PDK_ROOT is not set"; exit 1; }
	@test -f $(SYNTH_LIBERTY) || { echo "FAIL gate lbist: missing $(SYNTH_LIBERTY)"; exit 1; }
	@test -f $(GATE_LBIST_FILELIST) || { echo "FAIL gate lbist: missing $(GATE_LBIST_FILELIST)"; exit 1; }
	@rm -rf $(GATE_LBIST_DIR) && mkdir -p $(GATE_LBIST_DIR)
	@dir=$(GATE_LBIST_DIR); top=$(call synth_top,$(GATE_LBIST_RUN)); \
	if ! $(SYNTH) $(SYNTH_SCRIPT) top $$top cluster $(GATE_LBIST_CONFIG) \
	       filelist $(call synth_list,$(GATE_LBIST_RUN)) includes "" liberty $(SYNTH_LIBERTY) \
	       lef $(SYNTH_LEF) sdc $(call synth_sdc,$(GATE_LBIST_RUN)) threads $(EQUIV_THREADS) out $$dir \
	       param $(call synth_param,$(GATE_LBIST_RUN)) bypass 0 > $$dir/synth.log 2>&1; then \
	  echo "FAIL gate lbist: synthesis error ($$dir/synth.log)"; grep -m 20 -E '^(ERROR|Error)' $$dir/synth.log; exit 1; \
	fi; \
	sed 's/^module '$$top'(/module '$$top' #(parameter integer CONFIG = $(GATE_LBIST_CONFIG)) (/' \
	  $$dir/$$top.v > $$dir/$${top}_netlist.v; \
	test $$(grep -c '^module ' $$dir/$${top}_netlist.v) -eq 1 && \
	  grep -q '^module '$$top' #(parameter integer CONFIG = $(GATE_LBIST_CONFIG)) (' $$dir/$${top}_netlist.v || \
	  { echo "FAIL gate lbist: the netlist is not the single module $$top"; exit 1; }; \
	sed -n 's/^Note: \[FLOW-040\] \([0-9]* cells\).*/  netlist of row $(GATE_LBIST_CONFIG): \1/p' $$dir/synth.log; \
	status=0; \
	for item in $(foreach test,$(GATE_LBIST_TESTS),$(test):$(LBIST_CONFIG_$(test))); do \
	  name=$${item%%:*}; config=$${item#*:}; log=$$dir/top.$$name.log; case=$$dir/case/$$name; \
	  if [ "$$config" != "$(GATE_LBIST_CONFIG)" ]; then \
	    echo "FAIL gate lbist.top.$$name: written for row '$$config', the netlist is row $(GATE_LBIST_CONFIG)"; status=1; continue; \
	  fi; \
	  if ! $(PYTHON) dv/lbist/model/gen_case.py --test $$name --config $$config --out $$case > $$log 2>&1; then \
	    echo "FAIL gate lbist.top.$$name: the model wrote no case ($$log)"; tail -n 5 $$log; status=1; continue; \
	  fi; \
	  timeout $(TEST_TIMEOUT) $(SIM) $(SIM_FILELIST) $(GATE_LBIST_FILELIST) $$dir/$${top}_netlist.v \
	    $(GATE_CELL_MODELS) $(GATE_SIM_FLAGS) $(SIM_TOP) tb_lbist $(SIM_PARAM)CONFIG=$$config \
	    $(SIM_FLAGS) +case_dir=$$case >> $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '$(SIM_PASS_TEXT)' $$log && ! grep -q '$(GATE_LBIST_X_START)' $$log; then \
	    echo "FAIL gate lbist.top.$$name: the netlist did not start from unknown outputs ($$log)"; status=1; \
	  elif [ $$rc -eq 0 ] && grep -q '$(SIM_PASS_TEXT)' $$log; then \
	    echo "PASS gate lbist.top.$$name: $$(grep -m 1 'cycles compared' $$log | sed 's/^tb_lbist: //')"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "FAIL gate lbist.top.$$name: time-out after $(TEST_TIMEOUT) s ($$log)"; status=1; \
	  else \
	    echo "FAIL gate lbist.top.$$name: exit code $$rc ($$log)"; grep -m 5 -E 'error|Error|ERROR|FATAL' $$log; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation of the self-test controller
# ----------------------------------------------------------------------------
# The production row is synthesized as synth-stc_prod synthesizes it. Each
# test of GATE_STC_TESTS must be in the top-level test list, and the model
# writes its case for the netlist's row, whatever row the list gives it. The
# power-on test is of the production row there as well, and the field tests
# (a failing engine, stop-on-fail, a busy engine) run on the TEST row there.
# The module line of a copy of the netlist gets the CONFIG parameter, as for
# the logic BIST. files_gate.f binds a checker that fails on any unknown
# control output from the first cycle of reset, and a run must also start
# from unknown outputs.
GATE_STC_RUN      := stc_prod
GATE_STC_CONFIG    = $(SYNTH_CLUSTER_$(GATE_STC_RUN))
GATE_STC_FILELIST := dv/stc/tb/files_gate.f
GATE_STC_TESTS    := por_prod outcome_fail sof_stop sr1_busy_own_run
GATE_STC_DIR       = $(GATE_DIR)/stc
GATE_STC_X_START  := design outputs at time 0 unknown
GATE_STC_KNOWN    := tb_stc_known: control outputs known in cycles

.PHONY: gate-stc

gate-stc: stc-present
	@test -n "$(PDK_ROOT)" || { echo "FAIL gate stc: PDK_ROOT is not set"; exit 1; }
	@test -f $(SYNTH_LIBERTY) || { echo "FAIL gate stc: missing $(SYNTH_LIBERTY)"; exit 1; }
	@test -f $(GATE_STC_FILELIST) || { echo "FAIL gate stc: missing $(GATE_STC_FILELIST)"; exit 1; }
	@rm -rf $(GATE_STC_DIR) && mkdir -p $(GATE_STC_DIR)
	@dir=$(GATE_STC_DIR); top=$(call synth_top,$(GATE_STC_RUN)); \
	if ! $(SYNTH) $(SYNTH_SCRIPT) top $$top cluster $(GATE_STC_CONFIG) \
	       filelist $(call synth_list,$(GATE_STC_RUN)) includes "" liberty $(SYNTH_LIBERTY) \
	       lef $(SYNTH_LEF) sdc $(call synth_sdc,$(GATE_STC_RUN)) threads $(EQUIV_THREADS) out $$dir \
	       param $(call synth_param,$(GATE_STC_RUN)) bypass 0 > $$dir/synth.log 2>&1; then \
	  echo "FAIL gate stc: synthesis error ($$dir/synth.log)"; grep -m 20 -E '^(ERROR|Error)' $$dir/synth.log; exit 1; \
	fi; \
	sed 's/^module '$$top'(/module '$$top' #(parameter integer CONFIG = $(GATE_STC_CONFIG)) (/' \
	  $$dir/$$top.v > $$dir/$${top}_netlist.v; \
	test $$(grep -c '^module ' $$dir/$${top}_netlist.v) -eq 1 && \
	  grep -q '^module '$$top' #(parameter integer CONFIG = $(GATE_STC_CONFIG)) (' $$dir/$${top}_netlist.v || \
	  { echo "FAIL gate stc: the netlist is not the single module $$top"; exit 1; }; \
	sed -n 's/^Note: \[FLOW-040\] \([0-9]* cells\).*/  netlist of row $(GATE_STC_CONFIG): \1/p' $$dir/synth.log; \
	status=0; \
	test -n "$(strip $(GATE_STC_TESTS))" || { echo "FAIL gate stc: no test listed"; exit 1; }; \
	for item in $(foreach test,$(GATE_STC_TESTS),$(test):$(if $(filter $(test),$(STC_TOP_TESTS)),listed)); do \
	  name=$${item%%:*}; config=$(GATE_STC_CONFIG); log=$$dir/top.$$name.log; case=$$dir/case/$$name; \
	  if [ "$${item#*:}" != listed ]; then \
	    echo "FAIL gate stc.top.$$name: not in the top-level test list"; status=1; continue; \
	  fi; \
	  if ! $(PYTHON) dv/stc/model/gen_case.py --test $$name --config $$config --out $$case > $$log 2>&1; then \
	    echo "FAIL gate stc.top.$$name: the model wrote no case ($$log)"; tail -n 5 $$log; status=1; continue; \
	  fi; \
	  timeout $(TEST_TIMEOUT) $(SIM) $(SIM_FILELIST) $(GATE_STC_FILELIST) $$dir/$${top}_netlist.v \
	    $(GATE_CELL_MODELS) $(GATE_SIM_FLAGS) $(SIM_TOP) tb_stc $(SIM_PARAM)CONFIG=$$config \
	    $(SIM_FLAGS) +case_dir=$$case >> $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '$(SIM_PASS_TEXT)' $$log && ! grep -q '$(GATE_STC_X_START)' $$log; then \
	    echo "FAIL gate stc.top.$$name: the netlist did not start from unknown outputs ($$log)"; status=1; \
	  elif [ $$rc -eq 0 ] && grep -q '$(SIM_PASS_TEXT)' $$log && ! grep -q '$(GATE_STC_KNOWN)' $$log; then \
	    echo "FAIL gate stc.top.$$name: no report of known control outputs ($$log)"; status=1; \
	  elif [ $$rc -eq 0 ] && grep -q '$(SIM_PASS_TEXT)' $$log; then \
	    echo "PASS gate stc.top.$$name: $$(grep -m 1 'cycles compared' $$log | sed 's/^tb_stc: //')"; \
	    grep -m 1 '$(GATE_STC_KNOWN)' $$log | sed 's/^tb_stc_known: /  /'; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "FAIL gate stc.top.$$name: time-out after $(TEST_TIMEOUT) s ($$log)"; status=1; \
	  else \
	    echo "FAIL gate stc.top.$$name: exit code $$rc ($$log)"; grep -m 5 -E 'error|Error|ERROR|FATAL' $$log; status=1; \
	  fi; \
	done; \
	exit $$status

gate-test:
	@status=0; \
	for run in $(GATE_RUNS) psn lbist stc; do \
	  $(MAKE) --no-print-directory gate-$$run || status=1; \
	done; \
	exit $$status

# Included ahead of the main targets, so the next rule read stays the default.
.DEFAULT_GOAL :=
