+incdir+dv/include
+incdir+rtl
rtl/ast_element_rom.v
rtl/ast_prog_check.v
dv/sva/ast_prog_check_chk.sv
dv/unit/prog_check/tb_prog_check.sv
