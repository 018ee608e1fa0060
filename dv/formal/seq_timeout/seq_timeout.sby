# ============================================================================
# seq_timeout.sby : a group that is not granted is released at edge h + T
# ============================================================================
# Unbounded proof by k-induction (smtbmc with yices) over every 32-bit grant
# timeout, 0 included, on the four-group cluster 7 with free grants, starts
# and ABORTs. The address generator is replaced by a harness-local counter, as
# in the pause proof. The cover task shows a timeout and the move to the next
# group after it.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL ast_element_rom.v ast_lookahead.v ast_down_count.v ast_sequencer.v seq_timeout_top.sv --top seq_timeout_top
prep -top seq_timeout_top

[files]
../../../rtl/ast_defs.vh
../../../rtl/ast_cfg_fn.vh
../../../dv/include/ast_cluster_cfg.vh
../../../rtl/ast_element_rom.v
../../../rtl/ast_lookahead.v
../../../rtl/ast_down_count.v
../../../rtl/ast_sequencer.v
seq_timeout_top.sv
