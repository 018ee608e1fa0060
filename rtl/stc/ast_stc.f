+incdir+rtl/stc
+incdir+rtl/stc/cfg
rtl/ast_reset_sync.v
rtl/ast_sync.v
rtl/stc/ast_stc_regs.v
rtl/stc/ast_stc_seq.v
rtl/stc/ast_stc_timer.v
rtl/stc/ast_stc_engine.v
rtl/stc/ast_stc.v
