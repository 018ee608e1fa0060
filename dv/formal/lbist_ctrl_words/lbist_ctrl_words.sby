# ============================================================================
# lbist_ctrl_words.sby : channel words of a compression run
# ============================================================================
# The control unit alone, with run_go, the mode, ABORT, channel words and
# later resets free. A run starts only when the unit is idle, three or more
# edges after the last run_end, with settings held to the run's end, in the
# ranges N 1 to 3, L 1 to 4, D 1 to 3, I 0 to 3, S 1 to 3 and P 1 to 4.
# In a compression run every valid channel word either steps the ring
# generator at its decision edge or sets OVERRUN, never both and never
# neither. A word is taken exactly when its decision edge lies in an open
# load window and no ABORT came before it, the first I words of a window
# initialize and the next L shift, and the ring never steps outside a run.
#
# The bmc task is bounded, to a depth of 28 steps, which holds whole short
# runs and, with a word in every cycle, the first load window and capture
# sequence of every run in these ranges. A depth of 40 had not finished after 12 minutes. Induction
# does not close without invariants of the unit's own counters, which the
# harness does not see. The cover task reaches a word dropped in an open
# run, a word dropped after ABORT and the end of a compression run with
# N = 2 and I = 2.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . ast_lbist_ctrl.v fv_lbist_ctrl_words.sv --top fv_lbist_ctrl_words
prep -top fv_lbist_ctrl_words

[files]
../../../rtl/lbist/ast_lbist_defs.vh
../../../rtl/lbist/ast_lbist_ctrl.v
fv_lbist_ctrl_words.sv
../lbist_ctrl_env/fv_lbist_ctrl_env.svh
