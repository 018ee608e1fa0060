# ============================================================================
# collar_bypass.sby : bypass passes functional signals unchanged
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc

[script]
read_slang --top fv_collar_bypass -I rtl rtl/ast_collar.v fv_collar_bypass.sv
prep -top fv_collar_bypass

[files]
rtl/ast_collar.v ../../../rtl/ast_collar.v
rtl/ast_defs.vh ../../../rtl/ast_defs.vh
fv_collar_bypass.sv
