+incdir+rtl
rtl/ast_misr.v
dv/unit/misr/tb_misr.sv
