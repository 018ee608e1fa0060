// ============================================================================
// files_gate.f : scan network testbench file list for netlist runs
// ============================================================================
// The bound checkers of dv/psn/sva name RTL units that a netlist lacks, so
// this list leaves them out. A reference of the testbench to RTL internals
// must sit under `ifndef AST_PSN_GATE_LEVEL. The netlist, renamed
// ast_psn_netlist, and the cell models are added by the netlist target.
+define+AST_PSN_GATE_LEVEL
+incdir+rtl/psn
+incdir+rtl/psn/cfg
dv/psn/tb/ast_psn_gates.sv
dv/psn/tb/psn_fuse_array.sv
dv/psn/tb/psn_core_model.sv
dv/psn/tb/tb_psn.sv
