// ============================================================================
// files.f : self-test controller system test file list
// ============================================================================
// Every block lists the reset synchronizer, so it is read more than once.
+incdir+dv/include
+incdir+rtl
-f rtl/ast_mbist.f
-f dv/sva/sva.f
-f rtl/psn/ast_psn.f
-f dv/psn/sva/sva.f
-f rtl/lbist/ast_lbist.f
-f dv/lbist/sva/sva.f
-f rtl/stc/ast_stc.f
-f dv/stc/sva/sva.f
dv/tb/sram_model.sv
dv/psn/tb/psn_fuse_array.sv
dv/lbist/tb/lbist_core.sv
dv/stc/sys/sys_mbist.sv
dv/stc/sys/sys_lbist.sv
dv/stc/sys/sys_psn.sv
dv/stc/sys/tb_stc_sys.sv
