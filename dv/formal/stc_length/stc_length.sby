# ============================================================================
# stc_length.sby : schedule length bound and a release that never falls
# ============================================================================
# The whole controller at the MINIMAL row (one engine, G 4, power-on step
# TIMEOUT 64, SHIFT 0), with engine done and pass, sys_hold_ack, por_go and
# later resets free. A schedule ends at z no later than its go edge (p, or
# the grant g) plus the sum over its steps of G + TIMEOUT x 2^SHIFT, plus 1,
# with the settings in force followed from the writes that get no pslverr.
# sys_release never falls while rst_n is high.
#
# The row has one power-on and one field step, and SCHED writes are held to
# the row's field range, so each bound is one step's G + T + 1. Both proof
# tasks are bounded. The por task has no APB transfer and a depth of 80
# steps. A power-on request is seen at step 6 at the earliest and the
# bound's last edge is p + 69, so the bound is checked in full for requests
# up to step 9 (a bound one cycle short fails at step 76). The field task
# has a free APB master and a depth of 56 steps, which holds field
# schedules whose watchdog was written short (a bound one cycle short fails
# at step 31). The cover task reaches the end of a power-on and of a field
# schedule, and a field schedule that takes its whole bound.

[tasks]
por
field
cover

[options]
por: mode bmc
por: depth 80
field: mode bmc
field: depth 56
cover: mode cover
cover: depth 36
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
por: read_slang -D FORMAL -D NO_APB -I . ast_reset_sync.v ast_sync.v ast_stc_regs.v ast_stc_seq.v ast_stc_timer.v ast_stc_engine.v ast_stc.v fv_stc_length.sv --top fv_stc_length -G CONFIG=1
~por: read_slang -D FORMAL -I . ast_reset_sync.v ast_sync.v ast_stc_regs.v ast_stc_seq.v ast_stc_timer.v ast_stc_engine.v ast_stc.v fv_stc_length.sv --top fv_stc_length -G CONFIG=1
prep -top fv_stc_length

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
fv_stc_length.sv
../stc_env/fv_stc_env.svh
