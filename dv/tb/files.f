// ============================================================================
// files.f : top-level testbench file list
// ============================================================================
+incdir+dv/include
+incdir+rtl
-f rtl/ast_mbist.f
-f dv/sva/sva.f
-f dv/cov/cov.f
dv/tb/sram_model.sv
dv/tb/tb_top.sv
