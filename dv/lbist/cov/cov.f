// ============================================================================
// cov.f : logic BIST cover modules bound to the design
// ============================================================================
+incdir+rtl/lbist
dv/lbist/cov/ast_lbist_regs_cov.sv
dv/lbist/cov/ast_lbist_ctrl_cov.sv
