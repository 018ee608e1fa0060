+incdir+rtl/lbist
+incdir+rtl/lbist/cfg
-f rtl/lbist/ast_lbist.f
-f dv/lbist/sva/sva.f
dv/lbist/tb/lbist_core.sv
dv/lbist/tb/tb_lbist.sv
