-f rtl/psn/ast_psn.f
-f dv/psn/sva/sva.f
dv/psn/tb/psn_fuse_array.sv
dv/psn/tb/psn_core_model.sv
dv/psn/tb/tb_psn.sv
