+incdir+rtl
rtl/ast_collar.v
dv/sva/ast_collar_chk.sv
dv/unit/collar/tb_collar.sv
