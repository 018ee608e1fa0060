+incdir+rtl/psn
+incdir+rtl/psn/cfg
+incdir+dv/include
dv/psn/sva/ast_psn_ingress_chk.sv
dv/psn/sva/ast_psn_chain_chk.sv
dv/psn/sva/ast_psn_node_chk.sv
dv/psn/sva/ast_psn_scan_host_chk.sv
dv/psn/sva/ast_psn_repair_host_chk.sv
dv/psn/sva/ast_psn_bira_chk.sv
dv/psn/sva/ast_psn_fuse_chk.sv
