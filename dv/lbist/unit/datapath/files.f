+incdir+rtl/lbist
+incdir+rtl/lbist/cfg
rtl/lbist/ast_lbist_prpg.v
rtl/lbist/ast_lbist_phase_shift.v
rtl/lbist/ast_lbist_compactor.v
rtl/lbist/ast_lbist_misr.v
rtl/lbist/ast_lbist_clock_gate.v
rtl/lbist/ast_lbist_occ.v
dv/lbist/unit/datapath/lbist_datapath_bench.sv
dv/lbist/unit/datapath/lbist_clock_gate_bench.sv
dv/lbist/unit/datapath/tb_datapath.sv
