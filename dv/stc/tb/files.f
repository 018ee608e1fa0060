+incdir+rtl/stc
+incdir+rtl/stc/cfg
-f rtl/stc/ast_stc.f
dv/stc/tb/tb_stc_engine.sv
dv/stc/tb/tb_stc.sv
-f dv/stc/sva/sva.f
