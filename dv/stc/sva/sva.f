+incdir+rtl/stc
+incdir+rtl/stc/cfg
+incdir+dv/include
dv/stc/sva/ast_stc_pins_chk.sv
dv/stc/sva/ast_stc_seq_chk.sv
dv/stc/sva/ast_stc_engine_chk.sv
dv/stc/sva/ast_stc_timer_chk.sv
dv/stc/sva/ast_stc_bind.sv
