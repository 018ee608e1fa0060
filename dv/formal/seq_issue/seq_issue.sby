# ============================================================================
# seq_issue.sby : one op issues every running cycle of a looped program
# ============================================================================
# Unbounded proof by property-directed reachability (abc pdr) at the 4-bit
# (cluster 0) and 6-bit (cluster 1) test geometries. The address generator
# is replaced by a harness-local counter over the group's words, which is all
# the sequencer observes of it (ag_last).
#
# The cover task shows the first element turnaround (entry 0 to entry 1) with
# every input free, inside its depth of 40 steps. The pass task shows the
# release after the last op of the whole pass at the 4-bit geometry: 160 ops
# over eight element turnarounds, both loops and the pause of two cycles,
# reached at step 171. It holds the start, grant and fail inputs to one start,
# an immediate grant and no fails (PASS_COVER). That only narrows the proofs'
# environment, so the pass end is reachable in theirs as well. With free
# inputs btormc had reached only step 68 after nine minutes, and smtbmc with
# yices slowed to several seconds a step by step 80 even on driven inputs.
# No cover shows the 6-bit pass end.

[tasks]
a4
a6
cover
pass

[options]
a4: mode prove
a6: mode prove
cover: mode cover
cover: depth 40
pass: mode cover
pass: depth 180

[engines]
a4: abc pdr
a6: abc pdr
cover: smtbmc yices
pass: btor btormc

[script]
a4: read_slang -D FORMAL -G CLUSTER=0 ast_element_rom.v ast_lookahead.v ast_down_count.v ast_sequencer.v seq_issue_top.sv --top seq_issue_top
cover: read_slang -D FORMAL -G CLUSTER=0 ast_element_rom.v ast_lookahead.v ast_down_count.v ast_sequencer.v seq_issue_top.sv --top seq_issue_top
a6: read_slang -D FORMAL -G CLUSTER=1 ast_element_rom.v ast_lookahead.v ast_down_count.v ast_sequencer.v seq_issue_top.sv --top seq_issue_top
pass: read_slang -D FORMAL -G CLUSTER=0 -G PASS_COVER=1 ast_element_rom.v ast_lookahead.v ast_down_count.v ast_sequencer.v seq_issue_top.sv --top seq_issue_top
prep -top seq_issue_top

[files]
../../../rtl/ast_defs.vh
../../../rtl/ast_cfg_fn.vh
../../../dv/include/ast_cluster_cfg.vh
../../../rtl/ast_element_rom.v
../../../rtl/ast_lookahead.v
../../../rtl/ast_down_count.v
../../../rtl/ast_sequencer.v
seq_issue_top.sv
