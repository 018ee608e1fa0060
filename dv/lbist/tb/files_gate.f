// ============================================================================
// files_gate.f : logic BIST testbench file list for netlist runs
// ============================================================================
// The bound checkers of dv/lbist/sva name RTL units that a netlist lacks, so
// this list leaves them out. The clock controller beside the design stays in
// RTL. The netlist and the cell models are added by the netlist target.
+incdir+rtl/lbist
+incdir+rtl/lbist/cfg
rtl/lbist/ast_lbist_clock_gate.v
rtl/lbist/ast_lbist_occ.v
dv/lbist/tb/lbist_core.sv
dv/lbist/tb/tb_lbist.sv
