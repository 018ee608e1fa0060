// ============================================================================
// cov.f : scan network cover modules bound to the design
// ============================================================================
+incdir+rtl/psn
+incdir+rtl/psn/cfg
dv/psn/cov/ast_psn_ingress_cov.sv
dv/psn/cov/ast_psn_root_regs_cov.sv
dv/psn/cov/ast_psn_node_cov.sv
dv/psn/cov/ast_psn_scan_host_cov.sv
dv/psn/cov/ast_psn_repair_host_cov.sv
dv/psn/cov/ast_psn_fuse_cov.sv
