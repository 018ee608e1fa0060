# ============================================================================
# lbist_ctrl_capture.sby : capture pulses and scan enable settling
# ============================================================================
# The control unit alone, with run_go, the mode, ABORT, channel words and
# later resets free. A run starts only when the unit is idle, three or more
# edges after the last run_end, with settings held to the run's end, in the
# ranges N 1 to 3, L 1 to 4, D 1 to 3, I 0 to 3, S 1 to 3 and P 1 to 4.
# Every capture sequence is exactly P pulses in consecutive cycles, scan_en
# holds for S cycles on both sides of every pulse edge, and pulses and
# scan_en come only in test mode, in both modes and with ABORT at any edge.
#
# The bmc task is bounded, to a depth of 60 steps, which holds whole runs of
# up to 57 cycles from START and the first 60 steps of longer ones (the
# longest in these ranges takes 96 cycles). A depth of 100 took 11 minutes.
# Induction does not close without invariants of the unit's own counters,
# which the harness does not see. The cover task reaches a fourth capture
# pulse in each mode and a shift at exactly S cycles after a scan_en edge
# with S = 3.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . ast_lbist_ctrl.v fv_lbist_ctrl_capture.sv --top fv_lbist_ctrl_capture
prep -top fv_lbist_ctrl_capture

[files]
../../../rtl/lbist/ast_lbist_defs.vh
../../../rtl/lbist/ast_lbist_ctrl.v
fv_lbist_ctrl_capture.sv
../lbist_ctrl_env/fv_lbist_ctrl_env.svh
