# ============================================================================
# addr_visit.sby : address orders visit once, down reverses up
# ============================================================================

[tasks]
a4_o0 a4 o0
a4_o1 a4 o1
a4_o2 a4 o2
a4_o3 a4 o3
a4_o4 a4 o4
a4_o5 a4 o5
a6_o0 a6 o0
a6_o1 a6 o1
a6_o2 a6 o2
a6_o3 a6 o3
a6_o4 a6 o4
a6_o5 a6 o5
r24_o0 r24 o0
r24_o1 r24 o1
r24_o2 r24 o2
r24_o3 r24 o3

[options]
mode bmc
a4: depth 36
a6: depth 132
r24: depth 100

[engines]
# Yices proved task a6_o3 in 39 s alone, where Bitwuzla took about 20
# minutes alone and 28 beside other runs, at the same depth.
smtbmc yices

[script]
a4_o0: read_slang -I . --top fv_addr_visit -G WORDS=16 -G COL_BITS=2 -G ORDER=0 fv_addr_visit.sv ast_addr_gen.v
a4_o1: read_slang -I . --top fv_addr_visit -G WORDS=16 -G COL_BITS=2 -G ORDER=1 fv_addr_visit.sv ast_addr_gen.v
a4_o2: read_slang -I . --top fv_addr_visit -G WORDS=16 -G COL_BITS=2 -G ORDER=2 fv_addr_visit.sv ast_addr_gen.v
a4_o3: read_slang -I . --top fv_addr_visit -G WORDS=16 -G COL_BITS=2 -G ORDER=3 fv_addr_visit.sv ast_addr_gen.v
a4_o4: read_slang -I . --top fv_addr_visit -G WORDS=16 -G COL_BITS=2 -G ORDER=4 fv_addr_visit.sv ast_addr_gen.v
a4_o5: read_slang -I . --top fv_addr_visit -G WORDS=16 -G COL_BITS=2 -G ORDER=5 fv_addr_visit.sv ast_addr_gen.v
a6_o0: read_slang -I . --top fv_addr_visit -G WORDS=64 -G COL_BITS=3 -G ORDER=0 fv_addr_visit.sv ast_addr_gen.v
a6_o1: read_slang -I . --top fv_addr_visit -G WORDS=64 -G COL_BITS=3 -G ORDER=1 fv_addr_visit.sv ast_addr_gen.v
a6_o2: read_slang -I . --top fv_addr_visit -G WORDS=64 -G COL_BITS=3 -G ORDER=2 fv_addr_visit.sv ast_addr_gen.v
a6_o3: read_slang -I . --top fv_addr_visit -G WORDS=64 -G COL_BITS=3 -G ORDER=3 fv_addr_visit.sv ast_addr_gen.v
a6_o4: read_slang -I . --top fv_addr_visit -G WORDS=64 -G COL_BITS=3 -G ORDER=4 fv_addr_visit.sv ast_addr_gen.v
a6_o5: read_slang -I . --top fv_addr_visit -G WORDS=64 -G COL_BITS=3 -G ORDER=5 fv_addr_visit.sv ast_addr_gen.v
r24_o0: read_slang -I . --top fv_addr_visit -G WORDS=48 -G COL_BITS=1 -G ORDER=0 fv_addr_visit.sv ast_addr_gen.v
r24_o1: read_slang -I . --top fv_addr_visit -G WORDS=48 -G COL_BITS=1 -G ORDER=1 fv_addr_visit.sv ast_addr_gen.v
r24_o2: read_slang -I . --top fv_addr_visit -G WORDS=48 -G COL_BITS=1 -G ORDER=2 fv_addr_visit.sv ast_addr_gen.v
r24_o3: read_slang -I . --top fv_addr_visit -G WORDS=48 -G COL_BITS=1 -G ORDER=3 fv_addr_visit.sv ast_addr_gen.v
prep -top fv_addr_visit

[files]
fv_addr_visit.sv
../../../rtl/ast_addr_gen.v
../../../rtl/ast_defs.vh
../../../rtl/ast_ca_rules.vh
