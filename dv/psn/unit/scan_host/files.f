+incdir+rtl/psn
+incdir+dv/psn/unit/node
rtl/psn/ast_psn_field.v
rtl/psn/ast_psn_scan_host.v
rtl/psn/ast_psn_bira_sub.v
rtl/psn/ast_psn_bira.v
rtl/psn/ast_psn_repair_host.v
rtl/psn/ast_psn_node.v
dv/psn/sva/ast_psn_node_chk.sv
dv/psn/sva/ast_psn_scan_host_chk.sv
dv/psn/unit/node/psn_node_bench.sv
dv/psn/unit/scan_host/tb_scan_host.sv
