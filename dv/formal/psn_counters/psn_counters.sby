# ============================================================================
# psn_counters.sby : counter steps and saturation of the hosts and fuses
# ============================================================================
# SH_SHIFTS and SH_FAIL_COUNT of a scan host (FAIL_COUNT_W 16, and 3 in a
# second host), the fail event count of a repair host and the record count
# of the fuse controller at the CHAIN3 row, each unit alone with every input
# free and later resets included. In every cycle each counter holds, steps
# up by one or clears (on its CLEAR, or at the first cycle of a load), and
# from all-ones it only holds or clears. The prove task is unbounded, by
# k-induction of depth 4. The cover task reaches two shifts, a CLEAR of a
# non-zero shift count, a failing shift at the saturated 3-bit count, two
# fail events, a CLEAR of a non-zero event count, a record and a load start
# over a non-zero record count.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 45

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . -I cfg ast_psn_field.v ast_psn_scan_host.v ast_psn_bira_sub.v ast_psn_bira.v ast_psn_repair_host.v ast_psn_fuse_unpack.v ast_psn_fuse_inject.v ast_psn_fuse_pgm.v ast_psn_fuse.v fv_psn_counters.sv --top fv_psn_counters
prep -top fv_psn_counters

[files]
../../../rtl/psn/ast_psn_defs.vh
../../../rtl/psn/ast_psn_cfg_fn.vh
../../../rtl/psn/ast_psn_crc_fn.vh
cfg/ast_psn_cfg.vh ../../../rtl/psn/cfg/ast_psn_cfg.vh
../../../rtl/psn/ast_psn_field.v
../../../rtl/psn/ast_psn_scan_host.v
../../../rtl/psn/ast_psn_bira_sub.v
../../../rtl/psn/ast_psn_bira.v
../../../rtl/psn/ast_psn_repair_host.v
../../../rtl/psn/ast_psn_fuse_unpack.v
../../../rtl/psn/ast_psn_fuse_inject.v
../../../rtl/psn/ast_psn_fuse_pgm.v
../../../rtl/psn/ast_psn_fuse.v
fv_psn_counters.sv
