+incdir+rtl
rtl/ast_sync.v
rtl/ast_reset_sync.v
rtl/ast_access.v
rtl/ast_tdr.v
rtl/ast_tdr_link.v
dv/sva/ast_tdr_chk.sv
dv/unit/tdr/tb_tdr.sv
