+incdir+rtl
+incdir+rtl/cfg
rtl/ast_sync.v
rtl/ast_reset_sync.v
rtl/ast_access.v
rtl/ast_tdr.v
rtl/ast_tdr_link.v
rtl/ast_order_file.v
rtl/ast_apb_regs.v
rtl/ast_reg_config.v
rtl/ast_reg_command.v
rtl/ast_reg_readout.v
rtl/ast_prog_check.v
rtl/ast_element_rom.v
rtl/ast_down_count.v
rtl/ast_sequencer.v
rtl/ast_addr_gen.v
rtl/ast_data_fn.v
rtl/ast_rnd_fn.v
rtl/ast_data_gen.v
rtl/ast_collar.v
rtl/ast_compare.v
rtl/ast_fifo_store.v
rtl/ast_fail_fifo.v
rtl/ast_mbist.v
rtl/ast_lookahead.v
rtl/ast_fail_count.v
rtl/ast_misr.v
rtl/ast_tr_order.v
rtl/ast_tr_window.v
rtl/ast_transparent.v
