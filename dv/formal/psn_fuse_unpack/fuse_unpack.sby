# ============================================================================
# fuse_unpack.sby : fuse records come out in order with their checks
# ============================================================================
# Three-node row (CONFIG 5): 128 fuse bits, 8 slots of 15 bits, read
# latency 1. The fuse array is a free constant in every task, and the read
# data of a cycle without a request is free.
#
# The slot tasks take the unpacking unit alone, with the start slot, stop
# and the slot handshake free. Every slot handed out equals the array bits
# of the next slot in order from the start slot, with its blank,
# interrupted, parity, node and good flags, and no slot follows the last one
# or a stop. The prove task is unbounded, by k-induction of depth 3 over the
# harness's invariants of the read pipeline and the bit buffer. The bmc task
# adds that a slot never waits 8 cycles, which is not inductive, as a
# bounded proof to a depth of 20 steps. The cover task reaches the last of
# the 8 slots read from slot 0 at step 15 and a slot of each kind by step 8.
#
# The load tasks take the whole controller through the load after reset.
# Each record handed to the packet stream is the next valid slot with good
# parity naming a repair host, before the first blank slot, with its node
# and repair word. When the slots end, no such slot is left, FUSE_END is the
# first blank slot or the slot count, the record count and the INTERRUPTED,
# PARITY_ERR and NODE_ERR flags match the list, and no read follows. The
# load task is unbounded, by k-induction of depth 3. The load cover task
# reaches the end of a list of 6 slots with 3 records and every flag at step
# 40, and of a list of 8 slots with 2 records at step 27. The words of the
# packets themselves are checked in simulation only.

[tasks]
prove
bmc
cover
load
load_cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 30
load: mode prove
load: depth 3
load_cover: mode cover
load_cover: depth 50

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D FV_NO_WAIT ast_psn_fuse_unpack.v fv_fuse_unpack.sv --top fv_fuse_unpack
bmc: read_slang -D FORMAL ast_psn_fuse_unpack.v fv_fuse_unpack.sv --top fv_fuse_unpack
cover: read_slang -D FORMAL ast_psn_fuse_unpack.v fv_fuse_unpack.sv --top fv_fuse_unpack
prove: prep -top fv_fuse_unpack
bmc: prep -top fv_fuse_unpack
cover: prep -top fv_fuse_unpack
load: read_slang -D FORMAL ast_psn_fuse_unpack.v ast_psn_fuse_inject.v ast_psn_fuse_pgm.v ast_psn_fuse.v fv_fuse_load.sv --top fv_fuse_load
load_cover: read_slang -D FORMAL ast_psn_fuse_unpack.v ast_psn_fuse_inject.v ast_psn_fuse_pgm.v ast_psn_fuse.v fv_fuse_load.sv --top fv_fuse_load
load: prep -top fv_fuse_load
load_cover: prep -top fv_fuse_load

[files]
../../../rtl/psn/ast_psn_defs.vh
../../../rtl/psn/ast_psn_cfg_fn.vh
../../../rtl/psn/ast_psn_crc_fn.vh
../../../rtl/psn/cfg/ast_psn_cfg.vh
../../../rtl/psn/ast_psn_fuse_unpack.v
../../../rtl/psn/ast_psn_fuse_inject.v
../../../rtl/psn/ast_psn_fuse_pgm.v
../../../rtl/psn/ast_psn_fuse.v
fv_fuse_unpack.sv
fv_fuse_load.sv
