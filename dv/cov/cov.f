// ============================================================================
// cov.f : cover point checkers bound to the design
// ============================================================================
+incdir+rtl
dv/cov/ast_sequencer_cov.sv
dv/cov/ast_fail_fifo_cov.sv
dv/cov/ast_mbist_cov.sv
