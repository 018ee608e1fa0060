-f rtl/lbist/ast_lbist.f
dv/lbist/tb/lbist_core.sv
dv/lbist/tb/tb_lbist.sv
