+incdir+rtl/psn
+incdir+rtl/psn/cfg
rtl/ast_reset_sync.v
rtl/psn/ast_psn_ingress.v
rtl/psn/ast_psn_root_regs.v
rtl/psn/ast_psn_egress.v
rtl/psn/ast_psn_fuse_unpack.v
rtl/psn/ast_psn_fuse_inject.v
rtl/psn/ast_psn_fuse_pgm.v
rtl/psn/ast_psn_fuse.v
rtl/psn/ast_psn_field.v
rtl/psn/ast_psn_scan_host.v
rtl/psn/ast_psn_bira_sub.v
rtl/psn/ast_psn_bira.v
rtl/psn/ast_psn_repair_host.v
rtl/psn/ast_psn_node.v
rtl/psn/ast_psn.v
