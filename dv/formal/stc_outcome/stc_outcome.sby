# ============================================================================
# stc_outcome.sby : one outcome per started run, never from a stale done
# ============================================================================
# The whole controller at the MINIMAL row (one engine, G 4, ACCEPT 8), with
# engine done and pass, sys_hold_ack, por_go and later resets free and the
# APB master held to legal transfers. A reference engine port in the
# harness follows the outcome rules from the pins, and each engine port of
# the design (g_engine[j].u_engine) must match it at every edge: running and
# the start rise only at the step's start edge, fall once at the outcome
# edge o, and the outcome is written at o and only there. A PASS or FAIL
# needs a done seen high after the run was accepted.
#
# The bmc task is bounded, to a depth of 60 steps. Induction is not tried,
# because the harness does not see the design's counters. The cover task
# reaches every outcome within 40 steps: BUSY at 11, PASS and FAIL at 13,
# REFUSED at 19, TIMEOUT at 30 and HUNG at 36, the last two in field
# schedules whose watchdog was written short.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 40
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . ast_reset_sync.v ast_sync.v ast_stc_regs.v ast_stc_seq.v ast_stc_timer.v ast_stc_engine.v ast_stc.v fv_stc_outcome.sv --top fv_stc_outcome -G CONFIG=1
prep -top fv_stc_outcome

[files]
../../../rtl/stc/ast_stc_defs.vh
../../../rtl/stc/cfg/ast_stc_cfg.vh
../../../rtl/ast_reset_sync.v
../../../rtl/ast_sync.v
../../../rtl/stc/ast_stc_regs.v
../../../rtl/stc/ast_stc_seq.v
../../../rtl/stc/ast_stc_timer.v
../../../rtl/stc/ast_stc_engine.v
../../../rtl/stc/ast_stc.v
fv_stc_outcome.sv
../stc_env/fv_stc_env.svh
