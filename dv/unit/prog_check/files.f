+incdir+dv/include
+incdir+rtl
rtl/ast_element_rom.v
rtl/ast_prog_check.v
dv/unit/prog_check/tb_prog_check.sv
