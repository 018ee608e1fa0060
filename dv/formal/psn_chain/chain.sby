# ============================================================================
# chain.sby : word order, count and latency through the chain
# ============================================================================
# The whole block at the CHAIN3 row (W = 8, N = 3) with every pin free, the
# fuse read data and later resets included. The prove task is k-induction
# with a depth of 40: the base case covers the first 40 cycles from reset and
# the induction step closes the proof for streams of any length. The cover
# task reaches, within 40 cycles, a header or discarded word, an injected
# word and a pin word at the egress pins (a pin word first leaves at step 36,
# after the shortest fuse load).
# The source list follows the scan network's file list.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 40
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . -I cfg ast_reset_sync.v ast_psn_bira_sub.v ast_psn_bira.v ast_psn_field.v ast_psn_scan_host.v ast_psn_repair_host.v ast_psn_node.v ast_psn_fuse_unpack.v ast_psn_fuse_inject.v ast_psn_fuse_pgm.v ast_psn_fuse.v ast_psn_ingress.v ast_psn_root_regs.v ast_psn_egress.v ast_psn.v fv_psn_chain.sv --top fv_psn_chain
prep -top fv_psn_chain

[files]
../../../rtl/ast_reset_sync.v
../../../rtl/psn/ast_psn_defs.vh
../../../rtl/psn/ast_psn_cfg_fn.vh
../../../rtl/psn/ast_psn_crc_fn.vh
cfg/ast_psn_cfg.vh ../../../rtl/psn/cfg/ast_psn_cfg.vh
../../../rtl/psn/ast_psn_bira_sub.v
../../../rtl/psn/ast_psn_bira.v
../../../rtl/psn/ast_psn_field.v
../../../rtl/psn/ast_psn_scan_host.v
../../../rtl/psn/ast_psn_repair_host.v
../../../rtl/psn/ast_psn_node.v
../../../rtl/psn/ast_psn_fuse_unpack.v
../../../rtl/psn/ast_psn_fuse_inject.v
../../../rtl/psn/ast_psn_fuse_pgm.v
../../../rtl/psn/ast_psn_fuse.v
../../../rtl/psn/ast_psn_ingress.v
../../../rtl/psn/ast_psn_root_regs.v
../../../rtl/psn/ast_psn_egress.v
../../../rtl/psn/ast_psn.v
fv_psn_chain.sv
