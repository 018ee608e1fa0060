// ============================================================================
// cov.f : self-test controller cover modules bound to the units
// ============================================================================
+incdir+rtl/stc
dv/stc/cov/ast_stc_engine_cov.sv
dv/stc/cov/ast_stc_seq_cov.sv
dv/stc/cov/ast_stc_regs_cov.sv
