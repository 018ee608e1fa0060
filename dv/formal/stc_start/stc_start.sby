# ============================================================================
# stc_start.sby : start low time, starts of one step, fresh hold grant
# ============================================================================
# The whole controller at the TIMER row (two engines, G 4, period timer on
# from reset), with engine done and pass, sys_hold_ack, por_go and later
# resets free and the APB master held to legal transfers. Every start is low
# at least G cycles before it rises, rises only at a step start edge (the
# engine ports' go) and only when every start is low, and after the release
# rises only with the hold request high and an acknowledge rise seen after
# the request rose. The request rises only while the acknowledge is seen
# low.
#
# The bmc task is bounded, to a depth of 56 steps. The cover task reaches a
# power-on and a field step that start both engines.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 56
cover: mode cover
cover: depth 32
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . ast_reset_sync.v ast_sync.v ast_stc_regs.v ast_stc_seq.v ast_stc_timer.v ast_stc_engine.v ast_stc.v fv_stc_start.sv --top fv_stc_start -G CONFIG=5
prep -top fv_stc_start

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
fv_stc_start.sv
../stc_env/fv_stc_env.svh
