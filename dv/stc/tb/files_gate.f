// ============================================================================
// files_gate.f : controller testbench file list for netlist runs
// ============================================================================
// The netlist and the cell models are added by the netlist target. The
// testbench of the RTL runs gets a bound checker of known outputs here.
+incdir+rtl/stc
+incdir+rtl/stc/cfg
dv/stc/tb/tb_stc_engine.sv
dv/stc/tb/tb_stc.sv
dv/stc/tb/tb_stc_known.sv
