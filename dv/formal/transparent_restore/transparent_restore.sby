# ============================================================================
# transparent_restore.sby : a transparent run restores its slice
# ============================================================================
# Bounded proof at the eight-word test geometry (cluster 5, latency 1) with a
# free initial content and a free accepted program of up to two elements
# (PROGRAM_ENTRIES 2) in order 0, 2 or 4, either direction. In transparent
# form these programs are r0, r0 r0, and r0 w1 followed by r1 w0, so k is at
# most 4 ops per address. The engine is started at step 3 and its longest run
# ends 3 + (k + 1) * 8 + 1 + 4 = 48 steps after reset. Depth 49 is therefore
# the smallest depth that holds one whole run of every such program, and the
# run-ended assertion fails if any run is still going at step 48.
#
# The data path is cut to bit 0 of the port (WIDTH_LIMIT 1), because at the
# full eight bits the signature check keeps the solver far beyond the time
# budget of a formal run. The engine treats every data bit alike, but bits 1
# to 71 are only exercised as lanes that read 0 and are never written. The
# restore, signature and run-ended assertions hold for that one bit, for
# every program above and every initial content. Programs of three elements
# (k = 5, depth 57) are not covered by this job. The cover task also reaches
# the end of a longest run at step 48.

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 49
cover: mode cover
cover: depth 49

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . -G CLUSTER=5 -G PROGRAM_ENTRIES=2 -G WIDTH_LIMIT=1 ast_element_rom.v ast_prog_check.v ast_tr_order.v ast_misr.v ast_tr_window.v ast_transparent.v ast_collar.v fv_transparent_restore.sv --top fv_transparent_restore
prep -top fv_transparent_restore

[files]
../../../rtl/ast_defs.vh
../../../rtl/ast_cfg_fn.vh
../../../rtl/ast_ca_rules.vh
../../../dv/include/ast_cluster_cfg.vh
../../../rtl/ast_element_rom.v
../../../rtl/ast_prog_check.v
../../../rtl/ast_tr_order.v
../../../rtl/ast_misr.v
../../../rtl/ast_tr_window.v
../../../rtl/ast_transparent.v
../../../rtl/ast_collar.v
fv_transparent_restore.sv
