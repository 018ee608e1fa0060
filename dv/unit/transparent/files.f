+incdir+rtl
rtl/ast_element_rom.v
rtl/ast_tr_order.v
rtl/ast_misr.v
rtl/ast_tr_window.v
rtl/ast_transparent.v
rtl/ast_collar.v
dv/sva/ast_tr_order_chk.sv
dv/sva/ast_transparent_chk.sv
dv/unit/transparent/tb_transparent.sv
