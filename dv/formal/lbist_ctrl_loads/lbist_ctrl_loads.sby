# ============================================================================
# lbist_ctrl_loads.sby : loads, captures and run end of the control
# ============================================================================
# The control unit alone, with run_go, the mode, ABORT, channel words and
# later resets free. A run starts only when the unit is idle, three or more
# edges after the last run_end, with settings held to the run's end, in the
# ranges N 1 to 3, L 1 to 4, D 1 to 3, I 0 to 3, S 1 to 3 and P 1 to 4.
# Each load has exactly L shifts, one every D cycles in self-test mode, with
# no other pulse inside it, and a run that no ABORT cut short has N + 1
# loads. The capture pulses, scan_en edges and the next load follow the last
# shift of each load at the specified edges. A self-test run ends exactly
# at its run-length edge, and a cut run at x + S + 1. The ring generator,
# chain input register, unload and MISR controls and PATTERN are checked at
# every edge.
#
# The bmc task is bounded, to a depth of 24 steps, which holds whole
# self-test runs of up to 21 cycles from START (N 1, L 2, D 1, S 2, P 1,
# say) and the first 24 steps of longer ones. The longest run in these
# ranges (N 3, L 4, D 3, S 3, P 4) takes 96 cycles, and a depth of 30 took
# 13 minutes, so the run length of longer runs is checked in simulation
# only. Induction does not close without invariants of the unit's own
# counters, which the harness does not see. The cover task reaches the end
# of a self-test run, of a compression run, of a run cut by ABORT and a
# capture completed after an ABORT.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . ast_lbist_ctrl.v fv_lbist_ctrl_loads.sv --top fv_lbist_ctrl_loads
prep -top fv_lbist_ctrl_loads

[files]
../../../rtl/lbist/ast_lbist_defs.vh
../../../rtl/lbist/ast_lbist_ctrl.v
fv_lbist_ctrl_loads.sv
../lbist_ctrl_env/fv_lbist_ctrl_env.svh
