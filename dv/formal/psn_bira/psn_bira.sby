# ============================================================================
# psn_bira.sby : analyzer solution covers every fail since CLEAR
# ============================================================================
# A memory of four rows by four IOs, for R = C = 1 and R = C = 2. Every input
# of the analyzer is free: CLEAR, the repair word loaded at CLEAR and one
# fail event per cycle of any row and bits.
#
# The sound tasks are unbounded proofs by k-induction. A repairable analysis
# covers the fail map held by the harness within the spares, keeps the
# preloaded spares and gives counts that match its word. The complete tasks
# are bounded at the depth given below (steps from reset, the first one in
# reset). They add that an unrepairable analysis has no repair among all row
# and IO sets that extend the preloaded spares within the free slots.

[tasks]
sound_r1c1
sound_r2c2
complete_r1c1
complete_r2c2
cover

[options]
sound_r1c1: mode prove
sound_r1c1: depth 3
sound_r2c2: mode prove
sound_r2c2: depth 3
complete_r1c1: mode bmc
complete_r1c1: depth 12
complete_r2c2: mode bmc
complete_r2c2: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
sound_r1c1: read_slang -D FORMAL -D FV_NO_COMPLETE -G ROWS=1 -G COLS=1 ast_psn_bira_sub.v ast_psn_bira.v fv_psn_bira.sv --top fv_psn_bira
sound_r2c2: read_slang -D FORMAL -D FV_NO_COMPLETE -G ROWS=2 -G COLS=2 ast_psn_bira_sub.v ast_psn_bira.v fv_psn_bira.sv --top fv_psn_bira
complete_r1c1: read_slang -D FORMAL -G ROWS=1 -G COLS=1 ast_psn_bira_sub.v ast_psn_bira.v fv_psn_bira.sv --top fv_psn_bira
complete_r2c2: read_slang -D FORMAL -G ROWS=2 -G COLS=2 ast_psn_bira_sub.v ast_psn_bira.v fv_psn_bira.sv --top fv_psn_bira
cover: read_slang -D FORMAL -G ROWS=2 -G COLS=2 ast_psn_bira_sub.v ast_psn_bira.v fv_psn_bira.sv --top fv_psn_bira
prep -top fv_psn_bira

[files]
../../../rtl/psn/ast_psn_defs.vh
../../../rtl/psn/ast_psn_cfg_fn.vh
../../../rtl/psn/ast_psn_bira_sub.v
../../../rtl/psn/ast_psn_bira.v
fv_psn_bira.sv
