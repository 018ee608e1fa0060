// ============================================================================
// files.f : memory BIST and scan network system test file list
// ============================================================================
// Both blocks list the reset synchronizer, so it is read twice.
+incdir+dv/include
-f rtl/ast_mbist.f
-f dv/sva/sva.f
-f rtl/psn/ast_psn.f
-f dv/psn/sva/sva.f
dv/psn/tb/psn_fuse_array.sv
dv/psn/tb/psn_mem_model.sv
dv/psn/sys/tb_psn_sys.sv
