+incdir+dv/include
+incdir+rtl
rtl/ast_reset_sync.v
rtl/ast_access.v
rtl/ast_order_file.v
rtl/ast_prog_check.v
rtl/ast_element_rom.v
rtl/ast_reg_config.v
rtl/ast_reg_command.v
rtl/ast_reg_readout.v
rtl/ast_apb_regs.v
dv/sva/ast_access_chk.sv
dv/sva/ast_apb_regs_chk.sv
dv/sva/ast_prog_check_chk.sv
dv/unit/regs/tb_regs.sv
