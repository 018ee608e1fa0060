# ============================================================================
# transparent_restore.sby : a transparent run restores its slice
# ============================================================================
# Bounded proof at the eight-word test geometry (cluster 5, latency 1) with a
# free initial content and a free accepted program of up to three elements in
# order 0, 2 or 4. A run of k ops per address ends at most (k + 1) * 8 + 5
# cycles after the grant, 53 for k = 6, and the grant is at cycle 3, so the
# depth of 64 reaches the release of every such program. The window bound
# assertion checks that no run is still going at that depth.

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 64
cover: mode cover
cover: depth 64

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . -G CLUSTER=5 ast_element_rom.v ast_prog_check.v ast_addr_gen.v ast_misr.v ast_tr_window.v ast_transparent.v ast_collar.v fv_transparent_restore.sv --top fv_transparent_restore
prep -top fv_transparent_restore

[files]
../../../rtl/ast_defs.vh
../../../rtl/ast_cfg_fn.vh
../../../rtl/ast_ca_rules.vh
../../../dv/include/ast_cluster_cfg.vh
../../../rtl/ast_element_rom.v
../../../rtl/ast_prog_check.v
../../../rtl/ast_addr_gen.v
../../../rtl/ast_misr.v
../../../rtl/ast_tr_window.v
../../../rtl/ast_transparent.v
../../../rtl/ast_collar.v
fv_transparent_restore.sv
