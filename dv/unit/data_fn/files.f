+incdir+rtl
rtl/ast_rnd_fn.v
rtl/ast_data_fn.v
rtl/ast_data_gen.v
dv/unit/data_fn/tb_data_fn.sv
