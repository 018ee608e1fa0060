# ============================================================================
# config.mk : layout settings of the self-test controller on IHP SG13G2
# ============================================================================
# Read by the OpenROAD flow scripts. The synthesized netlist of the production
# row is given on the command line as SYNTH_NETLIST_FILES, so the flow starts
# at the floorplan.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export DESIGN_NAME    = ast_stc
export PLATFORM       = ihp-sg13g2
export VERILOG_FILES  = $(SYNTH_NETLIST_FILES)
export SDC_FILE       = $(DESIGN_DIR)/../ast_stc.sdc

# ----------------------------------------------------------------------------
# Corners and repair
# ----------------------------------------------------------------------------
# Timing reads the kit's Liberty files, as synthesis does.
export CORNERS           = slow fast
export SLOW_LIB_FILES    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export FAST_LIB_FILES    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
export TYP_LIB_FILES     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100
export NUM_CORES         = 4

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60

# Decap cells break rule M1.b of the kit's layout checks, so only fill cells
# close the rows.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# ----------------------------------------------------------------------------
# Stage scripts
# ----------------------------------------------------------------------------
# The reset cut is removed as in the other layouts. The final script writes
# the layout figures, the port table and the exceptions left in the timing.
export PRE_CTS_TCL           = $(DESIGN_DIR)/../layout/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/final_report.tcl
