+incdir+rtl
rtl/ast_addr_gen.v
dv/sva/ast_addr_gen_chk.sv
dv/unit/addr_gen/tb_addr_gen.sv
