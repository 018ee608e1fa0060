# ============================================================================
# seq_issue.sby : one op issues every running cycle of a looped program
# ============================================================================
# Unbounded proof by property-directed reachability (abc pdr) at the 4-bit
# (cluster 0) and 6-bit (cluster 1) test geometries. The address generator
# is replaced by a harness-local counter over the group's words, which is all
# the sequencer observes of it (ag_last).
#
# The cover of one whole pass at the 4-bit geometry needs about 165 steps,
# which the cover task does not reach within five minutes with any of the
# installed solvers. The cover task therefore shows a shallower point instead:
# the last op of the first element followed in the next cycle by the first op
# of the second element. It is reached well inside the cover depth of 40
# steps, so the assumptions admit a granted, running pass and the proofs are
# not vacuous. No cover reaches the end of a pass or the pause.

[tasks]
a4
a6
cover

[options]
a4: mode prove
a6: mode prove
cover: mode cover
cover: depth 40

[engines]
a4: abc pdr
a6: abc pdr
cover: smtbmc yices

[script]
a4: read_slang -D FORMAL -G CLUSTER=0 ast_element_rom.v ast_lookahead.v ast_sequencer.v seq_issue_top.sv --top seq_issue_top
cover: read_slang -D FORMAL -G CLUSTER=0 ast_element_rom.v ast_lookahead.v ast_sequencer.v seq_issue_top.sv --top seq_issue_top
a6: read_slang -D FORMAL -G CLUSTER=1 ast_element_rom.v ast_lookahead.v ast_sequencer.v seq_issue_top.sv --top seq_issue_top
prep -top seq_issue_top

[files]
../../../rtl/ast_defs.vh
../../../rtl/ast_cfg_fn.vh
../../../dv/include/ast_cluster_cfg.vh
../../../rtl/ast_element_rom.v
../../../rtl/ast_lookahead.v
../../../rtl/ast_sequencer.v
seq_issue_top.sv
