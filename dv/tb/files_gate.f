// ============================================================================
// files_gate.f : testbench file list for gate-level runs
// ============================================================================
// The bound checkers of dv/sva name RTL internals that a netlist lacks, so
// this list leaves them out, and AST_GATE_LEVEL drops the testbench's own
// references to them. The netlist, renamed ast_mbist_netlist, and the cell
// models are added by the gate-level target.
+define+AST_GATE_LEVEL
+incdir+dv/include
+incdir+rtl
dv/tb/ast_mbist_gates.sv
dv/tb/sram_model.sv
dv/tb/tb_top.sv
