# ============================================================================
# lbist_misr.sby : unload pipeline and MISR updates
# ============================================================================
# The compactor and the MISR connected as in the block, with the chain
# outputs, sample, sample_valid, CHAIN_MASK, clear, enable and GOLDEN free
# and later resets included. CHAIN_MASK holds while a shift is in the
# pipeline, and clear never meets data taken by the MISR, as the control
# gives them. ch_out_valid rises exactly two edges after each sample with
# sample_valid, ch_out is the reference compaction of that sample, and the
# MISR equals a reference MISR that takes exactly the valid unload data,
# on the production row (CONFIG 0) and the main test row (CONFIG 4).
#
# The prove tasks are unbounded, by k-induction of depth 4, which flushes
# the three registers of the unload pipeline. The cover task reaches a
# matching non-zero signature after an update and two different back-to-back
# outputs.

[tasks]
prove_prod
prove_small
cover

[options]
prove_prod: mode prove
prove_prod: depth 4
prove_small: mode prove
prove_small: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove_prod: read_slang -D FORMAL -D FV_CONFIG=0 -I . -I cfg ast_lbist_compactor.v ast_lbist_misr.v fv_lbist_misr.sv --top fv_lbist_misr
prove_small: read_slang -D FORMAL -D FV_CONFIG=4 -I . -I cfg ast_lbist_compactor.v ast_lbist_misr.v fv_lbist_misr.sv --top fv_lbist_misr
cover: read_slang -D FORMAL -D FV_CONFIG=4 -I . -I cfg ast_lbist_compactor.v ast_lbist_misr.v fv_lbist_misr.sv --top fv_lbist_misr
prep -top fv_lbist_misr

[files]
../../../rtl/lbist/ast_lbist_defs.vh
cfg/ast_lbist_cfg.vh ../../../rtl/lbist/cfg/ast_lbist_cfg.vh
../../../rtl/lbist/ast_lbist_compactor.v
../../../rtl/lbist/ast_lbist_misr.v
fv_lbist_misr.sv
