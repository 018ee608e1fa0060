# ============================================================================
# down_count.sby : the split down counter equals a plain 32-bit count
# ============================================================================
# Unbounded proof by k-induction over every load value and every load and
# decrement sequence, so a grant timeout or a pause of any length from 1 to
# 2^32 - 1 ends on the same edge as with a single 32-bit counter. The cover
# task reaches a borrow into the upper half and the end flag.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL ast_down_count.v fv_down_count.sv --top fv_down_count
prep -top fv_down_count

[files]
../../../rtl/ast_down_count.v
fv_down_count.sv
