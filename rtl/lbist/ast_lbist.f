+incdir+rtl/lbist
+incdir+rtl/lbist/cfg
rtl/ast_reset_sync.v
rtl/ast_sync.v
rtl/lbist/ast_lbist_clock_gate.v
rtl/lbist/ast_lbist_occ.v
rtl/lbist/ast_lbist_regs.v
rtl/lbist/ast_lbist_ctrl.v
rtl/lbist/ast_lbist_prpg.v
rtl/lbist/ast_lbist_phase_shift.v
rtl/lbist/ast_lbist_compactor.v
rtl/lbist/ast_lbist_misr.v
rtl/lbist/ast_lbist.v
