# ============================================================================
# seq_pause.sby : a pause of P cycles lasts exactly P cycles
# ============================================================================
# Unbounded proof by k-induction (smtbmc with yices) over every pair of
# non-zero 32-bit pause values, strengthened by invariants on the pause timer. The address generator is replaced by a
# harness-local counter that only steps through the group's words, which is
# all the sequencer observes of it (ag_last).

# The cover task shows that a finished pause is reachable, so the proof is
# not vacuous.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 48

[engines]
smtbmc yices

[script]
read_slang -D FORMAL ast_element_rom.v ast_lookahead.v ast_down_count.v ast_sequencer.v seq_pause_top.sv --top seq_pause_top
prep -top seq_pause_top

[files]
../../../rtl/ast_defs.vh
../../../rtl/ast_cfg_fn.vh
../../../dv/include/ast_cluster_cfg.vh
../../../rtl/ast_element_rom.v
../../../rtl/ast_lookahead.v
../../../rtl/ast_down_count.v
../../../rtl/ast_sequencer.v
seq_pause_top.sv
